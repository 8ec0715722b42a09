// Egress output stream

`include "ptr_defs.vh"

module ptr_egress_stream #(
    parameter CLIENT = 0,
    parameter SESSION_W = 10,
    parameter INSTR_W = 14
) (
    input  wire                     clk,
    input  wire                     rst_n,
    // Message to send, c21
    input  wire                     push_valid,
    input  wire                     push_gen,
    input  wire [   `PTR_BUF_W-1:0] push_buf,
    input  wire [   `PTR_SEQ_W-1:0] push_seq,
    input  wire [`PTR_REASON_W-1:0] push_code,
    input  wire [  `PTR_TYPE_W-1:0] push_type,
    input  wire [   `PTR_SEQ_W-1:0] push_echo,
    input  wire [    SESSION_W-1:0] push_session,
    input  wire [ `PTR_CLORD_W-1:0] push_clord,
    input  wire [      INSTR_W-1:0] push_instrument,
    input  wire                     push_side,
    // Outcome for this stream, c17
    input  wire                     outcome_add,
    // Payload beat sent in the next cycle
    output wire                     read_valid,
    output wire [   `PTR_BUF_W-1:0] read_buf,
    output wire [  `PTR_BEAT_W-1:0] read_beat,
    input  wire [  `PTR_DATA_W-1:0] read_data,
    // Payload slot done with
    output wire                     free_valid,
    output wire [   `PTR_BUF_W-1:0] free_buf,
    // Stream out
    output wire [  `PTR_DATA_W-1:0] m_tdata,
    output wire [  `PTR_KEEP_W-1:0] m_tkeep,
    output wire                     m_tlast,
    output wire                     m_tvalid,
    input  wire                     m_tready,
    // Beats not yet sent
    output wire [              5:0] backlog
);

  localparam ENTRY_W = 1 + `PTR_BUF_W + `PTR_SEQ_W + `PTR_REASON_W + `PTR_TYPE_W + `PTR_SEQ_W + SESSION_W + `PTR_CLORD_W + INSTR_W + 1;
  localparam QUEUE_DEPTH = 4;
  localparam [`PTR_BEAT_W-1:0] LAST_BEAT = {`PTR_BEAT_W{1'b1}};
  localparam [15:0] MESSAGE_LENGTH = `PTR_MSG_BYTES;
  localparam [`PTR_TYPE_W-1:0] GEN_TYPE = CLIENT ? `PTR_MSG_CANCEL_NOTICE : `PTR_MSG_CANCEL;
  localparam [5:0] MESSAGE_BEATS = `PTR_BEATS;

  reg active_reg;
  reg [`PTR_BEAT_W-1:0] beat_reg;
  reg gen_reg;
  reg [`PTR_BUF_W-1:0] buf_reg;
  reg [`PTR_SEQ_W-1:0] seq_reg;
  // The exchange stream never sends a reject, so it leaves the reason, type
  // and echo fields unused.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`PTR_REASON_W-1:0] code_reg;
  reg [`PTR_TYPE_W-1:0] type_reg;
  reg [`PTR_SEQ_W-1:0] echo_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SESSION_W-1:0] session_reg;
  reg [`PTR_CLORD_W-1:0] clord_reg;
  reg [INSTR_W-1:0] instrument_reg;
  reg side_reg;
  reg [5:0] backlog_reg;
  reg [`PTR_DATA_W-1:0] gen_beat;
  reg [`PTR_DATA_W-1:0] copy_beat;

  wire [ENTRY_W-1:0] push_entry;
  // Admission keeps at most 32 beats, four messages, per stream in egress, so
  // the queue is never full when a message arrives.
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_ready;
  wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire queue_valid;
  wire [ENTRY_W-1:0] queue_entry;
  wire queue_gen;
  wire [`PTR_BUF_W-1:0] queue_buf;
  wire skid_ready;
  wire send;
  wire finish;
  wire load;
  wire [`PTR_DATA_W-1:0] beat_data;
  wire skid_valid;
  wire [`PTR_DATA_W:0] skid_data;
  wire handshake;
  wire [`PTR_BEAT_W-1:0] beat_next;

  // Queue messages in commit order
  assign push_entry = {
    push_gen,
    push_buf,
    push_seq,
    push_code,
    push_type,
    push_echo,
    push_session,
    push_clord,
    push_instrument,
    push_side
  };

  ptr_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(push_valid),
      .s_ready(queue_ready),
      .s_data(push_entry),
      .m_valid(queue_valid),
      .m_ready(load),
      .m_data(queue_entry),
      .level(queue_level)
  );

  // Send eight beats per message, loading the next one behind beat 7
  assign send   = active_reg && skid_ready;
  assign finish = send && (beat_reg == LAST_BEAT);
  assign load   = queue_valid && (!active_reg || finish);

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      beat_reg   <= {`PTR_BEAT_W{1'b0}};
    end else begin
      if (load) begin
        active_reg <= 1'b1;
        beat_reg   <= {`PTR_BEAT_W{1'b0}};
      end else if (finish) begin
        active_reg <= 1'b0;
      end else if (send) begin
        beat_reg <= beat_reg + 1'b1;
      end
    end
  end

  // Read the payload one cycle ahead, because the buffer output is a register
  assign queue_gen = queue_entry[ENTRY_W-1];
  assign queue_buf = queue_entry[ENTRY_W-2-:`PTR_BUF_W];
  assign beat_next = load ? {`PTR_BEAT_W{1'b0}} : ((send && !finish) ? beat_reg + 1'b1 : beat_reg);

  always @(posedge clk) begin
    if (load) begin
      {gen_reg, buf_reg, seq_reg, code_reg, type_reg, echo_reg, session_reg, clord_reg, instrument_reg, side_reg} <= queue_entry;
    end
  end

  // Build a generated cancel or cancel notice
  always @(*) begin
    gen_beat = {`PTR_DATA_W{1'b0}};
    case (beat_reg)
      3'd0: begin
        gen_beat[`PTR_F_LENGTH] = MESSAGE_LENGTH;
        gen_beat[`PTR_F_TYPE] = GEN_TYPE;
        gen_beat[`PTR_F_VERSION] = `PTR_VERSION;
        gen_beat[`PTR_F_SESSION] = {{(`PTR_RAW_SESSION_W - SESSION_W) {1'b0}}, session_reg};
        gen_beat[48+`PTR_FLAG_GENERATED] = 1'b1;
      end
      3'd1: begin
        gen_beat[`PTR_F_SEQ]   = seq_reg;
        gen_beat[`PTR_F_CLORD] = clord_reg;
      end
      3'd2: begin
        gen_beat[`PTR_F_INSTRUMENT] = {{(32 - INSTR_W) {1'b0}}, instrument_reg};
        gen_beat[`PTR_F_SIDE] = {7'd0, side_reg};
        gen_beat[`PTR_F_KIND] = CLIENT ? code_reg : 8'd0;
      end
      default: begin
      end
    endcase
  end

  // Build a forward or a reject from the payload
  always @(*) begin
    copy_beat = read_data;
    if (!CLIENT) begin
      if (beat_reg == 3'd1) begin
        copy_beat[`PTR_F_SEQ] = seq_reg;
      end
    end else begin
      case (beat_reg)
        3'd0: begin
          copy_beat[`PTR_F_LENGTH] = MESSAGE_LENGTH;
          copy_beat[`PTR_F_TYPE] = `PTR_MSG_REJECT;
          copy_beat[`PTR_F_VERSION] = `PTR_VERSION;
          copy_beat[63:48] = 16'd0;
        end
        3'd1: begin
          copy_beat[`PTR_F_SEQ] = seq_reg;
        end
        3'd2: begin
          copy_beat[`PTR_F_KIND] = code_reg;
          copy_beat[`PTR_F_AUX]  = {8'd0, type_reg};
        end
        3'd3: begin
          copy_beat = {32'd0, echo_reg};
        end
        default: begin
        end
      endcase
    end
  end

  assign beat_data = gen_reg ? gen_beat : copy_beat;

  ptr_skid #(
      .WIDTH(`PTR_DATA_W + 1)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(active_reg),
      .s_ready(skid_ready),
      .s_data({beat_reg == LAST_BEAT, beat_data}),
      .m_valid(skid_valid),
      .m_ready(m_tready),
      .m_data(skid_data)
  );

  // Count beats from the outcome until they leave the port
  assign handshake = skid_valid && m_tready;

  always @(posedge clk) begin
    if (!rst_n) begin
      backlog_reg <= 6'd0;
    end else begin
      backlog_reg <= backlog_reg + (outcome_add ? MESSAGE_BEATS : 6'd0) - {5'd0, handshake};
    end
  end

  assign read_valid = (load && !queue_gen) || (active_reg && !gen_reg && !finish);
  assign read_buf = load ? queue_buf : buf_reg;
  assign read_beat = beat_next;
  assign free_valid = finish && !gen_reg;
  assign free_buf = buf_reg;
  assign m_tvalid = skid_valid;
  assign m_tdata = skid_valid ? skid_data[`PTR_DATA_W-1:0] : {`PTR_DATA_W{1'b0}};
  assign m_tlast = skid_valid && skid_data[`PTR_DATA_W];
  assign m_tkeep = {`PTR_KEEP_W{1'b1}};
  assign backlog = backlog_reg;

endmodule
