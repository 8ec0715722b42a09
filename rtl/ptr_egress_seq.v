// Outbound sequence tables

`include "ptr_defs.vh"

module ptr_egress_seq #(
    parameter NUM_SESSIONS = 1024,
    parameter SESSION_W = $clog2(NUM_SESSIONS)
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // Outcome in c17, stamps in c20
    input  wire                         message_valid,
    input  wire                         message_exch,
    input  wire                         message_client,
    input  wire                         message_in_range,
    input  wire [        SESSION_W-1:0] message_session,
    output wire [       `PTR_SEQ_W-1:0] exch_stamp,
    output wire [       `PTR_SEQ_W-1:0] client_stamp,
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
  localparam EVENT_W = `PTR_FAULT_W - 1;
  localparam TABLES = 2;
  localparam EXCH = 0;
  localparam CLIENT = 1;

  // Init sweep
  reg init_done_reg;
  reg [SESSION_W-1:0] init_addr_reg;

  // Outcome pipeline, c18 to c20
  reg c18_valid_reg;
  reg [TABLES-1:0] c18_use_reg;
  reg [SESSION_W-1:0] c18_session_reg;
  reg c19_valid_reg;
  reg [TABLES-1:0] c19_use_reg;
  reg [SESSION_W-1:0] c19_session_reg;
  reg [`PTR_WORD_W-1:0] c19_data_reg[0:TABLES-1];
  reg c20_valid_reg;
  reg [TABLES-1:0] c20_use_reg;
  reg [SESSION_W-1:0] c20_session_reg;
  reg [`PTR_SEQ_W-1:0] c20_stamp_reg[0:TABLES-1];

  // Background access: host op or scrub of both tables
  reg [1:0] background_state_reg;
  reg background_host_reg;
  reg [TABLES-1:0] background_use_reg;
  reg [SESSION_W-1:0] background_addr_reg;
  reg [`PTR_WORD_W-1:0] background_data_reg[0:TABLES-1];
  reg [TABLES-1:0] background_single_reg;
  reg [TABLES-1:0] background_double_reg;
  reg [SESSION_W-1:0] scrub_addr_reg;

  // Host request
  reg host_pending_reg;
  reg host_write_reg;
  reg [TABLES-1:0] host_use_reg;
  reg [SESSION_W-1:0] host_index_reg;
  reg [`PTR_WORD_W-1:0] host_stored_reg;
  reg host_rsp_valid_reg;
  reg [`PTR_HST_W-1:0] host_rsp_status_reg;
  reg [`PTR_WORD_W-1:0] host_rsp_word_reg;

  // Fault output
  reg [`PTR_FAULT_W-1:0] fault_reg;

  wire host_exch;
  wire host_client;
  wire host_mine;
  wire host_op_ok;
  wire host_index_ok;
  wire pipe_busy;
  wire background_start;
  wire background_host_start;
  wire background_host_write;
  wire background_read_start;
  wire message_read;
  wire [`PTR_WORD_W-1:0] background_rsp_word;
  // Each table decodes at most one read per cycle and two reads in any three
  // cycles outside the outcome pipeline, against a drain of one event per
  // cycle, so the four-entry queues never fill.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TABLES-1:0] event_ready;
  wire [TABLES*3-1:0] event_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TABLES-1:0] event_valid;
  wire [TABLES*EVENT_W-1:0] event_data;
  wire [TABLES-1:0] event_pop;

  // Decode a host request for either table
  assign host_exch = host_req_table == `PTR_TBL_EXCH_SEQ;
  assign host_client = host_req_table == `PTR_TBL_CLIENT_SEQ;
  assign host_mine = host_req_valid && (host_exch || host_client);
  assign host_op_ok = (host_req_op == `PTR_HOP_READ) || (host_req_op == `PTR_HOP_WRITE);
  assign host_index_ok = ({{(32 - `PTR_HOST_INDEX_W) {1'b0}}, host_req_index} < SESSION_COUNT);

  // Keep background ops out of the outcome read-modify-write, c17 to c20
  assign message_read = message_valid && message_in_range && (message_exch || message_client);
  assign pipe_busy = message_valid || c18_valid_reg || c19_valid_reg || c20_valid_reg;
  assign background_start = init_done_reg && !pipe_busy && (background_state_reg == BACKGROUND_IDLE);
  assign background_host_start = background_start && host_pending_reg;
  assign background_host_write = background_host_start && host_write_reg;
  assign background_read_start = background_start && !background_host_write;
  assign background_rsp_word = background_use_reg[CLIENT] ? background_data_reg[CLIENT] + 1'b1 : background_data_reg[EXCH] + 1'b1;

  genvar table_index;
  generate
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_table
      reg ram_en;
      reg ram_we;
      reg [SESSION_W-1:0] ram_addr;
      reg [`PTR_WORD_W-1:0] ram_word;
      wire [`PTR_CODE_W-1:0] ram_wdata;
      wire [`PTR_CODE_W-1:0] ram_rdata;
      wire [`PTR_WORD_W-1:0] decoded_data;
      wire decoded_single;
      wire decoded_double;
      wire message_decode;
      wire background_decode;
      wire writeback;
      wire [SESSION_W-1:0] event_entry;
      wire event_push;

      assign message_decode = c18_valid_reg && c18_use_reg[table_index];
      assign background_decode = (background_state_reg == BACKGROUND_WAIT) && background_use_reg[table_index];

      // Write back a corrected word, or the re-encoded raw data of an
      // uncorrectable one so that it is reported once. Drop the write-back
      // when it meets an outcome read.
      assign writeback = (background_state_reg == BACKGROUND_CHECK) && background_use_reg[table_index] && (background_single_reg[table_index] || background_double_reg[table_index]) && !message_read;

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
          ram_en = (table_index == EXCH) ? message_exch : message_client;
        end else if (c20_valid_reg) begin
          ram_en   = c20_use_reg[table_index];
          ram_we   = 1'b1;
          ram_addr = c20_session_reg;
          ram_word = c20_stamp_reg[table_index];
        end else if (writeback) begin
          ram_en   = 1'b1;
          ram_we   = 1'b1;
          ram_addr = background_addr_reg;
          ram_word = background_data_reg[table_index];
        end else if (background_host_start) begin
          ram_en   = host_use_reg[table_index];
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

      // Register the decoded word, and the next number to stamp
      always @(posedge clk) begin
        if (message_decode) begin
          c19_data_reg[table_index] <= decoded_data;
        end
        if (c19_valid_reg) begin
          c20_stamp_reg[table_index] <= c19_use_reg[table_index] ? c19_data_reg[table_index] + 1'b1 : {`PTR_SEQ_W{1'b0}};
        end
        if (background_decode) begin
          background_data_reg[table_index]   <= decoded_data;
          background_single_reg[table_index] <= decoded_single;
          background_double_reg[table_index] <= decoded_double;
        end
      end

      // Queue the ECC result of every decoded read
      assign event_entry = message_decode ? c18_session_reg : background_addr_reg;
      assign event_push  = (message_decode || background_decode) && (decoded_single || decoded_double);

      ptr_fifo #(
          .WIDTH(EVENT_W),
          .DEPTH(4)
      ) u_events (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(event_push),
          .s_ready(event_ready[table_index]),
          .s_data({
            decoded_double,
            `PTR_FAULT_ONE_WORD,
            decoded_double ? `PTR_CAUSE_ECC_DOUBLE : `PTR_CAUSE_ECC_SINGLE,
            (table_index == EXCH) ? `PTR_TBL_EXCH_SEQ : `PTR_TBL_CLIENT_SEQ,
            {`PTR_ACCOUNT_W{1'b0}},
            {{(`PTR_FAULT_ENTRY_W - SESSION_W) {1'b0}}, event_entry}
          }),
          .m_valid(event_valid[table_index]),
          .m_ready(event_pop[table_index]),
          .m_data(event_data[table_index*EVENT_W+:EVENT_W]),
          .level(event_level[table_index*3+:3])
      );
    end
  endgenerate

  // Drain the event queues one event per cycle
  assign event_pop[EXCH]   = event_valid[EXCH];
  assign event_pop[CLIENT] = event_valid[CLIENT] && !event_valid[EXCH];

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
      init_addr_reg <= {SESSION_W{1'b0}};
      c18_valid_reg <= 1'b0;
      c19_valid_reg <= 1'b0;
      c20_valid_reg <= 1'b0;
      background_state_reg <= BACKGROUND_IDLE;
      background_host_reg <= 1'b0;
      scrub_addr_reg <= {SESSION_W{1'b0}};
      host_pending_reg <= 1'b0;
      host_rsp_valid_reg <= 1'b0;
      host_rsp_status_reg <= `PTR_HST_OK;
      host_rsp_word_reg <= {`PTR_WORD_W{1'b0}};
      fault_reg <= {`PTR_FAULT_W{1'b0}};
    end else begin
      // Sweep every entry to an encoded zero, which reads as number 1
      if (!init_done_reg) begin
        init_addr_reg <= init_addr_reg + 1'b1;
        if (init_addr_reg == LAST_SESSION) begin
          init_done_reg <= 1'b1;
        end
      end

      // Move the outcome through read, decode, increment and write
      c18_valid_reg <= message_read;
      c19_valid_reg <= c18_valid_reg;
      c20_valid_reg <= c19_valid_reg;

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
        host_rsp_status_reg <= |(background_double_reg & background_use_reg) ? `PTR_HST_ECC : `PTR_HST_OK;
        host_rsp_word_reg   <= |(background_double_reg & background_use_reg) ? {`PTR_WORD_W{1'b0}} : background_rsp_word;
      end

      // Send one queued fault event per cycle
      if (event_pop[EXCH]) begin
        fault_reg <= {1'b1, event_data[EXCH*EVENT_W+:EVENT_W]};
      end else if (event_pop[CLIENT]) begin
        fault_reg <= {1'b1, event_data[CLIENT*EVENT_W+:EVENT_W]};
      end else begin
        fault_reg <= {`PTR_FAULT_W{1'b0}};
      end
    end
  end

  // Carry the session and the tables used
  always @(posedge clk) begin
    if (message_read) begin
      c18_use_reg <= {message_client, message_exch};
      c18_session_reg <= message_session;
    end
    c19_use_reg <= c18_use_reg;
    c19_session_reg <= c18_session_reg;
    c20_use_reg <= c19_use_reg;
    c20_session_reg <= c19_session_reg;
  end

  // Latch the host request and the address of every background read
  always @(posedge clk) begin
    if (host_mine) begin
      host_write_reg <= (host_req_op == `PTR_HOP_WRITE);
      host_use_reg <= {host_client, host_exch};
      host_index_reg <= host_req_index[SESSION_W-1:0];
      host_stored_reg <= host_req_data[`PTR_WORD_W-1:0] - 1'b1;
    end
    if (background_read_start) begin
      background_use_reg  <= host_pending_reg ? host_use_reg : {TABLES{1'b1}};
      background_addr_reg <= host_pending_reg ? host_index_reg : scrub_addr_reg;
    end
  end

  assign exch_stamp = c20_stamp_reg[EXCH];
  assign client_stamp = c20_stamp_reg[CLIENT];
  assign host_rsp_valid = host_rsp_valid_reg;
  assign host_rsp_status = host_rsp_status_reg;
  assign host_rsp_data = {{(`PTR_HOST_DATA_W - `PTR_WORD_W) {1'b0}}, host_rsp_word_reg};
  assign fault = fault_reg;
  assign init_done = init_done_reg;

endmodule
