// Host control and status

`include "ptr_defs.vh"

module ptr_ctl #(
    parameter NUM_SESSIONS = 1024,
    parameter NUM_INSTRUMENTS = 16384,
    parameter NUM_ORDERS = 32768,
    parameter SESSION_W = $clog2(NUM_SESSIONS)
) (
    input wire clk,
    input wire rst_n,
    // APB4 slave
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [`PTR_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`PTR_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [3:0] s_apb_pstrb,
    input wire [2:0] s_apb_pprot,
    output wire [`PTR_APB_DATA_W-1:0] s_apb_prdata,
    output wire s_apb_pready,
    output wire s_apb_pslverr,
    output wire irq,
    // Timebase and global state
    output wire phase,
    output wire [`PTR_TIME_W-1:0] now,
    output wire gate_ready,
    output wire [31:0] age_timeout,
    input wire [`PTR_UNITS-1:0] init_done_units,
    input wire active_bank,
    // Kill and reject-new lookup
    input wire [SESSION_W-1:0] kq_session,
    input wire [SESSION_W-1:0] kq_account,
    output wire kq_session_kill,
    output wire kq_account_kill,
    output wire kq_global_kill,
    output wire kq_account_reject_new,
    output wire kq_global_reject_new,
    // Outcomes and feedback for counters
    input wire out_valid,
    input wire [`PTR_OUT_W-1:0] out_kind,
    input wire [`PTR_REASON_W-1:0] out_reason,
    input wire fb_rx,
    // Mass cancel
    output wire mc_valid,
    output wire [`PTR_MC_SCOPE_W-1:0] mc_scope,
    output wire [SESSION_W-1:0] mc_index,
    input wire mc_busy,
    input wire [`PTR_MC_KINDS_W-1:0] mc_kinds,
    input wire mc_done,
    input wire [NUM_SESSIONS-1:0] mc_session_pending,
    input wire [NUM_SESSIONS-1:0] mc_account_pending,
    // Host table access
    output wire host_req_valid,
    output wire [`PTR_TBL_W-1:0] host_req_table,
    output wire [`PTR_HOP_W-1:0] host_req_op,
    output wire [`PTR_HOST_INDEX_W-1:0] host_req_index,
    output wire [`PTR_HOST_KEY_W-1:0] host_req_key,
    output wire [`PTR_HOST_DATA_W-1:0] host_req_data,
    input wire [`PTR_UNITS-1:0] host_rsp_valid_units,
    input wire [`PTR_UNITS*`PTR_HST_W-1:0] host_rsp_status_units,
    input wire [`PTR_UNITS*`PTR_HOST_DATA_W-1:0] host_rsp_data_units,
    // Fault events
    input wire [`PTR_UNITS*`PTR_FAULT_W-1:0] fault_units
);

  localparam UNITS = `PTR_UNITS;
  localparam [31:0] NUM_SESSIONS_VALUE = NUM_SESSIONS;
  localparam [31:0] NUM_INSTRUMENTS_VALUE = NUM_INSTRUMENTS;
  localparam [31:0] NUM_ORDERS_VALUE = NUM_ORDERS;

  // Command word fields
  localparam TBL_CMD_TABLE_LSB = 8;
  localparam TBL_CMD_BANK = 16;
  localparam RECOVER_CMD_GLOBAL = 2;
  localparam RECOVER_CMD_ACCOUNT_LSB = 16;

  // Session reset writes five tables in turn
  localparam [2:0] RESET_LAST_STEP = 3'd4;
  localparam [`PTR_HOST_DATA_W-1:0] SEQUENCE_ONE = {{(`PTR_HOST_DATA_W - 1) {1'b0}}, 1'b1};

  // Register masks for the arrays
  localparam [15:0] DATA_WORD_MASK = 16'h001C;
  localparam [15:0] KILL_WORD_MASK = 16'h007C;
  localparam MC_CMD_INDEX_LSB = 16;

  // Map tables to owning units
  function [UNITS-1:0] table_owner;
    input [`PTR_TBL_W-1:0] table_id;
    begin
      table_owner = {UNITS{1'b0}};
      case (table_id)
        `PTR_TBL_SESSION, `PTR_TBL_INSTRUMENT, `PTR_TBL_ACCOUNT: table_owner[`PTR_U_REF] = 1'b1;
        `PTR_TBL_EXPOSURE, `PTR_TBL_POSITION: table_owner[`PTR_U_EXP] = 1'b1;
        `PTR_TBL_ORDER, `PTR_TBL_ORDER_KEY: table_owner[`PTR_U_ORD] = 1'b1;
        `PTR_TBL_IN_SEQ: table_owner[`PTR_U_INGRESS] = 1'b1;
        `PTR_TBL_FB_SEQ: table_owner[`PTR_U_FB] = 1'b1;
        `PTR_TBL_THROTTLE: table_owner[`PTR_U_CHK] = 1'b1;
        `PTR_TBL_EXCH_SEQ, `PTR_TBL_CLIENT_SEQ: table_owner[`PTR_U_EGRESS] = 1'b1;
        default: table_owner = {UNITS{1'b0}};
      endcase
    end
  endfunction

  // Pick out reference tables
  function is_reference;
    input [`PTR_TBL_W-1:0] table_id;
    begin
      is_reference = table_id == `PTR_TBL_SESSION || table_id == `PTR_TBL_INSTRUMENT ||
          table_id == `PTR_TBL_ACCOUNT;
    end
  endfunction

  // Accept listed operation and table pairs
  function command_legal;
    input [`PTR_TBL_W-1:0] table_id;
    input [`PTR_HOP_W-1:0] op;
    begin
      case (op)
        `PTR_HOP_READ: command_legal = table_id <= `PTR_TBL_CLIENT_SEQ;
        `PTR_HOP_WRITE:
        command_legal = table_id <= `PTR_TBL_CLIENT_SEQ && table_id != `PTR_TBL_ORDER;
        `PTR_HOP_SWAP: command_legal = is_reference(table_id);
        `PTR_HOP_SNAPSHOT, `PTR_HOP_RESTORE:
        command_legal = table_id == `PTR_TBL_EXPOSURE || table_id == `PTR_TBL_POSITION;
        `PTR_HOP_INVALIDATE: command_legal = table_id == `PTR_TBL_ORDER;
        `PTR_HOP_CLEAR_WAY: command_legal = table_id == `PTR_TBL_ORDER_KEY;
        default: command_legal = 1'b0;
      endcase
    end
  endfunction

  // Order the session reset writes
  function [`PTR_TBL_W-1:0] reset_table;
    input [2:0] step;
    begin
      case (step)
        3'd0: reset_table = `PTR_TBL_IN_SEQ;
        3'd1: reset_table = `PTR_TBL_FB_SEQ;
        3'd2: reset_table = `PTR_TBL_EXCH_SEQ;
        3'd3: reset_table = `PTR_TBL_CLIENT_SEQ;
        default: reset_table = `PTR_TBL_THROTTLE;
      endcase
    end
  endfunction

  // Timebase
  reg phase_reg;
  reg [`PTR_TIME_W-1:0] now_reg;
  reg init_seen_reg;
  reg gate_ready_reg;

  // Plain registers
  reg [`PTR_APB_DATA_W-1:0] prdata_reg;
  reg [31:0] cycle_high_reg;
  reg [31:0] age_timeout_reg;
  reg [`PTR_IRQ_W-1:0] irq_status_reg;
  reg [`PTR_IRQ_W-1:0] irq_enable_reg;
  reg [31:0] tbl_index_reg;
  reg [31:0] tbl_key_reg;
  reg [`PTR_HOST_DATA_W-1:0] tbl_data_reg;
  reg [`PTR_HST_W-1:0] tbl_status_reg;

  // Host command
  reg cmd_busy_reg;
  reg busy_shown_reg;
  reg host_valid_reg;
  reg [`PTR_TBL_W-1:0] host_table_reg;
  reg [`PTR_HOP_W-1:0] host_op_reg;
  reg [`PTR_HOST_INDEX_W-1:0] host_index_reg;
  reg [`PTR_HOST_KEY_W-1:0] host_key_reg;
  reg reset_mode_reg;
  reg [2:0] reset_step_reg;
  reg [`PTR_HST_W-1:0] reset_status_reg;

  // Counters
  reg [31:0] ord_rx_count_reg;
  reg [31:0] forwarded_count_reg;
  reg [31:0] rejected_count_reg;
  reg [31:0] gen_cancel_count_reg;
  reg [31:0] fb_rx_count_reg;

  reg [`PTR_APB_DATA_W-1:0] read_value;
  reg [`PTR_IRQ_W-1:0] irq_status_next;
  reg rsp_valid;
  reg [`PTR_HST_W-1:0] rsp_status;
  reg [`PTR_HOST_DATA_W-1:0] rsp_data;

  // Ignore byte lanes, protection and reject reasons
  // Every write covers the whole register, and the counters need only the
  // outcome kind.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{s_apb_paddr[1:0], s_apb_pstrb, s_apb_pprot, out_reason};
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode the APB transfer
  wire apb_setup = s_apb_psel && !s_apb_penable;
  wire apb_read_setup = apb_setup && !s_apb_pwrite;
  wire apb_write = s_apb_psel && s_apb_penable && s_apb_pwrite;
  wire [15:0] reg_address = {s_apb_paddr[15:2], 2'b00};

  wire hit_control = reg_address == `PTR_REG_CONTROL;
  wire hit_irq_status = reg_address == `PTR_REG_IRQ_STATUS;
  wire hit_irq_enable = reg_address == `PTR_REG_IRQ_ENABLE;
  wire hit_age_timeout = reg_address == `PTR_REG_AGE_TIMEOUT;
  wire hit_cycle_lo = reg_address == `PTR_REG_CYCLE_LO;
  wire hit_tbl_cmd = reg_address == `PTR_REG_TBL_CMD;
  wire hit_tbl_index = reg_address == `PTR_REG_TBL_INDEX;
  wire hit_tbl_key = reg_address == `PTR_REG_TBL_KEY;
  wire hit_tbl_data = (reg_address & ~DATA_WORD_MASK) == `PTR_REG_TBL_DATA;
  wire hit_mc_cmd = reg_address == `PTR_REG_MC_CMD;
  wire hit_recover_cmd = reg_address == `PTR_REG_RECOVER_CMD;
  wire hit_session_reset = reg_address == `PTR_REG_SESSION_RESET;
  wire hit_errlog_pop = reg_address == `PTR_REG_ERRLOG_POP;
  wire hit_session_kill = (reg_address & ~KILL_WORD_MASK) == `PTR_REG_SESSION_KILL;
  wire hit_account_kill = (reg_address & ~KILL_WORD_MASK) == `PTR_REG_ACCOUNT_KILL;
  wire hit_reject_new = (reg_address & ~KILL_WORD_MASK) == `PTR_REG_REJECT_NEW;
  wire hit_mc_session_pending = (reg_address & ~KILL_WORD_MASK) == `PTR_REG_MC_SESSION_PENDING;
  wire hit_mc_account_pending = (reg_address & ~KILL_WORD_MASK) == `PTR_REG_MC_ACCOUNT_PENDING;
  wire [2:0] data_word = reg_address[4:2];
  wire [4:0] kill_word = reg_address[6:2];

  // Refuse commands while busy, and malformed mass cancels
  // A mass cancel never waits for a table command, because it only sets a
  // kill and a request bit. A command is also refused in the first cycle
  // that busy is low, because a TBL_STATUS read completing then still
  // returns busy.
  wire mc_malformed;
  wire command_write = apb_write && (hit_tbl_cmd || hit_recover_cmd || hit_session_reset);
  wire command_refused = (command_write && (cmd_busy_reg || busy_shown_reg)) || mc_malformed;
  wire tbl_cmd_write = apb_write && hit_tbl_cmd && !command_refused;
  wire reset_write = apb_write && hit_session_reset && !command_refused;
  wire recover_write = apb_write && hit_recover_cmd && !command_refused;

  // Judge a table command
  wire [`PTR_HOP_W-1:0] command_op = s_apb_pwdata[`PTR_HOP_W-1:0];
  wire [`PTR_TBL_W-1:0] command_table = s_apb_pwdata[TBL_CMD_TABLE_LSB+:`PTR_TBL_W];
  wire command_bank = s_apb_pwdata[TBL_CMD_BANK];
  wire command_ok = command_legal(command_table, command_op);
  wire command_keyed = (command_table == `PTR_TBL_POSITION) || (command_table == `PTR_TBL_ORDER_KEY);
  wire command_index_ok = ~|tbl_index_reg[31:`PTR_HOST_INDEX_W] && (!command_keyed || ~|tbl_key_reg[31:`PTR_HOST_KEY_W]);
  wire command_start = tbl_cmd_write && command_ok && command_index_ok;
  wire [`PTR_RAW_SESSION_W-1:0] reset_session = s_apb_pwdata[`PTR_RAW_SESSION_W-1:0];
  wire reset_session_ok = ~|reset_session[`PTR_RAW_SESSION_W-1:SESSION_W];

  // Select the owner's response
  wire [UNITS-1:0] owner = table_owner(host_table_reg);

  always @(*) begin : select_response
    integer unit;
    rsp_valid  = 1'b0;
    rsp_status = {`PTR_HST_W{1'b0}};
    rsp_data   = {`PTR_HOST_DATA_W{1'b0}};
    for (unit = 0; unit < UNITS; unit = unit + 1) begin
      if (owner[unit]) begin
        rsp_valid  = host_rsp_valid_units[unit];
        rsp_status = host_rsp_status_units[unit*`PTR_HST_W+:`PTR_HST_W];
        rsp_data   = host_rsp_data_units[unit*`PTR_HOST_DATA_W+:`PTR_HOST_DATA_W];
      end
    end
  end

  wire response = cmd_busy_reg && rsp_valid;
  wire reset_more = reset_mode_reg && reset_step_reg != RESET_LAST_STEP;
  wire [2:0] reset_step_next = reset_step_reg + 3'd1;
  wire command_finish = response && !reset_more;
  wire command_done = (tbl_cmd_write && !command_start) || (reset_write && !reset_session_ok) ||
      command_finish;
  wire response_data = response && !reset_mode_reg &&
      (host_op_reg == `PTR_HOP_READ || host_op_reg == `PTR_HOP_SNAPSHOT);
  wire refused_read = tbl_cmd_write && !command_start && (command_op == `PTR_HOP_READ);

  // Spot completed restores for recovery
  wire restore_exposure = host_table_reg == `PTR_TBL_EXPOSURE &&
      ~|host_index_reg[`PTR_HOST_INDEX_W-1:SESSION_W];
  wire restore_position = host_table_reg == `PTR_TBL_POSITION &&
      ~|host_key_reg[`PTR_HOST_KEY_W-1:SESSION_W];
  wire restore_valid = response && !reset_mode_reg && host_op_reg == `PTR_HOP_RESTORE &&
      rsp_status == `PTR_HST_OK && (restore_exposure || restore_position);
  wire [SESSION_W-1:0] restore_account = restore_exposure ?
      host_index_reg[SESSION_W-1:0] : host_key_reg[SESSION_W-1:0];

  // Sequence host commands
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_busy_reg <= 1'b0;
      busy_shown_reg <= 1'b0;
      host_valid_reg <= 1'b0;
      host_table_reg <= `PTR_TBL_NONE;
      host_op_reg <= `PTR_HOP_NONE;
      host_index_reg <= {`PTR_HOST_INDEX_W{1'b0}};
      host_key_reg <= {`PTR_HOST_KEY_W{1'b0}};
      reset_mode_reg <= 1'b0;
      reset_step_reg <= 3'd0;
      reset_status_reg <= `PTR_HST_OK;
      tbl_status_reg <= `PTR_HST_OK;
    end else begin
      busy_shown_reg <= cmd_busy_reg;
      host_valid_reg <= 1'b0;
      if (tbl_cmd_write) begin
        if (command_start) begin
          cmd_busy_reg <= 1'b1;
          host_valid_reg <= 1'b1;
          host_table_reg <= command_table;
          host_op_reg <= command_op;
          host_index_reg <= tbl_index_reg[`PTR_HOST_INDEX_W-1:0];
          if (command_op == `PTR_HOP_READ && is_reference(command_table)) begin
            host_key_reg <= {{(`PTR_HOST_KEY_W - 1) {1'b0}}, command_bank};
          end else begin
            host_key_reg <= tbl_key_reg[`PTR_HOST_KEY_W-1:0];
          end
        end else if (command_ok) begin
          tbl_status_reg <= `PTR_HST_BAD_INDEX;
        end else begin
          tbl_status_reg <= `PTR_HST_BAD_COMMAND;
        end
      end else if (reset_write) begin
        if (reset_session_ok) begin
          cmd_busy_reg <= 1'b1;
          host_valid_reg <= 1'b1;
          host_table_reg <= reset_table(3'd0);
          host_op_reg <= `PTR_HOP_WRITE;
          host_index_reg <= {{(`PTR_HOST_INDEX_W - `PTR_RAW_SESSION_W) {1'b0}}, reset_session};
          host_key_reg <= {`PTR_HOST_KEY_W{1'b0}};
          reset_mode_reg <= 1'b1;
          reset_step_reg <= 3'd0;
          reset_status_reg <= `PTR_HST_OK;
        end else begin
          tbl_status_reg <= `PTR_HST_BAD_INDEX;
        end
      end else if (response) begin
        if (reset_more) begin
          host_valid_reg <= 1'b1;
          host_table_reg <= reset_table(reset_step_next);
          reset_step_reg <= reset_step_next;
          if (reset_status_reg == `PTR_HST_OK) begin
            reset_status_reg <= rsp_status;
          end
        end else begin
          cmd_busy_reg   <= 1'b0;
          reset_mode_reg <= 1'b0;
          if (reset_mode_reg && reset_status_reg != `PTR_HST_OK) begin
            tbl_status_reg <= reset_status_reg;
          end else begin
            tbl_status_reg <= rsp_status;
          end
        end
      end
    end
  end

  // Mass-cancel commands and status
  wire mc_start;
  wire [`PTR_MC_SCOPE_W-1:0] mc_start_scope;
  wire [SESSION_W-1:0] mc_start_index;
  wire [31:0] mc_session_pending_word;
  wire [31:0] mc_account_pending_word;
  wire [3:0] mc_status;
  wire mc_busy_now;
  wire mc_finish;

  ptr_ctl_mc #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_mc (
      .clk(clk),
      .rst_n(rst_n),
      .write(apb_write && hit_mc_cmd),
      .write_scope(s_apb_pwdata[`PTR_MC_SCOPE_W-1:0]),
      .write_index(s_apb_pwdata[MC_CMD_INDEX_LSB+:16]),
      .malformed(mc_malformed),
      .start(mc_start),
      .start_scope(mc_start_scope),
      .start_index(mc_start_index),
      .mc_valid(mc_valid),
      .mc_scope(mc_scope),
      .mc_index(mc_index),
      .mc_busy(mc_busy),
      .mc_kinds(mc_kinds),
      .mc_done(mc_done),
      .mc_session_pending(mc_session_pending),
      .mc_account_pending(mc_account_pending),
      .read_word(kill_word),
      .session_pending_word(mc_session_pending_word),
      .account_pending_word(mc_account_pending_word),
      .status(mc_status),
      .busy(mc_busy_now),
      .finish(mc_finish)
  );

  // Kill and reject-new arrays
  wire [31:0] session_kill_word;
  wire [31:0] account_kill_word;
  wire [31:0] reject_new_word;
  wire global_kill;
  wire global_reject_new;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_SESSIONS-1:0] reject_new;
  /* verilator lint_on UNUSEDSIGNAL */
  wire recover_refused;

  ptr_ctl_kill #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_kill (
      .clk(clk),
      .rst_n(rst_n),
      .session_kill_write(apb_write && hit_session_kill),
      .account_kill_write(apb_write && hit_account_kill),
      .write_word(kill_word),
      .write_data(s_apb_pwdata),
      .control_write(apb_write && hit_control),
      .control_global_kill(s_apb_pwdata[`PTR_CONTROL_GLOBAL_KILL]),
      .mc_kill_valid(mc_start),
      .mc_kill_scope(mc_start_scope),
      .mc_kill_index(mc_start_index),
      .recover_valid(recover_write),
      .recover_op(s_apb_pwdata[1:0]),
      .recover_global(s_apb_pwdata[RECOVER_CMD_GLOBAL]),
      .recover_account(s_apb_pwdata[RECOVER_CMD_ACCOUNT_LSB+:16]),
      .restore_valid(restore_valid),
      .restore_account(restore_account),
      .recover_refused(recover_refused),
      .fault_units(fault_units),
      .read_word(kill_word),
      .session_kill_word(session_kill_word),
      .account_kill_word(account_kill_word),
      .reject_new_word(reject_new_word),
      .global_kill(global_kill),
      .global_reject_new(global_reject_new),
      .reject_new(reject_new),
      .kq_session(kq_session),
      .kq_account(kq_account),
      .kq_session_kill(kq_session_kill),
      .kq_account_kill(kq_account_kill),
      .kq_global_kill(kq_global_kill),
      .kq_account_reject_new(kq_account_reject_new),
      .kq_global_reject_new(kq_global_reject_new)
  );

  // Error log and fault counters
  wire [4:0] log_level;
  // No register shows the corrected-word count of a logged event.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`PTR_FAULT_W-2:0] log_head_event;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`PTR_TIME_W-1:0] log_head_time;
  wire log_written;
  wire log_overflowed;
  wire [31:0] ecc_single_count;
  wire [31:0] ecc_double_count;
  wire [31:0] fault_count;
  wire [31:0] overflow_count;

  ptr_ctl_errlog u_errlog (
      .clk(clk),
      .rst_n(rst_n),
      .now(now_reg),
      .fault_units(fault_units),
      .pop(apb_write && hit_errlog_pop),
      .level(log_level),
      .head_event(log_head_event),
      .head_time(log_head_time),
      .logged(log_written),
      .overflowed(log_overflowed),
      .ecc_single_count(ecc_single_count),
      .ecc_double_count(ecc_double_count),
      .fault_count(fault_count),
      .overflow_count(overflow_count)
  );

  // Run the timebase
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 1'b0;
      now_reg   <= {`PTR_TIME_W{1'b0}};
    end else begin
      phase_reg <= !phase_reg;
      now_reg   <= now_reg + 1'b1;
    end
  end

  // Write plain registers
  always @(posedge clk) begin
    if (!rst_n) begin
      age_timeout_reg <= 32'd0;
      irq_enable_reg <= {`PTR_IRQ_W{1'b0}};
      tbl_index_reg <= 32'd0;
      tbl_key_reg <= 32'd0;
      cycle_high_reg <= 32'd0;
    end else begin
      if (apb_write && hit_age_timeout) begin
        age_timeout_reg <= s_apb_pwdata;
      end
      if (apb_write && hit_irq_enable) begin
        irq_enable_reg <= s_apb_pwdata[`PTR_IRQ_W-1:0];
      end
      if (apb_write && hit_tbl_index) begin
        tbl_index_reg <= s_apb_pwdata;
      end
      if (apb_write && hit_tbl_key) begin
        tbl_key_reg <= s_apb_pwdata;
      end
      if (apb_read_setup && hit_cycle_lo) begin
        cycle_high_reg <= now_reg[63:32];
      end
    end
  end

  // Load TBL_DATA from the host or from a read response
  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_data_reg <= {`PTR_HOST_DATA_W{1'b0}};
    end else if (response_data) begin
      tbl_data_reg <= rsp_data;
    end else if (refused_read) begin
      tbl_data_reg <= {`PTR_HOST_DATA_W{1'b0}};
    end else if (apb_write && hit_tbl_data) begin
      tbl_data_reg[{data_word, 5'd0}+:32] <= s_apb_pwdata;
    end
  end

  // Raise and clear interrupt status
  wire init_event = gate_ready && !init_seen_reg;

  always @(*) begin
    irq_status_next = irq_status_reg;
    if (apb_write && hit_irq_status) begin
      irq_status_next = irq_status_next & ~s_apb_pwdata[`PTR_IRQ_W-1:0];
    end
    if (log_written) begin
      irq_status_next[`PTR_IRQ_FAULT] = 1'b1;
    end
    if (log_overflowed) begin
      irq_status_next[`PTR_IRQ_LOG_OVERFLOW] = 1'b1;
    end
    if (command_done) begin
      irq_status_next[`PTR_IRQ_CMD_DONE] = 1'b1;
    end
    if (mc_finish) begin
      irq_status_next[`PTR_IRQ_MC_DONE] = 1'b1;
    end
    if (init_event) begin
      irq_status_next[`PTR_IRQ_INIT_DONE] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {`PTR_IRQ_W{1'b0}};
      init_seen_reg  <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      init_seen_reg  <= init_seen_reg || gate_ready;
    end
  end

  // Count outcomes and feedback
  always @(posedge clk) begin
    if (!rst_n) begin
      ord_rx_count_reg <= 32'd0;
      forwarded_count_reg <= 32'd0;
      rejected_count_reg <= 32'd0;
      gen_cancel_count_reg <= 32'd0;
      fb_rx_count_reg <= 32'd0;
    end else begin
      if (out_valid && (out_kind == `PTR_OUT_FORWARD || out_kind == `PTR_OUT_REJECT)) begin
        ord_rx_count_reg <= ord_rx_count_reg + 32'd1;
      end
      if (out_valid && out_kind == `PTR_OUT_FORWARD) begin
        forwarded_count_reg <= forwarded_count_reg + 32'd1;
      end
      if (out_valid && out_kind == `PTR_OUT_REJECT) begin
        rejected_count_reg <= rejected_count_reg + 32'd1;
      end
      if (out_valid && out_kind == `PTR_OUT_GEN_CANCEL) begin
        gen_cancel_count_reg <= gen_cancel_count_reg + 32'd1;
      end
      if (fb_rx) begin
        fb_rx_count_reg <= fb_rx_count_reg + 32'd1;
      end
    end
  end

  // Select read data
  always @(*) begin
    read_value = {`PTR_APB_DATA_W{1'b0}};
    case (reg_address)
      `PTR_REG_ID: read_value = `PTR_ID_VALUE;
      `PTR_REG_NUM_SESSIONS: read_value = NUM_SESSIONS_VALUE;
      `PTR_REG_NUM_INSTRUMENTS: read_value = NUM_INSTRUMENTS_VALUE;
      `PTR_REG_NUM_ORDERS: read_value = NUM_ORDERS_VALUE;
      `PTR_REG_STATUS: begin
        read_value[`PTR_STATUS_INIT_DONE] = gate_ready;
        read_value[`PTR_STATUS_ACTIVE_BANK] = active_bank;
        read_value[`PTR_STATUS_CMD_BUSY] = cmd_busy_reg;
        read_value[`PTR_STATUS_GLOBAL_REJECT_NEW] = global_reject_new;
        read_value[`PTR_STATUS_GLOBAL_KILL] = global_kill;
        read_value[`PTR_STATUS_MC_BUSY] = mc_busy_now;
        read_value[`PTR_STATUS_LOG_NONEMPTY] = log_level != 5'd0;
      end
      `PTR_REG_CONTROL: read_value[`PTR_CONTROL_GLOBAL_KILL] = global_kill;
      `PTR_REG_IRQ_STATUS: read_value[`PTR_IRQ_W-1:0] = irq_status_reg;
      `PTR_REG_IRQ_ENABLE: read_value[`PTR_IRQ_W-1:0] = irq_enable_reg;
      `PTR_REG_AGE_TIMEOUT: read_value = age_timeout_reg;
      `PTR_REG_CYCLE_LO: read_value = now_reg[31:0];
      `PTR_REG_CYCLE_HI: read_value = cycle_high_reg;
      `PTR_REG_TBL_INDEX: read_value = tbl_index_reg;
      `PTR_REG_TBL_KEY: read_value = tbl_key_reg;
      `PTR_REG_TBL_STATUS: read_value = {24'd0, tbl_status_reg, 3'd0, cmd_busy_reg};
      `PTR_REG_MC_STATUS: read_value = {28'd0, mc_status};
      `PTR_REG_RECOVER_STATUS: read_value = {31'd0, recover_refused};
      `PTR_REG_CNT_ORD_RX: read_value = ord_rx_count_reg;
      `PTR_REG_CNT_FORWARDED: read_value = forwarded_count_reg;
      `PTR_REG_CNT_REJECTED: read_value = rejected_count_reg;
      `PTR_REG_CNT_GEN_CANCEL: read_value = gen_cancel_count_reg;
      `PTR_REG_CNT_FB_RX: read_value = fb_rx_count_reg;
      `PTR_REG_CNT_ECC_SINGLE: read_value = ecc_single_count;
      `PTR_REG_CNT_ECC_DOUBLE: read_value = ecc_double_count;
      `PTR_REG_CNT_FAULTS: read_value = fault_count;
      `PTR_REG_CNT_LOG_OVERFLOW: read_value = overflow_count;
      `PTR_REG_ERRLOG_STATUS: read_value = {27'd0, log_level};
      `PTR_REG_ERRLOG_CAUSE: begin
        read_value[7:0] = log_head_event[`PTR_FAULT_CAUSE];
        read_value[11:8] = log_head_event[`PTR_FAULT_TABLE];
        read_value[12] = log_head_event[`PTR_FAULT_GLOBAL];
        read_value[31:16] = log_head_event[`PTR_FAULT_ACCOUNT];
      end
      `PTR_REG_ERRLOG_ENTRY:
      read_value = {{(32 - `PTR_FAULT_ENTRY_W) {1'b0}}, log_head_event[`PTR_FAULT_ENTRY]};
      `PTR_REG_ERRLOG_TIME_LO: read_value = log_head_time[31:0];
      `PTR_REG_ERRLOG_TIME_HI: read_value = log_head_time[63:32];
      default: read_value = {`PTR_APB_DATA_W{1'b0}};
    endcase
    if (hit_tbl_data) begin
      read_value = tbl_data_reg[{data_word, 5'd0}+:32];
    end
    if (hit_session_kill) begin
      read_value = session_kill_word;
    end
    if (hit_account_kill) begin
      read_value = account_kill_word;
    end
    if (hit_reject_new) begin
      read_value = reject_new_word;
    end
    if (hit_mc_session_pending) begin
      read_value = mc_session_pending_word;
    end
    if (hit_mc_account_pending) begin
      read_value = mc_account_pending_word;
    end
  end

  // Capture read data in the setup phase
  // The address is stable from setup to access, so the data is registered a
  // cycle early to avoid wait states without a path from paddr to prdata. A
  // read held by reset is loaded again in every reset cycle, so that it
  // returns the state after reset rather than before it.
  always @(posedge clk) begin
    if (apb_read_setup || !rst_n) begin
      prdata_reg <= read_value;
    end
  end

  // Register the init handshake
  // The AND of every unit's init flag would otherwise run from a flop in one
  // unit through ptr_ctl into the admission logic of another in one cycle.
  // Init flags only rise after reset, so one cycle of delay is harmless.
  always @(posedge clk) begin
    if (!rst_n) begin
      gate_ready_reg <= 1'b0;
    end else begin
      gate_ready_reg <= &init_done_units;
    end
  end

  // Drive outputs
  assign s_apb_prdata = prdata_reg;
  // Hold every transfer while in reset, from the first cycle with rst_n low
  assign s_apb_pready = rst_n;
  assign s_apb_pslverr = command_refused;
  assign irq = |(irq_status_reg & irq_enable_reg);

  assign phase = phase_reg;
  assign now = now_reg;
  assign gate_ready = gate_ready_reg;
  assign age_timeout = age_timeout_reg;


  assign host_req_valid = host_valid_reg;
  assign host_req_table = host_table_reg;
  assign host_req_op = host_op_reg;
  assign host_req_index = host_index_reg;
  assign host_req_key = host_key_reg;
  assign host_req_data = !reset_mode_reg ? tbl_data_reg :
      host_table_reg == `PTR_TBL_THROTTLE ? {`PTR_HOST_DATA_W{1'b0}} : SEQUENCE_ONE;

endmodule
