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
    // Owner of the entry, from the session entry, with the result
    input  wire [        SESSION_W-1:0] message_account,
    input  wire                         message_account_ok,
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

  // Order stream access
  reg message_decode_reg;
  reg message_check_reg;
  reg [SESSION_W-1:0] message_addr_reg;
  reg [`PTR_WORD_W-1:0] message_stored_reg;
  reg message_single_reg;
  reg message_double_reg;
  reg message_repeat_reg;

  // Fault event
  reg fault_valid_reg;
  reg fault_global_reg;
  reg [`PTR_CAUSE_W-1:0] fault_cause_reg;
  reg [SESSION_W-1:0] fault_account_reg;
  reg [SESSION_W-1:0] fault_entry_reg;

  wire [`PTR_WORD_W-1:0] host_rsp_word;
  wire background_allow;
  wire background_check;
  wire background_single;
  wire background_double;
  wire [SESSION_W-1:0] background_session;
  wire decoded_repeat;

  // Background events are raised from the checked result only
  /* verilator lint_off UNUSEDSIGNAL */
  wire background_decode;
  /* verilator lint_on UNUSEDSIGNAL */

  // RAM port
  wire ram_en;
  wire ram_we;
  wire [SESSION_W-1:0] ram_addr;
  wire [`PTR_WORD_W-1:0] ram_word;
  wire [`PTR_CODE_W-1:0] ram_wdata;
  wire [`PTR_CODE_W-1:0] ram_rdata;
  wire [`PTR_WORD_W-1:0] decoded_data;
  wire decoded_single;
  wire decoded_double;

  // Start background ops on odd cycles clear of the order stream's writes
  assign background_allow = phase && !hold_background && !message_read && !message_write;

  ptr_seq_engine #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .SESSION_W(SESSION_W),
      .TABLES(1),
      .TABLE_CODES(`PTR_TBL_IN_SEQ)
  ) u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .message_read(message_read),
      .message_read_use(1'b1),
      .message_session(message_session),
      .message_write(message_write),
      .message_write_use(1'b1),
      .message_write_word(message_write_data),
      .background_allow(background_allow),
      .host_req_valid(host_req_valid),
      .host_req_table(host_req_table),
      .host_req_op(host_req_op),
      .host_req_index(host_req_index),
      .host_req_word(host_req_data[`PTR_WORD_W-1:0]),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp_status(host_rsp_status),
      .host_rsp_word(host_rsp_word),
      .ram_enable(ram_en),
      .ram_write(ram_we),
      .ram_address(ram_addr),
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
      message_decode_reg <= 1'b0;
      message_check_reg <= 1'b0;
      fault_valid_reg <= 1'b0;
      fault_global_reg <= 1'b0;
      fault_cause_reg <= `PTR_CAUSE_NONE;
      fault_account_reg <= {SESSION_W{1'b0}};
      fault_entry_reg <= {SESSION_W{1'b0}};
    end else begin
      message_decode_reg <= message_read;
      message_check_reg <= message_decode_reg;

      // Report an order stream read once its session entry is known. An
      // uncorrectable entry belongs to the session's account, and to the
      // global scope when that account is unknown. Order stream results come
      // in even cycles and background results in odd ones, so they never
      // meet.
      fault_valid_reg <= 1'b0;
      if (message_check_reg && !message_repeat_reg && (message_single_reg || message_double_reg)) begin
        fault_valid_reg   <= 1'b1;
        fault_global_reg  <= message_double_reg && !message_account_ok;
        fault_cause_reg   <= message_double_reg ? `PTR_CAUSE_ECC_DOUBLE : `PTR_CAUSE_ECC_SINGLE;
        fault_account_reg <= message_account_ok ? message_account : {SESSION_W{1'b0}};
        fault_entry_reg   <= message_addr_reg;
      end else if (background_check && (background_single || background_double)) begin
        fault_valid_reg   <= 1'b1;
        fault_global_reg  <= background_double;
        fault_cause_reg   <= background_double ? `PTR_CAUSE_ECC_DOUBLE : `PTR_CAUSE_ECC_SINGLE;
        fault_account_reg <= {SESSION_W{1'b0}};
        fault_entry_reg   <= background_session;
      end
    end
  end

  // Hold the entry and the decoded word of each order stream read
  always @(posedge clk) begin
    if (message_read) begin
      message_addr_reg <= message_session;
    end
    if (message_decode_reg) begin
      message_stored_reg <= decoded_data;
      message_single_reg <= decoded_single;
      message_double_reg <= decoded_double;
      message_repeat_reg <= decoded_repeat;
    end
  end

  assign message_stored = message_stored_reg;
  assign message_single = message_single_reg;
  assign message_double = message_double_reg;
  assign host_rsp_data = {{(`PTR_HOST_DATA_W - `PTR_WORD_W) {1'b0}}, host_rsp_word};
  assign fault = {
    fault_valid_reg,
    fault_global_reg,
    `PTR_FAULT_ONE_WORD,
    fault_cause_reg,
    `PTR_TBL_IN_SEQ,
    {{(`PTR_ACCOUNT_W - SESSION_W) {1'b0}}, fault_account_reg},
    {{(`PTR_FAULT_ENTRY_W - SESSION_W) {1'b0}}, fault_entry_reg}
  };

endmodule
