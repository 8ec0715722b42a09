// Feedback path checker

`include "ptr_defs.vh"

module ptr_fb_checker #(
    parameter int NUM_SESSIONS = 1024,
    parameter int NUM_INSTRUMENTS = 16384,
    parameter int SESSION_W = $clog2(NUM_SESSIONS),
    parameter int INSTR_W = $clog2(NUM_INSTRUMENTS)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       phase,
    // Feedback stream
    input logic [    `PTR_DATA_W-1:0] s_fb_tdata,
    input logic [    `PTR_KEEP_W-1:0] s_fb_tkeep,
    input logic                       s_fb_tlast,
    input logic                       s_fb_tvalid,
    input logic                       s_fb_tready,
    // Session lookup
    input logic                       fbs_req_valid,
    input logic                       fbs_rsp_valid,
    input logic [      SESSION_W-1:0] fbs_account,
    input logic                       fbs_enabled,
    input logic                       fbs_error,
    // Increase
    input logic                       inc_valid,
    input logic                       inc_ready,
    input logic [      SESSION_W-1:0] inc_account,
    input logic [        INSTR_W-1:0] inc_instrument,
    input logic                       inc_side,
    input logic [`PTR_NOTIONAL_W-1:0] inc_notional,
    input logic [     `PTR_QTY_W-1:0] inc_quantity,
    // Match
    input logic                       match_valid,
    input logic                       match_ready,
    input logic [      `PTR_MK_W-1:0] match_kind,
    input logic [      SESSION_W-1:0] match_session,
    input logic [   `PTR_CLORD_W-1:0] match_clord,
    input logic [     `PTR_QTY_W-1:0] match_quantity,
    input logic                       mres_valid,
    input logic                       mres_found,
    input logic                       mres_error,
    input logic                       mres_closed,
    input logic [     `PTR_QTY_W-1:0] mres_quantity,
    input logic [     `PTR_QTY_W-1:0] mres_executed,
    // Release
    input logic                       rel_valid,
    input logic                       rel_ready,
    input logic [      SESSION_W-1:0] rel_account,
    input logic [        INSTR_W-1:0] rel_instrument,
    input logic                       rel_side,
    input logic [`PTR_NOTIONAL_W-1:0] rel_notional,
    input logic [     `PTR_BIG_W-1:0] rel_quantity,
    // Count, host, faults
    input logic                       fb_rx,
    input logic                       host_req_valid,
    input logic [     `PTR_TBL_W-1:0] host_req_table,
    input logic                       host_rsp_valid,
    input logic [   `PTR_FAULT_W-1:0] fault,
    input logic                       init_done,
    // Internal flags
    input logic                       release_push,
    input logic                       release_push_ready,
    input logic                       fault_overflow,
    input logic                       sequence_overrun
);

  typedef enum logic [1:0] {
    IDLE,
    BODY,
    DISCARD
  } frame_state_t;

  frame_state_t state_q;
  logic [2:0] index_q;
  logic bad_keep_q;
  logic [15:0] length_q;
  logic [7:0] type_q;
  logic [7:0] version_q;
  logic [15:0] session_q;
  logic [31:0] clord_q;
  logic [31:0] instrument_q;
  logic [7:0] side_q;
  logic [7:0] kind_q;
  logic [31:0] price_q;
  logic [31:0] quantity_q;
  logic [SESSION_W-1:0] account_q;
  logic enabled_q;
  logic error_q;
  logic answered_q;

  logic beat;
  logic frame_end;
  logic short_frame;
  logic long_frame;
  logic keep_bad;
  logic kind_valid;
  logic [`PTR_MK_W-1:0] expected_kind;
  logic fill;
  logic expected_pass;
  logic expected_fill;

  int unsigned match_owed;
  int unsigned inc_owed;
  int unsigned results_owed;
  int unsigned host_owed;

  // Follow the frames on the stream
  assign beat = s_fb_tvalid && s_fb_tready;
  assign frame_end = beat && state_q != DISCARD && (s_fb_tlast || (state_q == BODY && index_q == 3'd7));
  assign short_frame = s_fb_tlast && !(state_q == BODY && index_q == 3'd7);
  assign long_frame = !s_fb_tlast && state_q == BODY && index_q == 3'd7;
  assign keep_bad = bad_keep_q || s_fb_tkeep != 8'hFF;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= IDLE;
      index_q <= '0;
      bad_keep_q <= 1'b0;
    end else if (beat) begin
      case (state_q)
        IDLE: begin
          bad_keep_q <= s_fb_tkeep != 8'hFF;
          index_q <= 3'd1;
          state_q <= s_fb_tlast ? IDLE : BODY;
        end
        BODY: begin
          bad_keep_q <= keep_bad;
          index_q <= index_q + 3'd1;
          if (s_fb_tlast) state_q <= IDLE;
          else if (index_q == 3'd7) state_q <= DISCARD;
        end
        default: begin
          if (s_fb_tlast) state_q <= IDLE;
        end
      endcase
    end
  end

  // Keep the fields the checks read
  always_ff @(posedge clk) begin
    if (beat && state_q != DISCARD) begin
      case (state_q == IDLE ? 3'd0 : index_q)
        3'd0: begin
          length_q <= s_fb_tdata[15:0];
          type_q <= s_fb_tdata[23:16];
          version_q <= s_fb_tdata[31:24];
          session_q <= s_fb_tdata[47:32];
        end
        3'd1: clord_q <= s_fb_tdata[63:32];
        3'd2: begin
          instrument_q <= s_fb_tdata[31:0];
          side_q <= s_fb_tdata[39:32];
          kind_q <= s_fb_tdata[47:40];
        end
        3'd3: begin
          price_q <= s_fb_tdata[31:0];
          quantity_q <= s_fb_tdata[63:32];
        end
        default: ;
      endcase
    end
    if (!rst_n || (beat && state_q == IDLE)) begin
      answered_q <= 1'b0;
    end else if (fbs_rsp_valid) begin
      answered_q <= 1'b1;
      account_q <= fbs_account;
      enabled_q <= fbs_enabled;
      error_q <= fbs_error;
    end
  end

  // Work out the expected verdict and match kind
  always_comb begin
    kind_valid = 1'b0;
    expected_kind = `PTR_MK_FILL;
    unique case (type_q)
      8'h11: begin
        kind_valid = kind_q == 8'd1 || kind_q == 8'd3;
        expected_kind = kind_q == 8'd1 ? `PTR_MK_ACK_NEW : `PTR_MK_ACK_REPLACE;
      end
      8'h12:   kind_valid = 1'b1;
      8'h13: begin
        kind_valid = kind_q == 8'd0 || kind_q == 8'd2;
        expected_kind = kind_q == 8'd2 ? `PTR_MK_CANCEL_ACK : `PTR_MK_CANCEL_UNSOL;
      end
      8'h14: begin
        kind_valid = kind_q >= 8'd1 && kind_q <= 8'd3;
        expected_kind = kind_q == 8'd1 ? `PTR_MK_REJ_NEW : kind_q == 8'd2 ? `PTR_MK_REJ_CANCEL : `PTR_MK_REJ_REPLACE;
      end
      default: ;
    endcase
  end

  assign fill = type_q == 8'h12;
  assign expected_pass = frame_end && !short_frame && !long_frame && !keep_bad && length_q == 16'd64 &&
      version_q == 8'd1 && kind_valid && (!fill || (side_q <= 8'd1 && instrument_q < NUM_INSTRUMENTS)) &&
      32'(session_q) < NUM_SESSIONS && answered_q && enabled_q && !error_q;
  assign expected_fill = expected_pass && fill;

  // Count requests owed and results outstanding
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_owed <= 0;
      inc_owed <= 0;
      results_owed <= 0;
      host_owed <= 0;
    end else begin
      match_owed <= match_owed + (expected_pass ? 1 : 0) - (match_valid && match_ready ? 1 : 0);
      inc_owed <= inc_owed + (expected_fill ? 1 : 0) - (inc_valid && inc_ready ? 1 : 0);
      results_owed <= results_owed + (match_valid && match_ready ? 1 : 0) - (mres_valid ? 1 : 0);
      host_owed <= host_owed + (host_req_valid && host_req_table == `PTR_TBL_FB_SEQ ? 1 : 0) -
          (host_rsp_valid ? 1 : 0);
    end
  end

  // Admit first beats in even cycles only, after init
  first_beat_even :
  assert property (@(posedge clk) disable iff (!rst_n) beat && state_q == IDLE |-> !phase && init_done);

  // Count every frame once
  fb_rx_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end |=> fb_rx);

  fb_rx_only_frames :
  assert property (@(posedge clk) disable iff (!rst_n) !frame_end |=> !fb_rx);

  // One match op per frame that passes, raised the cycle after its last beat
  match_only_when_owed :
  assert property (@(posedge clk) disable iff (!rst_n) match_valid |-> match_owed > 0);

  match_previous_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      expected_pass |-> match_owed == 0 || (match_owed == 1 && match_valid && match_ready));

  match_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      expected_pass |=> match_valid && match_kind == $past(
      expected_kind
  ) && match_session == $past(
      session_q[SESSION_W-1:0]
  ) && match_clord == $past(
      clord_q
  ) && match_quantity == ($past(
      fill
  ) ? $past(
      quantity_q
  ) : '0));

  // One increase per fill that passes, raised with its match op
  inc_only_when_owed :
  assert property (@(posedge clk) disable iff (!rst_n) inc_valid |-> inc_owed > 0);

  inc_previous_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      expected_fill |-> inc_owed == 0 || (inc_owed == 1 && inc_valid && inc_ready));

  inc_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      expected_fill |=> inc_valid && inc_account == $past(
      account_q
  ) && inc_instrument == $past(
      instrument_q[INSTR_W-1:0]
  ) && inc_side == $past(
      side_q[0]
  ) && inc_quantity == $past(
      quantity_q
  ) && inc_notional == $past(
      64'(price_q) * 64'(quantity_q)
  ));

  // Hold every request until it is taken
  inc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      inc_valid && !inc_ready |=> inc_valid &&
      $stable(
      {inc_account, inc_instrument, inc_side, inc_notional, inc_quantity}
  ));

  match_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_valid && !match_ready |=> match_valid &&
      $stable(
      {match_kind, match_session, match_clord, match_quantity}
  ));

  rel_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && !rel_ready |=> rel_valid &&
      $stable(
      {rel_account, rel_instrument, rel_side, rel_notional, rel_quantity}
  ));

  // Consume every match result
  mres_consumed :
  assert property (@(posedge clk) disable iff (!rst_n) mres_valid |-> results_owed > 0);

  // Check that an open order never holds more executed than its total. The
  // release unit relies on it when it works out what a closed order holds.
  mres_open_within_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      mres_valid && mres_found && !mres_error && !mres_closed |-> mres_executed <= mres_quantity);

  // Results two or more cycles apart share the release multiplier
  mres_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) mres_valid |=> !mres_valid);

  // Ask ptr_ref in read cycles only
  fbs_req_even :
  assert property (@(posedge clk) disable iff (!rst_n) fbs_req_valid |-> !phase);

  // Answer each host request of this table once
  host_rsp_owed :
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp_valid |-> host_owed > 0);

  // Lose no release, fault or sequence check
  release_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) release_push |-> release_push_ready);

  fault_queue_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !fault_overflow);

  sequence_check_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !sequence_overrun);

  // Raise only the causes this unit owns, fully known
  fault_cause_owned :
  assert property (@(posedge clk) disable iff (!rst_n) fault[`PTR_FAULT_VALID] |-> !$isunknown(
      fault
  ) && fault[`PTR_FAULT_CAUSE] inside {`PTR_CAUSE_ECC_SINGLE, `PTR_CAUSE_ECC_DOUBLE,
                                       `PTR_CAUSE_FB_GAP, `PTR_CAUSE_FB_UNMATCHED,
                                       `PTR_CAUSE_FB_OVERFILL, `PTR_CAUSE_FB_ACCOUNT,
                                       `PTR_CAUSE_FB_MALFORMED, `PTR_CAUSE_FB_SESSION});

  // Keep control outputs known
  no_x_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_fb_tready,
        fbs_req_valid,
        inc_valid,
        match_valid,
        rel_valid,
        fb_rx,
        host_rsp_valid,
        fault[`PTR_FAULT_VALID],
        init_done
      }
  ));

endmodule
