// Innisfail-PTR pre-trade risk gate

`include "ptr_defs.vh"

module ptr_top #(
    parameter NUM_SESSIONS = 1024,
    parameter NUM_INSTRUMENTS = 16384,
    parameter NUM_ORDERS = 32768
) (
    input wire clk,
    input wire rst_n,
    // Client orders
    input wire [`PTR_DATA_W-1:0] s_ord_tdata,
    input wire [`PTR_KEEP_W-1:0] s_ord_tkeep,
    input wire s_ord_tlast,
    input wire s_ord_tvalid,
    output wire s_ord_tready,
    // Exchange feedback
    input wire [`PTR_DATA_W-1:0] s_fb_tdata,
    input wire [`PTR_KEEP_W-1:0] s_fb_tkeep,
    input wire s_fb_tlast,
    input wire s_fb_tvalid,
    output wire s_fb_tready,
    // Orders and generated cancels to the exchange
    output wire [`PTR_DATA_W-1:0] m_exch_tdata,
    output wire [`PTR_KEEP_W-1:0] m_exch_tkeep,
    output wire m_exch_tlast,
    output wire m_exch_tvalid,
    input wire m_exch_tready,
    // Rejects and cancel notices to clients
    output wire [`PTR_DATA_W-1:0] m_client_tdata,
    output wire [`PTR_KEEP_W-1:0] m_client_tkeep,
    output wire m_client_tlast,
    output wire m_client_tvalid,
    input wire m_client_tready,
    // Host control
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
    output wire irq
);

  localparam SESSION_W = $clog2(NUM_SESSIONS);
  localparam INSTR_W = $clog2(NUM_INSTRUMENTS);

  // Check the sizes
  localparam SESSIONS_OK = (NUM_SESSIONS >= 64) && (NUM_SESSIONS <= 1024) &&
      ((NUM_SESSIONS & (NUM_SESSIONS - 1)) == 0);
  localparam INSTRUMENTS_OK = (NUM_INSTRUMENTS >= 1024) && (NUM_INSTRUMENTS <= 16384) &&
      ((NUM_INSTRUMENTS & (NUM_INSTRUMENTS - 1)) == 0);
  localparam ORDERS_OK = (NUM_ORDERS >= 4096) && (NUM_ORDERS <= 32768) &&
      ((NUM_ORDERS & (NUM_ORDERS - 1)) == 0);

  // An unsupported size instantiates a module that does not exist, so that
  // every lint, simulation and synthesis tool stops at elaboration.
  generate
    if (!(SESSIONS_OK && INSTRUMENTS_OK && ORDERS_OK)) begin : g_size_check
      ptr_unsupported_size u_unsupported_size ();
    end
  endgenerate

  // Timebase and global state
  wire phase;
  wire [`PTR_TIME_W-1:0] now;
  wire gate_ready;
  wire [31:0] age_timeout;
  wire active_bank;

  // Admission and payload
  wire [5:0] exch_backlog;
  wire [5:0] client_backlog;
  wire buf_free;
  wire [`PTR_BUF_W-1:0] buf_free_slot;
  wire gc_pending;
  wire buf_alloc;
  wire gc_claim;
  wire pay_valid;
  wire [`PTR_BUF_W-1:0] pay_buf;
  wire [`PTR_BEAT_W-1:0] pay_beat;
  wire [`PTR_DATA_W-1:0] pay_data;

  // Slot start and message fields
  wire slot_valid;
  wire slot_gen;
  wire [`PTR_BUF_W-1:0] slot_buf;
  wire [`PTR_RAW_SESSION_W-1:0] fld_session;
  wire [`PTR_TYPE_W-1:0] fld_type;
  wire [`PTR_SEQ_W-1:0] fld_seq;
  wire [`PTR_CLORD_W-1:0] fld_clord;
  wire [31:0] fld_instrument;
  wire [7:0] fld_side;
  wire [`PTR_PRICE_W-1:0] fld_price;
  wire [`PTR_QTY_W-1:0] fld_quantity;
  wire fmt_valid;
  wire fmt_void;
  wire [`PTR_REASON_W-1:0] fmt_reason;

  // Reference lookups
  wire ses_valid;
  wire [SESSION_W-1:0] ses_account;
  wire ses_enabled;
  wire [31:0] ses_interval;
  wire [7:0] ses_burst;
  wire ses_error;
  wire ses_account_ok;
  wire lim_valid;
  wire ins_in_range;
  wire ins_enabled;
  wire ins_restricted;
  wire [`PTR_PRICE_W-1:0] ins_band_low;
  wire [`PTR_PRICE_W-1:0] ins_band_high;
  wire [`PTR_QTY_W-1:0] ins_max_qty;
  wire ins_error;
  wire [`PTR_NOTIONAL_W-1:0] acc_credit_buy;
  wire [`PTR_NOTIONAL_W-1:0] acc_credit_sell;
  wire [`PTR_NOTIONAL_W-1:0] acc_max_notional;
  wire [`PTR_QTY_W-1:0] acc_max_long;
  wire [`PTR_QTY_W-1:0] acc_max_short;
  wire acc_error;
  wire fbs_req_valid;
  wire [`PTR_RAW_SESSION_W-1:0] fbs_session;
  wire fbs_rsp_valid;
  wire [SESSION_W-1:0] fbs_account;
  wire fbs_enabled;
  wire fbs_error;

  // Kill and reject-new lookup
  wire [SESSION_W-1:0] kq_session;
  wire [SESSION_W-1:0] kq_account;
  wire kq_session_kill;
  wire kq_account_kill;
  wire kq_global_kill;
  wire kq_account_reject_new;
  wire kq_global_reject_new;

  // Order op, table checks and commit
  wire op_valid;
  wire [`PTR_OPK_W-1:0] op_kind;
  wire [SESSION_W-1:0] op_session;
  wire [SESSION_W-1:0] op_account;
  wire [`PTR_CLORD_W-1:0] op_clord;
  wire [INSTR_W-1:0] op_instrument;
  wire op_side;
  wire [`PTR_PRICE_W-1:0] op_price;
  wire [`PTR_QTY_W-1:0] op_quantity;
  wire [`PTR_NOTIONAL_W-1:0] op_notional;
  wire [`PTR_NOTIONAL_W-1:0] op_credit_thr;
  wire [`PTR_BIG_W-1:0] op_position_thr;
  wire exp_credit_ok;
  wire exp_position_ok;
  wire exp_full;
  wire exp_error;
  wire [`PTR_OST_W-1:0] ord_status;
  wire ord_error;
  wire commit_valid;
  wire commit_accept;

  // Outcome
  wire out_valid;
  wire [`PTR_OUT_W-1:0] out_kind;
  wire [`PTR_REASON_W-1:0] out_reason;
  wire [`PTR_BUF_W-1:0] out_buf;
  wire [`PTR_RAW_SESSION_W-1:0] out_session;
  wire [SESSION_W-1:0] out_account;
  wire out_account_ok;

  // Feedback ops
  wire inc_valid;
  wire inc_ready;
  wire [SESSION_W-1:0] inc_account;
  wire [INSTR_W-1:0] inc_instrument;
  wire inc_side;
  wire [`PTR_NOTIONAL_W-1:0] inc_notional;
  wire [`PTR_QTY_W-1:0] inc_quantity;
  wire rel_valid;
  wire rel_ready;
  wire [SESSION_W-1:0] rel_account;
  wire [INSTR_W-1:0] rel_instrument;
  wire rel_side;
  wire [`PTR_NOTIONAL_W-1:0] rel_notional;
  wire [`PTR_BIG_W-1:0] rel_quantity;
  wire match_valid;
  wire match_ready;
  wire [`PTR_MK_W-1:0] match_kind;
  wire [SESSION_W-1:0] match_session;
  wire [`PTR_CLORD_W-1:0] match_clord;
  wire [`PTR_QTY_W-1:0] match_quantity;
  wire mres_valid;
  wire mres_found;
  wire mres_applied;
  wire mres_error;
  wire [SESSION_W-1:0] mres_account;
  wire [INSTR_W-1:0] mres_instrument;
  wire mres_side;
  wire [`PTR_PRICE_W-1:0] mres_price;
  wire [`PTR_QTY_W-1:0] mres_quantity;
  wire [`PTR_QTY_W-1:0] mres_executed;
  wire [`PTR_PEND_W-1:0] mres_pending;
  wire [`PTR_PRICE_W-1:0] mres_new_price;
  wire [`PTR_QTY_W-1:0] mres_new_quantity;
  wire mres_closed;
  wire fb_rx;

  // Mass cancel and generated cancels
  wire mc_valid;
  wire [`PTR_MC_SCOPE_W-1:0] mc_scope;
  wire [SESSION_W-1:0] mc_index;
  wire mc_busy;
  wire [`PTR_MC_KINDS_W-1:0] mc_kinds;
  wire mc_done;
  wire [NUM_SESSIONS-1:0] mc_session_pending;
  wire [NUM_SESSIONS-1:0] mc_account_pending;
  wire gc_push_valid;
  wire [SESSION_W-1:0] gc_push_session;
  wire [SESSION_W-1:0] gc_push_account;
  wire [`PTR_CLORD_W-1:0] gc_push_clord;
  wire [INSTR_W-1:0] gc_push_instrument;
  wire gc_push_side;
  wire [`PTR_MC_SCOPE_W-1:0] gc_push_scope;
  wire [3:0] gc_room;

  // Host bus, faults and init
  wire host_req_valid;
  wire [`PTR_TBL_W-1:0] host_req_table;
  wire [`PTR_HOP_W-1:0] host_req_op;
  wire [`PTR_HOST_INDEX_W-1:0] host_req_index;
  wire [`PTR_HOST_KEY_W-1:0] host_req_key;
  wire [`PTR_HOST_DATA_W-1:0] host_req_data;
  wire [`PTR_UNITS-1:0] host_rsp_valid_units;
  wire [`PTR_UNITS*`PTR_HST_W-1:0] host_rsp_status_units;
  wire [`PTR_UNITS*`PTR_HOST_DATA_W-1:0] host_rsp_data_units;
  wire [`PTR_UNITS*`PTR_FAULT_W-1:0] fault_units;
  wire [`PTR_UNITS-1:0] init_done_units;

  // Order stream ingress
  ptr_ingress #(
      .NUM_SESSIONS(NUM_SESSIONS)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .gate_ready(gate_ready),
      .s_ord_tdata(s_ord_tdata),
      .s_ord_tkeep(s_ord_tkeep),
      .s_ord_tlast(s_ord_tlast),
      .s_ord_tvalid(s_ord_tvalid),
      .s_ord_tready(s_ord_tready),
      .exch_backlog(exch_backlog),
      .client_backlog(client_backlog),
      .buf_free(buf_free),
      .buf_free_slot(buf_free_slot),
      .gc_pending(gc_pending),
      .buf_alloc(buf_alloc),
      .gc_claim(gc_claim),
      .pay_valid(pay_valid),
      .pay_buf(pay_buf),
      .pay_beat(pay_beat),
      .pay_data(pay_data),
      .slot_valid(slot_valid),
      .slot_gen(slot_gen),
      .slot_buf(slot_buf),
      .fld_session(fld_session),
      .fld_type(fld_type),
      .fld_seq(fld_seq),
      .fld_clord(fld_clord),
      .fld_instrument(fld_instrument),
      .fld_side(fld_side),
      .fld_price(fld_price),
      .fld_quantity(fld_quantity),
      .ses_valid(ses_valid),
      .ses_account(ses_account),
      .ses_enabled(ses_enabled),
      .ses_error(ses_error),
      .ses_account_ok(ses_account_ok),
      .fmt_valid(fmt_valid),
      .fmt_void(fmt_void),
      .fmt_reason(fmt_reason),
      .host_req_valid(host_req_valid),
      .host_req_table(host_req_table),
      .host_req_op(host_req_op),
      .host_req_index(host_req_index),
      .host_req_key(host_req_key),
      .host_req_data(host_req_data),
      .host_rsp_valid(host_rsp_valid_units[`PTR_U_INGRESS]),
      .host_rsp_status(host_rsp_status_units[`PTR_U_INGRESS*`PTR_HST_W+:`PTR_HST_W]),
      .host_rsp_data(host_rsp_data_units[`PTR_U_INGRESS*`PTR_HOST_DATA_W+:`PTR_HOST_DATA_W]),
      .fault(fault_units[`PTR_U_INGRESS*`PTR_FAULT_W+:`PTR_FAULT_W]),
      .init_done(init_done_units[`PTR_U_INGRESS])
  );

  // Reference tables
  ptr_ref #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .slot_valid(slot_valid),
      .slot_gen(slot_gen),
      .fld_session(fld_session),
      .fld_instrument(fld_instrument),
      .ses_valid(ses_valid),
      .ses_account(ses_account),
      .ses_enabled(ses_enabled),
      .ses_interval(ses_interval),
      .ses_burst(ses_burst),
      .ses_error(ses_error),
      .ses_account_ok(ses_account_ok),
      .lim_valid(lim_valid),
      .ins_in_range(ins_in_range),
      .ins_enabled(ins_enabled),
      .ins_restricted(ins_restricted),
      .ins_band_low(ins_band_low),
      .ins_band_high(ins_band_high),
      .ins_max_qty(ins_max_qty),
      .ins_error(ins_error),
      .acc_credit_buy(acc_credit_buy),
      .acc_credit_sell(acc_credit_sell),
      .acc_max_notional(acc_max_notional),
      .acc_max_long(acc_max_long),
      .acc_max_short(acc_max_short),
      .acc_error(acc_error),
      .fbs_req_valid(fbs_req_valid),
      .fbs_session(fbs_session),
      .fbs_rsp_valid(fbs_rsp_valid),
      .fbs_account(fbs_account),
      .fbs_enabled(fbs_enabled),
      .fbs_error(fbs_error),
      .active_bank(active_bank),
      .host_req_valid(host_req_valid),
      .host_req_table(host_req_table),
      .host_req_op(host_req_op),
      .host_req_index(host_req_index),
      .host_req_key(host_req_key),
      .host_req_data(host_req_data),
      .host_rsp_valid(host_rsp_valid_units[`PTR_U_REF]),
      .host_rsp_status(host_rsp_status_units[`PTR_U_REF*`PTR_HST_W+:`PTR_HST_W]),
      .host_rsp_data(host_rsp_data_units[`PTR_U_REF*`PTR_HOST_DATA_W+:`PTR_HOST_DATA_W]),
      .fault(fault_units[`PTR_U_REF*`PTR_FAULT_W+:`PTR_FAULT_W]),
      .init_done(init_done_units[`PTR_U_REF])
  );

  // Decision pipeline
  ptr_chk #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .now(now),
      .slot_valid(slot_valid),
      .slot_gen(slot_gen),
      .slot_buf(slot_buf),
      .fld_session(fld_session),
      .fld_type(fld_type),
      .fld_seq(fld_seq),
      .fld_clord(fld_clord),
      .fld_instrument(fld_instrument),
      .fld_side(fld_side),
      .fld_price(fld_price),
      .fld_quantity(fld_quantity),
      .fmt_valid(fmt_valid),
      .fmt_void(fmt_void),
      .fmt_reason(fmt_reason),
      .ses_valid(ses_valid),
      .ses_account(ses_account),
      .ses_enabled(ses_enabled),
      .ses_interval(ses_interval),
      .ses_burst(ses_burst),
      .ses_error(ses_error),
      .ses_account_ok(ses_account_ok),
      .lim_valid(lim_valid),
      .ins_in_range(ins_in_range),
      .ins_enabled(ins_enabled),
      .ins_restricted(ins_restricted),
      .ins_band_low(ins_band_low),
      .ins_band_high(ins_band_high),
      .ins_max_qty(ins_max_qty),
      .ins_error(ins_error),
      .acc_credit_buy(acc_credit_buy),
      .acc_credit_sell(acc_credit_sell),
      .acc_max_notional(acc_max_notional),
      .acc_max_long(acc_max_long),
      .acc_max_short(acc_max_short),
      .acc_error(acc_error),
      .kq_session(kq_session),
      .kq_account(kq_account),
      .kq_session_kill(kq_session_kill),
      .kq_account_kill(kq_account_kill),
      .kq_global_kill(kq_global_kill),
      .kq_account_reject_new(kq_account_reject_new),
      .kq_global_reject_new(kq_global_reject_new),
      .op_valid(op_valid),
      .op_kind(op_kind),
      .op_session(op_session),
      .op_account(op_account),
      .op_clord(op_clord),
      .op_instrument(op_instrument),
      .op_side(op_side),
      .op_price(op_price),
      .op_quantity(op_quantity),
      .op_notional(op_notional),
      .op_credit_thr(op_credit_thr),
      .op_position_thr(op_position_thr),
      .exp_credit_ok(exp_credit_ok),
      .exp_position_ok(exp_position_ok),
      .exp_full(exp_full),
      .exp_error(exp_error),
      .ord_status(ord_status),
      .ord_error(ord_error),
      .commit_valid(commit_valid),
      .commit_accept(commit_accept),
      .out_valid(out_valid),
      .out_kind(out_kind),
      .out_reason(out_reason),
      .out_buf(out_buf),
      .out_session(out_session),
      .out_account(out_account),
      .out_account_ok(out_account_ok),
      .host_req_valid(host_req_valid),
      .host_req_table(host_req_table),
      .host_req_op(host_req_op),
      .host_req_index(host_req_index),
      .host_req_key(host_req_key),
      .host_req_data(host_req_data),
      .host_rsp_valid(host_rsp_valid_units[`PTR_U_CHK]),
      .host_rsp_status(host_rsp_status_units[`PTR_U_CHK*`PTR_HST_W+:`PTR_HST_W]),
      .host_rsp_data(host_rsp_data_units[`PTR_U_CHK*`PTR_HOST_DATA_W+:`PTR_HOST_DATA_W]),
      .fault(fault_units[`PTR_U_CHK*`PTR_FAULT_W+:`PTR_FAULT_W]),
      .init_done(init_done_units[`PTR_U_CHK])
  );

  // Exposure and position tables
  ptr_exp #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_exp (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .op_valid(op_valid),
      .op_kind(op_kind),
      .op_account(op_account),
      .op_instrument(op_instrument),
      .op_side(op_side),
      .op_quantity(op_quantity),
      .op_notional(op_notional),
      .op_credit_thr(op_credit_thr),
      .op_position_thr(op_position_thr),
      .exp_credit_ok(exp_credit_ok),
      .exp_position_ok(exp_position_ok),
      .exp_full(exp_full),
      .exp_error(exp_error),
      .commit_valid(commit_valid),
      .commit_accept(commit_accept),
      .inc_valid(inc_valid),
      .inc_ready(inc_ready),
      .inc_account(inc_account),
      .inc_instrument(inc_instrument),
      .inc_side(inc_side),
      .inc_notional(inc_notional),
      .inc_quantity(inc_quantity),
      .rel_valid(rel_valid),
      .rel_ready(rel_ready),
      .rel_account(rel_account),
      .rel_instrument(rel_instrument),
      .rel_side(rel_side),
      .rel_notional(rel_notional),
      .rel_quantity(rel_quantity),
      .host_req_valid(host_req_valid),
      .host_req_table(host_req_table),
      .host_req_op(host_req_op),
      .host_req_index(host_req_index),
      .host_req_key(host_req_key),
      .host_req_data(host_req_data),
      .host_rsp_valid(host_rsp_valid_units[`PTR_U_EXP]),
      .host_rsp_status(host_rsp_status_units[`PTR_U_EXP*`PTR_HST_W+:`PTR_HST_W]),
      .host_rsp_data(host_rsp_data_units[`PTR_U_EXP*`PTR_HOST_DATA_W+:`PTR_HOST_DATA_W]),
      .fault(fault_units[`PTR_U_EXP*`PTR_FAULT_W+:`PTR_FAULT_W]),
      .init_done(init_done_units[`PTR_U_EXP])
  );

  // Open-order tracker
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
      .ord_status(ord_status),
      .ord_error(ord_error),
      .commit_valid(commit_valid),
      .commit_accept(commit_accept),
      .match_valid(match_valid),
      .match_ready(match_ready),
      .match_kind(match_kind),
      .match_session(match_session),
      .match_clord(match_clord),
      .match_quantity(match_quantity),
      .mres_valid(mres_valid),
      .mres_found(mres_found),
      .mres_applied(mres_applied),
      .mres_error(mres_error),
      .mres_account(mres_account),
      .mres_instrument(mres_instrument),
      .mres_side(mres_side),
      .mres_price(mres_price),
      .mres_quantity(mres_quantity),
      .mres_executed(mres_executed),
      .mres_pending(mres_pending),
      .mres_new_price(mres_new_price),
      .mres_new_quantity(mres_new_quantity),
      .mres_closed(mres_closed),
      .mc_valid(mc_valid),
      .mc_scope(mc_scope),
      .mc_index(mc_index),
      .mc_busy(mc_busy),
      .mc_kinds(mc_kinds),
      .mc_done(mc_done),
      .mc_session_pending(mc_session_pending),
      .mc_account_pending(mc_account_pending),
      .gc_push_valid(gc_push_valid),
      .gc_push_session(gc_push_session),
      .gc_push_account(gc_push_account),
      .gc_push_clord(gc_push_clord),
      .gc_push_instrument(gc_push_instrument),
      .gc_push_side(gc_push_side),
      .gc_push_scope(gc_push_scope),
      .gc_room(gc_room),
      .host_req_valid(host_req_valid),
      .host_req_table(host_req_table),
      .host_req_op(host_req_op),
      .host_req_index(host_req_index),
      .host_req_key(host_req_key),
      .host_req_data(host_req_data),
      .host_rsp_valid(host_rsp_valid_units[`PTR_U_ORD]),
      .host_rsp_status(host_rsp_status_units[`PTR_U_ORD*`PTR_HST_W+:`PTR_HST_W]),
      .host_rsp_data(host_rsp_data_units[`PTR_U_ORD*`PTR_HOST_DATA_W+:`PTR_HOST_DATA_W]),
      .fault(fault_units[`PTR_U_ORD*`PTR_FAULT_W+:`PTR_FAULT_W]),
      .init_done(init_done_units[`PTR_U_ORD])
  );

  // Exchange feedback
  ptr_fb #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_fb (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .gate_ready(gate_ready),
      .s_fb_tdata(s_fb_tdata),
      .s_fb_tkeep(s_fb_tkeep),
      .s_fb_tlast(s_fb_tlast),
      .s_fb_tvalid(s_fb_tvalid),
      .s_fb_tready(s_fb_tready),
      .fbs_req_valid(fbs_req_valid),
      .fbs_session(fbs_session),
      .fbs_rsp_valid(fbs_rsp_valid),
      .fbs_account(fbs_account),
      .fbs_enabled(fbs_enabled),
      .fbs_error(fbs_error),
      .inc_valid(inc_valid),
      .inc_ready(inc_ready),
      .inc_account(inc_account),
      .inc_instrument(inc_instrument),
      .inc_side(inc_side),
      .inc_notional(inc_notional),
      .inc_quantity(inc_quantity),
      .match_valid(match_valid),
      .match_ready(match_ready),
      .match_kind(match_kind),
      .match_session(match_session),
      .match_clord(match_clord),
      .match_quantity(match_quantity),
      .mres_valid(mres_valid),
      .mres_found(mres_found),
      .mres_applied(mres_applied),
      .mres_error(mres_error),
      .mres_account(mres_account),
      .mres_instrument(mres_instrument),
      .mres_side(mres_side),
      .mres_price(mres_price),
      .mres_quantity(mres_quantity),
      .mres_executed(mres_executed),
      .mres_pending(mres_pending),
      .mres_new_price(mres_new_price),
      .mres_new_quantity(mres_new_quantity),
      .mres_closed(mres_closed),
      .rel_valid(rel_valid),
      .rel_ready(rel_ready),
      .rel_account(rel_account),
      .rel_instrument(rel_instrument),
      .rel_side(rel_side),
      .rel_notional(rel_notional),
      .rel_quantity(rel_quantity),
      .fb_rx(fb_rx),
      .host_req_valid(host_req_valid),
      .host_req_table(host_req_table),
      .host_req_op(host_req_op),
      .host_req_index(host_req_index),
      .host_req_key(host_req_key),
      .host_req_data(host_req_data),
      .host_rsp_valid(host_rsp_valid_units[`PTR_U_FB]),
      .host_rsp_status(host_rsp_status_units[`PTR_U_FB*`PTR_HST_W+:`PTR_HST_W]),
      .host_rsp_data(host_rsp_data_units[`PTR_U_FB*`PTR_HOST_DATA_W+:`PTR_HOST_DATA_W]),
      .fault(fault_units[`PTR_U_FB*`PTR_FAULT_W+:`PTR_FAULT_W]),
      .init_done(init_done_units[`PTR_U_FB])
  );

  // Output streams
  ptr_egress #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .m_exch_tdata(m_exch_tdata),
      .m_exch_tkeep(m_exch_tkeep),
      .m_exch_tlast(m_exch_tlast),
      .m_exch_tvalid(m_exch_tvalid),
      .m_exch_tready(m_exch_tready),
      .m_client_tdata(m_client_tdata),
      .m_client_tkeep(m_client_tkeep),
      .m_client_tlast(m_client_tlast),
      .m_client_tvalid(m_client_tvalid),
      .m_client_tready(m_client_tready),
      .exch_backlog(exch_backlog),
      .client_backlog(client_backlog),
      .buf_free(buf_free),
      .buf_free_slot(buf_free_slot),
      .gc_pending(gc_pending),
      .buf_alloc(buf_alloc),
      .gc_claim(gc_claim),
      .pay_valid(pay_valid),
      .pay_buf(pay_buf),
      .pay_beat(pay_beat),
      .pay_data(pay_data),
      .out_valid(out_valid),
      .out_kind(out_kind),
      .out_reason(out_reason),
      .out_buf(out_buf),
      .out_session(out_session),
      .out_account(out_account),
      .out_account_ok(out_account_ok),
      .gc_push_valid(gc_push_valid),
      .gc_push_session(gc_push_session),
      .gc_push_account(gc_push_account),
      .gc_push_clord(gc_push_clord),
      .gc_push_instrument(gc_push_instrument),
      .gc_push_side(gc_push_side),
      .gc_push_scope(gc_push_scope),
      .gc_room(gc_room),
      .host_req_valid(host_req_valid),
      .host_req_table(host_req_table),
      .host_req_op(host_req_op),
      .host_req_index(host_req_index),
      .host_req_key(host_req_key),
      .host_req_data(host_req_data),
      .host_rsp_valid(host_rsp_valid_units[`PTR_U_EGRESS]),
      .host_rsp_status(host_rsp_status_units[`PTR_U_EGRESS*`PTR_HST_W+:`PTR_HST_W]),
      .host_rsp_data(host_rsp_data_units[`PTR_U_EGRESS*`PTR_HOST_DATA_W+:`PTR_HOST_DATA_W]),
      .fault(fault_units[`PTR_U_EGRESS*`PTR_FAULT_W+:`PTR_FAULT_W]),
      .init_done(init_done_units[`PTR_U_EGRESS])
  );

  // Host control
  ptr_ctl #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_ORDERS(NUM_ORDERS)
  ) u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .phase(phase),
      .now(now),
      .gate_ready(gate_ready),
      .age_timeout(age_timeout),
      .init_done_units(init_done_units),
      .active_bank(active_bank),
      .kq_session(kq_session),
      .kq_account(kq_account),
      .kq_session_kill(kq_session_kill),
      .kq_account_kill(kq_account_kill),
      .kq_global_kill(kq_global_kill),
      .kq_account_reject_new(kq_account_reject_new),
      .kq_global_reject_new(kq_global_reject_new),
      .out_valid(out_valid),
      .out_kind(out_kind),
      .out_reason(out_reason),
      .fb_rx(fb_rx),
      .mc_valid(mc_valid),
      .mc_scope(mc_scope),
      .mc_index(mc_index),
      .mc_busy(mc_busy),
      .mc_kinds(mc_kinds),
      .mc_done(mc_done),
      .mc_session_pending(mc_session_pending),
      .mc_account_pending(mc_account_pending),
      .host_req_valid(host_req_valid),
      .host_req_table(host_req_table),
      .host_req_op(host_req_op),
      .host_req_index(host_req_index),
      .host_req_key(host_req_key),
      .host_req_data(host_req_data),
      .host_rsp_valid_units(host_rsp_valid_units),
      .host_rsp_status_units(host_rsp_status_units),
      .host_rsp_data_units(host_rsp_data_units),
      .fault_units(fault_units)
  );

endmodule
