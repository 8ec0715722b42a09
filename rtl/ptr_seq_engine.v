// Sequence table engine

`include "ptr_defs.vh"

module ptr_seq_engine #(
    parameter NUM_SESSIONS = 1024,
    parameter SESSION_W = $clog2(NUM_SESSIONS),
    parameter TABLES = 1,
    parameter [TABLES*`PTR_TBL_W-1:0] TABLE_CODES = `PTR_TBL_IN_SEQ
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Message read, and a later write to the entry last read
    input  wire                          message_read,
    input  wire [            TABLES-1:0] message_read_use,
    input  wire [         SESSION_W-1:0] message_session,
    input  wire                          message_write,
    input  wire [            TABLES-1:0] message_write_use,
    input  wire [TABLES*`PTR_WORD_W-1:0] message_write_word,
    // A background op may start in this cycle
    input  wire                          background_allow,
    // Host table access
    input  wire                          host_req_valid,
    input  wire [        `PTR_TBL_W-1:0] host_req_table,
    input  wire [        `PTR_HOP_W-1:0] host_req_op,
    input  wire [ `PTR_HOST_INDEX_W-1:0] host_req_index,
    input  wire [       `PTR_WORD_W-1:0] host_req_word,
    output wire                          host_rsp_valid,
    output wire [        `PTR_HST_W-1:0] host_rsp_status,
    output wire [       `PTR_WORD_W-1:0] host_rsp_word,
    // Table ports, data before encoding and after decoding
    output wire [            TABLES-1:0] ram_enable,
    output wire [            TABLES-1:0] ram_write,
    output wire [  TABLES*SESSION_W-1:0] ram_address,
    output wire [TABLES*`PTR_WORD_W-1:0] ram_word,
    input  wire [TABLES*`PTR_WORD_W-1:0] decoded_data,
    input  wire [            TABLES-1:0] decoded_single,
    input  wire [            TABLES-1:0] decoded_double,
    // The read decoded now found an error that an earlier read reported
    output wire [            TABLES-1:0] decoded_repeat,
    // Background reads, decoded and then checked a cycle later, with
    // errors already reported left out of the checked flags
    output wire [            TABLES-1:0] background_decode,
    output wire [            TABLES-1:0] background_check,
    output wire [            TABLES-1:0] background_single,
    output wire [            TABLES-1:0] background_double,
    output wire [         SESSION_W-1:0] background_session,
    output wire                          init_done
);

  localparam [31:0] LAST_SESSION_VALUE = NUM_SESSIONS - 1;
  localparam [SESSION_W-1:0] LAST_SESSION = LAST_SESSION_VALUE[SESSION_W-1:0];
  localparam [31:0] SESSION_COUNT = NUM_SESSIONS;
  localparam [1:0] BACKGROUND_IDLE = 2'd0;
  localparam [1:0] BACKGROUND_WAIT = 2'd1;
  localparam [1:0] BACKGROUND_CHECK = 2'd2;
  localparam WORD_W = `PTR_WORD_W;

  // Init sweep
  reg init_done_reg;
  reg [SESSION_W-1:0] init_addr_reg;

  // Message entry
  reg [SESSION_W-1:0] message_addr_reg;
  reg host_hit_reg;

  // Background access: host op or scrub
  reg [1:0] background_state_reg;
  reg background_host_reg;
  reg [TABLES-1:0] background_use_reg;
  reg [SESSION_W-1:0] background_addr_reg;
  reg [TABLES*WORD_W-1:0] background_data_reg;
  reg [TABLES-1:0] background_single_reg;
  reg [TABLES-1:0] background_double_reg;
  reg [TABLES-1:0] background_repeat_reg;
  reg [SESSION_W-1:0] scrub_addr_reg;

  // Host request
  reg host_pending_reg;
  reg host_write_reg;
  reg [TABLES-1:0] host_use_reg;
  reg [SESSION_W-1:0] host_index_reg;
  reg [WORD_W-1:0] host_stored_reg;
  reg host_rsp_valid_reg;
  reg [`PTR_HST_W-1:0] host_rsp_status_reg;
  reg [WORD_W-1:0] host_rsp_word_reg;

  reg [TABLES-1:0] host_use;
  reg [WORD_W-1:0] background_pick;

  wire host_mine;
  wire host_op_ok;
  wire host_index_ok;
  wire background_start;
  wire background_host_start;
  wire background_host_write;
  wire background_read_start;
  wire [WORD_W-1:0] background_rsp_word;

  // Decode a host request for any of the tables
  integer table_code;
  always @(*) begin
    for (table_code = 0; table_code < TABLES; table_code = table_code + 1) begin
      host_use[table_code] = (host_req_table == TABLE_CODES[table_code*`PTR_TBL_W+:`PTR_TBL_W]);
    end
  end

  assign host_mine = host_req_valid && |host_use;
  assign host_op_ok = (host_req_op == `PTR_HOP_READ) || (host_req_op == `PTR_HOP_WRITE);
  assign host_index_ok = ({{(32 - `PTR_HOST_INDEX_W) {1'b0}}, host_req_index} < SESSION_COUNT);

  // Start background ops only where the unit leaves the port free
  assign background_start = init_done_reg && background_allow && (background_state_reg == BACKGROUND_IDLE);
  assign background_host_start = background_start && host_pending_reg;
  assign background_host_write = background_host_start && host_write_reg;
  assign background_read_start = background_start && !background_host_write;

  // Answer a host read from the one table it names
  integer table_pick;
  always @(*) begin
    background_pick = {WORD_W{1'b0}};
    for (table_pick = 0; table_pick < TABLES; table_pick = table_pick + 1) begin
      if (background_use_reg[table_pick]) begin
        background_pick = background_data_reg[table_pick*WORD_W+:WORD_W];
      end
    end
  end

  assign background_rsp_word = background_pick + 1'b1;

  genvar table_index;
  generate
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_port
      reg port_enable;
      reg port_write;
      reg [SESSION_W-1:0] port_address;
      reg [WORD_W-1:0] port_word;
      wire writeback;
      wire port_read;
      reg read_valid_reg;
      reg read_repeat_reg;
      reg last_valid_reg;
      reg last_error_reg;
      reg [SESSION_W-1:0] last_address_reg;

      // Rewrite a corrected word, or re-encode the raw data of an
      // uncorrectable one so that it is reported once rather than on every
      // scrub pass. A message access takes the port first and drops it.
      assign writeback = (background_state_reg == BACKGROUND_CHECK) && background_use_reg[table_index] && (background_single_reg[table_index] || background_double_reg[table_index]);

      // Share the one RAM port
      always @(*) begin
        port_enable  = 1'b0;
        port_write   = 1'b0;
        port_address = message_session;
        port_word    = {WORD_W{1'b0}};
        if (!init_done_reg) begin
          port_enable  = 1'b1;
          port_write   = 1'b1;
          port_address = init_addr_reg;
        end else if (message_read) begin
          port_enable = message_read_use[table_index];
        end else if (message_write) begin
          port_enable  = message_write_use[table_index] && !host_hit_reg;
          port_write   = 1'b1;
          port_address = message_addr_reg;
          port_word    = message_write_word[table_index*WORD_W+:WORD_W];
        end else if (writeback) begin
          port_enable  = 1'b1;
          port_write   = 1'b1;
          port_address = background_addr_reg;
          port_word    = background_data_reg[table_index*WORD_W+:WORD_W];
        end else if (background_host_start) begin
          port_enable  = host_use_reg[table_index];
          port_write   = host_write_reg;
          port_address = host_index_reg;
          port_word    = host_stored_reg;
        end else if (background_start) begin
          port_enable  = 1'b1;
          port_address = scrub_addr_reg;
        end
      end

      assign ram_enable[table_index] = port_enable;
      assign ram_write[table_index] = port_write;
      assign ram_address[table_index*SESSION_W+:SESSION_W] = port_address;
      assign ram_word[table_index*WORD_W+:WORD_W] = port_word;

      // Mark a read of the same unwritten word as the read before it. A
      // message read and a scrub read can meet on one entry in adjacent
      // cycles, and only the first to decode an error reports it.
      assign port_read = port_enable && !port_write;

      always @(posedge clk) begin
        if (!rst_n) begin
          read_valid_reg <= 1'b0;
          last_valid_reg <= 1'b0;
          last_error_reg <= 1'b0;
        end else begin
          read_valid_reg <= port_read;
          if (port_read) begin
            last_valid_reg <= 1'b1;
          end else if (port_enable && (port_address == last_address_reg)) begin
            last_valid_reg <= 1'b0;
          end
          if (read_valid_reg) begin
            last_error_reg <= decoded_single[table_index] || decoded_double[table_index];
          end
        end
      end

      always @(posedge clk) begin
        if (port_read) begin
          last_address_reg <= port_address;
          read_repeat_reg  <= last_valid_reg && (port_address == last_address_reg);
        end
      end

      assign decoded_repeat[table_index] = read_valid_reg && read_repeat_reg && last_error_reg;

      // Register the decoded word of a background read
      assign background_decode[table_index] = (background_state_reg == BACKGROUND_WAIT) && background_use_reg[table_index];

      always @(posedge clk) begin
        if (background_decode[table_index]) begin
          background_data_reg[table_index*WORD_W+:WORD_W] <= decoded_data[table_index*WORD_W+:WORD_W];
          background_single_reg[table_index] <= decoded_single[table_index];
          background_double_reg[table_index] <= decoded_double[table_index];
          background_repeat_reg[table_index] <= decoded_repeat[table_index];
        end
      end

      assign background_check[table_index] = (background_state_reg == BACKGROUND_CHECK) && background_use_reg[table_index];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
      init_addr_reg <= {SESSION_W{1'b0}};
      host_hit_reg <= 1'b0;
      background_state_reg <= BACKGROUND_IDLE;
      background_host_reg <= 1'b0;
      scrub_addr_reg <= {SESSION_W{1'b0}};
      host_pending_reg <= 1'b0;
      host_rsp_valid_reg <= 1'b0;
      host_rsp_status_reg <= `PTR_HST_OK;
      host_rsp_word_reg <= {WORD_W{1'b0}};
    end else begin
      // Sweep every entry to an encoded zero, which reads as number 1
      if (!init_done_reg) begin
        init_addr_reg <= init_addr_reg + 1'b1;
        if (init_addr_reg == LAST_SESSION) begin
          init_done_reg <= 1'b1;
        end
      end

      // Drop a message write whose entry the host wrote after the read
      if (message_read) begin
        host_hit_reg <= 1'b0;
      end else if (background_host_write && (host_index_reg == message_addr_reg)) begin
        host_hit_reg <= 1'b1;
      end

      // Step the background op
      case (background_state_reg)
        BACKGROUND_IDLE: begin
          if (background_read_start) begin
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
          host_rsp_word_reg   <= {WORD_W{1'b0}};
        end else begin
          host_pending_reg <= 1'b1;
        end
      end

      // Answer a host write once issued, a host read once decoded
      if (background_host_write) begin
        host_pending_reg <= 1'b0;
        host_rsp_valid_reg <= 1'b1;
        host_rsp_status_reg <= `PTR_HST_OK;
        host_rsp_word_reg <= {WORD_W{1'b0}};
      end else if (background_host_start) begin
        host_pending_reg <= 1'b0;
      end
      if ((background_state_reg == BACKGROUND_CHECK) && background_host_reg) begin
        host_rsp_valid_reg <= 1'b1;
        host_rsp_status_reg <= |(background_double_reg & background_use_reg) ? `PTR_HST_ECC : `PTR_HST_OK;
        host_rsp_word_reg   <= |(background_double_reg & background_use_reg) ? {WORD_W{1'b0}} : background_rsp_word;
      end
    end
  end

  // Latch the host request, converting the number to the stored form
  always @(posedge clk) begin
    if (host_mine) begin
      host_write_reg  <= (host_req_op == `PTR_HOP_WRITE);
      host_use_reg    <= host_use;
      host_index_reg  <= host_req_index[SESSION_W-1:0];
      host_stored_reg <= host_req_word - 1'b1;
    end
  end

  // Hold the entry of every read
  always @(posedge clk) begin
    if (message_read) begin
      message_addr_reg <= message_session;
    end
    if (background_read_start) begin
      background_use_reg  <= host_pending_reg ? host_use_reg : {TABLES{1'b1}};
      background_addr_reg <= host_pending_reg ? host_index_reg : scrub_addr_reg;
    end
  end

  assign host_rsp_valid = host_rsp_valid_reg;
  assign host_rsp_status = host_rsp_status_reg;
  assign host_rsp_word = host_rsp_word_reg;
  assign background_single = background_single_reg & ~background_repeat_reg;
  assign background_double = background_double_reg & ~background_repeat_reg;
  assign background_session = background_addr_reg;
  assign init_done = init_done_reg;

endmodule
