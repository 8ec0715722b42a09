// Position table with registered outputs

`include "ptr_defs.vh"

module ptr_exp_position_eqy #(
    parameter NUM_SESSIONS = 2,
    parameter NUM_INSTRUMENTS = 16,
    parameter SESSION_W = $clog2(NUM_SESSIONS),
    parameter INSTR_W = $clog2(NUM_INSTRUMENTS)
) (
    input wire clk,
    input wire rst_n,
    input wire issue_valid,
    input wire issue_order,
    input wire [`PTR_OPK_W-1:0] issue_order_kind,
    input wire issue_increase,
    input wire issue_release,
    input wire issue_host,
    input wire [`PTR_HOP_W-1:0] issue_host_op,
    input wire issue_scrub,
    input wire [SESSION_W-1:0] issue_account,
    input wire [INSTR_W-1:0] issue_instrument,
    input wire issue_side,
    input wire [`PTR_BIG_W-1:0] issue_amount,
    input wire [`PTR_BIG_W-1:0] issue_position_thr,
    input wire [3*`PTR_BIG_W-1:0] issue_host_data,
    input wire commit_valid,
    input wire commit_accept,
    output wire check_position_ok,
    output wire check_full,
    output wire check_error,
    output wire host_rsp_valid,
    output wire [`PTR_HST_W-1:0] host_rsp_status,
    output wire [`PTR_HOST_DATA_W-1:0] host_rsp_data,
    input wire tracker_cancel,
    output wire snapshot_start,
    output wire [`PTR_FAULT_W-1:0] fault_ecc,
    output wire [`PTR_FAULT_W-1:0] fault_full,
    output wire init_done
);

  wire position_check_position_ok;
  wire position_check_full;
  wire position_check_error;
  wire position_host_rsp_valid;
  wire [`PTR_HST_W-1:0] position_host_rsp_status;
  wire [`PTR_HOST_DATA_W-1:0] position_host_rsp_data;
  wire position_snapshot_start;
  wire [`PTR_FAULT_W-1:0] position_fault_ecc;
  wire [`PTR_FAULT_W-1:0] position_fault_full;
  wire position_init_done;

  reg check_position_ok_reg;
  reg check_full_reg;
  reg check_error_reg;
  reg host_rsp_valid_reg;
  reg [`PTR_HST_W-1:0] host_rsp_status_reg;
  reg [`PTR_HOST_DATA_W-1:0] host_rsp_data_reg;
  reg snapshot_start_reg;
  reg [`PTR_FAULT_W-1:0] fault_ecc_reg;
  reg [`PTR_FAULT_W-1:0] fault_full_reg;
  reg init_done_reg;

  ptr_exp_position #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_position (
      .clk(clk),
      .rst_n(rst_n),
      .issue_valid(issue_valid),
      .issue_order(issue_order),
      .issue_order_kind(issue_order_kind),
      .issue_increase(issue_increase),
      .issue_release(issue_release),
      .issue_host(issue_host),
      .issue_host_op(issue_host_op),
      .issue_scrub(issue_scrub),
      .issue_account(issue_account),
      .issue_instrument(issue_instrument),
      .issue_side(issue_side),
      .issue_amount(issue_amount),
      .issue_position_thr(issue_position_thr),
      .issue_host_data(issue_host_data),
      .commit_valid(commit_valid),
      .commit_accept(commit_accept),
      .check_position_ok(position_check_position_ok),
      .check_full(position_check_full),
      .check_error(position_check_error),
      .host_rsp_valid(position_host_rsp_valid),
      .host_rsp_status(position_host_rsp_status),
      .host_rsp_data(position_host_rsp_data),
      .tracker_cancel(tracker_cancel),
      .snapshot_start(position_snapshot_start),
      .fault_ecc(position_fault_ecc),
      .fault_full(position_fault_full),
      .init_done(position_init_done)
  );

  // Delay every output by one cycle. An output port that is also a register
  // of the table would be matched by its port name and cut the proof there.
  always @(posedge clk) begin
    check_position_ok_reg <= position_check_position_ok;
    check_full_reg <= position_check_full;
    check_error_reg <= position_check_error;
    host_rsp_valid_reg <= position_host_rsp_valid;
    host_rsp_status_reg <= position_host_rsp_status;
    host_rsp_data_reg <= position_host_rsp_data;
    snapshot_start_reg <= position_snapshot_start;
    fault_ecc_reg <= position_fault_ecc;
    fault_full_reg <= position_fault_full;
    init_done_reg <= position_init_done;
  end

  assign check_position_ok = check_position_ok_reg;
  assign check_full = check_full_reg;
  assign check_error = check_error_reg;
  assign host_rsp_valid = host_rsp_valid_reg;
  assign host_rsp_status = host_rsp_status_reg;
  assign host_rsp_data = host_rsp_data_reg;
  assign snapshot_start = snapshot_start_reg;
  assign fault_ecc = fault_ecc_reg;
  assign fault_full = fault_full_reg;
  assign init_done = init_done_reg;

endmodule
