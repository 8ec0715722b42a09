// Feedback sequence table

`include "ptr_defs.vh"

module ptr_fb_seq #(
    parameter NUM_SESSIONS = 1024,
    parameter SESSION_W = $clog2(NUM_SESSIONS),
    parameter SCRUB_INTERVAL = 64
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

  localparam [1:0] OP_FRAME = 2'd0;
  localparam [1:0] OP_SCRUB = 2'd1;
  localparam [1:0] OP_READ = 2'd2;
  localparam [1:0] OP_WRITE = 2'd3;
  localparam [31:0] LAST_INDEX = NUM_SESSIONS - 1;
  localparam [31:0] LAST_TICK = SCRUB_INTERVAL - 1;
  localparam [SESSION_W-1:0] LAST_SESSION = LAST_INDEX[SESSION_W-1:0];
  localparam [31:0] SESSION_LIMIT = NUM_SESSIONS;
  localparam [31-`PTR_HOST_INDEX_W:0] INDEX_PAD = 0;
  localparam SCRUB_W = $clog2(SCRUB_INTERVAL);
  localparam [SCRUB_W-1:0] SCRUB_RELOAD = LAST_TICK[SCRUB_W-1:0];
  localparam [`PTR_WORD_W-1:0] ONE = 1;
  localparam [`PTR_ACCOUNT_W-SESSION_W-1:0] ACCOUNT_PAD = 0;
  localparam [`PTR_FAULT_ENTRY_W-SESSION_W-1:0] ENTRY_PAD = 0;

  // Init sweep
  reg [SESSION_W-1:0] sweep_address_reg;
  reg init_done_reg;

  // Waiting requests
  reg frame_pending_reg;
  reg [SESSION_W-1:0] frame_session_reg;
  reg [`PTR_SEQ_W-1:0] frame_sequence_reg;
  reg [SESSION_W-1:0] frame_account_reg;
  reg frame_overrun_reg;
  reg host_pending_reg;
  reg [`PTR_HOP_W-1:0] host_op_reg;
  reg [`PTR_HOST_INDEX_W-1:0] host_index_reg;
  reg [`PTR_WORD_W-1:0] host_word_reg;
  reg scrub_pending_reg;
  reg [SCRUB_W-1:0] scrub_timer_reg;
  reg [SESSION_W-1:0] scrub_address_reg;

  // Decode stage, the cycle after the read
  reg decode_valid_reg;
  reg [1:0] decode_op_reg;
  reg [SESSION_W-1:0] decode_address_reg;
  reg [`PTR_WORD_W-1:0] decode_value_reg;
  reg [SESSION_W-1:0] decode_account_reg;

  // Check stage
  reg check_valid_reg;
  reg [1:0] check_op_reg;
  reg [SESSION_W-1:0] check_address_reg;
  reg [`PTR_WORD_W-1:0] check_value_reg;
  reg [SESSION_W-1:0] check_account_reg;
  reg [`PTR_WORD_W-1:0] check_data_reg;
  reg check_single_reg;
  reg check_double_reg;

  // Write stage
  reg write_enable_reg;
  reg [SESSION_W-1:0] write_address_reg;
  reg [`PTR_WORD_W-1:0] write_word_reg;
  reg gap_valid_reg;
  reg [`PTR_FAULT_VALID-1:0] gap_event_reg;
  reg ecc_valid_reg;
  reg [`PTR_FAULT_VALID-1:0] ecc_event_reg;
  reg host_rsp_valid_reg;
  reg [`PTR_HST_W-1:0] host_rsp_status_reg;
  reg [`PTR_WORD_W-1:0] host_rsp_word_reg;

  reg write_enable_next;
  reg [`PTR_WORD_W-1:0] write_word_next;
  reg gap_next;
  reg ecc_next;
  reg host_rsp_next;

  wire host_take;
  wire host_command_ok;
  wire host_index_ok;
  wire host_refuse;
  wire slot_free;
  wire start_frame;
  wire start_scrub;
  wire start_host;
  wire start;
  reg [1:0] start_op;
  reg [SESSION_W-1:0] start_address;
  reg [`PTR_WORD_W-1:0] start_value;

  wire ram_enable;
  wire ram_write;
  wire [SESSION_W-1:0] ram_address;
  wire [`PTR_CODE_W-1:0] ram_wdata;
  wire [`PTR_CODE_W-1:0] ram_rdata;
  wire [`PTR_WORD_W-1:0] stored_word;
  wire [`PTR_WORD_W-1:0] decoded_data;
  wire decoded_single;
  wire decoded_double;
  wire [`PTR_WORD_W-1:0] expected_sequence;

  // Validate host requests for this table
  assign host_take = host_req_valid && (host_req_table == `PTR_TBL_FB_SEQ);
  assign host_command_ok = (host_op_reg == `PTR_HOP_READ) || (host_op_reg == `PTR_HOP_WRITE);
  assign host_index_ok = ({INDEX_PAD, host_index_reg} < SESSION_LIMIT);
  assign host_refuse = init_done_reg && host_pending_reg && !(host_command_ok && host_index_ok);

  // Start an op in a free read cycle: frame, then scrub, then host. An op
  // reads in its first cycle and writes in its fourth, so in a read cycle only
  // the check stage of the previous op can still hold the port.
  assign slot_free = init_done_reg && !phase && !check_valid_reg;
  assign start_frame = slot_free && frame_pending_reg;
  assign start_scrub = slot_free && !frame_pending_reg && scrub_pending_reg;
  assign start_host = slot_free && !frame_pending_reg && !scrub_pending_reg && host_pending_reg &&
      host_command_ok && host_index_ok;
  assign start = start_frame || start_scrub || start_host;

  always @(*) begin
    if (start_frame) begin
      start_op = OP_FRAME;
      start_address = frame_session_reg;
      start_value = frame_sequence_reg;
    end else if (start_scrub) begin
      start_op = OP_SCRUB;
      start_address = scrub_address_reg;
      start_value = {`PTR_WORD_W{1'b0}};
    end else begin
      start_op = (host_op_reg == `PTR_HOP_WRITE) ? OP_WRITE : OP_READ;
      start_address = host_index_reg[SESSION_W-1:0];
      start_value = host_word_reg;
    end
  end

  // Share the one RAM port between sweep, reads and write-backs
  assign ram_enable = !init_done_reg || start || write_enable_reg;
  assign ram_write = !init_done_reg || write_enable_reg;
  assign ram_address = !init_done_reg ? sweep_address_reg : write_enable_reg ? write_address_reg : start_address;
  assign stored_word = init_done_reg ? write_word_reg : {`PTR_WORD_W{1'b0}};

  ptr_secded_enc u_encode (
      .data(stored_word),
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

  // Sweep the table, then take requests
  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_address_reg <= {SESSION_W{1'b0}};
      init_done_reg <= 1'b0;
    end else if (!init_done_reg) begin
      sweep_address_reg <= sweep_address_reg + 1'b1;
      if (sweep_address_reg == LAST_SESSION) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  // Hold the waiting requests
  always @(posedge clk) begin
    if (!rst_n) begin
      frame_pending_reg <= 1'b0;
      frame_overrun_reg <= 1'b0;
      host_pending_reg  <= 1'b0;
      scrub_pending_reg <= 1'b0;
      scrub_timer_reg   <= SCRUB_RELOAD;
      scrub_address_reg <= {SESSION_W{1'b0}};
    end else begin
      frame_overrun_reg <= frame_valid && frame_pending_reg && !start_frame;
      if (frame_valid) begin
        frame_pending_reg <= 1'b1;
      end else if (start_frame) begin
        frame_pending_reg <= 1'b0;
      end

      if (host_take) begin
        host_pending_reg <= 1'b1;
      end else if (start_host || host_refuse) begin
        host_pending_reg <= 1'b0;
      end

      // Ask for a scrub read every SCRUB_INTERVAL cycles
      if (init_done_reg) begin
        scrub_timer_reg <= scrub_timer_reg - 1'b1;
        if (scrub_timer_reg == {SCRUB_W{1'b0}}) begin
          scrub_pending_reg <= 1'b1;
          scrub_timer_reg   <= SCRUB_RELOAD;
        end else if (start_scrub) begin
          scrub_pending_reg <= 1'b0;
        end
      end
      if (start_scrub) begin
        scrub_address_reg <= (scrub_address_reg == LAST_SESSION) ? {SESSION_W{1'b0}} : scrub_address_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (frame_valid) begin
      frame_session_reg  <= frame_session;
      frame_sequence_reg <= frame_sequence;
      frame_account_reg  <= frame_account;
    end
    if (host_take) begin
      host_op_reg <= host_req_op;
      host_index_reg <= host_req_index;
      host_word_reg <= host_req_word;
    end
  end

  // Advance the valid bits of the op pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      decode_valid_reg <= 1'b0;
      check_valid_reg <= 1'b0;
      write_enable_reg <= 1'b0;
      gap_valid_reg <= 1'b0;
      ecc_valid_reg <= 1'b0;
      host_rsp_valid_reg <= 1'b0;
    end else begin
      decode_valid_reg <= start;
      check_valid_reg <= decode_valid_reg;
      write_enable_reg <= check_valid_reg && write_enable_next;
      gap_valid_reg <= check_valid_reg && gap_next;
      ecc_valid_reg <= check_valid_reg && ecc_next;
      host_rsp_valid_reg <= (check_valid_reg && host_rsp_next) || host_refuse;
    end
  end

  // Carry the op through read and decode
  always @(posedge clk) begin
    if (start) begin
      decode_op_reg <= start_op;
      decode_address_reg <= start_address;
      decode_value_reg <= start_value;
      decode_account_reg <= frame_account_reg;
    end
    if (decode_valid_reg) begin
      check_op_reg <= decode_op_reg;
      check_address_reg <= decode_address_reg;
      check_value_reg <= decode_value_reg;
      check_account_reg <= (decode_op_reg == OP_FRAME) ? decode_account_reg : {SESSION_W{1'b0}};
      check_data_reg <= decoded_data;
      check_single_reg <= decoded_single;
      check_double_reg <= decoded_double;
    end
  end

  // The table holds the last number received, which makes the zero word of
  // the sweep read as an expected number of 1. Host reads and writes convert.
  assign expected_sequence = check_data_reg + ONE;

  // Compare, pick the word to write back and the events to raise
  always @(*) begin
    write_enable_next = 1'b0;
    write_word_next = check_data_reg;
    gap_next = 1'b0;
    ecc_next = check_single_reg || check_double_reg;
    host_rsp_next = 1'b0;
    case (check_op_reg)
      OP_FRAME: begin
        write_enable_next = 1'b1;
        write_word_next = check_value_reg;
        gap_next = !check_double_reg && (check_value_reg != expected_sequence);
      end
      OP_SCRUB: begin
        write_enable_next = check_single_reg;
      end
      OP_READ: begin
        write_enable_next = check_single_reg;
        host_rsp_next = 1'b1;
      end
      default: begin
        write_enable_next = 1'b1;
        write_word_next = check_value_reg - ONE;
        ecc_next = 1'b0;
        host_rsp_next = 1'b1;
      end
    endcase
  end

  always @(posedge clk) begin
    if (check_valid_reg) begin
      write_address_reg <= check_address_reg;
      write_word_reg <= write_word_next;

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
      ecc_event_reg <= {
        check_double_reg,
        `PTR_FAULT_ONE_WORD,
        check_double_reg ? `PTR_CAUSE_ECC_DOUBLE : `PTR_CAUSE_ECC_SINGLE,
        `PTR_TBL_FB_SEQ,
        ACCOUNT_PAD,
        check_account_reg,
        ENTRY_PAD,
        check_address_reg
      };
    end

    // Answer the host, refusing bad commands and indices without a table op
    if (host_refuse) begin
      host_rsp_status_reg <= host_command_ok ? `PTR_HST_BAD_INDEX : `PTR_HST_BAD_COMMAND;
      host_rsp_word_reg   <= {`PTR_WORD_W{1'b0}};
    end else if (check_valid_reg) begin
      host_rsp_status_reg <= ((check_op_reg == OP_READ) && check_double_reg) ? `PTR_HST_ECC : `PTR_HST_OK;
      host_rsp_word_reg <= ((check_op_reg == OP_READ) && !check_double_reg) ? expected_sequence : {`PTR_WORD_W{1'b0}};
    end
  end

  assign host_rsp_valid = host_rsp_valid_reg;
  assign host_rsp_status = host_rsp_status_reg;
  assign host_rsp_word = host_rsp_word_reg;
  assign gap_fault = {gap_valid_reg, gap_event_reg};
  assign ecc_fault = {ecc_valid_reg, ecc_event_reg};
  assign frame_overrun = frame_overrun_reg;
  assign init_done = init_done_reg;

endmodule
