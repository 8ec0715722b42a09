// Feedback sequence table

`include "ptr_defs.vh"

module ptr_fb_seq #(
    parameter NUM_SESSIONS = 1024,
    parameter SESSION_W = $clog2(NUM_SESSIONS)
) (
    input wire clk,
    input wire rst_n,
    input wire phase,
    // Sequence check of a frame that passed
    input wire frame_valid,
    input wire [SESSION_W-1:0] frame_session,
    input wire [`PTR_SEQ_W-1:0] frame_sequence,
    input wire [SESSION_W-1:0] frame_account,
    // Host table access
    input wire host_req_valid,
    input wire [`PTR_TBL_W-1:0] host_req_table,
    input wire [`PTR_HOP_W-1:0] host_req_op,
    input wire [`PTR_HOST_INDEX_W-1:0] host_req_index,
    input wire [`PTR_WORD_W-1:0] host_req_word,
    output wire host_rsp_valid,
    output wire [`PTR_HST_W-1:0] host_rsp_status,
    output wire [`PTR_WORD_W-1:0] host_rsp_word,
    // Fault events and init
    output wire [`PTR_FAULT_W-1:0] gap_fault,
    output wire [`PTR_FAULT_W-1:0] ecc_fault,
    output wire frame_overrun,
    output wire init_done
);

  localparam [`PTR_WORD_W-1:0] ONE = 1;
  localparam [`PTR_ACCOUNT_W-SESSION_W-1:0] ACCOUNT_PAD = 0;
  localparam [`PTR_FAULT_ENTRY_W-SESSION_W-1:0] ENTRY_PAD = 0;

  // Waiting frame
  reg frame_pending_reg;
  reg [SESSION_W-1:0] frame_session_reg;
  reg [`PTR_SEQ_W-1:0] frame_sequence_reg;
  reg [SESSION_W-1:0] frame_account_reg;
  reg frame_overrun_reg;

  // Frame op: read, decode, check, write
  reg decode_valid_reg;
  reg [SESSION_W-1:0] decode_address_reg;
  reg [`PTR_WORD_W-1:0] decode_value_reg;
  reg [SESSION_W-1:0] decode_account_reg;
  reg check_valid_reg;
  reg [SESSION_W-1:0] check_address_reg;
  reg [`PTR_WORD_W-1:0] check_value_reg;
  reg [SESSION_W-1:0] check_account_reg;
  reg [`PTR_WORD_W-1:0] check_data_reg;
  reg check_single_reg;
  reg check_double_reg;
  reg check_repeat_reg;
  reg write_enable_reg;
  reg [`PTR_WORD_W-1:0] write_word_reg;

  // Fault events
  reg gap_valid_reg;
  reg [`PTR_FAULT_VALID-1:0] gap_event_reg;
  reg ecc_valid_reg;
  reg [`PTR_FAULT_VALID-1:0] ecc_event_reg;

  wire engine_init_done;
  wire start_frame;
  wire frame_busy;
  wire background_allow;
  wire background_check;
  wire background_single;
  wire background_double;
  wire [SESSION_W-1:0] background_session;
  wire [`PTR_WORD_W-1:0] expected_sequence;

  // Background events are raised from the checked result only
  /* verilator lint_off UNUSEDSIGNAL */
  wire background_decode;
  /* verilator lint_on UNUSEDSIGNAL */

  wire ram_enable;
  wire ram_write;
  wire [SESSION_W-1:0] ram_address;
  wire [`PTR_WORD_W-1:0] ram_word;
  wire [`PTR_CODE_W-1:0] ram_wdata;
  wire [`PTR_CODE_W-1:0] ram_rdata;
  wire [`PTR_WORD_W-1:0] decoded_data;
  wire decoded_single;
  wire decoded_double;
  wire decoded_repeat;

  // Read for a frame in a read cycle, and keep background ops clear of the
  // frame from its read to its write, so that no host write lands between
  assign start_frame = engine_init_done && !phase && frame_pending_reg && !check_valid_reg;
  assign frame_busy = frame_pending_reg || decode_valid_reg || check_valid_reg || write_enable_reg;
  assign background_allow = phase && !frame_busy;

  ptr_seq_engine #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .SESSION_W(SESSION_W),
      .TABLES(1),
      .TABLE_CODES(`PTR_TBL_FB_SEQ)
  ) u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .message_read(start_frame),
      .message_read_use(1'b1),
      .message_session(frame_session_reg),
      .message_write(write_enable_reg),
      .message_write_use(1'b1),
      .message_write_word(write_word_reg),
      .background_allow(background_allow),
      .host_req_valid(host_req_valid),
      .host_req_table(host_req_table),
      .host_req_op(host_req_op),
      .host_req_index(host_req_index),
      .host_req_word(host_req_word),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp_status(host_rsp_status),
      .host_rsp_word(host_rsp_word),
      .ram_enable(ram_enable),
      .ram_write(ram_write),
      .ram_address(ram_address),
      .ram_word(ram_word),
      .decoded_data(decoded_data),
      .decoded_single(decoded_single),
      .decoded_double(decoded_double),
      .decoded_repeat(decoded_repeat),
      .background_decode(background_decode),
      .background_check(background_check),
      .background_single(background_single),
      .background_double(background_double),
      .background_session(background_session),
      .init_done(engine_init_done)
  );

  ptr_secded_enc u_encode (
      .data(ram_word),
      .code(ram_wdata)
  );

  ptr_ram #(
      .DEPTH(NUM_SESSIONS),
      .WIDTH(`PTR_CODE_W)
  ) u_table (
      .clk(clk),
      .en(ram_enable),
      .we(ram_write),
      .addr(ram_address),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  ptr_secded_dec u_decode (
      .code(ram_rdata),
      .data(decoded_data),
      .single_error(decoded_single),
      .double_error(decoded_double)
  );

  // Hold the waiting frame
  always @(posedge clk) begin
    if (!rst_n) begin
      frame_pending_reg <= 1'b0;
      frame_overrun_reg <= 1'b0;
    end else begin
      frame_overrun_reg <= frame_valid && frame_pending_reg && !start_frame;
      if (frame_valid) begin
        frame_pending_reg <= 1'b1;
      end else if (start_frame) begin
        frame_pending_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (frame_valid) begin
      frame_session_reg  <= frame_session;
      frame_sequence_reg <= frame_sequence;
      frame_account_reg  <= frame_account;
    end
  end

  // Advance the valid bits of the frame op
  always @(posedge clk) begin
    if (!rst_n) begin
      decode_valid_reg <= 1'b0;
      check_valid_reg <= 1'b0;
      write_enable_reg <= 1'b0;
      gap_valid_reg <= 1'b0;
      ecc_valid_reg <= 1'b0;
    end else begin
      decode_valid_reg <= start_frame;
      check_valid_reg <= decode_valid_reg;
      write_enable_reg <= check_valid_reg;
      gap_valid_reg <= check_valid_reg && !check_double_reg && (check_value_reg != expected_sequence);
      ecc_valid_reg <= (check_valid_reg && !check_repeat_reg && (check_single_reg || check_double_reg)) ||
          (background_check && (background_single || background_double));
    end
  end

  // Carry the frame through read and decode
  always @(posedge clk) begin
    if (start_frame) begin
      decode_address_reg <= frame_session_reg;
      decode_value_reg   <= frame_sequence_reg;
      decode_account_reg <= frame_account_reg;
    end
    if (decode_valid_reg) begin
      check_address_reg <= decode_address_reg;
      check_value_reg <= decode_value_reg;
      check_account_reg <= decode_account_reg;
      check_data_reg <= decoded_data;
      check_single_reg <= decoded_single;
      check_double_reg <= decoded_double;
      check_repeat_reg <= decoded_repeat;
    end
  end

  // The table holds the last number received, which makes the zero word of
  // the sweep read as an expected number of 1. Host reads and writes convert.
  assign expected_sequence = check_data_reg + ONE;

  // Store the received number and raise the events. A frame op and a
  // background check never end in the same cycle, because one starts in
  // read cycles and the other in write cycles.
  always @(posedge clk) begin
    if (check_valid_reg) begin
      write_word_reg <= check_value_reg;

      gap_event_reg <= {
        1'b0,
        {`PTR_FAULT_WORDS_W{1'b0}},
        `PTR_CAUSE_FB_GAP,
        `PTR_TBL_FB_SEQ,
        ACCOUNT_PAD,
        check_account_reg,
        ENTRY_PAD,
        check_address_reg
      };
      // A frame reaches the table only with a good session entry, so an
      // uncorrectable word always belongs to the frame's account
      ecc_event_reg <= {
        1'b0,
        `PTR_FAULT_ONE_WORD,
        check_double_reg ? `PTR_CAUSE_ECC_DOUBLE : `PTR_CAUSE_ECC_SINGLE,
        `PTR_TBL_FB_SEQ,
        ACCOUNT_PAD,
        check_account_reg,
        ENTRY_PAD,
        check_address_reg
      };
    end else if (background_check) begin
      ecc_event_reg <= {
        background_double,
        `PTR_FAULT_ONE_WORD,
        background_double ? `PTR_CAUSE_ECC_DOUBLE : `PTR_CAUSE_ECC_SINGLE,
        `PTR_TBL_FB_SEQ,
        ACCOUNT_PAD,
        {SESSION_W{1'b0}},
        ENTRY_PAD,
        background_session
      };
    end
  end

  assign gap_fault = {gap_valid_reg, gap_event_reg};
  assign ecc_fault = {ecc_valid_reg, ecc_event_reg};
  assign frame_overrun = frame_overrun_reg;
  assign init_done = engine_init_done;

endmodule
