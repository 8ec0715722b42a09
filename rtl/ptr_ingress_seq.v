// Inbound sequence table

`include "ptr_defs.vh"

module ptr_ingress_seq #(
    parameter NUM_SESSIONS = 1024,
    parameter SESSION_W = $clog2(NUM_SESSIONS)
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         phase,
    // Order stream read, even cycles, result two cycles later
    input  wire                         message_read,
    input  wire [        SESSION_W-1:0] message_session,
    output wire [      `PTR_WORD_W-1:0] message_stored,
    output wire                         message_single,
    output wire                         message_double,
    // Order stream write, odd cycles, to the entry last read
    input  wire                         message_write,
    input  wire [      `PTR_WORD_W-1:0] message_write_data,
    // No background access may start
    input  wire                         hold_background,
    // Host table access
    input  wire                         host_req_valid,
    input  wire [       `PTR_TBL_W-1:0] host_req_table,
    input  wire [       `PTR_HOP_W-1:0] host_req_op,
    input  wire [`PTR_HOST_INDEX_W-1:0] host_req_index,
    // An entry is one word, so only word 0 of the host data is used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `PTR_HOST_DATA_W-1:0] host_req_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                         host_rsp_valid,
    output wire [       `PTR_HST_W-1:0] host_rsp_status,
    output wire [ `PTR_HOST_DATA_W-1:0] host_rsp_data,
    // Faults and init
    output wire [     `PTR_FAULT_W-1:0] fault,
    output wire                         init_done
);

  localparam [31:0] LAST_SESSION_VALUE = NUM_SESSIONS - 1;
  localparam [SESSION_W-1:0] LAST_SESSION = LAST_SESSION_VALUE[SESSION_W-1:0];
  localparam [31:0] SESSION_COUNT = NUM_SESSIONS;
  localparam [1:0] BACKGROUND_IDLE = 2'd0;
  localparam [1:0] BACKGROUND_WAIT = 2'd1;
  localparam [1:0] BACKGROUND_CHECK = 2'd2;

  // Init sweep
  reg init_done_reg;
  reg [SESSION_W-1:0] init_addr_reg;

  // Order stream access
  reg [SESSION_W-1:0] message_addr_reg;
  reg message_decode_reg;
  reg host_hit_reg;
  reg [`PTR_WORD_W-1:0] message_stored_reg;
  reg message_single_reg;
  reg message_double_reg;

  // Background access: host op or scrub
  reg [1:0] background_state_reg;
  reg background_host_reg;
  reg [SESSION_W-1:0] background_addr_reg;
  reg [`PTR_WORD_W-1:0] background_data_reg;
  reg background_single_reg;
  reg background_double_reg;
  reg [SESSION_W-1:0] scrub_addr_reg;

  // Host request
  reg host_pending_reg;
  reg host_write_reg;
  reg [SESSION_W-1:0] host_index_reg;
  reg [`PTR_WORD_W-1:0] host_stored_reg;
  reg host_rsp_valid_reg;
  reg [`PTR_HST_W-1:0] host_rsp_status_reg;
  reg [`PTR_WORD_W-1:0] host_rsp_word_reg;

  // Fault event
  reg fault_valid_reg;
  reg fault_global_reg;
  reg [`PTR_CAUSE_W-1:0] fault_cause_reg;
  reg [SESSION_W-1:0] fault_entry_reg;

  // RAM port
  reg ram_en;
  reg ram_we;
  reg [SESSION_W-1:0] ram_addr;
  reg [`PTR_WORD_W-1:0] ram_word;
  wire [`PTR_CODE_W-1:0] ram_wdata;
  wire [`PTR_CODE_W-1:0] ram_rdata;
  wire [`PTR_WORD_W-1:0] decoded_data;
  wire decoded_single;
  wire decoded_double;

  wire host_mine;
  wire host_op_ok;
  wire host_index_ok;
  wire background_start;
  wire background_host_start;
  wire background_host_write;
  wire background_writeback;

  // Decode a host request for this table
  assign host_mine = host_req_valid && (host_req_table == `PTR_TBL_IN_SEQ);
  assign host_op_ok = (host_req_op == `PTR_HOP_READ) || (host_req_op == `PTR_HOP_WRITE);
  assign host_index_ok = ({{(32 - `PTR_HOST_INDEX_W) {1'b0}}, host_req_index} < SESSION_COUNT);

  // Start background ops on odd cycles clear of the order stream's writes
  assign background_start = init_done_reg && phase && !hold_background && !message_read && !message_write && (background_state_reg == BACKGROUND_IDLE);
  assign background_host_start = background_start && host_pending_reg;
  assign background_host_write = background_host_start && host_write_reg;
  // Rewrite a corrected word, or re-encode the raw data of an uncorrectable
  // one so that it is reported once rather than on every scrub pass
  assign background_writeback = (background_state_reg == BACKGROUND_CHECK) && (background_single_reg || background_double_reg);

  // Share the one RAM port
  always @(*) begin
    ram_en   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = message_session;
    ram_word = {`PTR_WORD_W{1'b0}};
    if (!init_done_reg) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = init_addr_reg;
    end else if (message_read) begin
      ram_en = 1'b1;
    end else if (message_write) begin
      ram_en   = !host_hit_reg;
      ram_we   = 1'b1;
      ram_addr = message_addr_reg;
      ram_word = message_write_data;
    end else if (background_writeback) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = background_addr_reg;
      ram_word = background_data_reg;
    end else if (background_host_start) begin
      ram_en   = 1'b1;
      ram_we   = host_write_reg;
      ram_addr = host_index_reg;
      ram_word = host_stored_reg;
    end else if (background_start) begin
      ram_en   = 1'b1;
      ram_addr = scrub_addr_reg;
    end
  end

  ptr_secded_enc u_enc (
      .data(ram_word),
      .code(ram_wdata)
  );

  ptr_ram #(
      .DEPTH(NUM_SESSIONS),
      .WIDTH(`PTR_CODE_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  ptr_secded_dec u_dec (
      .code(ram_rdata),
      .data(decoded_data),
      .single_error(decoded_single),
      .double_error(decoded_double)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
      init_addr_reg <= {SESSION_W{1'b0}};
      message_decode_reg <= 1'b0;
      host_hit_reg <= 1'b0;
      background_state_reg <= BACKGROUND_IDLE;
      background_host_reg <= 1'b0;
      scrub_addr_reg <= {SESSION_W{1'b0}};
      host_pending_reg <= 1'b0;
      host_rsp_valid_reg <= 1'b0;
      host_rsp_status_reg <= `PTR_HST_OK;
      host_rsp_word_reg <= {`PTR_WORD_W{1'b0}};
      fault_valid_reg <= 1'b0;
      fault_global_reg <= 1'b0;
      fault_cause_reg <= `PTR_CAUSE_NONE;
      fault_entry_reg <= {SESSION_W{1'b0}};
    end else begin
      // Sweep every entry to an encoded zero, which reads as number 1
      if (!init_done_reg) begin
        init_addr_reg <= init_addr_reg + 1'b1;
        if (init_addr_reg == LAST_SESSION) begin
          init_done_reg <= 1'b1;
        end
      end

      // Track host writes that land between an order read and its write
      message_decode_reg <= message_read;
      if (message_read) begin
        host_hit_reg <= 1'b0;
      end else if (background_host_write && (host_index_reg == message_addr_reg)) begin
        host_hit_reg <= 1'b1;
      end

      // Step the background op
      case (background_state_reg)
        BACKGROUND_IDLE: begin
          if (background_start && !background_host_write) begin
            background_state_reg <= BACKGROUND_WAIT;
            background_host_reg  <= host_pending_reg;
          end
        end
        BACKGROUND_WAIT: background_state_reg <= BACKGROUND_CHECK;
        default: background_state_reg <= BACKGROUND_IDLE;
      endcase

      // Advance the scrubber
      if (background_start && !host_pending_reg) begin
        scrub_addr_reg <= (scrub_addr_reg == LAST_SESSION) ? {SESSION_W{1'b0}} : scrub_addr_reg + 1'b1;
      end

      // Take a host request, answering bad ones at once
      host_rsp_valid_reg <= 1'b0;
      if (host_mine) begin
        if (!host_op_ok || !host_index_ok) begin
          host_rsp_valid_reg  <= 1'b1;
          host_rsp_status_reg <= host_op_ok ? `PTR_HST_BAD_INDEX : `PTR_HST_BAD_COMMAND;
          host_rsp_word_reg   <= {`PTR_WORD_W{1'b0}};
        end else begin
          host_pending_reg <= 1'b1;
        end
      end

      // Answer a host write once issued, a host read once decoded
      if (background_host_write) begin
        host_pending_reg <= 1'b0;
        host_rsp_valid_reg <= 1'b1;
        host_rsp_status_reg <= `PTR_HST_OK;
        host_rsp_word_reg <= {`PTR_WORD_W{1'b0}};
      end else if (background_host_start) begin
        host_pending_reg <= 1'b0;
      end
      if ((background_state_reg == BACKGROUND_CHECK) && background_host_reg) begin
        host_rsp_valid_reg <= 1'b1;
        host_rsp_status_reg <= background_double_reg ? `PTR_HST_ECC : `PTR_HST_OK;
        host_rsp_word_reg   <= background_double_reg ? {`PTR_WORD_W{1'b0}} : background_data_reg + 1'b1;
      end

      // Report the ECC result of every decoded read
      fault_valid_reg <= 1'b0;
      if ((message_decode_reg || (background_state_reg == BACKGROUND_WAIT)) && (decoded_single || decoded_double)) begin
        fault_valid_reg  <= 1'b1;
        fault_global_reg <= decoded_double;
        fault_cause_reg  <= decoded_double ? `PTR_CAUSE_ECC_DOUBLE : `PTR_CAUSE_ECC_SINGLE;
        fault_entry_reg  <= message_decode_reg ? message_addr_reg : background_addr_reg;
      end
    end
  end

  // Latch the host request
  always @(posedge clk) begin
    if (host_mine) begin
      host_write_reg  <= (host_req_op == `PTR_HOP_WRITE);
      host_index_reg  <= host_req_index[SESSION_W-1:0];
      host_stored_reg <= host_req_data[`PTR_WORD_W-1:0] - 1'b1;
    end
  end

  // Hold the address of every read
  always @(posedge clk) begin
    if (message_read) begin
      message_addr_reg <= message_session;
    end
    if (background_start && !background_host_write) begin
      background_addr_reg <= host_pending_reg ? host_index_reg : scrub_addr_reg;
    end
  end

  // Register the decoded word of each read
  always @(posedge clk) begin
    if (message_decode_reg) begin
      message_stored_reg <= decoded_data;
      message_single_reg <= decoded_single;
      message_double_reg <= decoded_double;
    end
    if (background_state_reg == BACKGROUND_WAIT) begin
      background_data_reg   <= decoded_data;
      background_single_reg <= decoded_single;
      background_double_reg <= decoded_double;
    end
  end

  assign message_stored = message_stored_reg;
  assign message_single = message_single_reg;
  assign message_double = message_double_reg;
  assign host_rsp_valid = host_rsp_valid_reg;
  assign host_rsp_status = host_rsp_status_reg;
  assign host_rsp_data = {{(`PTR_HOST_DATA_W - `PTR_WORD_W) {1'b0}}, host_rsp_word_reg};
  assign fault = {
    fault_valid_reg,
    fault_global_reg,
    `PTR_FAULT_ONE_WORD,
    fault_cause_reg,
    `PTR_TBL_IN_SEQ,
    {`PTR_ACCOUNT_W{1'b0}},
    {{(`PTR_FAULT_ENTRY_W - SESSION_W) {1'b0}}, fault_entry_reg}
  };
  assign init_done = init_done_reg;

endmodule
