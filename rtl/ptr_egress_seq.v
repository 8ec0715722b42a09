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
    input  wire [        SESSION_W-1:0] message_account,
    input  wire                         message_account_ok,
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

  localparam EVENT_W = `PTR_FAULT_W - 1;
  localparam TABLES = 2;
  localparam EXCH = 0;
  localparam CLIENT = 1;
  localparam WORD_W = `PTR_WORD_W;

  // Outcome pipeline, c18 to c20
  reg c18_valid_reg;
  reg [TABLES-1:0] c18_use_reg;
  reg [SESSION_W-1:0] c18_session_reg;
  reg [SESSION_W-1:0] c18_account_reg;
  reg c18_account_ok_reg;
  reg c19_valid_reg;
  reg [TABLES-1:0] c19_use_reg;
  reg [`PTR_WORD_W-1:0] c19_data_reg[0:TABLES-1];
  reg c20_valid_reg;
  reg [TABLES-1:0] c20_use_reg;
  reg [`PTR_SEQ_W-1:0] c20_stamp_reg[0:TABLES-1];

  // Fault output
  reg [`PTR_FAULT_W-1:0] fault_reg;

  wire pipe_busy;
  wire message_read;
  wire [WORD_W-1:0] host_rsp_word;
  wire [TABLES*WORD_W-1:0] stamp_words;
  wire [TABLES-1:0] background_decode;
  wire [SESSION_W-1:0] background_session;

  // Background events are queued at decode, as outcome events are
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TABLES-1:0] background_check;
  wire [TABLES-1:0] background_single;
  wire [TABLES-1:0] background_double;
  /* verilator lint_on UNUSEDSIGNAL */

  // Table ports
  wire [TABLES-1:0] ram_enable;
  wire [TABLES-1:0] ram_write;
  wire [TABLES*SESSION_W-1:0] ram_address;
  wire [TABLES*WORD_W-1:0] ram_word;
  wire [TABLES*WORD_W-1:0] decoded_data;
  wire [TABLES-1:0] decoded_single;
  wire [TABLES-1:0] decoded_double;
  wire [TABLES-1:0] decoded_repeat;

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

  // Keep background ops out of the outcome read-modify-write, c17 to c20
  assign message_read = message_valid && message_in_range && (message_exch || message_client);
  assign pipe_busy = message_valid || c18_valid_reg || c19_valid_reg || c20_valid_reg;

  ptr_seq_engine #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .SESSION_W(SESSION_W),
      .TABLES(TABLES),
      .TABLE_CODES({`PTR_TBL_CLIENT_SEQ, `PTR_TBL_EXCH_SEQ})
  ) u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .message_read(message_read),
      .message_read_use({message_client, message_exch}),
      .message_session(message_session),
      .message_write(c20_valid_reg),
      .message_write_use(c20_use_reg),
      .message_write_word(stamp_words),
      .background_allow(!pipe_busy),
      .host_req_valid(host_req_valid),
      .host_req_table(host_req_table),
      .host_req_op(host_req_op),
      .host_req_index(host_req_index),
      .host_req_word(host_req_data[WORD_W-1:0]),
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
      .init_done(init_done)
  );

  genvar table_index;
  generate
    for (table_index = 0; table_index < TABLES; table_index = table_index + 1) begin : g_table
      wire [`PTR_CODE_W-1:0] ram_wdata;
      wire [`PTR_CODE_W-1:0] ram_rdata;
      wire message_decode;
      wire [SESSION_W-1:0] event_entry;
      wire event_owned;
      wire [SESSION_W-1:0] event_account;
      wire event_global;
      wire event_push;

      ptr_secded_enc u_enc (
          .data(ram_word[table_index*WORD_W+:WORD_W]),
          .code(ram_wdata)
      );

      ptr_ram #(
          .DEPTH(NUM_SESSIONS),
          .WIDTH(`PTR_CODE_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_enable[table_index]),
          .we   (ram_write[table_index]),
          .addr (ram_address[table_index*SESSION_W+:SESSION_W]),
          .wdata(ram_wdata),
          .rdata(ram_rdata)
      );

      ptr_secded_dec u_dec (
          .code(ram_rdata),
          .data(decoded_data[table_index*WORD_W+:WORD_W]),
          .single_error(decoded_single[table_index]),
          .double_error(decoded_double[table_index])
      );

      // Register the decoded word, and the next number to stamp
      assign message_decode = c18_valid_reg && c18_use_reg[table_index];

      always @(posedge clk) begin
        if (message_decode) begin
          c19_data_reg[table_index] <= decoded_data[table_index*WORD_W+:WORD_W];
        end
        if (c19_valid_reg) begin
          c20_stamp_reg[table_index] <= c19_use_reg[table_index] ? c19_data_reg[table_index] + 1'b1 : {`PTR_SEQ_W{1'b0}};
        end
      end

      assign stamp_words[table_index*WORD_W+:WORD_W] = c20_stamp_reg[table_index];

      // Queue the ECC result of every decoded read. An uncorrectable entry
      // read for an outcome belongs to the outcome's account when it is
      // known, and one found by a scrub or host read to the global scope.
      assign event_entry = message_decode ? c18_session_reg : background_session;
      assign event_owned = message_decode && c18_account_ok_reg;
      assign event_account = event_owned ? c18_account_reg : {SESSION_W{1'b0}};
      assign event_global = decoded_double[table_index] && !event_owned;
      assign event_push  = (message_decode || background_decode[table_index]) && !decoded_repeat[table_index] && (decoded_single[table_index] || decoded_double[table_index]);

      ptr_fifo #(
          .WIDTH(EVENT_W),
          .DEPTH(4)
      ) u_events (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(event_push),
          .s_ready(event_ready[table_index]),
          .s_data({
            event_global,
            `PTR_FAULT_ONE_WORD,
            decoded_double[table_index] ? `PTR_CAUSE_ECC_DOUBLE : `PTR_CAUSE_ECC_SINGLE,
            (table_index == EXCH) ? `PTR_TBL_EXCH_SEQ : `PTR_TBL_CLIENT_SEQ,
            {{(`PTR_ACCOUNT_W - SESSION_W) {1'b0}}, event_account},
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
      c18_valid_reg <= 1'b0;
      c19_valid_reg <= 1'b0;
      c20_valid_reg <= 1'b0;
      fault_reg <= {`PTR_FAULT_W{1'b0}};
    end else begin
      // Move the outcome through read, decode, increment and write
      c18_valid_reg <= message_read;
      c19_valid_reg <= c18_valid_reg;
      c20_valid_reg <= c19_valid_reg;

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
      c18_account_reg <= message_account;
      c18_account_ok_reg <= message_account_ok;
    end
    c19_use_reg <= c18_use_reg;
    c20_use_reg <= c19_use_reg;
  end

  assign exch_stamp = c20_stamp_reg[EXCH];
  assign client_stamp = c20_stamp_reg[CLIENT];
  assign host_rsp_data = {{(`PTR_HOST_DATA_W - `PTR_WORD_W) {1'b0}}, host_rsp_word};
  assign fault = fault_reg;

endmodule
