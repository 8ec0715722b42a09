// Output streams, payload buffer and generated cancels

`include "ptr_defs.vh"

module ptr_egress #(
    parameter NUM_SESSIONS = 1024,
    parameter NUM_INSTRUMENTS = 16384,
    parameter SESSION_W = $clog2(NUM_SESSIONS),
    parameter INSTR_W = $clog2(NUM_INSTRUMENTS)
) (
    input wire clk,
    input wire rst_n,
    // Exchange stream
    output wire [`PTR_DATA_W-1:0] m_exch_tdata,
    output wire [`PTR_KEEP_W-1:0] m_exch_tkeep,
    output wire m_exch_tlast,
    output wire m_exch_tvalid,
    input wire m_exch_tready,
    // Client stream
    output wire [`PTR_DATA_W-1:0] m_client_tdata,
    output wire [`PTR_KEEP_W-1:0] m_client_tkeep,
    output wire m_client_tlast,
    output wire m_client_tvalid,
    input wire m_client_tready,
    // Output windows and buffers to admission
    output wire [5:0] exch_backlog,
    output wire [5:0] client_backlog,
    output wire buf_free,
    output wire [`PTR_BUF_W-1:0] buf_free_slot,
    output wire gc_pending,
    input wire buf_alloc,
    input wire gc_claim,
    // Payload beats from ingress
    input wire pay_valid,
    input wire [`PTR_BUF_W-1:0] pay_buf,
    input wire [`PTR_BEAT_W-1:0] pay_beat,
    input wire [`PTR_DATA_W-1:0] pay_data,
    // Outcome, c17
    input wire out_valid,
    input wire [`PTR_OUT_W-1:0] out_kind,
    input wire [`PTR_REASON_W-1:0] out_reason,
    input wire [`PTR_BUF_W-1:0] out_buf,
    input wire [`PTR_RAW_SESSION_W-1:0] out_session,
    input wire [SESSION_W-1:0] out_account,
    input wire out_account_ok,
    // Generated cancels from the walker
    input wire gc_push_valid,
    input wire [SESSION_W-1:0] gc_push_session,
    input wire [SESSION_W-1:0] gc_push_account,
    input wire [`PTR_CLORD_W-1:0] gc_push_clord,
    input wire [INSTR_W-1:0] gc_push_instrument,
    input wire gc_push_side,
    input wire [`PTR_MC_SCOPE_W-1:0] gc_push_scope,
    output wire [3:0] gc_room,
    // Host table access
    input wire host_req_valid,
    input wire [`PTR_TBL_W-1:0] host_req_table,
    input wire [`PTR_HOP_W-1:0] host_req_op,
    input wire [`PTR_HOST_INDEX_W-1:0] host_req_index,
    // The tables are indexed by session alone, so the second key is unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`PTR_HOST_KEY_W-1:0] host_req_key,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`PTR_HOST_DATA_W-1:0] host_req_data,
    output wire host_rsp_valid,
    output wire [`PTR_HST_W-1:0] host_rsp_status,
    output wire [`PTR_HOST_DATA_W-1:0] host_rsp_data,
    // Faults and init
    output wire [`PTR_FAULT_W-1:0] fault,
    output wire init_done
);

  localparam GC_W = SESSION_W + `PTR_CLORD_W + INSTR_W + 1 + `PTR_MC_SCOPE_W;
  localparam GC_ENTRY_W = SESSION_W + GC_W;
  localparam GC_DEPTH = 8;
  localparam [3:0] GC_SLOTS = GC_DEPTH;
  localparam [31:0] SESSION_COUNT = NUM_SESSIONS;
  localparam EXCH = 0;
  localparam CLIENT = 1;
  localparam PAYLOAD_DEPTH = `PTR_BUF_SLOTS * `PTR_BEATS;

  // Payload slots
  reg [`PTR_TYPE_W-1:0] slot_type_reg[0:`PTR_BUF_SLOTS-1];
  reg [`PTR_SEQ_W-1:0] slot_echo_reg[0:`PTR_BUF_SLOTS-1];
  reg write_valid_reg;
  reg [`PTR_BUF_W-1:0] write_buf_reg;
  reg [`PTR_BEAT_W-1:0] write_beat_reg;
  reg [`PTR_DATA_W-1:0] write_data_reg;
  reg [`PTR_BUF_SLOTS-1:0] busy_reg;
  reg [`PTR_BUF_SLOTS-1:0] busy_next;
  reg buf_free_reg;
  reg [`PTR_BUF_W-1:0] buf_free_slot_reg;
  reg [`PTR_BUF_W-1:0] free_slot_next;
  integer slot_index;

  // Claims on the generated-cancel queue
  reg [3:0] gc_claimed_reg;
  reg gc_pending_reg;
  wire [3:0] gc_level_next;
  wire [3:0] gc_claimed_next;

  // Outcome pipeline, c18 to c21
  reg c18_valid_reg;
  reg c18_gen_reg;
  reg [1:0] c18_use_reg;
  reg c18_in_range_reg;
  reg [`PTR_BUF_W-1:0] c18_buf_reg;
  reg [`PTR_REASON_W-1:0] c18_reason_reg;
  reg [GC_W-1:0] c18_gc_reg;
  reg c19_valid_reg;
  reg c19_gen_reg;
  reg [1:0] c19_use_reg;
  reg c19_in_range_reg;
  reg [`PTR_BUF_W-1:0] c19_buf_reg;
  reg [`PTR_REASON_W-1:0] c19_reason_reg;
  reg [GC_W-1:0] c19_gc_reg;
  reg [`PTR_TYPE_W-1:0] c19_type_reg;
  reg [`PTR_SEQ_W-1:0] c19_echo_reg;
  reg c20_valid_reg;
  reg c20_gen_reg;
  reg [1:0] c20_use_reg;
  reg c20_in_range_reg;
  reg [`PTR_BUF_W-1:0] c20_buf_reg;
  reg [`PTR_REASON_W-1:0] c20_reason_reg;
  reg [GC_W-1:0] c20_gc_reg;
  reg [`PTR_TYPE_W-1:0] c20_type_reg;
  reg [`PTR_SEQ_W-1:0] c20_echo_reg;
  reg c21_valid_reg;
  reg c21_gen_reg;
  reg [1:0] c21_use_reg;
  reg [`PTR_BUF_W-1:0] c21_buf_reg;
  reg [`PTR_REASON_W-1:0] c21_reason_reg;
  reg [GC_W-1:0] c21_gc_reg;
  reg [`PTR_TYPE_W-1:0] c21_type_reg;
  reg [`PTR_SEQ_W-1:0] c21_echo_reg;
  reg [`PTR_SEQ_W-1:0] c21_exch_seq_reg;
  reg [`PTR_SEQ_W-1:0] c21_client_seq_reg;

  // Generated-cancel queue
  wire gc_ready;
  wire gc_valid;
  wire [GC_ENTRY_W-1:0] gc_entry;
  wire [GC_W-1:0] gc_head;
  wire [SESSION_W-1:0] gc_head_account;
  wire [$clog2(GC_DEPTH+1)-1:0] gc_level;
  wire gc_pop;
  wire [SESSION_W-1:0] gc_head_session;
  wire [SESSION_W-1:0] c21_gc_session;
  wire [`PTR_CLORD_W-1:0] c21_gc_clord;
  wire [INSTR_W-1:0] c21_gc_instrument;
  wire c21_gc_side;
  wire [`PTR_MC_SCOPE_W-1:0] c21_gc_scope;

  // Outcome in c17
  wire outcome_gen;
  wire outcome_void;
  wire [1:0] outcome_use;
  wire outcome_in_range;
  wire [SESSION_W-1:0] outcome_session;
  wire [SESSION_W-1:0] outcome_account;
  wire outcome_account_ok;

  // Sequence stamps in c20
  wire [`PTR_SEQ_W-1:0] exch_stamp;
  wire [`PTR_SEQ_W-1:0] client_stamp;

  // Streams
  wire [1:0] read_valid;
  wire [`PTR_BUF_W-1:0] read_buf[0:1];
  wire [`PTR_BEAT_W-1:0] read_beat[0:1];
  wire [`PTR_DATA_W-1:0] read_data[0:1];
  wire [1:0] free_valid;
  wire [`PTR_BUF_W-1:0] free_buf[0:1];

  // Hold generated cancels until their slot's outcome
  ptr_fifo #(
      .WIDTH(GC_ENTRY_W),
      .DEPTH(GC_DEPTH)
  ) u_gc_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(gc_push_valid),
      .s_ready(gc_ready),
      .s_data({
        gc_push_account,
        gc_push_session,
        gc_push_clord,
        gc_push_instrument,
        gc_push_side,
        gc_push_scope
      }),
      .m_valid(gc_valid),
      .m_ready(gc_pop),
      .m_data(gc_entry),
      .level(gc_level)
  );

  assign {gc_head_account, gc_head} = gc_entry;
  assign gc_head_session = gc_head[GC_W-1-:SESSION_W];
  assign gc_room = gc_ready ? (GC_SLOTS - {{(4 - $clog2(GC_DEPTH + 1)) {1'b0}}, gc_level}) : 4'd0;

  // Register the unclaimed-cancel flag from next state
  // ptr_ingress turns gc_pending into gc_claim and buf_alloc in the same
  // cycle, so a compare here would put logic in three units on one path. The
  // flag is computed from the queue level and claims as they will be, so it
  // reads exactly as the compare of the registered values did.
  assign gc_level_next = {{(4 - $clog2(GC_DEPTH + 1)) {1'b0}}, gc_level} +
      {3'd0, gc_push_valid && gc_ready} - {3'd0, gc_pop};
  assign gc_claimed_next = gc_claimed_reg + {3'd0, gc_claim} - {3'd0, gc_pop};
  assign gc_pending = gc_pending_reg;

  // Route forwards to the exchange, rejects to the client, cancels to both
  assign outcome_gen = out_kind == `PTR_OUT_GEN_CANCEL;
  assign outcome_void = out_kind == `PTR_OUT_VOID;
  assign outcome_use[EXCH] = out_valid && ((out_kind == `PTR_OUT_FORWARD) || outcome_gen);
  assign outcome_use[CLIENT] = out_valid && ((out_kind == `PTR_OUT_REJECT) || outcome_gen);
  assign outcome_in_range = outcome_gen || ({16'd0, out_session} < SESSION_COUNT);
  assign outcome_session = outcome_gen ? gc_head_session : out_session[SESSION_W-1:0];
  assign gc_pop = out_valid && outcome_gen && gc_valid;

  // Name the owner of the stamped entries: the order's account for a
  // generated cancel, otherwise the account of the session entry read at c4
  assign outcome_account = outcome_gen ? gc_head_account : out_account;
  assign outcome_account_ok = outcome_gen || out_account_ok;

  ptr_egress_seq #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .message_valid(out_valid && !outcome_void),
      .message_exch(outcome_use[EXCH]),
      .message_client(outcome_use[CLIENT]),
      .message_in_range(outcome_in_range),
      .message_session(outcome_session),
      .message_account(outcome_account),
      .message_account_ok(outcome_account_ok),
      .exch_stamp(exch_stamp),
      .client_stamp(client_stamp),
      .host_req_valid(host_req_valid),
      .host_req_table(host_req_table),
      .host_req_op(host_req_op),
      .host_req_index(host_req_index),
      .host_req_data(host_req_data),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp_status(host_rsp_status),
      .host_rsp_data(host_rsp_data),
      .fault(fault),
      .init_done(init_done)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      c18_valid_reg <= 1'b0;
      c19_valid_reg <= 1'b0;
      c20_valid_reg <= 1'b0;
      c21_valid_reg <= 1'b0;
    end else begin
      c18_valid_reg <= out_valid && !outcome_void;
      c19_valid_reg <= c18_valid_reg;
      c20_valid_reg <= c19_valid_reg;
      c21_valid_reg <= c20_valid_reg;
    end
  end

  // Carry the outcome to c21, picking up the stamps and the rejected header
  always @(posedge clk) begin
    c18_gen_reg <= outcome_gen;
    c18_use_reg <= outcome_use;
    c18_in_range_reg <= outcome_in_range;
    c18_buf_reg <= out_buf;
    c18_reason_reg <= out_reason;
    c18_gc_reg <= gc_head;
    c19_gen_reg <= c18_gen_reg;
    c19_use_reg <= c18_use_reg;
    c19_in_range_reg <= c18_in_range_reg;
    c19_buf_reg <= c18_buf_reg;
    c19_reason_reg <= c18_reason_reg;
    c19_gc_reg <= c18_gc_reg;
    c19_type_reg <= slot_type_reg[c18_buf_reg];
    c19_echo_reg <= slot_echo_reg[c18_buf_reg];
    c20_gen_reg <= c19_gen_reg;
    c20_use_reg <= c19_use_reg;
    c20_in_range_reg <= c19_in_range_reg;
    c20_buf_reg <= c19_buf_reg;
    c20_reason_reg <= c19_reason_reg;
    c20_gc_reg <= c19_gc_reg;
    c20_type_reg <= c19_type_reg;
    c20_echo_reg <= c19_echo_reg;
    c21_gen_reg <= c20_gen_reg;
    c21_use_reg <= c20_use_reg;
    c21_buf_reg <= c20_buf_reg;
    c21_reason_reg <= c20_reason_reg;
    c21_gc_reg <= c20_gc_reg;
    c21_type_reg <= c20_type_reg;
    c21_echo_reg <= c20_echo_reg;
    c21_exch_seq_reg <= c20_in_range_reg ? exch_stamp : {`PTR_SEQ_W{1'b0}};
    c21_client_seq_reg <= c20_in_range_reg ? client_stamp : {`PTR_SEQ_W{1'b0}};
  end

  assign {c21_gc_session, c21_gc_clord, c21_gc_instrument, c21_gc_side, c21_gc_scope} = c21_gc_reg;

  // Register payload beats
  // The beats come from ptr_ingress, and the macro's 50 ps hold time against
  // a port only 30 ps after the clock took thousands of hold buffers. A local
  // flop in front of the write port keeps both ends on this unit's own tree.
  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= pay_valid;
    end
  end

  always @(posedge clk) begin
    write_buf_reg  <= pay_buf;
    write_beat_reg <= pay_beat;
    write_data_reg <= pay_data;
  end

  // Store payload beats, one copy for each stream
  genvar stream;
  generate
    for (stream = 0; stream < 2; stream = stream + 1) begin : g_payload
      ptr_regfile #(
          .DEPTH(PAYLOAD_DEPTH),
          .WIDTH(`PTR_DATA_W)
      ) u_regfile (
          .clk  (clk),
          .we   (write_valid_reg),
          .waddr({write_buf_reg, write_beat_reg}),
          .wdata(write_data_reg),
          .re   (read_valid[stream]),
          .raddr({read_buf[stream], read_beat[stream]}),
          .rdata(read_data[stream])
      );
    end
  endgenerate

  // Keep the type and sequence number of each slot for its reject. Each
  // payload copy has one read port, and its stream owns it.
  always @(posedge clk) begin
    if (write_valid_reg && (write_beat_reg == 3'd0)) begin
      slot_type_reg[write_buf_reg] <= write_data_reg[`PTR_F_TYPE];
    end
    if (write_valid_reg && (write_beat_reg == 3'd1)) begin
      slot_echo_reg[write_buf_reg] <= write_data_reg[`PTR_F_SEQ];
    end
  end

  // Claim slots at admission, free them when voided or sent
  always @(*) begin
    busy_next = busy_reg;
    if (out_valid && outcome_void) begin
      busy_next[out_buf] = 1'b0;
    end
    if (free_valid[EXCH]) begin
      busy_next[free_buf[EXCH]] = 1'b0;
    end
    if (free_valid[CLIENT]) begin
      busy_next[free_buf[CLIENT]] = 1'b0;
    end
    if (buf_alloc) begin
      busy_next[buf_free_slot_reg] = 1'b1;
    end
  end

  // Offer the lowest free slot
  always @(*) begin
    free_slot_next = {`PTR_BUF_W{1'b0}};
    for (slot_index = `PTR_BUF_SLOTS - 1; slot_index >= 0; slot_index = slot_index - 1) begin
      if (!busy_next[slot_index]) begin
        free_slot_next = slot_index[`PTR_BUF_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {`PTR_BUF_SLOTS{1'b0}};
      buf_free_reg <= 1'b0;
      buf_free_slot_reg <= {`PTR_BUF_W{1'b0}};
      gc_claimed_reg <= 4'd0;
      gc_pending_reg <= 1'b0;
    end else begin
      busy_reg <= busy_next;
      buf_free_reg <= !(&busy_next);
      buf_free_slot_reg <= free_slot_next;
      gc_claimed_reg <= gc_claimed_next;
      gc_pending_reg <= gc_level_next > gc_claimed_next;
    end
  end

  // Send on the two streams
  ptr_egress_stream #(
      .CLIENT(0),
      .SESSION_W(SESSION_W),
      .INSTR_W(INSTR_W)
  ) u_exch (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(c21_valid_reg && c21_use_reg[EXCH]),
      .push_gen(c21_gen_reg),
      .push_buf(c21_buf_reg),
      .push_seq(c21_exch_seq_reg),
      .push_code(`PTR_RSN_NONE),
      .push_type(8'd0),
      .push_echo({`PTR_SEQ_W{1'b0}}),
      .push_session(c21_gc_session),
      .push_clord(c21_gc_clord),
      .push_instrument(c21_gc_instrument),
      .push_side(c21_gc_side),
      .outcome_add(outcome_use[EXCH]),
      .read_valid(read_valid[EXCH]),
      .read_buf(read_buf[EXCH]),
      .read_beat(read_beat[EXCH]),
      .read_data(read_data[EXCH]),
      .free_valid(free_valid[EXCH]),
      .free_buf(free_buf[EXCH]),
      .m_tdata(m_exch_tdata),
      .m_tkeep(m_exch_tkeep),
      .m_tlast(m_exch_tlast),
      .m_tvalid(m_exch_tvalid),
      .m_tready(m_exch_tready),
      .backlog(exch_backlog)
  );

  ptr_egress_stream #(
      .CLIENT(1),
      .SESSION_W(SESSION_W),
      .INSTR_W(INSTR_W)
  ) u_client (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(c21_valid_reg && c21_use_reg[CLIENT]),
      .push_gen(c21_gen_reg),
      .push_buf(c21_buf_reg),
      .push_seq(c21_client_seq_reg),
      .push_code(c21_gen_reg ? {{(`PTR_REASON_W - `PTR_MC_SCOPE_W) {1'b0}}, c21_gc_scope} : c21_reason_reg),
      .push_type(c21_type_reg),
      .push_echo(c21_echo_reg),
      .push_session(c21_gc_session),
      .push_clord(c21_gc_clord),
      .push_instrument(c21_gc_instrument),
      .push_side(c21_gc_side),
      .outcome_add(outcome_use[CLIENT]),
      .read_valid(read_valid[CLIENT]),
      .read_buf(read_buf[CLIENT]),
      .read_beat(read_beat[CLIENT]),
      .read_data(read_data[CLIENT]),
      .free_valid(free_valid[CLIENT]),
      .free_buf(free_buf[CLIENT]),
      .m_tdata(m_client_tdata),
      .m_tkeep(m_client_tkeep),
      .m_tlast(m_client_tlast),
      .m_tvalid(m_client_tvalid),
      .m_tready(m_client_tready),
      .backlog(client_backlog)
  );

  assign buf_free = buf_free_reg;
  assign buf_free_slot = buf_free_slot_reg;

endmodule
