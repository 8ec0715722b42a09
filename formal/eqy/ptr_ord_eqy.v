// Order tracker behind a host request gate and output registers

`include "ptr_defs.vh"

module ptr_ord_eqy #(
    parameter NUM_SESSIONS = 2,
    parameter NUM_INSTRUMENTS = 2,
    parameter NUM_ORDERS = 16,
    parameter SESSION_W = $clog2(NUM_SESSIONS),
    parameter INSTR_W = $clog2(NUM_INSTRUMENTS)
) (
    input wire clk,
    input wire rst_n,
    input wire phase,
    input wire [`PTR_TIME_W-1:0] now,
    input wire [31:0] age_timeout,
    input wire slot_valid,
    input wire slot_gen,
    input wire [`PTR_RAW_SESSION_W-1:0] fld_session,
    input wire [`PTR_CLORD_W-1:0] fld_clord,
    input wire op_valid,
    input wire [`PTR_OPK_W-1:0] op_kind,
    input wire [SESSION_W-1:0] op_session,
    input wire [SESSION_W-1:0] op_account,
    input wire [`PTR_CLORD_W-1:0] op_clord,
    input wire [INSTR_W-1:0] op_instrument,
    input wire op_side,
    input wire [`PTR_PRICE_W-1:0] op_price,
    input wire [`PTR_QTY_W-1:0] op_quantity,
    output wire [`PTR_OST_W-1:0] ord_status,
    output wire ord_error,
    input wire commit_valid,
    input wire commit_accept,
    input wire match_valid,
    output wire match_ready,
    input wire [`PTR_MK_W-1:0] match_kind,
    input wire [SESSION_W-1:0] match_session,
    input wire [`PTR_CLORD_W-1:0] match_clord,
    input wire [`PTR_QTY_W-1:0] match_quantity,
    output wire mres_valid,
    output wire mres_found,
    output wire mres_applied,
    output wire mres_error,
    output wire [SESSION_W-1:0] mres_account,
    output wire [INSTR_W-1:0] mres_instrument,
    output wire mres_side,
    output wire [`PTR_PRICE_W-1:0] mres_price,
    output wire [`PTR_QTY_W-1:0] mres_quantity,
    output wire [`PTR_QTY_W-1:0] mres_executed,
    output wire [`PTR_PEND_W-1:0] mres_pending,
    output wire [`PTR_PRICE_W-1:0] mres_new_price,
    output wire [`PTR_QTY_W-1:0] mres_new_quantity,
    output wire mres_closed,
    input wire mc_valid,
    input wire [`PTR_MC_SCOPE_W-1:0] mc_scope,
    input wire [15:0] mc_index,
    output wire mc_done,
    output wire gc_push_valid,
    output wire [SESSION_W-1:0] gc_push_session,
    output wire [SESSION_W-1:0] gc_push_account,
    output wire [`PTR_CLORD_W-1:0] gc_push_clord,
    output wire [INSTR_W-1:0] gc_push_instrument,
    output wire gc_push_side,
    output wire [`PTR_MC_SCOPE_W-1:0] gc_push_scope,
    input wire [3:0] gc_room,
    input wire host_req_valid,
    input wire [`PTR_TBL_W-1:0] host_req_table,
    input wire [`PTR_HOP_W-1:0] host_req_op,
    input wire [`PTR_HOST_INDEX_W-1:0] host_req_index,
    input wire [`PTR_HOST_KEY_W-1:0] host_req_key,
    input wire [`PTR_HOST_DATA_W-1:0] host_req_data,
    output wire host_rsp_valid,
    output wire [`PTR_HST_W-1:0] host_rsp_status,
    output wire [`PTR_HOST_DATA_W-1:0] host_rsp_data,
    output wire [`PTR_FAULT_W-1:0] fault,
    output wire init_done
);

  wire [`PTR_OST_W-1:0] ord_ord_status;
  wire ord_ord_error;
  wire ord_match_ready;
  wire ord_mres_valid;
  wire ord_mres_found;
  wire ord_mres_applied;
  wire ord_mres_error;
  wire [SESSION_W-1:0] ord_mres_account;
  wire [INSTR_W-1:0] ord_mres_instrument;
  wire ord_mres_side;
  wire [`PTR_PRICE_W-1:0] ord_mres_price;
  wire [`PTR_QTY_W-1:0] ord_mres_quantity;
  wire [`PTR_QTY_W-1:0] ord_mres_executed;
  wire [`PTR_PEND_W-1:0] ord_mres_pending;
  wire [`PTR_PRICE_W-1:0] ord_mres_new_price;
  wire [`PTR_QTY_W-1:0] ord_mres_new_quantity;
  wire ord_mres_closed;
  wire ord_mc_done;
  wire ord_gc_push_valid;
  wire [SESSION_W-1:0] ord_gc_push_session;
  wire [SESSION_W-1:0] ord_gc_push_account;
  wire [`PTR_CLORD_W-1:0] ord_gc_push_clord;
  wire [INSTR_W-1:0] ord_gc_push_instrument;
  wire ord_gc_push_side;
  wire [`PTR_MC_SCOPE_W-1:0] ord_gc_push_scope;
  wire ord_host_rsp_valid;
  wire [`PTR_HST_W-1:0] ord_host_rsp_status;
  wire [`PTR_HOST_DATA_W-1:0] ord_host_rsp_data;
  wire [`PTR_FAULT_W-1:0] ord_fault;
  wire ord_init_done;

  reg [`PTR_OST_W-1:0] ord_status_reg;
  reg ord_error_reg;
  reg match_ready_reg;
  reg mres_valid_reg;
  reg mres_found_reg;
  reg mres_applied_reg;
  reg mres_error_reg;
  reg [SESSION_W-1:0] mres_account_reg;
  reg [INSTR_W-1:0] mres_instrument_reg;
  reg mres_side_reg;
  reg [`PTR_PRICE_W-1:0] mres_price_reg;
  reg [`PTR_QTY_W-1:0] mres_quantity_reg;
  reg [`PTR_QTY_W-1:0] mres_executed_reg;
  reg [`PTR_PEND_W-1:0] mres_pending_reg;
  reg [`PTR_PRICE_W-1:0] mres_new_price_reg;
  reg [`PTR_QTY_W-1:0] mres_new_quantity_reg;
  reg mres_closed_reg;
  reg mc_done_reg;
  reg gc_push_valid_reg;
  reg [SESSION_W-1:0] gc_push_session_reg;
  reg [SESSION_W-1:0] gc_push_account_reg;
  reg [`PTR_CLORD_W-1:0] gc_push_clord_reg;
  reg [INSTR_W-1:0] gc_push_instrument_reg;
  reg gc_push_side_reg;
  reg [`PTR_MC_SCOPE_W-1:0] gc_push_scope_reg;
  reg host_rsp_valid_reg;
  reg [`PTR_HST_W-1:0] host_rsp_status_reg;
  reg [`PTR_HOST_DATA_W-1:0] host_rsp_data_reg;
  reg [`PTR_FAULT_W-1:0] fault_reg;
  reg init_done_reg;
  reg outstanding_reg;
  wire ord_host_req_valid;

  // Hold back host requests while an order or order-key command is open, as
  // ptr_ctl does by waiting for the owner's response
  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 1'b0;
    end else if (ord_host_rsp_valid) begin
      outstanding_reg <= 1'b0;
    end else if (ord_host_req_valid && ((host_req_table == `PTR_TBL_ORDER) || (host_req_table == `PTR_TBL_ORDER_KEY))) begin
      outstanding_reg <= 1'b1;
    end
  end

  assign ord_host_req_valid = host_req_valid && !outstanding_reg;

  ptr_ord #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_ORDERS(NUM_ORDERS)
  ) u_ord (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .now(now),
      .age_timeout(age_timeout),
      .slot_valid(slot_valid),
      .slot_gen(slot_gen),
      .fld_session(fld_session),
      .fld_clord(fld_clord),
      .op_valid(op_valid),
      .op_kind(op_kind),
      .op_session(op_session),
      .op_account(op_account),
      .op_clord(op_clord),
      .op_instrument(op_instrument),
      .op_side(op_side),
      .op_price(op_price),
      .op_quantity(op_quantity),
      .ord_status(ord_ord_status),
      .ord_error(ord_ord_error),
      .commit_valid(commit_valid),
      .commit_accept(commit_accept),
      .match_valid(match_valid),
      .match_ready(ord_match_ready),
      .match_kind(match_kind),
      .match_session(match_session),
      .match_clord(match_clord),
      .match_quantity(match_quantity),
      .mres_valid(ord_mres_valid),
      .mres_found(ord_mres_found),
      .mres_applied(ord_mres_applied),
      .mres_error(ord_mres_error),
      .mres_account(ord_mres_account),
      .mres_instrument(ord_mres_instrument),
      .mres_side(ord_mres_side),
      .mres_price(ord_mres_price),
      .mres_quantity(ord_mres_quantity),
      .mres_executed(ord_mres_executed),
      .mres_pending(ord_mres_pending),
      .mres_new_price(ord_mres_new_price),
      .mres_new_quantity(ord_mres_new_quantity),
      .mres_closed(ord_mres_closed),
      .mc_valid(mc_valid),
      .mc_scope(mc_scope),
      .mc_index(mc_index),
      .mc_done(ord_mc_done),
      .gc_push_valid(ord_gc_push_valid),
      .gc_push_session(ord_gc_push_session),
      .gc_push_account(ord_gc_push_account),
      .gc_push_clord(ord_gc_push_clord),
      .gc_push_instrument(ord_gc_push_instrument),
      .gc_push_side(ord_gc_push_side),
      .gc_push_scope(ord_gc_push_scope),
      .gc_room(gc_room),
      .host_req_valid(ord_host_req_valid),
      .host_req_table(host_req_table),
      .host_req_op(host_req_op),
      .host_req_index(host_req_index),
      .host_req_key(host_req_key),
      .host_req_data(host_req_data),
      .host_rsp_valid(ord_host_rsp_valid),
      .host_rsp_status(ord_host_rsp_status),
      .host_rsp_data(ord_host_rsp_data),
      .fault(ord_fault),
      .init_done(ord_init_done)
  );

  // Delay every output by one cycle, so that no output port is another
  // name of a register the proof leaves unmatched
  always @(posedge clk) begin
    ord_status_reg <= ord_ord_status;
    ord_error_reg <= ord_ord_error;
    match_ready_reg <= ord_match_ready;
    mres_valid_reg <= ord_mres_valid;
    mres_found_reg <= ord_mres_found;
    mres_applied_reg <= ord_mres_applied;
    mres_error_reg <= ord_mres_error;
    mres_account_reg <= ord_mres_account;
    mres_instrument_reg <= ord_mres_instrument;
    mres_side_reg <= ord_mres_side;
    mres_price_reg <= ord_mres_price;
    mres_quantity_reg <= ord_mres_quantity;
    mres_executed_reg <= ord_mres_executed;
    mres_pending_reg <= ord_mres_pending;
    mres_new_price_reg <= ord_mres_new_price;
    mres_new_quantity_reg <= ord_mres_new_quantity;
    mres_closed_reg <= ord_mres_closed;
    mc_done_reg <= ord_mc_done;
    gc_push_valid_reg <= ord_gc_push_valid;
    gc_push_session_reg <= ord_gc_push_session;
    gc_push_account_reg <= ord_gc_push_account;
    gc_push_clord_reg <= ord_gc_push_clord;
    gc_push_instrument_reg <= ord_gc_push_instrument;
    gc_push_side_reg <= ord_gc_push_side;
    gc_push_scope_reg <= ord_gc_push_scope;
    host_rsp_valid_reg <= ord_host_rsp_valid;
    host_rsp_status_reg <= ord_host_rsp_status;
    host_rsp_data_reg <= ord_host_rsp_data;
    fault_reg <= ord_fault;
    init_done_reg <= ord_init_done;
  end

  assign ord_status = ord_status_reg;
  assign ord_error = ord_error_reg;
  assign match_ready = match_ready_reg;
  assign mres_valid = mres_valid_reg;
  assign mres_found = mres_found_reg;
  assign mres_applied = mres_applied_reg;
  assign mres_error = mres_error_reg;
  assign mres_account = mres_account_reg;
  assign mres_instrument = mres_instrument_reg;
  assign mres_side = mres_side_reg;
  assign mres_price = mres_price_reg;
  assign mres_quantity = mres_quantity_reg;
  assign mres_executed = mres_executed_reg;
  assign mres_pending = mres_pending_reg;
  assign mres_new_price = mres_new_price_reg;
  assign mres_new_quantity = mres_new_quantity_reg;
  assign mres_closed = mres_closed_reg;
  assign mc_done = mc_done_reg;
  assign gc_push_valid = gc_push_valid_reg;
  assign gc_push_session = gc_push_session_reg;
  assign gc_push_account = gc_push_account_reg;
  assign gc_push_clord = gc_push_clord_reg;
  assign gc_push_instrument = gc_push_instrument_reg;
  assign gc_push_side = gc_push_side_reg;
  assign gc_push_scope = gc_push_scope_reg;
  assign host_rsp_valid = host_rsp_valid_reg;
  assign host_rsp_status = host_rsp_status_reg;
  assign host_rsp_data = host_rsp_data_reg;
  assign fault = fault_reg;
  assign init_done = init_done_reg;

endmodule
