// ptr_egress formal harness

`include "ptr_defs.vh"

module ptr_egress_formal #(
    parameter int NUM_SESSIONS = 2,
    parameter int NUM_INSTRUMENTS = 2,
    parameter int SESSION_W = $clog2(NUM_SESSIONS),
    parameter int INSTR_W = $clog2(NUM_INSTRUMENTS),
    parameter int TAG_W = 1,
    parameter int READY_RUN = 24,
    parameter int DRAIN = 34
) (
    input logic                          clk,
    input logic                          admit_request,
    input logic                          admit_gen,
    input logic [        `PTR_OUT_W-1:0] message_kind,
    input logic [     `PTR_REASON_W-1:0] out_reason,
    input logic [`PTR_RAW_SESSION_W-1:0] out_session,
    input logic [         SESSION_W-1:0] out_account,
    input logic                          out_account_ok,
    input logic [       `PTR_DATA_W-1:0] pay_data,
    input logic                          gc_push_request,
    input logic [         SESSION_W-1:0] gc_push_session,
    input logic [         SESSION_W-1:0] gc_push_account,
    input logic [      `PTR_CLORD_W-1:0] gc_push_clord,
    input logic [           INSTR_W-1:0] gc_push_instrument,
    input logic                          gc_push_side,
    input logic [   `PTR_MC_SCOPE_W-1:0] gc_push_scope,
    input logic                          m_exch_tready,
    input logic                          m_client_tready
);

  localparam int OUT_DELAY = `PTR_C_OUTCOME;
  localparam logic [7:0] WINDOW_BEATS = 8'd24;

  logic started_reg = 1'b0;
  logic rst_n;
  logic phase_reg;
  logic [3:0] spacing_reg;
  logic [OUT_DELAY-1:0] slot_history;
  logic [OUT_DELAY-1:0] gen_history;
  logic [`PTR_BUF_W-1:0] buf_history[OUT_DELAY];
  logic [4:0] inflight;
  logic [7:0] window_load;
  logic admit;

  logic [`PTR_DATA_W-1:0] m_exch_tdata;
  logic [`PTR_KEEP_W-1:0] m_exch_tkeep;
  logic m_exch_tlast;
  logic m_exch_tvalid;
  logic [`PTR_DATA_W-1:0] m_client_tdata;
  logic [`PTR_KEEP_W-1:0] m_client_tkeep;
  logic m_client_tlast;
  logic m_client_tvalid;
  logic [5:0] exch_backlog;
  logic [5:0] client_backlog;
  logic buf_free;
  logic [`PTR_BUF_W-1:0] buf_free_slot;
  logic gc_pending;
  logic buf_alloc;
  logic gc_claim;
  logic pay_valid;
  logic [`PTR_BUF_W-1:0] pay_buf;
  logic out_valid;
  logic [`PTR_OUT_W-1:0] out_kind;
  logic [`PTR_BUF_W-1:0] out_buf;
  logic gc_push_valid;
  logic [3:0] gc_room;
  logic init_done;

  // Hold reset in the first cycle only
  always_ff @(posedge clk) started_reg <= 1'b1;
  assign rst_n = started_reg;

  // Keep message slots off the generated-cancel kind
  always_comb assume (message_kind != `PTR_OUT_GEN_CANCEL);

  // Admit as ptr_ingress does: read cycle, eight-cycle spacing, backlog rule
  assign inflight = 5'($countones(slot_history));
  assign window_load = {inflight, 3'b000};
  assign admit = admit_request && rst_n && init_done && !phase_reg && spacing_reg[3] &&
      ({2'b00, exch_backlog} + window_load <= WINDOW_BEATS) &&
      ({2'b00, client_backlog} + window_load <= WINDOW_BEATS) &&
      (admit_gen ? gc_pending : buf_free);
  assign buf_alloc = admit && !admit_gen;
  assign gc_claim = admit && admit_gen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 1'b0;
      spacing_reg <= 4'd8;
      slot_history <= '0;
      gen_history <= '0;
    end else begin
      phase_reg <= !phase_reg;
      spacing_reg <= admit ? 4'd1 : (spacing_reg[3] ? spacing_reg : spacing_reg + 4'd1);
      slot_history <= {slot_history[OUT_DELAY-2:0], admit};
      gen_history <= {gen_history[OUT_DELAY-2:0], admit && admit_gen};
    end
  end

  always_ff @(posedge clk) begin
    buf_history[0] <= buf_free_slot;
    for (int stage = 1; stage < OUT_DELAY; stage++) begin
      buf_history[stage] <= buf_history[stage-1];
    end
  end

  // Write beat 1 of each message in c2, give every slot its outcome in c17
  assign pay_valid = slot_history[1] && !gen_history[1];
  assign pay_buf = buf_history[1];
  assign out_valid = slot_history[OUT_DELAY-1];
  assign out_kind = gen_history[OUT_DELAY-1] ? `PTR_OUT_GEN_CANCEL : message_kind;
  assign out_buf = buf_history[OUT_DELAY-1];

  // Push generated cancels only into room
  assign gc_push_valid = gc_push_request && gc_room != 4'd0;

  ptr_egress #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .m_exch_tdata(m_exch_tdata),
      .m_exch_tkeep(m_exch_tkeep),
      .m_exch_tlast(m_exch_tlast),
      .m_exch_tvalid(m_exch_tvalid),
      .m_exch_tready(m_exch_tready),
      .m_client_tdata(m_client_tdata),
      .m_client_tkeep(m_client_tkeep),
      .m_client_tlast(m_client_tlast),
      .m_client_tvalid(m_client_tvalid),
      .m_client_tready(m_client_tready),
      .exch_backlog(exch_backlog),
      .client_backlog(client_backlog),
      .buf_free(buf_free),
      .buf_free_slot(buf_free_slot),
      .gc_pending(gc_pending),
      .buf_alloc(buf_alloc),
      .gc_claim(gc_claim),
      .pay_valid(pay_valid),
      .pay_buf(pay_buf),
      .pay_beat(3'd1),
      .pay_data(pay_data),
      .out_valid(out_valid),
      .out_kind(out_kind),
      .out_reason(out_reason),
      .out_buf(out_buf),
      .out_session(out_session),
      .out_account(out_account),
      .out_account_ok(out_account_ok),
      .gc_push_valid(gc_push_valid),
      .gc_push_session(gc_push_session),
      .gc_push_account(gc_push_account),
      .gc_push_clord(gc_push_clord),
      .gc_push_instrument(gc_push_instrument),
      .gc_push_side(gc_push_side),
      .gc_push_scope(gc_push_scope),
      .gc_room(gc_room),
      .host_req_valid(1'b0),
      .host_req_table(`PTR_TBL_NONE),
      .host_req_op(`PTR_HOP_NONE),
      .host_req_index('0),
      .host_req_key('0),
      .host_req_data('0),
      .host_rsp_valid(),
      .host_rsp_status(),
      .host_rsp_data(),
      .fault(),
      .init_done(init_done)
  );

  ptr_egress_props #(
      .TAG_W(TAG_W),
      .READY_RUN(READY_RUN),
      .DRAIN(DRAIN)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .out_valid(out_valid),
      .out_kind(out_kind),
      .out_buf(out_buf),
      .pay_valid(pay_valid),
      .pay_buf(pay_buf),
      .pay_beat(3'd1),
      .pay_tag(pay_data[32+:TAG_W]),
      .gc_push_valid(gc_push_valid),
      .gc_push_tag(gc_push_clord[TAG_W-1:0]),
      .gc_room(gc_room),
      .m_exch_tag(m_exch_tdata[32+:TAG_W]),
      .m_exch_tlast(m_exch_tlast),
      .m_exch_tvalid(m_exch_tvalid),
      .m_exch_tready(m_exch_tready),
      .m_client_tag(m_client_tdata[32+:TAG_W]),
      .m_client_tlast(m_client_tlast),
      .m_client_tvalid(m_client_tvalid),
      .m_client_tready(m_client_tready),
      .exch_backlog(exch_backlog),
      .client_backlog(client_backlog)
  );

  // State, for induction only, how the cancel queue and its claims relate
  // to the slots in flight
  logic [3:0] claims;

  assign claims = 4'($countones(gen_history));

  lemma_cancel_level :
  assert property (@(posedge clk) disable iff (!rst_n) u_props.cancels == 4'(u_egress.gc_level));

  lemma_cancel_claims :
  assert property (@(posedge clk) disable iff (!rst_n) u_egress.gc_claimed_reg == claims && u_props.cancels >= claims);

  lemma_cancel_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_egress.u_gc_queue.valid_reg == (u_egress.gc_level != 4'd0) &&
      (!u_egress.u_gc_queue.ready_reg || u_egress.gc_level != 4'd8));

  // Show that the streams fill and generated cancels get through
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (exch_backlog == 6'd32);
      cover (client_backlog == 6'd32);
      cover (out_valid && out_kind == `PTR_OUT_GEN_CANCEL && client_backlog == 6'd24);
      cover (m_exch_tvalid && m_exch_tready && m_exch_tlast && m_client_tvalid && m_client_tready);
    end
  end

endmodule
