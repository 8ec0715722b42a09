// Host controller checker

`include "ptr_defs.vh"

module ptr_ctl_checker #(
    parameter int NUM_SESSIONS = 1024,
    parameter int SESSION_W = $clog2(NUM_SESSIONS)
) (
    input logic                               clk,
    input logic                               rst_n,
    // APB
    input logic                               s_apb_psel,
    input logic                               s_apb_penable,
    input logic                               s_apb_pwrite,
    input logic [        `PTR_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [        `PTR_APB_DATA_W-1:0] s_apb_pwdata,
    input logic                               s_apb_pready,
    input logic                               s_apb_pslverr,
    input logic                               irq,
    // Timebase
    input logic                               phase,
    input logic [            `PTR_TIME_W-1:0] now,
    input logic                               gate_ready,
    input logic [             `PTR_UNITS-1:0] init_done_units,
    // Host table access
    input logic                               host_req_valid,
    input logic [             `PTR_TBL_W-1:0] host_req_table,
    input logic [             `PTR_UNITS-1:0] host_rsp_valid_units,
    // Mass cancel
    input logic                               mc_valid,
    input logic                               mc_busy_now,
    input logic                               mc_done,
    // Faults and reject-new
    input logic [`PTR_UNITS*`PTR_FAULT_W-1:0] fault_units,
    input logic [           NUM_SESSIONS-1:0] reject_new,
    input logic                               global_reject_new,
    // Internal state
    input logic                               cmd_busy_reg,
    input logic [             `PTR_IRQ_W-1:0] irq_status_reg,
    input logic [             `PTR_IRQ_W-1:0] irq_enable_reg,
    input logic [                        4:0] log_level
);

  logic apb_write;
  logic [15:0] reg_address;
  logic command_write;
  logic busy_command_write;
  logic mc_write;
  logic mc_malformed;
  logic table_command_write;
  logic outstanding_q;
  logic [`PTR_UNITS-1:0] owner_q;
  logic [`PTR_UNITS-1:0] request_owner;
  logic owner_response;

  // Decode command writes, ignoring the byte offset as the design does
  assign apb_write = s_apb_psel && s_apb_penable && s_apb_pwrite;
  assign reg_address = s_apb_paddr & 16'hFFFC;
  assign table_command_write = apb_write && reg_address == `PTR_REG_TBL_CMD;
  assign command_write = apb_write &&
      (reg_address == `PTR_REG_TBL_CMD || reg_address == `PTR_REG_SESSION_RESET ||
       reg_address == `PTR_REG_RECOVER_CMD || reg_address == `PTR_REG_MC_CMD);
  assign busy_command_write = command_write && reg_address != `PTR_REG_MC_CMD;
  assign mc_write = apb_write && reg_address == `PTR_REG_MC_CMD;
  assign mc_malformed = s_apb_pwdata[1:0] == 2'd0 ||
      (s_apb_pwdata[1:0] != 2'd3 && s_apb_pwdata[31:16] >= 32'(NUM_SESSIONS));

  // Map tables to owning units
  always_comb begin
    request_owner = '0;
    case (host_req_table)
      `PTR_TBL_SESSION, `PTR_TBL_INSTRUMENT, `PTR_TBL_ACCOUNT: request_owner[`PTR_U_REF] = 1'b1;
      `PTR_TBL_EXPOSURE, `PTR_TBL_POSITION: request_owner[`PTR_U_EXP] = 1'b1;
      `PTR_TBL_ORDER, `PTR_TBL_ORDER_KEY: request_owner[`PTR_U_ORD] = 1'b1;
      `PTR_TBL_IN_SEQ: request_owner[`PTR_U_INGRESS] = 1'b1;
      `PTR_TBL_FB_SEQ: request_owner[`PTR_U_FB] = 1'b1;
      `PTR_TBL_THROTTLE: request_owner[`PTR_U_CHK] = 1'b1;
      `PTR_TBL_EXCH_SEQ, `PTR_TBL_CLIENT_SEQ: request_owner[`PTR_U_EGRESS] = 1'b1;
      default: request_owner = '0;
    endcase
  end

  // Track the outstanding host request
  assign owner_response = outstanding_q && |(host_rsp_valid_units & owner_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
      owner_q <= '0;
    end else if (host_req_valid) begin
      outstanding_q <= 1'b1;
      owner_q <= request_owner;
    end else if (owner_response) begin
      outstanding_q <= 1'b0;
    end
  end

  // Check the host request bus
  request_not_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_valid |-> !outstanding_q);

  request_has_owner :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_valid |-> request_owner != '0);

  response_from_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      |host_rsp_valid_units |-> outstanding_q && (host_rsp_valid_units & ~owner_q) == '0);

  request_after_command_or_response :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_valid |-> $past(
      command_write && !s_apb_pslverr
  ) || $past(
      owner_response
  ));

  table_command_issues_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_command_write && !s_apb_pslverr |=> host_req_valid == cmd_busy_reg);

  busy_command_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_command_write && cmd_busy_reg |-> s_apb_pslverr);

  // A mass cancel is refused only when malformed, and each accepted one
  // reaches the walker in the next cycle
  mass_cancel_refused_when_malformed :
  assert property (@(posedge clk) disable iff (!rst_n) mc_write |-> s_apb_pslverr == mc_malformed);

  mass_cancel_passed_on :
  assert property (@(posedge clk) disable iff (!rst_n) mc_write && !mc_malformed |=> mc_valid && mc_busy_now);

  mass_cancel_only_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) mc_valid |-> $past(mc_write && !mc_malformed));

  mass_cancel_done_raises_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
      mc_done || $fell(mc_busy_now) |=> irq_status_reg[`PTR_IRQ_MC_DONE]);

  // Check the APB response
  pready_only_out_of_reset :
  assert property (@(posedge clk) s_apb_pready == rst_n);

  pslverr_only_on_commands :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> command_write);

  // Check the timebase
  timebase_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rst_n) |-> !phase && now == '0);

  phase_toggles :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> phase == !$past(phase));

  now_counts :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> now == $past(now) + 1'b1);

  gate_ready_from_units :
  assert property (@(posedge clk) disable iff (!rst_n) gate_ready == $past(&init_done_units));

  // Check faults reach reject-new in the next cycle
  for (genvar unit = 0; unit < `PTR_UNITS; unit++) begin : g_fault
    // The entry field does not decide the reject-new bit
    /* verilator lint_off UNUSEDSIGNAL */
    logic [`PTR_FAULT_W-1:0] fault_event;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [15:0] fault_account;
    logic counted_only;
    logic account_scope;

    assign fault_event   = fault_units[unit*`PTR_FAULT_W+:`PTR_FAULT_W];
    assign fault_account = fault_event[`PTR_FAULT_ACCOUNT];
    assign counted_only  = fault_event[`PTR_FAULT_CAUSE] == `PTR_CAUSE_ECC_SINGLE ||
        fault_event[`PTR_FAULT_CAUSE] == `PTR_CAUSE_SLOT_LOST ||
        (fault_event[`PTR_FAULT_CAUSE] == `PTR_CAUSE_ECC_DOUBLE &&
         fault_event[`PTR_FAULT_TABLE] == `PTR_TBL_INSTRUMENT);
    assign account_scope = !fault_event[`PTR_FAULT_GLOBAL] && fault_account[15:SESSION_W] == '0;

    fault_sets_account_reject_new :
    assert property (@(posedge clk) disable iff (!rst_n)
        fault_event[`PTR_FAULT_VALID] && !counted_only && account_scope
        |=> reject_new[$past(
        fault_account[SESSION_W-1:0]
    )]);

    fault_sets_global_reject_new :
    assert property (@(posedge clk) disable iff (!rst_n)
        fault_event[`PTR_FAULT_VALID] && !counted_only && !account_scope |=> global_reject_new);
  end

  // Check interrupts and the error log
  irq_from_enabled_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_reg & irq_enable_reg));

  log_level_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) log_level <= `PTR_ERRLOG_DEPTH);

  mc_valid_pulses :
  assert property (@(posedge clk) disable iff (!rst_n) mc_valid |=> !mc_valid);

endmodule
