// Reference tables: session, instrument, account limits

`include "ptr_defs.vh"

module ptr_ref #(
    parameter NUM_SESSIONS = 1024,
    parameter NUM_INSTRUMENTS = 16384,
    parameter SESSION_W = $clog2(NUM_SESSIONS),
    parameter INSTR_W = $clog2(NUM_INSTRUMENTS)
) (
    input wire clk,
    input wire rst_n,
    // Order-stream lookups: session at c1, instrument at c3
    input wire slot_valid,
    input wire slot_gen,
    input wire [`PTR_RAW_SESSION_W-1:0] fld_session,
    input wire [31:0] fld_instrument,
    // Session entry, c4
    output wire ses_valid,
    output wire [SESSION_W-1:0] ses_account,
    output wire ses_enabled,
    output wire [31:0] ses_interval,
    output wire [7:0] ses_burst,
    output wire ses_error,
    output wire ses_account_ok,
    // Instrument and account entries, c7
    output wire lim_valid,
    output wire ins_in_range,
    output wire ins_enabled,
    output wire ins_restricted,
    output wire [`PTR_PRICE_W-1:0] ins_band_low,
    output wire [`PTR_PRICE_W-1:0] ins_band_high,
    output wire [`PTR_QTY_W-1:0] ins_max_qty,
    output wire ins_error,
    output wire [`PTR_NOTIONAL_W-1:0] acc_credit_buy,
    output wire [`PTR_NOTIONAL_W-1:0] acc_credit_sell,
    output wire [`PTR_NOTIONAL_W-1:0] acc_max_notional,
    output wire [`PTR_QTY_W-1:0] acc_max_long,
    output wire [`PTR_QTY_W-1:0] acc_max_short,
    output wire acc_error,
    // Feedback session lookup, response three cycles after request
    input wire fbs_req_valid,
    input wire [`PTR_RAW_SESSION_W-1:0] fbs_session,
    output wire fbs_rsp_valid,
    output wire [SESSION_W-1:0] fbs_account,
    output wire fbs_enabled,
    output wire fbs_error,
    // Bank status
    output wire active_bank,
    // Host table access
    input wire host_req_valid,
    input wire [`PTR_TBL_W-1:0] host_req_table,
    input wire [`PTR_HOP_W-1:0] host_req_op,
    input wire [`PTR_HOST_INDEX_W-1:0] host_req_index,
    // Only bit 0, the bank of a read, means anything to these tables.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`PTR_HOST_KEY_W-1:0] host_req_key,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`PTR_HOST_DATA_W-1:0] host_req_data,
    output wire host_rsp_valid,
    output wire [`PTR_HST_W-1:0] host_rsp_status,
    output wire [`PTR_HOST_DATA_W-1:0] host_rsp_data,
    // Faults and init
    output wire [`PTR_FAULT_W-1:0] fault,
    output wire init_done
);

  localparam WORD_W = `PTR_WORD_W;
  localparam SESSION_WORDS = 2;
  localparam INSTRUMENT_WORDS = 4;
  localparam ACCOUNT_WORDS = 8;
  localparam FAULT_DATA_W = `PTR_FAULT_W - 1;
  localparam SOURCES = 6;
  localparam TABLES = 3;
  localparam [31:0] SESSION_COUNT_VALUE = NUM_SESSIONS;
  localparam [31:0] INSTRUMENT_COUNT = NUM_INSTRUMENTS;
  localparam [`PTR_RAW_SESSION_W-1:0] SESSION_COUNT = SESSION_COUNT_VALUE[`PTR_RAW_SESSION_W-1:0];
  localparam [`PTR_HOST_INDEX_W-1:0] SESSION_INDEX_COUNT =
      SESSION_COUNT_VALUE[`PTR_HOST_INDEX_W-1:0];
  localparam [`PTR_HOST_INDEX_W-1:0] INSTRUMENT_INDEX_COUNT =
      INSTRUMENT_COUNT[`PTR_HOST_INDEX_W-1:0];

  // Host sequencer states
  localparam [2:0] HOST_IDLE = 3'd0;
  localparam [2:0] HOST_HOLD = 3'd1;
  localparam [2:0] HOST_TABLE = 3'd2;
  localparam [2:0] HOST_DRAIN = 3'd3;
  localparam [2:0] HOST_COPY = 3'd4;

  // Table slots, numbered like their table codes
  localparam T_SESSION = 0;
  localparam T_INSTRUMENT = 1;
  localparam T_ACCOUNT = 2;

  // Bank state
  reg active_bank_reg;

  // Order-stream lookup pipeline
  reg message_c2_reg;
  reg message_c3_reg;
  reg message_c4_reg;
  reg message_c5_reg;
  reg message_c6_reg;
  reg session_read_c2_reg;
  reg session_read_c3_reg;
  reg bank_c2_reg;
  reg bank_c3_reg;
  reg bank_c4_reg;
  reg instrument_read_c4_reg;
  reg instrument_read_c5_reg;
  reg account_read_c4_reg;
  reg account_read_c5_reg;
  reg account_read_c6_reg;

  // Session answer, c4
  reg ses_valid_reg;
  reg [SESSION_W-1:0] ses_account_reg;
  reg ses_enabled_reg;
  reg [31:0] ses_interval_reg;
  reg [7:0] ses_burst_reg;
  reg ses_error_reg;
  reg ses_account_ok_reg;

  // Instrument answer, c6
  reg ins_in_range_c6_reg;
  reg ins_enabled_c6_reg;
  reg ins_restricted_c6_reg;
  reg [`PTR_PRICE_W-1:0] ins_band_low_c6_reg;
  reg [`PTR_PRICE_W-1:0] ins_band_high_c6_reg;
  reg [`PTR_QTY_W-1:0] ins_max_qty_c6_reg;
  reg ins_error_c6_reg;

  // Limit answer, c7
  reg lim_valid_reg;
  reg ins_in_range_reg;
  reg ins_enabled_reg;
  reg ins_restricted_reg;
  reg [`PTR_PRICE_W-1:0] ins_band_low_reg;
  reg [`PTR_PRICE_W-1:0] ins_band_high_reg;
  reg [`PTR_QTY_W-1:0] ins_max_qty_reg;
  reg ins_error_reg;
  reg [`PTR_NOTIONAL_W-1:0] acc_credit_buy_reg;
  reg [`PTR_NOTIONAL_W-1:0] acc_credit_sell_reg;
  reg [`PTR_NOTIONAL_W-1:0] acc_max_notional_reg;
  reg [`PTR_QTY_W-1:0] acc_max_long_reg;
  reg [`PTR_QTY_W-1:0] acc_max_short_reg;
  reg acc_error_reg;

  // Feedback lookup pipeline
  reg feedback_c2_reg;
  reg feedback_c3_reg;
  reg feedback_read_c2_reg;
  reg feedback_read_c3_reg;
  reg feedback_lost_c2_reg;
  reg feedback_lost_c3_reg;
  reg fbs_rsp_valid_reg;
  reg [SESSION_W-1:0] fbs_account_reg;
  reg fbs_enabled_reg;
  reg fbs_error_reg;

  // Host sequencer
  reg [2:0] host_state_reg;
  reg [2:0] host_state_next;
  reg [`PTR_TBL_W-1:0] request_table_reg;
  reg [`PTR_HOP_W-1:0] request_op_reg;
  reg [`PTR_HOST_INDEX_W-1:0] request_index_reg;
  reg request_key_bank_reg;
  reg [`PTR_HOST_DATA_W-1:0] request_data_reg;
  reg request_bank_reg;
  reg host_sent_reg;
  reg copy_start_reg;
  reg [TABLES-1:0] copy_seen_reg;
  reg host_rsp_valid_reg;
  reg [`PTR_HST_W-1:0] host_rsp_status_reg;
  reg [`PTR_HOST_DATA_W-1:0] host_rsp_data_reg;
  reg respond;
  reg [`PTR_HST_W-1:0] respond_status;
  reg flip;

  // Fault merge
  reg [`PTR_FAULT_W-1:0] fault_reg;
  reg [SOURCES-1:0] source_grant;
  reg [FAULT_DATA_W-1:0] granted_fault;

  wire message;
  wire session_in_range;
  wire order_lookup;
  wire feedback_in_range;
  wire feedback_lookup;
  wire feedback_lost;
  wire instrument_in_range;
  wire old_bank_busy;

  // Table lookups
  wire session_lookup;
  wire session_lookup_bank;
  wire [SESSION_W-1:0] session_lookup_index;
  wire instrument_lookup;
  wire instrument_lookup_bank;
  wire [INSTR_W-1:0] instrument_lookup_index;
  wire account_lookup;
  wire account_lookup_bank;
  wire [SESSION_W-1:0] account_lookup_index;

  // Table answers
  // Reserved bits of the first session and instrument words are stored but
  // not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SESSION_WORDS*WORD_W-1:0] session_data;
  wire session_error;
  wire [WORD_W-1:0] session_word0;
  wire [WORD_W-1:0] session_word1;
  wire session_account_ok;
  wire session_enabled;
  wire [INSTRUMENT_WORDS*WORD_W-1:0] instrument_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire instrument_error;
  wire [ACCOUNT_WORDS*WORD_W-1:0] account_data;
  wire account_error;

  // Table control and status
  wire [TABLES-1:0] table_init_done;
  wire init_done_all;
  wire [TABLES-1:0] table_host_valid;
  wire [TABLES-1:0] table_host_ready;
  wire [TABLES-1:0] table_host_done;
  wire [TABLES-1:0] table_host_error;
  wire [SESSION_WORDS*WORD_W-1:0] session_host_rdata;
  wire [INSTRUMENT_WORDS*WORD_W-1:0] instrument_host_rdata;
  wire [ACCOUNT_WORDS*WORD_W-1:0] account_host_rdata;
  wire [TABLES-1:0] table_copy_done;
  wire host_write;

  // Table write ports, copy and scrub progress and lost faults. Only the bound
  // checker and tests read these.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TABLES-1:0] table_copy_busy;
  wire [TABLES-1:0] table_write_valid;
  wire [TABLES-1:0] table_write_bank;
  wire [SESSION_W-1:0] session_write_index;
  wire [INSTR_W-1:0] instrument_write_index;
  wire [SESSION_W-1:0] account_write_index;
  wire [2*TABLES-1:0] table_write_kind;
  wire [TABLES-1:0] table_scrub_wrap;
  wire [TABLES-1:0] table_fault_lost;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fault sources, lookups first
  wire [SOURCES-1:0] source_valid;
  wire [SOURCES*FAULT_DATA_W-1:0] source_data;

  // Host decision
  wire host_owned;
  wire host_take;
  wire decide_held;
  wire decide;
  wire [`PTR_TBL_W-1:0] decide_table;
  wire [`PTR_HOP_W-1:0] decide_op;
  wire [`PTR_HOST_INDEX_W-1:0] decide_index;
  wire decide_key_bank;
  wire decide_access;
  wire decide_index_ok;
  wire [TABLES-1:0] request_select;

  // Start the session read at c1, or a feedback read in its own cycle
  assign message = slot_valid && !slot_gen;
  assign session_in_range = (fld_session < SESSION_COUNT);
  assign order_lookup = message && session_in_range;
  assign feedback_in_range = (fbs_session < SESSION_COUNT);

  // The order stream owns odd cycles and feedback even ones, so they never
  // meet. If they did, the order read wins and the feedback answer is an
  // error, which drops the frame rather than trusting the wrong entry.
  assign feedback_lookup = fbs_req_valid && feedback_in_range && !order_lookup;
  assign feedback_lost = fbs_req_valid && feedback_in_range && order_lookup;

  assign session_lookup = order_lookup || feedback_lookup;
  assign session_lookup_bank = active_bank_reg;
  assign session_lookup_index = order_lookup ? fld_session[SESSION_W-1:0] :
      fbs_session[SESSION_W-1:0];

  // Carry the message and its bank to c6
  always @(posedge clk) begin
    if (!rst_n) begin
      message_c2_reg <= 1'b0;
      message_c3_reg <= 1'b0;
      message_c4_reg <= 1'b0;
      message_c5_reg <= 1'b0;
      message_c6_reg <= 1'b0;
      session_read_c2_reg <= 1'b0;
      session_read_c3_reg <= 1'b0;
      instrument_read_c4_reg <= 1'b0;
      instrument_read_c5_reg <= 1'b0;
      account_read_c4_reg <= 1'b0;
      account_read_c5_reg <= 1'b0;
      account_read_c6_reg <= 1'b0;
      feedback_c2_reg <= 1'b0;
      feedback_c3_reg <= 1'b0;
      feedback_read_c2_reg <= 1'b0;
      feedback_read_c3_reg <= 1'b0;
      feedback_lost_c2_reg <= 1'b0;
      feedback_lost_c3_reg <= 1'b0;
    end else begin
      message_c2_reg <= message;
      message_c3_reg <= message_c2_reg;
      message_c4_reg <= message_c3_reg;
      message_c5_reg <= message_c4_reg;
      message_c6_reg <= message_c5_reg;
      session_read_c2_reg <= order_lookup;
      session_read_c3_reg <= session_read_c2_reg;
      instrument_read_c4_reg <= instrument_lookup;
      instrument_read_c5_reg <= instrument_read_c4_reg;
      account_read_c4_reg <= message_c3_reg && session_read_c3_reg && !session_error && session_account_ok;
      account_read_c5_reg <= account_read_c4_reg;
      account_read_c6_reg <= account_read_c5_reg;
      feedback_c2_reg <= fbs_req_valid;
      feedback_c3_reg <= feedback_c2_reg;
      feedback_read_c2_reg <= feedback_lookup;
      feedback_read_c3_reg <= feedback_read_c2_reg;
      feedback_lost_c2_reg <= feedback_lost;
      feedback_lost_c3_reg <= feedback_lost_c2_reg;
    end
  end

  // Latch the bank at c1
  always @(posedge clk) begin
    bank_c2_reg <= active_bank_reg;
    bank_c3_reg <= bank_c2_reg;
    bank_c4_reg <= bank_c3_reg;
  end

  // Unpack the session entry at c3
  assign session_word0 = session_data[0*WORD_W+:WORD_W];
  assign session_word1 = session_data[1*WORD_W+:WORD_W];
  assign session_account_ok = (session_word0[15:0] < SESSION_COUNT);
  assign session_enabled = !session_error && session_word0[16] && session_account_ok;

  // Answer the order stream at c4
  always @(posedge clk) begin
    if (!rst_n) begin
      ses_valid_reg <= 1'b0;
    end else begin
      ses_valid_reg <= message_c3_reg;
    end
  end

  always @(posedge clk) begin
    if (message_c3_reg) begin
      ses_account_reg <= session_read_c3_reg ? session_word0[SESSION_W-1:0] : {SESSION_W{1'b0}};
      ses_enabled_reg <= session_read_c3_reg && session_enabled;
      ses_interval_reg <= session_read_c3_reg ? session_word1 : {WORD_W{1'b0}};
      ses_burst_reg <= session_read_c3_reg ? session_word0[31:24] : 8'd0;
      ses_error_reg <= session_read_c3_reg && session_error;
      ses_account_ok_reg <= session_read_c3_reg && !session_error && session_account_ok;
    end
  end

  // Answer the feedback stream three cycles after its request
  always @(posedge clk) begin
    if (!rst_n) begin
      fbs_rsp_valid_reg <= 1'b0;
    end else begin
      fbs_rsp_valid_reg <= feedback_c3_reg;
    end
  end

  always @(posedge clk) begin
    if (feedback_c3_reg) begin
      fbs_account_reg <= feedback_read_c3_reg ? session_word0[SESSION_W-1:0] : {SESSION_W{1'b0}};
      fbs_enabled_reg <= feedback_read_c3_reg && session_enabled;
      fbs_error_reg   <= (feedback_read_c3_reg && session_error) || feedback_lost_c3_reg;
    end
  end

  // Start the instrument read at c3
  assign instrument_in_range = (fld_instrument < INSTRUMENT_COUNT);
  assign instrument_lookup = message_c3_reg && instrument_in_range;
  assign instrument_lookup_bank = bank_c3_reg;
  assign instrument_lookup_index = fld_instrument[INSTR_W-1:0];

  // Start the account read at c4
  assign account_lookup = account_read_c4_reg;
  assign account_lookup_bank = bank_c4_reg;
  assign account_lookup_index = ses_account_reg;

  // Unpack the instrument entry at c5
  always @(posedge clk) begin
    if (message_c5_reg) begin
      ins_in_range_c6_reg <= instrument_read_c5_reg;
      ins_enabled_c6_reg <= instrument_read_c5_reg && !instrument_error && instrument_data[0];
      ins_restricted_c6_reg <= instrument_read_c5_reg && instrument_data[1];
      ins_band_low_c6_reg <= instrument_read_c5_reg ? instrument_data[1*WORD_W+:WORD_W] :
          {WORD_W{1'b0}};
      ins_band_high_c6_reg <= instrument_read_c5_reg ? instrument_data[2*WORD_W+:WORD_W] :
          {WORD_W{1'b0}};
      ins_max_qty_c6_reg <= instrument_read_c5_reg ? instrument_data[3*WORD_W+:WORD_W] :
          {WORD_W{1'b0}};
      ins_error_c6_reg <= instrument_read_c5_reg && instrument_error;
    end
  end

  // Answer the limits at c7
  always @(posedge clk) begin
    if (!rst_n) begin
      lim_valid_reg <= 1'b0;
    end else begin
      lim_valid_reg <= message_c6_reg;
    end
  end

  always @(posedge clk) begin
    if (message_c6_reg) begin
      ins_in_range_reg <= ins_in_range_c6_reg;
      ins_enabled_reg <= ins_enabled_c6_reg;
      ins_restricted_reg <= ins_restricted_c6_reg;
      ins_band_low_reg <= ins_band_low_c6_reg;
      ins_band_high_reg <= ins_band_high_c6_reg;
      ins_max_qty_reg <= ins_max_qty_c6_reg;
      ins_error_reg <= ins_error_c6_reg;
      acc_credit_buy_reg <= account_read_c6_reg ? account_data[0*WORD_W+:2*WORD_W] :
          {2 * WORD_W{1'b0}};
      acc_credit_sell_reg <= account_read_c6_reg ? account_data[2*WORD_W+:2*WORD_W] :
          {2 * WORD_W{1'b0}};
      acc_max_notional_reg <= account_read_c6_reg ? account_data[4*WORD_W+:2*WORD_W] :
          {2 * WORD_W{1'b0}};
      acc_max_long_reg <= account_read_c6_reg ? account_data[6*WORD_W+:WORD_W] : {WORD_W{1'b0}};
      acc_max_short_reg <= account_read_c6_reg ? account_data[7*WORD_W+:WORD_W] : {WORD_W{1'b0}};
      acc_error_reg <= account_read_c6_reg && account_error;
    end
  end

  // Session table
  ptr_ref_table #(
      .TABLE(`PTR_TBL_SESSION),
      .DEPTH(NUM_SESSIONS),
      .WORDS(SESSION_WORDS)
  ) u_session (
      .clk(clk),
      .rst_n(rst_n),
      .run(init_done_all),
      .init_done(table_init_done[T_SESSION]),
      .lookup_valid(session_lookup),
      .lookup_bank(session_lookup_bank),
      .lookup_index(session_lookup_index),
      .lookup_data(session_data),
      .lookup_error(session_error),
      .host_valid(table_host_valid[T_SESSION]),
      .host_ready(table_host_ready[T_SESSION]),
      .host_write(host_write),
      .host_bank(request_bank_reg),
      .host_index(request_index_reg[SESSION_W-1:0]),
      .host_data(request_data_reg[SESSION_WORDS*WORD_W-1:0]),
      .host_done(table_host_done[T_SESSION]),
      .host_error(table_host_error[T_SESSION]),
      .host_rdata(session_host_rdata),
      .copy_start(copy_start_reg),
      .copy_bank(active_bank_reg),
      .copy_busy(table_copy_busy[T_SESSION]),
      .copy_done(table_copy_done[T_SESSION]),
      .lookup_fault_valid(source_valid[0]),
      .lookup_fault_ready(source_grant[0]),
      .lookup_fault_data(source_data[0*FAULT_DATA_W+:FAULT_DATA_W]),
      .check_fault_valid(source_valid[3]),
      .check_fault_ready(source_grant[3]),
      .check_fault_data(source_data[3*FAULT_DATA_W+:FAULT_DATA_W]),
      .write_valid(table_write_valid[T_SESSION]),
      .write_bank(table_write_bank[T_SESSION]),
      .write_index(session_write_index),
      .write_kind(table_write_kind[2*T_SESSION+:2]),
      .scrub_wrap(table_scrub_wrap[T_SESSION]),
      .fault_lost(table_fault_lost[T_SESSION])
  );

  // Instrument table
  ptr_ref_table #(
      .TABLE(`PTR_TBL_INSTRUMENT),
      .DEPTH(NUM_INSTRUMENTS),
      .WORDS(INSTRUMENT_WORDS)
  ) u_instrument (
      .clk(clk),
      .rst_n(rst_n),
      .run(init_done_all),
      .init_done(table_init_done[T_INSTRUMENT]),
      .lookup_valid(instrument_lookup),
      .lookup_bank(instrument_lookup_bank),
      .lookup_index(instrument_lookup_index),
      .lookup_data(instrument_data),
      .lookup_error(instrument_error),
      .host_valid(table_host_valid[T_INSTRUMENT]),
      .host_ready(table_host_ready[T_INSTRUMENT]),
      .host_write(host_write),
      .host_bank(request_bank_reg),
      .host_index(request_index_reg[INSTR_W-1:0]),
      .host_data(request_data_reg[INSTRUMENT_WORDS*WORD_W-1:0]),
      .host_done(table_host_done[T_INSTRUMENT]),
      .host_error(table_host_error[T_INSTRUMENT]),
      .host_rdata(instrument_host_rdata),
      .copy_start(copy_start_reg),
      .copy_bank(active_bank_reg),
      .copy_busy(table_copy_busy[T_INSTRUMENT]),
      .copy_done(table_copy_done[T_INSTRUMENT]),
      .lookup_fault_valid(source_valid[1]),
      .lookup_fault_ready(source_grant[1]),
      .lookup_fault_data(source_data[1*FAULT_DATA_W+:FAULT_DATA_W]),
      .check_fault_valid(source_valid[4]),
      .check_fault_ready(source_grant[4]),
      .check_fault_data(source_data[4*FAULT_DATA_W+:FAULT_DATA_W]),
      .write_valid(table_write_valid[T_INSTRUMENT]),
      .write_bank(table_write_bank[T_INSTRUMENT]),
      .write_index(instrument_write_index),
      .write_kind(table_write_kind[2*T_INSTRUMENT+:2]),
      .scrub_wrap(table_scrub_wrap[T_INSTRUMENT]),
      .fault_lost(table_fault_lost[T_INSTRUMENT])
  );

  // Account limit table
  ptr_ref_table #(
      .TABLE(`PTR_TBL_ACCOUNT),
      .DEPTH(NUM_SESSIONS),
      .WORDS(ACCOUNT_WORDS)
  ) u_account (
      .clk(clk),
      .rst_n(rst_n),
      .run(init_done_all),
      .init_done(table_init_done[T_ACCOUNT]),
      .lookup_valid(account_lookup),
      .lookup_bank(account_lookup_bank),
      .lookup_index(account_lookup_index),
      .lookup_data(account_data),
      .lookup_error(account_error),
      .host_valid(table_host_valid[T_ACCOUNT]),
      .host_ready(table_host_ready[T_ACCOUNT]),
      .host_write(host_write),
      .host_bank(request_bank_reg),
      .host_index(request_index_reg[SESSION_W-1:0]),
      .host_data(request_data_reg[ACCOUNT_WORDS*WORD_W-1:0]),
      .host_done(table_host_done[T_ACCOUNT]),
      .host_error(table_host_error[T_ACCOUNT]),
      .host_rdata(account_host_rdata),
      .copy_start(copy_start_reg),
      .copy_bank(active_bank_reg),
      .copy_busy(table_copy_busy[T_ACCOUNT]),
      .copy_done(table_copy_done[T_ACCOUNT]),
      .lookup_fault_valid(source_valid[2]),
      .lookup_fault_ready(source_grant[2]),
      .lookup_fault_data(source_data[2*FAULT_DATA_W+:FAULT_DATA_W]),
      .check_fault_valid(source_valid[5]),
      .check_fault_ready(source_grant[5]),
      .check_fault_data(source_data[5*FAULT_DATA_W+:FAULT_DATA_W]),
      .write_valid(table_write_valid[T_ACCOUNT]),
      .write_bank(table_write_bank[T_ACCOUNT]),
      .write_index(account_write_index),
      .write_kind(table_write_kind[2*T_ACCOUNT+:2]),
      .scrub_wrap(table_scrub_wrap[T_ACCOUNT]),
      .fault_lost(table_fault_lost[T_ACCOUNT])
  );

  assign init_done_all = &table_init_done;

  // Take a host request for one of the three tables
  assign host_owned = (host_req_table == `PTR_TBL_SESSION) ||
      (host_req_table == `PTR_TBL_INSTRUMENT) || (host_req_table == `PTR_TBL_ACCOUNT);
  assign host_take = host_req_valid && host_owned && (host_state_reg == HOST_IDLE);

  // Decide on the incoming request, or on the held one once init is done
  assign decide_held = (host_state_reg == HOST_HOLD);
  assign decide = init_done_all && (host_take || decide_held);
  assign decide_table = decide_held ? request_table_reg : host_req_table;
  assign decide_op = decide_held ? request_op_reg : host_req_op;
  assign decide_index = decide_held ? request_index_reg : host_req_index;
  assign decide_key_bank = decide_held ? request_key_bank_reg : host_req_key[0];
  assign decide_access = (decide_op == `PTR_HOP_READ) || (decide_op == `PTR_HOP_WRITE);
  assign decide_index_ok = (decide_table == `PTR_TBL_INSTRUMENT) ?
      (decide_index < INSTRUMENT_INDEX_COUNT) : (decide_index < SESSION_INDEX_COUNT);

  // Step the host sequencer
  always @(*) begin
    host_state_next = host_state_reg;
    respond = 1'b0;
    respond_status = `PTR_HST_OK;
    flip = 1'b0;

    case (host_state_reg)
      HOST_IDLE, HOST_HOLD: begin
        if (host_take && !init_done_all) begin
          host_state_next = HOST_HOLD;
        end else if (decide) begin
          if (decide_op == `PTR_HOP_SWAP) begin
            flip = 1'b1;
            host_state_next = HOST_DRAIN;
          end else if (!decide_access) begin
            respond = 1'b1;
            respond_status = `PTR_HST_BAD_COMMAND;
            host_state_next = HOST_IDLE;
          end else if (!decide_index_ok) begin
            respond = 1'b1;
            respond_status = `PTR_HST_BAD_INDEX;
            host_state_next = HOST_IDLE;
          end else begin
            host_state_next = HOST_TABLE;
          end
        end
      end
      HOST_TABLE: begin
        if (|(table_host_done & request_select)) begin
          respond = 1'b1;
          respond_status = |(table_host_error & request_select) ? `PTR_HST_ECC : `PTR_HST_OK;
          host_state_next = HOST_IDLE;
        end
      end
      HOST_DRAIN: begin
        if (!old_bank_busy) begin
          host_state_next = HOST_COPY;
        end
      end
      HOST_COPY: begin
        if (&copy_seen_reg) begin
          respond = 1'b1;
          host_state_next = HOST_IDLE;
        end
      end
      default: begin
        host_state_next = HOST_IDLE;
      end
    endcase
  end

  // Wait for every message that latched the old bank to finish its reads
  assign old_bank_busy = (message_c2_reg && (bank_c2_reg != active_bank_reg)) ||
      (message_c3_reg && (bank_c3_reg != active_bank_reg)) ||
      (message_c4_reg && (bank_c4_reg != active_bank_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      host_state_reg <= HOST_IDLE;
      active_bank_reg <= 1'b0;
      host_sent_reg <= 1'b0;
      copy_start_reg <= 1'b0;
      copy_seen_reg <= {TABLES{1'b0}};
      host_rsp_valid_reg <= 1'b0;
    end else begin
      host_state_reg <= host_state_next;
      host_rsp_valid_reg <= respond;
      copy_start_reg <= (host_state_reg == HOST_DRAIN) && !old_bank_busy;

      // Flip at the end of the request cycle, so a message whose c0 is that
      // cycle latches the new bank at its c1
      if (flip) begin
        active_bank_reg <= !active_bank_reg;
      end

      if (host_state_next == HOST_TABLE && host_state_reg != HOST_TABLE) begin
        host_sent_reg <= 1'b0;
      end else if (|table_host_ready) begin
        host_sent_reg <= 1'b1;
      end

      if (flip) begin
        copy_seen_reg <= {TABLES{1'b0}};
      end else begin
        copy_seen_reg <= copy_seen_reg | table_copy_done;
      end
    end
  end

  // Hold the request fields
  always @(posedge clk) begin
    if (host_take) begin
      request_table_reg <= host_req_table;
      request_op_reg <= host_req_op;
      request_index_reg <= host_req_index;
      request_key_bank_reg <= host_req_key[0];
      request_data_reg <= host_req_data;
    end
    if (decide) begin
      request_bank_reg <= ((decide_op == `PTR_HOP_READ) && decide_key_bank) ? active_bank_reg :
          !active_bank_reg;
    end
  end

  assign host_write = (request_op_reg == `PTR_HOP_WRITE);
  assign request_select = table_select(request_table_reg);
  assign table_host_valid = ((host_state_reg == HOST_TABLE) && !host_sent_reg) ? request_select :
      {TABLES{1'b0}};

  // Register the response
  always @(posedge clk) begin
    if (respond) begin
      host_rsp_status_reg <= respond_status;
      host_rsp_data_reg   <= {`PTR_HOST_DATA_W{1'b0}};
      if (host_state_reg == HOST_TABLE && !host_write) begin
        case (request_table_reg)
          `PTR_TBL_SESSION: host_rsp_data_reg[SESSION_WORDS*WORD_W-1:0] <= session_host_rdata;
          `PTR_TBL_INSTRUMENT:
          host_rsp_data_reg[INSTRUMENT_WORDS*WORD_W-1:0] <= instrument_host_rdata;
          default: host_rsp_data_reg[ACCOUNT_WORDS*WORD_W-1:0] <= account_host_rdata;
        endcase
      end
    end
  end

  // Merge the fault sources, lookups first
  always @(*) begin : b_merge
    integer source;

    source_grant  = {SOURCES{1'b0}};
    granted_fault = {FAULT_DATA_W{1'b0}};
    for (source = SOURCES - 1; source >= 0; source = source - 1) begin
      if (source_valid[source]) begin
        source_grant = {SOURCES{1'b0}};
        source_grant[source] = 1'b1;
        granted_fault = source_data[source*FAULT_DATA_W+:FAULT_DATA_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_reg <= {`PTR_FAULT_W{1'b0}};
    end else begin
      fault_reg <= {|source_valid, granted_fault};
    end
  end

  // Drive the outputs
  assign ses_valid = ses_valid_reg;
  assign ses_account = ses_account_reg;
  assign ses_enabled = ses_enabled_reg;
  assign ses_interval = ses_interval_reg;
  assign ses_burst = ses_burst_reg;
  assign ses_error = ses_error_reg;
  assign ses_account_ok = ses_account_ok_reg;
  assign lim_valid = lim_valid_reg;
  assign ins_in_range = ins_in_range_reg;
  assign ins_enabled = ins_enabled_reg;
  assign ins_restricted = ins_restricted_reg;
  assign ins_band_low = ins_band_low_reg;
  assign ins_band_high = ins_band_high_reg;
  assign ins_max_qty = ins_max_qty_reg;
  assign ins_error = ins_error_reg;
  assign acc_credit_buy = acc_credit_buy_reg;
  assign acc_credit_sell = acc_credit_sell_reg;
  assign acc_max_notional = acc_max_notional_reg;
  assign acc_max_long = acc_max_long_reg;
  assign acc_max_short = acc_max_short_reg;
  assign acc_error = acc_error_reg;
  assign fbs_rsp_valid = fbs_rsp_valid_reg;
  assign fbs_account = fbs_account_reg;
  assign fbs_enabled = fbs_enabled_reg;
  assign fbs_error = fbs_error_reg;
  assign active_bank = active_bank_reg;
  assign host_rsp_valid = host_rsp_valid_reg;
  assign host_rsp_status = host_rsp_status_reg;
  assign host_rsp_data = host_rsp_data_reg;
  assign fault = fault_reg;
  assign init_done = init_done_all;

  // One-hot slot of a reference table code
  function [TABLES-1:0] table_select;
    input [`PTR_TBL_W-1:0] table_code;
    begin
      table_select = {TABLES{1'b0}};
      case (table_code)
        `PTR_TBL_SESSION: table_select[T_SESSION] = 1'b1;
        `PTR_TBL_INSTRUMENT: table_select[T_INSTRUMENT] = 1'b1;
        `PTR_TBL_ACCOUNT: table_select[T_ACCOUNT] = 1'b1;
        default: table_select = {TABLES{1'b0}};
      endcase
    end
  endfunction

endmodule
