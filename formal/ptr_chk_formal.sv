// ptr_chk formal harness

`include "ptr_defs.vh"

module ptr_chk_formal #(
    parameter int NUM_SESSIONS = 4,
    parameter int NUM_INSTRUMENTS = 4,
    parameter int SESSION_W = $clog2(NUM_SESSIONS),
    parameter int INSTR_W = $clog2(NUM_INSTRUMENTS)
) (
    input logic                          clk,
    input logic [       `PTR_TIME_W-1:0] now,
    input logic                          slot_valid,
    input logic                          slot_gen,
    input logic [        `PTR_BUF_W-1:0] slot_buf,
    input logic [`PTR_RAW_SESSION_W-1:0] fld_session,
    input logic [       `PTR_TYPE_W-1:0] fld_type,
    input logic [        `PTR_SEQ_W-1:0] fld_seq,
    input logic [      `PTR_CLORD_W-1:0] fld_clord,
    input logic [                  31:0] fld_instrument,
    input logic [                   7:0] fld_side,
    input logic [      `PTR_PRICE_W-1:0] fld_price,
    input logic [        `PTR_QTY_W-1:0] fld_quantity,
    input logic                          fmt_valid,
    input logic                          fmt_void,
    input logic [     `PTR_REASON_W-1:0] fmt_reason,
    input logic                          ses_valid,
    input logic [         SESSION_W-1:0] ses_account,
    input logic                          ses_enabled,
    input logic [                  31:0] ses_interval,
    input logic [                   7:0] ses_burst,
    input logic                          ses_error,
    input logic                          ses_account_ok,
    input logic                          lim_valid,
    input logic [                   7:0] ins_flags,
    input logic [      `PTR_PRICE_W-1:0] ins_band_low,
    input logic [      `PTR_PRICE_W-1:0] ins_band_high,
    input logic [        `PTR_QTY_W-1:0] ins_max_qty,
    input logic [   `PTR_NOTIONAL_W-1:0] acc_credit_buy,
    input logic [   `PTR_NOTIONAL_W-1:0] acc_credit_sell,
    input logic [   `PTR_NOTIONAL_W-1:0] acc_max_notional,
    input logic [        `PTR_QTY_W-1:0] acc_max_long,
    input logic [        `PTR_QTY_W-1:0] acc_max_short,
    input logic [                   4:0] kill_state,
    input logic [                   3:0] exp_answer,
    input logic [        `PTR_OST_W-1:0] ord_status,
    input logic                          ord_error,
    input logic                          host_req_valid,
    input logic [        `PTR_TBL_W-1:0] host_req_table,
    input logic [        `PTR_HOP_W-1:0] host_req_op,
    input logic [ `PTR_HOST_INDEX_W-1:0] host_req_index,
    input logic [   `PTR_HOST_KEY_W-1:0] host_req_key,
    input logic [  `PTR_HOST_DATA_W-1:0] host_req_data
);

  logic started_reg = 1'b0;
  logic rst_n;
  logic phase_reg;
  logic [3:0] spacing_reg;
  logic host_open_reg;
  logic host_rsp_valid;
  logic op_valid;
  logic commit_valid;
  logic commit_accept;
  logic out_valid;
  logic [`PTR_OUT_W-1:0] out_kind;
  logic [`PTR_BUF_W-1:0] out_buf;

  // Hold reset in the first cycle only
  always_ff @(posedge clk) started_reg <= 1'b1;
  assign rst_n = started_reg;

  // Start slots in c1 (write cycles) at least eight cycles apart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 1'b0;
      spacing_reg <= 4'd8;
      host_open_reg <= 1'b0;
    end else begin
      phase_reg <= !phase_reg;
      spacing_reg <= slot_valid ? 4'd1 : (spacing_reg[3] ? spacing_reg : spacing_reg + 4'd1);
      host_open_reg <= host_req_valid || (host_open_reg && !host_rsp_valid);
    end
  end

  always_comb assume (!slot_valid || (rst_n && phase_reg && spacing_reg[3]));

  // Send one host request at a time
  always_comb assume (!host_req_valid || !host_open_reg);

  ptr_chk #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase_reg),
      .now(now),
      .slot_valid(slot_valid),
      .slot_gen(slot_gen),
      .slot_buf(slot_buf),
      .fld_session(fld_session),
      .fld_type(fld_type),
      .fld_seq(fld_seq),
      .fld_clord(fld_clord),
      .fld_instrument(fld_instrument),
      .fld_side(fld_side),
      .fld_price(fld_price),
      .fld_quantity(fld_quantity),
      .fmt_valid(fmt_valid),
      .fmt_void(fmt_void),
      .fmt_reason(fmt_reason),
      .ses_valid(ses_valid),
      .ses_account(ses_account),
      .ses_enabled(ses_enabled),
      .ses_interval(ses_interval),
      .ses_burst(ses_burst),
      .ses_error(ses_error),
      .ses_account_ok(ses_account_ok),
      .lim_valid(lim_valid),
      .ins_in_range(ins_flags[0]),
      .ins_enabled(ins_flags[1]),
      .ins_restricted(ins_flags[2]),
      .ins_band_low(ins_band_low),
      .ins_band_high(ins_band_high),
      .ins_max_qty(ins_max_qty),
      .ins_error(ins_flags[3]),
      .acc_credit_buy(acc_credit_buy),
      .acc_credit_sell(acc_credit_sell),
      .acc_max_notional(acc_max_notional),
      .acc_max_long(acc_max_long),
      .acc_max_short(acc_max_short),
      .acc_error(ins_flags[4]),
      .kq_session(),
      .kq_account(),
      .kq_session_kill(kill_state[0]),
      .kq_account_kill(kill_state[1]),
      .kq_global_kill(kill_state[2]),
      .kq_account_reject_new(kill_state[3]),
      .kq_global_reject_new(kill_state[4]),
      .op_valid(op_valid),
      .op_kind(),
      .op_session(),
      .op_account(),
      .op_clord(),
      .op_instrument(),
      .op_side(),
      .op_price(),
      .op_quantity(),
      .op_notional(),
      .op_credit_thr(),
      .op_position_thr(),
      .exp_credit_ok(exp_answer[0]),
      .exp_position_ok(exp_answer[1]),
      .exp_full(exp_answer[2]),
      .exp_error(exp_answer[3]),
      .ord_status(ord_status),
      .ord_error(ord_error),
      .commit_valid(commit_valid),
      .commit_accept(commit_accept),
      .out_valid(out_valid),
      .out_kind(out_kind),
      .out_reason(),
      .out_buf(out_buf),
      .out_session(),
      .out_account(),
      .out_account_ok(),
      .host_req_valid(host_req_valid),
      .host_req_table(host_req_table),
      .host_req_op(host_req_op),
      .host_req_index(host_req_index),
      .host_req_key(host_req_key),
      .host_req_data(host_req_data),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp_status(),
      .host_rsp_data(),
      .fault(),
      .init_done()
  );

  ptr_chk_props u_props (
      .clk(clk),
      .rst_n(rst_n),
      .slot_valid(slot_valid),
      .slot_gen(slot_gen),
      .slot_buf(slot_buf),
      .op_valid(op_valid),
      .commit_valid(commit_valid),
      .commit_accept(commit_accept),
      .out_valid(out_valid),
      .out_kind(out_kind),
      .out_buf(out_buf)
  );

  // Show forwards, rejects and generated cancels
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (out_valid && out_kind == `PTR_OUT_FORWARD);
      cover (out_valid && out_kind == `PTR_OUT_REJECT);
      cover (commit_valid && !commit_accept);
      cover (out_valid && out_kind == `PTR_OUT_GEN_CANCEL);
    end
  end

endmodule
