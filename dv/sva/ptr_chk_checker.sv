// ptr_chk timeline checker

`include "ptr_defs.vh"

module ptr_chk_checker (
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

endmodule
