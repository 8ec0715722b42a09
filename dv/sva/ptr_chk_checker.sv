// ptr_chk timeline checker

`include "ptr_defs.vh"

module ptr_chk_checker #(
    parameter int SESSION_W = 10
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     phase,
    input logic                     slot_valid,
    input logic                     slot_gen,
    input logic                     ses_valid,
    input logic                     lim_valid,
    input logic                     fmt_valid,
    input logic                     op_valid,
    input logic [   `PTR_OPK_W-1:0] op_kind,
    input logic [      SESSION_W-1:0] op_session,
    input logic [ `PTR_CLORD_W-1:0] op_clord,
    input logic                     commit_valid,
    input logic                     commit_accept,
    input logic                     out_valid,
    input logic [   `PTR_OUT_W-1:0] out_kind,
    input logic [`PTR_REASON_W-1:0] out_reason,
    input logic                     host_req_valid,
    input logic [   `PTR_TBL_W-1:0] host_req_table,
    input logic                     host_rsp_valid,
    input logic                     fault_valid,
    input logic [ `PTR_CAUSE_W-1:0] fault_cause,
    input logic                     init_done
);

  logic host_open;
  logic [16:1] slot_history;
  logic [16:1] gen_history;
  logic [4:1] op_history;
  logic accept_last;

  // Keep the recent slot and op starts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_history <= '0;
      gen_history  <= '0;
      op_history   <= '0;
      accept_last  <= 1'b0;
    end else begin
      slot_history <= {slot_history[15:1], slot_valid};
      gen_history  <= {gen_history[15:1], slot_valid && slot_gen};
      op_history   <= {op_history[3:1], op_valid};
      accept_last  <= commit_accept;
    end
  end

  // Track the one host request this unit answers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_open <= 1'b0;
    end else if (host_req_valid && host_req_table == `PTR_TBL_THROTTLE) begin
      host_open <= 1'b1;
    end else if (host_rsp_valid) begin
      host_open <= 1'b0;
    end
  end

  // Check what the neighbours promise
  slot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |=> !slot_valid [* 7]);

  slot_in_write_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> phase);

  slot_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> init_done);

  lookups_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid && !slot_gen |-> ##3 ses_valid ##3 lim_valid ##2 fmt_valid);

  one_host_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_valid && host_req_table == `PTR_TBL_THROTTLE |-> !host_open);

  // Check the order timeline
  outcome_after_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> ##16 out_valid);

  outcome_only_for_slot :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> slot_history[16]);

  generated_cancel_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      gen_history[16] |-> out_kind == `PTR_OUT_GEN_CANCEL);

  op_in_read_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> !phase);

  op_after_slot :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> slot_history[11] && !gen_history[11]);

  op_has_kind :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> op_kind != `PTR_OPK_NONE);

  commit_after_op :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> ##4 commit_valid);

  commit_only_for_op :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> op_history[4]);

  accept_with_commit :
  assert property (@(posedge clk) disable iff (!rst_n) commit_accept |-> commit_valid);

  accept_forwards :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_accept |=> out_valid && out_kind == `PTR_OUT_FORWARD && out_reason == `PTR_RSN_NONE);

  forward_was_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_kind == `PTR_OUT_FORWARD |-> accept_last);

  reject_has_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_kind == `PTR_OUT_REJECT |-> out_reason != `PTR_RSN_NONE);

  // Check the host and fault side
  response_for_request :
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp_valid |-> host_open);

  init_stays_done :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);

  no_unknown_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {op_valid, commit_valid, commit_accept, out_valid, host_rsp_valid, fault_valid, init_done}
  ));

  fault_is_ecc :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid |-> fault_cause == `PTR_CAUSE_ECC_SINGLE ||
          fault_cause == `PTR_CAUSE_ECC_DOUBLE);

  // Remember the last two new orders sent to the tables
  localparam int OP_TO_OUTCOME = 5;
  localparam int PIPELINE_DEPTH = 16;

  logic [1:0] recent_new;
  logic [SESSION_W-1:0] recent_session[2];
  logic [`PTR_CLORD_W-1:0] recent_clord[2];
  logic [5:0] recent_age[2];
  logic repeat_key;
  logic [OP_TO_OUTCOME:1] repeat_history;

  always_comb begin
    repeat_key = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if (recent_new[i] && recent_age[i] <= PIPELINE_DEPTH && recent_session[i] == op_session &&
          recent_clord[i] == op_clord) begin
        repeat_key = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_new <= '0;
      repeat_history <= '0;
    end else begin
      repeat_history <= {repeat_history[OP_TO_OUTCOME-1:1], op_valid && op_kind == `PTR_OPK_NEW && repeat_key};
      for (int i = 0; i < 2; i++) begin
        if (recent_age[i] != '1) begin
          recent_age[i] <= recent_age[i] + 1'b1;
        end
      end
      if (op_valid && op_kind == `PTR_OPK_NEW) begin
        recent_new <= {recent_new[0], 1'b1};
        recent_session[1] <= recent_session[0];
        recent_clord[1] <= recent_clord[0];
        recent_age[1] <= recent_age[0] + 1'b1;
        recent_session[0] <= op_session;
        recent_clord[0] <= op_clord;
        recent_age[0] <= 6'd1;
      end
    end
  end

  // Cover every reject reason
  wire reject = rst_n && out_valid && out_kind == `PTR_OUT_REJECT;

  reject_bad_length : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_BAD_LENGTH);
  reject_bad_type : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_BAD_TYPE);
  reject_bad_version : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_BAD_VERSION);
  reject_bad_framing : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_BAD_FRAMING);
  reject_bad_field : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_BAD_FIELD);
  reject_bad_session : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_BAD_SESSION);
  reject_bad_sequence : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_BAD_SEQUENCE);
  reject_table_error : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_TABLE_ERROR);
  reject_global_kill : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_GLOBAL_KILL);
  reject_account_kill : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_ACCOUNT_KILL);
  reject_session_kill : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_SESSION_KILL);
  reject_reject_new : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_REJECT_NEW);
  reject_throttle : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_THROTTLE);
  reject_bad_instrument : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_BAD_INSTRUMENT);
  reject_restricted : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_RESTRICTED);
  reject_price_collar : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_PRICE_COLLAR);
  reject_max_quantity : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_MAX_QUANTITY);
  reject_max_notional : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_MAX_NOTIONAL);
  reject_duplicate_id : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_DUPLICATE_ID);
  reject_unknown_order : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_UNKNOWN_ORDER);
  reject_request_pending : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_REQUEST_PENDING);
  reject_replace_mismatch : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_REPLACE_MISMATCH);
  reject_replace_too_small : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_REPLACE_TOO_SMALL);
  reject_credit : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_CREDIT);
  reject_position : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_POSITION);
  reject_table_full : cover property (@(posedge clk) reject && out_reason == `PTR_RSN_TABLE_FULL);

  // Cover the order pipeline cases
  duplicate_in_pipeline :
  cover property (@(posedge clk)
      reject && out_reason == `PTR_RSN_DUPLICATE_ID && repeat_history[OP_TO_OUTCOME]);

  admission_every_slot :
  cover property (@(posedge clk)
      rst_n && slot_valid && !slot_gen && slot_history[8] && !gen_history[8]);

endmodule
