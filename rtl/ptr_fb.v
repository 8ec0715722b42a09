// Exchange feedback path

`include "ptr_defs.vh"

module ptr_fb #(
    parameter NUM_SESSIONS = 1024,
    parameter NUM_INSTRUMENTS = 16384,
    parameter SESSION_W = $clog2(NUM_SESSIONS),
    parameter INSTR_W = $clog2(NUM_INSTRUMENTS)
) (
    input wire clk,
    input wire rst_n,
    input wire phase,
    input wire gate_ready,
    // Feedback stream
    input wire [`PTR_DATA_W-1:0] s_fb_tdata,
    input wire [`PTR_KEEP_W-1:0] s_fb_tkeep,
    input wire s_fb_tlast,
    input wire s_fb_tvalid,
    output wire s_fb_tready,
    // Session lookup in ptr_ref
    output wire fbs_req_valid,
    output wire [`PTR_RAW_SESSION_W-1:0] fbs_session,
    input wire fbs_rsp_valid,
    input wire [SESSION_W-1:0] fbs_account,
    input wire fbs_enabled,
    input wire fbs_error,
    // Fill increase
    output wire inc_valid,
    input wire inc_ready,
    output wire [SESSION_W-1:0] inc_account,
    output wire [INSTR_W-1:0] inc_instrument,
    output wire inc_side,
    output wire [`PTR_NOTIONAL_W-1:0] inc_notional,
    output wire [`PTR_QTY_W-1:0] inc_quantity,
    // Order match
    output wire match_valid,
    input wire match_ready,
    output wire [`PTR_MK_W-1:0] match_kind,
    output wire [SESSION_W-1:0] match_session,
    output wire [`PTR_CLORD_W-1:0] match_clord,
    output wire [`PTR_QTY_W-1:0] match_quantity,
    input wire mres_valid,
    input wire mres_found,
    input wire mres_applied,
    input wire mres_error,
    input wire [SESSION_W-1:0] mres_account,
    input wire [INSTR_W-1:0] mres_instrument,
    input wire mres_side,
    input wire [`PTR_PRICE_W-1:0] mres_price,
    input wire [`PTR_QTY_W-1:0] mres_quantity,
    input wire [`PTR_QTY_W-1:0] mres_executed,
    input wire [`PTR_PEND_W-1:0] mres_pending,
    input wire [`PTR_PRICE_W-1:0] mres_new_price,
    input wire [`PTR_QTY_W-1:0] mres_new_quantity,
    input wire mres_closed,
    // Release
    output wire rel_valid,
    input wire rel_ready,
    output wire [SESSION_W-1:0] rel_account,
    output wire [INSTR_W-1:0] rel_instrument,
    output wire rel_side,
    output wire [`PTR_NOTIONAL_W-1:0] rel_notional,
    output wire [`PTR_BIG_W-1:0] rel_quantity,
    // Message count
    output wire fb_rx,
    // Host table access
    input wire host_req_valid,
    input wire [`PTR_TBL_W-1:0] host_req_table,
    input wire [`PTR_HOP_W-1:0] host_req_op,
    input wire [`PTR_HOST_INDEX_W-1:0] host_req_index,
    input wire [`PTR_HOST_KEY_W-1:0] host_req_key,
    input wire [`PTR_HOST_DATA_W-1:0] host_req_data,
    output wire host_rsp_valid,
    output wire [`PTR_HST_W-1:0] host_rsp_status,
    output wire [`PTR_HOST_DATA_W-1:0] host_rsp_data,
    // Faults and init
    output wire [`PTR_FAULT_W-1:0] fault,
    output wire init_done
);

  localparam LENGTH_W = 16;
  localparam BYTE_W = 8;
  localparam INSTRUMENT_FIELD_W = 32;
  localparam [`PTR_FAULT_ENTRY_W-`PTR_RAW_SESSION_W-1:0] ENTRY_PAD = 0;
  localparam [31:0] SESSION_LIMIT = NUM_SESSIONS;
  localparam [INSTRUMENT_FIELD_W-1:0] INSTRUMENT_LIMIT = NUM_INSTRUMENTS;
  localparam [31-`PTR_RAW_SESSION_W:0] SESSION_PAD = 0;
  localparam [LENGTH_W-1:0] MESSAGE_LENGTH = `PTR_MSG_BYTES;
  localparam INC_W = SESSION_W + INSTR_W + 1 + `PTR_NOTIONAL_W + `PTR_QTY_W;
  localparam MATCH_W = `PTR_MK_W + SESSION_W + `PTR_CLORD_W + `PTR_QTY_W + SESSION_W + INSTR_W + 1;
  localparam CONTEXT_W = `PTR_MK_W + SESSION_W + SESSION_W + INSTR_W + 1 + `PTR_QTY_W;
  localparam RELEASE_W = SESSION_W + INSTR_W + 1 + `PTR_NOTIONAL_W + `PTR_BIG_W;
  localparam FAULT_SOURCES = 4;

  // Framer outputs
  wire start_allow;
  wire frame_start;
  wire beat_valid;
  wire [`PTR_BEAT_W-1:0] beat_index;
  wire [`PTR_DATA_W-1:0] beat_data;
  wire frame_end;
  wire frame_short;
  wire frame_long;
  wire frame_bad_keep;
  /* verilator lint_off UNUSEDSIGNAL */
  // A feedback frame has no fixed timeline, so a gap inside it changes
  // nothing and the per-beat keep flag is already folded into frame_bad_keep.
  wire framer_idle;
  wire frame_late;
  wire beat_keep_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  // Header and body fields
  reg [LENGTH_W-1:0] length_reg;
  reg [`PTR_TYPE_W-1:0] type_reg;
  reg [BYTE_W-1:0] version_reg;
  reg [`PTR_RAW_SESSION_W-1:0] session_reg;
  reg [`PTR_SEQ_W-1:0] sequence_reg;
  reg [`PTR_CLORD_W-1:0] clord_reg;
  reg [INSTRUMENT_FIELD_W-1:0] instrument_reg;
  reg [BYTE_W-1:0] side_reg;
  reg [BYTE_W-1:0] kind_reg;
  reg [`PTR_PRICE_W-1:0] price_reg;
  reg [`PTR_QTY_W-1:0] quantity_reg;
  reg price_loaded_reg;

  // Session lookup
  reg [1:0] lookup_delay_reg;
  reg lookup_done_reg;
  reg [SESSION_W-1:0] lookup_account_reg;
  reg lookup_enabled_reg;
  reg lookup_error_reg;

  // Verdict, a cycle after the last beat
  reg fb_rx_reg;
  reg check_valid_reg;
  reg [SESSION_W-1:0] check_session_reg;
  reg [`PTR_SEQ_W-1:0] check_sequence_reg;
  reg [SESSION_W-1:0] check_account_reg;
  reg drop_valid_reg;
  reg [`PTR_FAULT_VALID-1:0] drop_event_reg;

  // Verdict terms
  reg kind_ok;
  reg [`PTR_MK_W-1:0] match_kind_next;
  wire is_fill;
  wire header_ok;
  wire fill_fields_ok;
  wire malformed;
  wire session_in_range;
  wire session_ok;
  wire frame_pass;
  wire [`PTR_RAW_SESSION_W-1:0] frame_session;
  wire [`PTR_QTY_W-1:0] match_quantity_next;

  // Queues
  wire inc_push_ready;
  wire [INC_W-1:0] inc_push_data;
  wire [INC_W-1:0] inc_head;
  wire match_push_ready;
  wire [MATCH_W-1:0] match_push_data;
  wire [MATCH_W-1:0] match_head;
  wire match_queued;
  wire match_fire;
  wire [SESSION_W-1:0] match_account;
  wire [INSTR_W-1:0] match_instrument;
  wire match_side;
  wire context_ready;
  wire context_valid;
  wire context_pop;
  wire [CONTEXT_W-1:0] context_head;
  wire [`PTR_MK_W-1:0] context_kind;
  wire [SESSION_W-1:0] context_account;
  wire [SESSION_W-1:0] context_session;
  wire [INSTR_W-1:0] context_instrument;
  wire context_side;
  wire [`PTR_QTY_W-1:0] context_quantity;
  wire release_push;
  wire [SESSION_W-1:0] release_account;
  wire [INSTR_W-1:0] release_instrument;
  wire release_side;
  wire [`PTR_NOTIONAL_W-1:0] release_notional;
  wire [`PTR_BIG_W-1:0] release_quantity;
  wire [RELEASE_W-1:0] release_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // The queue levels go unused, and the overflow flags are read only by the
  // bound checker.
  wire release_push_ready;
  wire [1:0] inc_level;
  wire [1:0] match_level;
  wire [2:0] context_level;
  wire [1:0] release_level;
  wire fault_overflow;
  wire sequence_overrun;
  /* verilator lint_on UNUSEDSIGNAL */

  // Multiplier and sequence table
  /* verilator lint_off UNUSEDSIGNAL */
  // The price and quantity stay in their registers until the next frame's
  // beat 3, so the product is read straight off the multiplier at the last
  // beat, at least four cycles after beat 3, without its valid bit.
  wire fill_product_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`PTR_NOTIONAL_W-1:0] fill_product;
  wire [`PTR_FAULT_W-1:0] gap_fault;
  wire [`PTR_FAULT_W-1:0] ecc_fault;
  wire [`PTR_FAULT_W-1:0] release_fault;
  wire [`PTR_WORD_W-1:0] host_rsp_word;

  /* verilator lint_off UNUSEDSIGNAL */
  // The sequence table keeps one word, and an entry index needs no key. The
  // order's pending request is implied by the result and its kind.
  wire [`PTR_HOST_DATA_W-1:0] host_data_unused;
  wire [`PTR_HOST_KEY_W-1:0] host_key_unused;
  wire [`PTR_PEND_W-1:0] pending_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign host_data_unused = host_req_data;
  assign host_key_unused = host_req_key;
  assign pending_unused = mres_pending;

  // Frame the stream. A new frame waits only while a request queue is full.
  assign start_allow = gate_ready && inc_push_ready && match_push_ready;

  ptr_framer u_framer (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .start_allow(start_allow),
      .s_tdata(s_fb_tdata),
      .s_tkeep(s_fb_tkeep),
      .s_tlast(s_fb_tlast),
      .s_tvalid(s_fb_tvalid),
      .s_tready(s_fb_tready),
      .idle(framer_idle),
      .frame_start(frame_start),
      .beat_valid(beat_valid),
      .beat_index(beat_index),
      .beat_data(beat_data),
      .beat_keep_ok(beat_keep_ok),
      .frame_end(frame_end),
      .frame_short(frame_short),
      .frame_long(frame_long),
      .frame_bad_keep(frame_bad_keep),
      .frame_late(frame_late)
  );

  // Capture the fields of beats 0 to 3
  always @(posedge clk) begin
    if (beat_valid) begin
      case (beat_index)
        3'd0: begin
          length_reg <= beat_data[`PTR_F_LENGTH];
          type_reg <= beat_data[`PTR_F_TYPE];
          version_reg <= beat_data[`PTR_F_VERSION];
          session_reg <= beat_data[`PTR_F_SESSION];
        end
        3'd1: begin
          sequence_reg <= beat_data[`PTR_F_SEQ];
          clord_reg <= beat_data[`PTR_F_CLORD];
        end
        3'd2: begin
          instrument_reg <= beat_data[`PTR_F_INSTRUMENT];
          side_reg <= beat_data[`PTR_F_SIDE];
          kind_reg <= beat_data[`PTR_F_KIND];
        end
        3'd3: begin
          price_reg <= beat_data[`PTR_F_PRICE];
          quantity_reg <= beat_data[`PTR_F_QTY];
        end
        default: begin
        end
      endcase
    end
  end

  // Multiply fill price by fill quantity
  always @(posedge clk) begin
    if (!rst_n) begin
      price_loaded_reg <= 1'b0;
    end else begin
      price_loaded_reg <= beat_valid && (beat_index == 3'd3);
    end
  end

  ptr_mul32 u_fill_multiplier (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(price_loaded_reg),
      .a(price_reg),
      .b(quantity_reg),
      .out_valid(fill_product_valid),
      .product(fill_product)
  );

  // Look the session up in the read cycle two after beat 0
  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_delay_reg <= 2'b00;
      lookup_done_reg  <= 1'b0;
    end else begin
      lookup_delay_reg <= {lookup_delay_reg[0], frame_start};
      if (frame_start) begin
        lookup_done_reg <= 1'b0;
      end else if (fbs_rsp_valid) begin
        lookup_done_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fbs_rsp_valid) begin
      lookup_account_reg <= fbs_account;
      lookup_enabled_reg <= fbs_enabled;
      lookup_error_reg   <= fbs_error;
    end
  end

  assign fbs_req_valid = lookup_delay_reg[1];
  assign fbs_session   = session_reg;

  // Check the kind byte and map it to a match kind
  always @(*) begin
    kind_ok = 1'b0;
    match_kind_next = `PTR_MK_FILL;
    case (type_reg)
      `PTR_MSG_ACK: begin
        kind_ok = (kind_reg == `PTR_REQ_NEW) || (kind_reg == `PTR_REQ_REPLACE);
        match_kind_next = (kind_reg == `PTR_REQ_NEW) ? `PTR_MK_ACK_NEW : `PTR_MK_ACK_REPLACE;
      end
      `PTR_MSG_FILL: begin
        kind_ok = 1'b1;
      end
      `PTR_MSG_CANCEL_ACK: begin
        kind_ok = (kind_reg == `PTR_REQ_NONE) || (kind_reg == `PTR_REQ_CANCEL);
        match_kind_next = (kind_reg == `PTR_REQ_CANCEL) ? `PTR_MK_CANCEL_ACK : `PTR_MK_CANCEL_UNSOL;
      end
      `PTR_MSG_EXCH_REJECT: begin
        kind_ok = (kind_reg == `PTR_REQ_NEW) || (kind_reg == `PTR_REQ_CANCEL) || (kind_reg == `PTR_REQ_REPLACE);
        match_kind_next = (kind_reg == `PTR_REQ_NEW) ? `PTR_MK_REJ_NEW :
            (kind_reg == `PTR_REQ_CANCEL) ? `PTR_MK_REJ_CANCEL : `PTR_MK_REJ_REPLACE;
      end
      default: begin
      end
    endcase
  end

  // Judge the frame at its last beat. The type check lies in kind_ok.
  assign is_fill = (type_reg == `PTR_MSG_FILL);
  assign header_ok = (length_reg == MESSAGE_LENGTH) && (version_reg == `PTR_VERSION) && kind_ok;
  assign fill_fields_ok = !is_fill || ((side_reg <= `PTR_SIDE_SELL) && (instrument_reg < INSTRUMENT_LIMIT));
  assign malformed = frame_short || frame_long || frame_bad_keep || !header_ok || !fill_fields_ok;
  assign session_in_range = ({SESSION_PAD, session_reg} < SESSION_LIMIT);
  assign session_ok = session_in_range && lookup_done_reg && lookup_enabled_reg && !lookup_error_reg;
  assign frame_pass = frame_end && !malformed && session_ok;

  // A one-beat frame ends before its session field is registered
  assign frame_session = (beat_index == 3'd0) ? beat_data[`PTR_F_SESSION] : session_reg;

  // Queue the increase and the match op, raised the cycle after the last beat
  assign match_quantity_next = is_fill ? quantity_reg : {`PTR_QTY_W{1'b0}};
  assign inc_push_data = {
    lookup_account_reg, instrument_reg[INSTR_W-1:0], side_reg[0], fill_product, quantity_reg
  };
  assign match_push_data = {
    match_kind_next,
    session_reg[SESSION_W-1:0],
    clord_reg,
    match_quantity_next,
    lookup_account_reg,
    instrument_reg[INSTR_W-1:0],
    side_reg[0]
  };

  ptr_fifo #(
      .WIDTH(INC_W),
      .DEPTH(2)
  ) u_inc_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(frame_pass && is_fill),
      .s_ready(inc_push_ready),
      .s_data(inc_push_data),
      .m_valid(inc_valid),
      .m_ready(inc_ready),
      .m_data(inc_head),
      .level(inc_level)
  );

  assign {inc_account, inc_instrument, inc_side, inc_notional, inc_quantity} = inc_head;

  ptr_fifo #(
      .WIDTH(MATCH_W),
      .DEPTH(2)
  ) u_match_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(frame_pass),
      .s_ready(match_push_ready),
      .s_data(match_push_data),
      .m_valid(match_queued),
      .m_ready(match_fire),
      .m_data(match_head),
      .level(match_level)
  );

  assign {match_kind, match_session, match_clord, match_quantity, match_account, match_instrument, match_side} =
      match_head;
  assign match_valid = match_queued && context_ready;
  assign match_fire = match_valid && match_ready;

  // Keep each issued match op until its result comes back
  ptr_fifo #(
      .WIDTH(CONTEXT_W),
      .DEPTH(4)
  ) u_context_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(match_fire),
      .s_ready(context_ready),
      .s_data({
        match_kind, match_account, match_session, match_instrument, match_side, match_quantity
      }),
      .m_valid(context_valid),
      .m_ready(context_pop),
      .m_data(context_head),
      .level(context_level)
  );

  assign {context_kind, context_account, context_session, context_instrument, context_side, context_quantity} =
      context_head;

  // Turn match results into release ops
  ptr_fb_release #(
      .SESSION_W(SESSION_W),
      .INSTR_W  (INSTR_W)
  ) u_release (
      .clk(clk),
      .rst_n(rst_n),
      .mres_valid(mres_valid),
      .mres_found(mres_found),
      .mres_applied(mres_applied),
      .mres_error(mres_error),
      .mres_account(mres_account),
      .mres_instrument(mres_instrument),
      .mres_side(mres_side),
      .mres_price(mres_price),
      .mres_quantity(mres_quantity),
      .mres_executed(mres_executed),
      .mres_new_price(mres_new_price),
      .mres_new_quantity(mres_new_quantity),
      .mres_closed(mres_closed),
      .context_valid(context_valid),
      .context_pop(context_pop),
      .context_kind(context_kind),
      .context_account(context_account),
      .context_session(context_session),
      .context_instrument(context_instrument),
      .context_side(context_side),
      .context_quantity(context_quantity),
      .release_valid(release_push),
      .release_account(release_account),
      .release_instrument(release_instrument),
      .release_side(release_side),
      .release_notional(release_notional),
      .release_quantity(release_quantity),
      .fault(release_fault)
  );

  ptr_fifo #(
      .WIDTH(RELEASE_W),
      .DEPTH(2)
  ) u_release_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(release_push),
      .s_ready(release_push_ready),
      .s_data({
        release_account, release_instrument, release_side, release_notional, release_quantity
      }),
      .m_valid(rel_valid),
      .m_ready(rel_ready),
      .m_data(release_head),
      .level(release_level)
  );

  assign {rel_account, rel_instrument, rel_side, rel_notional, rel_quantity} = release_head;

  // Register the verdict for the sequence check, the count and the faults
  always @(posedge clk) begin
    if (!rst_n) begin
      fb_rx_reg <= 1'b0;
      check_valid_reg <= 1'b0;
      drop_valid_reg <= 1'b0;
    end else begin
      fb_rx_reg <= frame_end;
      check_valid_reg <= frame_pass;
      drop_valid_reg <= frame_end && (malformed || !session_ok);
    end
  end

  always @(posedge clk) begin
    if (frame_end) begin
      check_session_reg <= session_reg[SESSION_W-1:0];
      check_sequence_reg <= sequence_reg;
      check_account_reg <= lookup_account_reg;

      drop_event_reg <= {
        1'b1,
        {`PTR_FAULT_WORDS_W{1'b0}},
        malformed ? `PTR_CAUSE_FB_MALFORMED : `PTR_CAUSE_FB_SESSION,
        malformed ? `PTR_TBL_NONE : `PTR_TBL_SESSION,
        {`PTR_ACCOUNT_W{1'b0}},
        ENTRY_PAD,
        frame_session
      };
    end
  end

  assign fb_rx = fb_rx_reg;

  // Check and advance the sequence number, and serve the host
  ptr_fb_seq #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_sequence (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .frame_valid(check_valid_reg),
      .frame_session(check_session_reg),
      .frame_sequence(check_sequence_reg),
      .frame_account(check_account_reg),
      .host_req_valid(host_req_valid),
      .host_req_table(host_req_table),
      .host_req_op(host_req_op),
      .host_req_index(host_req_index),
      .host_req_word(host_req_data[`PTR_WORD_W-1:0]),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp_status(host_rsp_status),
      .host_rsp_word(host_rsp_word),
      .gap_fault(gap_fault),
      .ecc_fault(ecc_fault),
      .frame_overrun(sequence_overrun),
      .init_done(init_done)
  );

  assign host_rsp_data = {{(`PTR_HOST_DATA_W - `PTR_WORD_W) {1'b0}}, host_rsp_word};

  // Queue fault events, oldest source first
  ptr_fb_faults #(
      .SOURCES(FAULT_SOURCES),
      .DEPTH  (8)
  ) u_faults (
      .clk(clk),
      .rst_n(rst_n),
      .events({gap_fault, ecc_fault, drop_valid_reg, drop_event_reg, release_fault}),
      .fault(fault),
      .overflow(fault_overflow)
  );

endmodule
