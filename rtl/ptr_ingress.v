// Order stream ingress and admission

`include "ptr_defs.vh"

module ptr_ingress #(
    parameter NUM_SESSIONS = 1024,
    parameter SESSION_W = $clog2(NUM_SESSIONS)
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          phase,
    input  wire                          gate_ready,
    // Order stream
    input  wire [       `PTR_DATA_W-1:0] s_ord_tdata,
    input  wire [       `PTR_KEEP_W-1:0] s_ord_tkeep,
    input  wire                          s_ord_tlast,
    input  wire                          s_ord_tvalid,
    output wire                          s_ord_tready,
    // Output windows and buffers from egress
    input  wire [                   5:0] exch_backlog,
    input  wire [                   5:0] client_backlog,
    input  wire                          buf_free,
    input  wire [        `PTR_BUF_W-1:0] buf_free_slot,
    input  wire                          gc_pending,
    output wire                          buf_alloc,
    output wire                          gc_claim,
    // Payload beats to egress
    output wire                          pay_valid,
    output wire [        `PTR_BUF_W-1:0] pay_buf,
    output wire [       `PTR_BEAT_W-1:0] pay_beat,
    output wire [       `PTR_DATA_W-1:0] pay_data,
    // Slot start, c1
    output wire                          slot_valid,
    output wire                          slot_gen,
    output wire [        `PTR_BUF_W-1:0] slot_buf,
    // Held message fields
    output wire [`PTR_RAW_SESSION_W-1:0] fld_session,
    output wire [       `PTR_TYPE_W-1:0] fld_type,
    output wire [        `PTR_SEQ_W-1:0] fld_seq,
    output wire [      `PTR_CLORD_W-1:0] fld_clord,
    output wire [                  31:0] fld_instrument,
    output wire [                   7:0] fld_side,
    output wire [      `PTR_PRICE_W-1:0] fld_price,
    output wire [        `PTR_QTY_W-1:0] fld_quantity,
    // Session entry, c4
    input  wire                          ses_valid,
    input  wire [         SESSION_W-1:0] ses_account,
    input  wire                          ses_enabled,
    input  wire                          ses_error,
    input  wire                          ses_account_ok,
    // Format verdict, c9
    output wire                          fmt_valid,
    output wire                          fmt_void,
    output wire [     `PTR_REASON_W-1:0] fmt_reason,
    // Host table access
    input  wire                          host_req_valid,
    input  wire [        `PTR_TBL_W-1:0] host_req_table,
    input  wire [        `PTR_HOP_W-1:0] host_req_op,
    input  wire [ `PTR_HOST_INDEX_W-1:0] host_req_index,
    // The table is indexed by session alone, so the second key is unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `PTR_HOST_KEY_W-1:0] host_req_key,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `PTR_HOST_DATA_W-1:0] host_req_data,
    output wire                          host_rsp_valid,
    output wire [        `PTR_HST_W-1:0] host_rsp_status,
    output wire [  `PTR_HOST_DATA_W-1:0] host_rsp_data,
    // Faults and init
    output wire [      `PTR_FAULT_W-1:0] fault,
    output wire                          init_done
);

  localparam [3:0] CYCLE_IDLE = 4'd15;
  localparam HISTORY = 17;
  localparam [6:0] WINDOW_BEATS = 7'd24;
  localparam [31:0] SESSION_COUNT = NUM_SESSIONS;
  localparam [15:0] MESSAGE_LENGTH = `PTR_MSG_BYTES;

  // Framer
  wire framer_idle;
  wire frame_start;
  wire beat_valid;
  wire [`PTR_BEAT_W-1:0] beat_index;
  wire [`PTR_DATA_W-1:0] beat_data;
  wire beat_keep_ok;
  wire frame_end;
  wire frame_long;
  // The slot logic keeps its own per-beat flags, because a replayed frame
  // must give the same flags from the buffer.
  /* verilator lint_off UNUSEDSIGNAL */
  wire frame_short;
  wire frame_bad_keep;
  wire frame_late;
  /* verilator lint_on UNUSEDSIGNAL */

  // Admission state
  reg [3:0] slot_cycle_reg;
  reg [HISTORY-1:0] start_history_reg;
  reg [1:0] inflight_reg;
  reg last_gc_reg;
  reg replay_pending_reg;

  // Slot kind
  reg slot_valid_reg;
  reg slot_gen_reg;
  reg slot_message_reg;
  reg slot_replay_reg;
  reg [`PTR_BUF_W-1:0] slot_buf_reg;

  // Replay buffer, written by every live beat
  reg [`PTR_DATA_W-1:0] replay_data_reg[0:`PTR_BEATS-1];
  reg [`PTR_BEATS-1:0] replay_present_reg;
  reg [`PTR_BEATS-1:0] replay_keep_ok_reg;
  reg [`PTR_BEATS-1:0] replay_tlast_reg;

  // Beat of the slot and its payload write
  reg pay_valid_reg;
  reg [`PTR_BEAT_W-1:0] pay_beat_reg;
  reg [`PTR_DATA_W-1:0] pay_data_reg;

  // Framing flags of the slot
  reg ended_reg;
  reg late_reg;
  reg bad_keep_reg;
  reg good_end_reg;
  reg bad_length_reg;
  reg bad_version_reg;

  // Held fields
  reg [`PTR_RAW_SESSION_W-1:0] fld_session_reg;
  reg [`PTR_TYPE_W-1:0] fld_type_reg;
  reg [`PTR_SEQ_W-1:0] fld_seq_reg;
  reg [`PTR_CLORD_W-1:0] fld_clord_reg;
  reg [31:0] fld_instrument_reg;
  reg [7:0] fld_side_reg;
  reg [`PTR_PRICE_W-1:0] fld_price_reg;
  reg [`PTR_QTY_W-1:0] fld_quantity_reg;
  reg in_range_reg;

  // Session and sequence results
  reg [`PTR_SEQ_W-1:0] seq_before_reg;
  reg [`PTR_WORD_W-1:0] seq_stored_reg;
  reg seq_single_reg;
  reg seq_double_reg;
  reg seq_match_reg;
  reg ses_enabled_reg;
  reg ses_error_reg;

  // Verdict, c9
  reg fmt_valid_reg;
  reg fmt_void_reg;
  reg [`PTR_REASON_W-1:0] fmt_reason_reg;
  reg seq_write_reg;
  reg [`PTR_WORD_W-1:0] seq_write_data_reg;

  // Admission
  wire spacing_ok;
  wire [6:0] window_load;
  wire exch_ok;
  wire client_ok;
  wire base_ok;
  wire frame_ok;
  wire gc_first;
  wire replay_ready;
  wire live_allow;
  wire live_start;
  wire replay_start;
  wire frame_can_go;
  wire gc_start;
  wire message_start;
  wire slot_start;

  // Beat of the slot in this cycle
  wire [`PTR_BEAT_W-1:0] slot_beat_index;
  wire slot_window;
  wire slot_from_replay;
  wire slot_first;
  reg slot_beat_present;
  reg [`PTR_DATA_W-1:0] slot_beat_data;
  reg slot_beat_keep_ok;
  reg slot_beat_tlast;
  wire [`PTR_DATA_W-1:0] slot_beat;
  wire late_now;

  // Verdict inputs
  wire at_read;
  wire at_result;
  wire at_verdict;
  wire type_known;
  wire type_priced;
  wire bad_framing;
  wire bad_field;
  wire bad_session;
  wire table_error;
  wire bad_sequence;
  reg [`PTR_REASON_W-1:0] reason;
  wire advance;

  // Sequence table
  wire [`PTR_WORD_W-1:0] seq_stored;
  wire seq_single;
  wire seq_double;
  wire seq_read;
  wire hold_background;

  ptr_framer u_framer (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .start_allow(live_allow),
      .s_tdata(s_ord_tdata),
      .s_tkeep(s_ord_tkeep),
      .s_tlast(s_ord_tlast),
      .s_tvalid(s_ord_tvalid),
      .s_tready(s_ord_tready),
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

  // Check the output windows: backlog + 8 x slots not yet at egress <= 24
  assign spacing_ok = slot_cycle_reg[3];
  assign window_load = {2'b00, inflight_reg, 3'b000};
  assign exch_ok = ({1'b0, exch_backlog} + window_load) <= WINDOW_BEATS;
  assign client_ok = ({1'b0, client_backlog} + window_load) <= WINDOW_BEATS;
  assign base_ok = gate_ready && init_done && !phase && spacing_ok && exch_ok && client_ok;
  assign frame_ok = base_ok && buf_free;

  // Alternate frames and generated cancels when both wait
  assign gc_first = gc_pending && !last_gc_reg;
  assign replay_ready = replay_pending_reg && framer_idle;
  assign live_allow = frame_ok && !replay_pending_reg && !gc_first;
  assign live_start = frame_start;
  assign replay_start = frame_ok && replay_ready && !gc_first;
  assign frame_can_go = frame_ok && (replay_ready || (!replay_pending_reg && framer_idle && s_ord_tvalid));
  assign gc_start = base_ok && gc_pending && (gc_first || !frame_can_go);
  assign message_start = live_start || replay_start;
  assign slot_start = message_start || gc_start;

  // Pick the beat of the slot, live or from the replay buffer
  assign slot_first = message_start;
  assign slot_beat_index = slot_first ? {`PTR_BEAT_W{1'b0}} : slot_cycle_reg[`PTR_BEAT_W-1:0];
  assign slot_window = slot_first || (slot_message_reg && !slot_cycle_reg[3] && (slot_cycle_reg != 4'd0));
  assign slot_from_replay = replay_start || (!slot_first && slot_replay_reg);

  always @(*) begin
    if (slot_from_replay) begin
      slot_beat_present = replay_present_reg[slot_beat_index];
      slot_beat_data = replay_data_reg[slot_beat_index];
      slot_beat_keep_ok = replay_keep_ok_reg[slot_beat_index];
      slot_beat_tlast = replay_tlast_reg[slot_beat_index];
    end else begin
      slot_beat_present = beat_valid && (slot_first || (!late_reg && !ended_reg));
      slot_beat_data = beat_data;
      slot_beat_keep_ok = beat_keep_ok;
      slot_beat_tlast = frame_end && !frame_long;
    end
  end

  // A missing beat reads as zero
  assign slot_beat = slot_beat_present ? slot_beat_data : {`PTR_DATA_W{1'b0}};

  // A live beat that is not there in its cycle voids the slot
  assign late_now = slot_window && !slot_first && !slot_from_replay && !late_reg && !ended_reg && !beat_valid;

  // Name the cycles of the slot
  assign at_read = slot_message_reg && (slot_cycle_reg == 4'd2);
  assign at_result = slot_message_reg && (slot_cycle_reg == 4'd4);
  assign at_verdict = slot_cycle_reg == 4'd8;
  assign seq_read = at_read && in_range_reg;
  assign hold_background = (slot_message_reg && (slot_cycle_reg == 4'd7)) || seq_write_reg;

  // Work out the format verdict
  assign type_known = (fld_type_reg == `PTR_MSG_NEW) || (fld_type_reg == `PTR_MSG_CANCEL) || (fld_type_reg == `PTR_MSG_REPLACE);
  assign type_priced = (fld_type_reg == `PTR_MSG_NEW) || (fld_type_reg == `PTR_MSG_REPLACE);
  assign bad_framing = bad_keep_reg || !good_end_reg;
  assign bad_field = type_priced && ((fld_side_reg > `PTR_SIDE_SELL) || (fld_price_reg == {`PTR_PRICE_W{1'b0}}) || (fld_quantity_reg == {`PTR_QTY_W{1'b0}}));
  assign bad_session = !in_range_reg || (!ses_error_reg && !ses_enabled_reg);
  assign table_error = ses_error_reg || seq_double_reg;
  assign bad_sequence = !seq_double_reg && !seq_match_reg;

  always @(*) begin
    if (bad_length_reg) begin
      reason = `PTR_RSN_BAD_LENGTH;
    end else if (!type_known) begin
      reason = `PTR_RSN_BAD_TYPE;
    end else if (bad_version_reg) begin
      reason = `PTR_RSN_BAD_VERSION;
    end else if (bad_framing) begin
      reason = `PTR_RSN_BAD_FRAMING;
    end else if (bad_field) begin
      reason = `PTR_RSN_BAD_FIELD;
    end else if (bad_session) begin
      reason = `PTR_RSN_BAD_SESSION;
    end else if (bad_sequence) begin
      reason = `PTR_RSN_BAD_SEQUENCE;
    end else if (table_error) begin
      reason = `PTR_RSN_TABLE_ERROR;
    end else begin
      reason = `PTR_RSN_NONE;
    end
  end

  assign advance = (reason == `PTR_RSN_NONE) && !late_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_cycle_reg <= CYCLE_IDLE;
      start_history_reg <= {HISTORY{1'b0}};
      inflight_reg <= 2'd0;
      last_gc_reg <= 1'b0;
      replay_pending_reg <= 1'b0;
      slot_valid_reg <= 1'b0;
      slot_gen_reg <= 1'b0;
      slot_message_reg <= 1'b0;
      slot_replay_reg <= 1'b0;
      slot_buf_reg <= {`PTR_BUF_W{1'b0}};
      pay_valid_reg <= 1'b0;
      fmt_valid_reg <= 1'b0;
      fmt_void_reg <= 1'b0;
      fmt_reason_reg <= `PTR_RSN_NONE;
      seq_write_reg <= 1'b0;
    end else begin
      // Count the cycles of the latest slot
      if (slot_start) begin
        slot_cycle_reg <= 4'd1;
      end else if (slot_cycle_reg != CYCLE_IDLE) begin
        slot_cycle_reg <= slot_cycle_reg + 1'b1;
      end

      // Count slots whose outcome has not reached egress (c1 to c17)
      start_history_reg <= {start_history_reg[HISTORY-2:0], slot_start};
      inflight_reg <= inflight_reg + {1'b0, slot_start} - {1'b0, start_history_reg[HISTORY-1]};

      // Remember who took the last slot
      if (gc_start) begin
        last_gc_reg <= 1'b1;
      end else if (message_start) begin
        last_gc_reg <= 1'b0;
      end

      // Hold tready low from a late beat until the replay slot starts
      if (replay_start) begin
        replay_pending_reg <= 1'b0;
      end else if (late_now) begin
        replay_pending_reg <= 1'b1;
      end

      // Start the slot
      slot_valid_reg <= slot_start;
      if (slot_start) begin
        slot_gen_reg <= gc_start;
        slot_message_reg <= message_start;
        slot_replay_reg <= replay_start;
        slot_buf_reg <= buf_free_slot;
      end

      // Write beats 0 to 7 in c1 to c8
      pay_valid_reg <= slot_window;

      // Give the verdict in c9 and write the sequence entry with it
      fmt_valid_reg <= at_verdict;
      fmt_void_reg <= at_verdict && slot_message_reg && late_reg;
      fmt_reason_reg <= (at_verdict && slot_message_reg && !late_reg) ? reason : `PTR_RSN_NONE;
      seq_write_reg <= at_verdict && slot_message_reg && in_range_reg && !late_reg && (advance || seq_single_reg || seq_double_reg);
    end
  end

  // Keep every live beat for a possible replay
  always @(posedge clk) begin
    if (beat_valid) begin
      replay_data_reg[beat_index] <= beat_data;
    end
  end

  always @(posedge clk) begin
    if (frame_start) begin
      replay_present_reg <= {{(`PTR_BEATS - 1) {1'b0}}, 1'b1};
    end else if (beat_valid) begin
      replay_present_reg[beat_index] <= 1'b1;
    end
    if (beat_valid) begin
      replay_keep_ok_reg[beat_index] <= beat_keep_ok;
      replay_tlast_reg[beat_index]   <= frame_end && !frame_long;
    end
  end

  // Collect the beat and framing flags of the slot
  always @(posedge clk) begin
    if (slot_window) begin
      pay_beat_reg <= slot_beat_index;
      pay_data_reg <= slot_beat;
      if (slot_first) begin
        ended_reg <= slot_beat_tlast;
        late_reg <= 1'b0;
        bad_keep_reg <= !slot_beat_keep_ok;
        good_end_reg <= 1'b0;
      end else begin
        ended_reg <= ended_reg || (slot_beat_present && slot_beat_tlast);
        late_reg <= late_reg || late_now;
        bad_keep_reg <= bad_keep_reg || (slot_beat_present && !slot_beat_keep_ok);
        good_end_reg <= (slot_beat_index == {`PTR_BEAT_W{1'b1}}) && slot_beat_present && slot_beat_tlast;
      end
    end
  end

  // Load the held fields from their beats
  always @(posedge clk) begin
    if (slot_window) begin
      case (slot_beat_index)
        3'd0: begin
          fld_session_reg <= slot_beat[`PTR_F_SESSION];
          fld_type_reg <= slot_beat[`PTR_F_TYPE];
          bad_length_reg <= slot_beat[`PTR_F_LENGTH] != MESSAGE_LENGTH;
          bad_version_reg <= slot_beat[`PTR_F_VERSION] != `PTR_VERSION;
          in_range_reg <= {16'd0, slot_beat[`PTR_F_SESSION]} < SESSION_COUNT;
        end
        3'd1: begin
          fld_seq_reg   <= slot_beat[`PTR_F_SEQ];
          fld_clord_reg <= slot_beat[`PTR_F_CLORD];
        end
        3'd2: begin
          fld_instrument_reg <= slot_beat[`PTR_F_INSTRUMENT];
          fld_side_reg <= slot_beat[`PTR_F_SIDE];
        end
        3'd3: begin
          fld_price_reg <= slot_beat[`PTR_F_PRICE];
          fld_quantity_reg <= slot_beat[`PTR_F_QTY];
        end
        default: begin
        end
      endcase
    end
  end

  // Check the session and the sequence number in c4
  always @(posedge clk) begin
    if (at_read) begin
      seq_before_reg <= fld_seq_reg - 1'b1;
    end
    if (at_result) begin
      seq_stored_reg  <= seq_stored;
      seq_single_reg  <= in_range_reg && seq_single;
      seq_double_reg  <= in_range_reg && seq_double;
      seq_match_reg   <= seq_stored == seq_before_reg;
      ses_enabled_reg <= ses_valid && ses_enabled;
      ses_error_reg   <= ses_valid && ses_error;
    end
    if (at_verdict) begin
      seq_write_data_reg <= advance ? fld_seq_reg : seq_stored_reg;
    end
  end

  ptr_ingress_seq #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .message_read(seq_read),
      .message_session(fld_session_reg[SESSION_W-1:0]),
      .message_stored(seq_stored),
      .message_single(seq_single),
      .message_double(seq_double),
      .message_account(ses_account),
      .message_account_ok(ses_valid && ses_account_ok),
      .message_write(seq_write_reg),
      .message_write_data(seq_write_data_reg),
      .hold_background(hold_background),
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

  assign buf_alloc = message_start;
  assign gc_claim = gc_start;
  assign pay_valid = pay_valid_reg;
  assign pay_buf = slot_buf_reg;
  assign pay_beat = pay_beat_reg;
  assign pay_data = pay_data_reg;
  assign slot_valid = slot_valid_reg;
  assign slot_gen = slot_gen_reg;
  assign slot_buf = slot_buf_reg;
  assign fld_session = fld_session_reg;
  assign fld_type = fld_type_reg;
  assign fld_seq = fld_seq_reg;
  assign fld_clord = fld_clord_reg;
  assign fld_instrument = fld_instrument_reg;
  assign fld_side = fld_side_reg;
  assign fld_price = fld_price_reg;
  assign fld_quantity = fld_quantity_reg;
  assign fmt_valid = fmt_valid_reg;
  assign fmt_void = fmt_void_reg;
  assign fmt_reason = fmt_reason_reg;

endmodule
