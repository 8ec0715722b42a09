// Kill and reject-new arrays

`include "ptr_defs.vh"

module ptr_ctl_kill #(
    parameter NUM_SESSIONS = 1024,
    parameter SESSION_W = $clog2(NUM_SESSIONS)
) (
    input wire clk,
    input wire rst_n,
    // Host writes to the kill arrays and CONTROL
    input wire session_kill_write,
    input wire account_kill_write,
    input wire [4:0] write_word,
    input wire [31:0] write_data,
    input wire control_write,
    input wire control_global_kill,
    // Kill set by a mass cancel
    input wire mc_kill_valid,
    input wire [`PTR_MC_SCOPE_W-1:0] mc_kill_scope,
    input wire [SESSION_W-1:0] mc_kill_index,
    // Recovery
    input wire recover_valid,
    input wire [1:0] recover_op,
    input wire recover_global,
    input wire [15:0] recover_account,
    input wire restore_valid,
    input wire [SESSION_W-1:0] restore_account,
    output wire recover_refused,
    // Fault events
    input wire [`PTR_UNITS*`PTR_FAULT_W-1:0] fault_units,
    // Register reads
    input wire [4:0] read_word,
    output wire [31:0] session_kill_word,
    output wire [31:0] account_kill_word,
    output wire [31:0] reject_new_word,
    output wire global_kill,
    output wire global_reject_new,
    output wire [NUM_SESSIONS-1:0] reject_new,
    // Lookup from the decision pipeline
    input wire [SESSION_W-1:0] kq_session,
    input wire [SESSION_W-1:0] kq_account,
    output wire kq_session_kill,
    output wire kq_account_kill,
    output wire kq_global_kill,
    output wire kq_account_reject_new,
    output wire kq_global_reject_new
);

  localparam WORDS = NUM_SESSIONS / 32;
  localparam MAX_BITS = 1024;
  localparam [1:0] RECOVER_ARM = 2'd1;
  localparam [1:0] RECOVER_CLEAR = 2'd2;
  localparam [NUM_SESSIONS-1:0] ONE = {{(NUM_SESSIONS - 1) {1'b0}}, 1'b1};

  reg [NUM_SESSIONS-1:0] session_kill_reg;
  reg [NUM_SESSIONS-1:0] session_kill_next;
  reg [NUM_SESSIONS-1:0] account_kill_reg;
  reg [NUM_SESSIONS-1:0] account_kill_next;
  reg [NUM_SESSIONS-1:0] reject_new_reg;
  reg [NUM_SESSIONS-1:0] clear_blocked_reg;
  reg [NUM_SESSIONS-1:0] restore_since_arm_reg;
  reg global_kill_reg;
  reg global_reject_new_reg;
  reg global_clear_blocked_reg;
  reg recover_refused_reg;

  reg [NUM_SESSIONS-1:0] fault_accounts;
  reg fault_global;
  // Table and entry fields are logged by ptr_ctl_errlog and not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`PTR_FAULT_W-1:0] fault_event;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [15:0] fault_account;

  wire [31:0] word_select;
  wire [NUM_SESSIONS-1:0] mc_select;
  wire [NUM_SESSIONS-1:0] recover_select;
  wire [NUM_SESSIONS-1:0] restore_select;
  wire [SESSION_W-1:0] recover_index;
  wire recover_in_range;
  wire arm;
  wire clear;
  wire clear_ok;
  wire global_arm;
  wire global_clear;
  wire global_clear_ok;
  wire [NUM_SESSIONS-1:0] arm_mask;
  wire [NUM_SESSIONS-1:0] clear_mask;
  wire [NUM_SESSIONS-1:0] cleared_mask;

  // Tell faults that are only counted or logged
  // A disabled instrument entry and a lost free slot already fail closed on
  // their own, so they set no reject-new bit.
  function log_only;
    // Only the cause and table fields are looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input [`PTR_FAULT_W-1:0] event_bus;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      log_only = event_bus[`PTR_FAULT_CAUSE] == `PTR_CAUSE_ECC_SINGLE ||
          event_bus[`PTR_FAULT_CAUSE] == `PTR_CAUSE_SLOT_LOST ||
          (event_bus[`PTR_FAULT_CAUSE] == `PTR_CAUSE_ECC_DOUBLE &&
           event_bus[`PTR_FAULT_TABLE] == `PTR_TBL_INSTRUMENT);
    end
  endfunction

  // Decode fault events
  // An account at or above NUM_SESSIONS has no reject-new bit, so its fault
  // goes to the global scope to stay fail-closed.
  always @(*) begin : decode_faults
    integer unit;
    fault_accounts = {NUM_SESSIONS{1'b0}};
    fault_global = 1'b0;
    fault_event = {`PTR_FAULT_W{1'b0}};
    fault_account = 16'd0;
    for (unit = 0; unit < `PTR_UNITS; unit = unit + 1) begin
      fault_event   = fault_units[unit*`PTR_FAULT_W+:`PTR_FAULT_W];
      fault_account = fault_event[`PTR_FAULT_ACCOUNT];
      if (fault_event[`PTR_FAULT_VALID] && !log_only(fault_event)) begin
        if (fault_event[`PTR_FAULT_GLOBAL] || |fault_account[15:SESSION_W]) begin
          fault_global = 1'b1;
        end else begin
          fault_accounts = fault_accounts | (ONE << fault_account[SESSION_W-1:0]);
        end
      end
    end
  end

  // Decode command indices
  assign word_select = 32'd1 << write_word;
  assign mc_select = ONE << mc_kill_index;
  assign recover_index = recover_account[SESSION_W-1:0];
  assign recover_select = ONE << recover_index;
  assign restore_select = restore_valid ? (ONE << restore_account) : {NUM_SESSIONS{1'b0}};
  assign recover_in_range = ~|recover_account[15:SESSION_W];

  // Judge recovery commands
  assign arm = recover_valid && recover_op == RECOVER_ARM && !recover_global && recover_in_range;
  assign clear = recover_valid && recover_op == RECOVER_CLEAR && !recover_global;
  assign clear_ok = recover_in_range && restore_since_arm_reg[recover_index] &&
      !clear_blocked_reg[recover_index];
  assign global_arm = recover_valid && recover_op == RECOVER_ARM && recover_global;
  assign global_clear = recover_valid && recover_op == RECOVER_CLEAR && recover_global;
  assign global_clear_ok = !global_clear_blocked_reg;
  assign arm_mask = arm ? recover_select : {NUM_SESSIONS{1'b0}};
  assign clear_mask = (clear && recover_in_range) ? recover_select : {NUM_SESSIONS{1'b0}};
  assign cleared_mask = clear_ok ? clear_mask : {NUM_SESSIONS{1'b0}};

  // Merge host words and mass-cancel kills
  always @(*) begin : merge_kills
    integer word;
    session_kill_next = session_kill_reg;
    account_kill_next = account_kill_reg;
    for (word = 0; word < WORDS; word = word + 1) begin
      if (session_kill_write && word_select[word]) begin
        session_kill_next[word*32+:32] = write_data;
      end
      if (account_kill_write && word_select[word]) begin
        account_kill_next[word*32+:32] = write_data;
      end
    end
    if (mc_kill_valid && mc_kill_scope == `PTR_MC_SESSION) begin
      session_kill_next = session_kill_next | mc_select;
    end
    if (mc_kill_valid && mc_kill_scope == `PTR_MC_ACCOUNT) begin
      account_kill_next = account_kill_next | mc_select;
    end
  end

  // Update kill bits
  always @(posedge clk) begin
    if (!rst_n) begin
      session_kill_reg <= {NUM_SESSIONS{1'b0}};
      account_kill_reg <= {NUM_SESSIONS{1'b0}};
      global_kill_reg  <= 1'b0;
    end else begin
      session_kill_reg <= session_kill_next;
      account_kill_reg <= account_kill_next;
      if (mc_kill_valid && mc_kill_scope == `PTR_MC_GLOBAL) begin
        global_kill_reg <= 1'b1;
      end else if (control_write) begin
        global_kill_reg <= control_global_kill;
      end
    end
  end

  // Update reject-new and recovery state
  // One blocked bit stands for both "not armed" and "fault since the arm".
  // It is set at reset, by every fault and by every clear, refused or not, and
  // only an arm clears it. A fault in the cycle of a clear wins, so the
  // account stays in reject-new.
  always @(posedge clk) begin
    if (!rst_n) begin
      reject_new_reg <= {NUM_SESSIONS{1'b0}};
      clear_blocked_reg <= {NUM_SESSIONS{1'b1}};
      restore_since_arm_reg <= {NUM_SESSIONS{1'b0}};
      global_reject_new_reg <= 1'b0;
      global_clear_blocked_reg <= 1'b1;
      recover_refused_reg <= 1'b0;
    end else begin
      reject_new_reg <= fault_accounts | (reject_new_reg & ~cleared_mask);
      clear_blocked_reg <= fault_accounts | clear_mask | (clear_blocked_reg & ~arm_mask);
      restore_since_arm_reg <= restore_select | (restore_since_arm_reg & ~arm_mask);
      global_reject_new_reg <= fault_global ||
          (global_reject_new_reg && !(global_clear && global_clear_ok));
      global_clear_blocked_reg <= fault_global || global_clear ||
          (global_clear_blocked_reg && !global_arm);
      if (clear) begin
        recover_refused_reg <= !clear_ok;
      end else if (global_clear) begin
        recover_refused_reg <= !global_clear_ok;
      end
    end
  end

  // Pad the arrays to 32 words for reads
  wire [MAX_BITS-1:0] session_kill_all;
  wire [MAX_BITS-1:0] account_kill_all;
  wire [MAX_BITS-1:0] reject_new_all;

  generate
    if (NUM_SESSIONS < MAX_BITS) begin : g_pad
      assign session_kill_all = {{(MAX_BITS - NUM_SESSIONS) {1'b0}}, session_kill_reg};
      assign account_kill_all = {{(MAX_BITS - NUM_SESSIONS) {1'b0}}, account_kill_reg};
      assign reject_new_all   = {{(MAX_BITS - NUM_SESSIONS) {1'b0}}, reject_new_reg};
    end else begin : g_full
      assign session_kill_all = session_kill_reg;
      assign account_kill_all = account_kill_reg;
      assign reject_new_all   = reject_new_reg;
    end
  endgenerate

  // Drive register reads and lookups
  assign session_kill_word = session_kill_all[{read_word, 5'd0}+:32];
  assign account_kill_word = account_kill_all[{read_word, 5'd0}+:32];
  assign reject_new_word = reject_new_all[{read_word, 5'd0}+:32];
  assign global_kill = global_kill_reg;
  assign global_reject_new = global_reject_new_reg;
  assign reject_new = reject_new_reg;
  assign recover_refused = recover_refused_reg;

  assign kq_session_kill = session_kill_reg[kq_session];
  assign kq_account_kill = account_kill_reg[kq_account];
  assign kq_global_kill = global_kill_reg;
  assign kq_account_reject_new = reject_new_reg[kq_account];
  assign kq_global_reject_new = global_reject_new_reg;

endmodule
