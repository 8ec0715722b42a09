// ptr_ingress formal harness

`include "ptr_defs.vh"

module ptr_ingress_formal #(
    parameter int NUM_SESSIONS = 4,
    parameter int SESSION_W = $clog2(NUM_SESSIONS)
) (
    input logic                         clk,
    input logic                         gate_ready,
    input logic [      `PTR_DATA_W-1:0] s_ord_tdata,
    input logic [      `PTR_KEEP_W-1:0] s_ord_tkeep,
    input logic                         s_ord_tlast,
    input logic                         s_ord_tvalid,
    input logic [                  5:0] exch_backlog,
    input logic [                  5:0] client_backlog,
    input logic                         buf_free,
    input logic [       `PTR_BUF_W-1:0] buf_free_slot,
    input logic                         gc_pending,
    input logic                         ses_valid,
    input logic [        SESSION_W-1:0] ses_account,
    input logic                         ses_account_ok,
    input logic                         ses_enabled,
    input logic                         ses_error,
    input logic                         host_req_valid,
    input logic [       `PTR_TBL_W-1:0] host_req_table,
    input logic [       `PTR_HOP_W-1:0] host_req_op,
    input logic [`PTR_HOST_INDEX_W-1:0] host_req_index,
    input logic [  `PTR_HOST_KEY_W-1:0] host_req_key,
    input logic [ `PTR_HOST_DATA_W-1:0] host_req_data
);

  logic started_reg = 1'b0;
  logic rst_n;
  logic phase_reg;
  logic host_open_reg;
  logic stall_reg;
  logic [`PTR_KEEP_W:0] stalled_beat_reg;
  logic s_ord_tready;
  logic buf_alloc;
  logic gc_claim;
  logic slot_valid;
  logic slot_gen;
  logic host_rsp_valid;
  logic init_done;

  // Hold reset in the first cycle only
  always_ff @(posedge clk) started_reg <= 1'b1;
  assign rst_n = started_reg;

  // Drive the phase as ptr_ctl does and remember a stalled beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 1'b0;
      host_open_reg <= 1'b0;
      stall_reg <= 1'b0;
    end else begin
      phase_reg <= !phase_reg;
      host_open_reg <= host_req_valid || (host_open_reg && !host_rsp_valid);
      stall_reg <= s_ord_tvalid && !s_ord_tready;
    end
    stalled_beat_reg <= {s_ord_tlast, s_ord_tkeep};
  end

  // Hold a stalled beat as AXI4-Stream requires (tdata is left free)
  always_comb
    assume (!stall_reg || (s_ord_tvalid && {s_ord_tlast, s_ord_tkeep} == stalled_beat_reg));

  // Send one host request at a time
  always_comb assume (!host_req_valid || !host_open_reg);

  ptr_ingress #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase_reg),
      .gate_ready(gate_ready),
      .s_ord_tdata(s_ord_tdata),
      .s_ord_tkeep(s_ord_tkeep),
      .s_ord_tlast(s_ord_tlast),
      .s_ord_tvalid(s_ord_tvalid),
      .s_ord_tready(s_ord_tready),
      .exch_backlog(exch_backlog),
      .client_backlog(client_backlog),
      .buf_free(buf_free),
      .buf_free_slot(buf_free_slot),
      .gc_pending(gc_pending),
      .buf_alloc(buf_alloc),
      .gc_claim(gc_claim),
      .pay_valid(),
      .pay_buf(),
      .pay_beat(),
      .pay_data(),
      .slot_valid(slot_valid),
      .slot_gen(slot_gen),
      .slot_buf(),
      .fld_session(),
      .fld_type(),
      .fld_seq(),
      .fld_clord(),
      .fld_instrument(),
      .fld_side(),
      .fld_price(),
      .fld_quantity(),
      .ses_valid(ses_valid),
      .ses_account(ses_account),
      .ses_enabled(ses_enabled),
      .ses_error(ses_error),
      .ses_account_ok(ses_account_ok),
      .fmt_valid(),
      .fmt_void(),
      .fmt_reason(),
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
      .init_done(init_done)
  );

  ptr_ingress_props u_props (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase_reg),
      .gate_ready(gate_ready),
      .init_done(init_done),
      .s_ord_tvalid(s_ord_tvalid),
      .s_ord_tready(s_ord_tready),
      .s_ord_tlast(s_ord_tlast),
      .exch_backlog(exch_backlog),
      .client_backlog(client_backlog),
      .buf_free(buf_free),
      .gc_pending(gc_pending),
      .buf_alloc(buf_alloc),
      .gc_claim(gc_claim),
      .slot_valid(slot_valid),
      .slot_gen(slot_gen)
  );

  // Show live, replayed and generated-cancel slots
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (buf_alloc && s_ord_tvalid && s_ord_tready);
      cover (buf_alloc && !(s_ord_tvalid && s_ord_tready));
      cover (gc_claim);
    end
  end

endmodule
