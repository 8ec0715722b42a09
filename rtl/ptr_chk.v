// Decision pipeline

`include "ptr_defs.vh"

module ptr_chk #(
    parameter NUM_SESSIONS = 1024,
    parameter NUM_INSTRUMENTS = 16384,
    parameter SESSION_W = $clog2(NUM_SESSIONS),
    parameter INSTR_W = $clog2(NUM_INSTRUMENTS)
) (
    input wire clk,
    input wire rst_n,
    input wire phase,
    input wire [`PTR_TIME_W-1:0] now,
    // Slot start, c1, and held message fields
    input wire slot_valid,
    input wire slot_gen,
    input wire [`PTR_BUF_W-1:0] slot_buf,
    input wire [`PTR_RAW_SESSION_W-1:0] fld_session,
    input wire [`PTR_TYPE_W-1:0] fld_type,
    input wire [`PTR_SEQ_W-1:0] fld_seq,
    input wire [`PTR_CLORD_W-1:0] fld_clord,
    input wire [31:0] fld_instrument,
    input wire [7:0] fld_side,
    input wire [`PTR_PRICE_W-1:0] fld_price,
    input wire [`PTR_QTY_W-1:0] fld_quantity,
    // Format verdict, c9
    input wire fmt_valid,
    input wire fmt_void,
    input wire [`PTR_REASON_W-1:0] fmt_reason,
    // Session entry, c4
    input wire ses_valid,
    input wire [SESSION_W-1:0] ses_account,
    input wire ses_enabled,
    input wire [31:0] ses_interval,
    input wire [7:0] ses_burst,
    input wire ses_error,
    input wire ses_account_ok,
    // Instrument and account entries, c7
    input wire lim_valid,
    input wire ins_in_range,
    input wire ins_enabled,
    input wire ins_restricted,
    input wire [`PTR_PRICE_W-1:0] ins_band_low,
    input wire [`PTR_PRICE_W-1:0] ins_band_high,
    input wire [`PTR_QTY_W-1:0] ins_max_qty,
    input wire ins_error,
    input wire [`PTR_NOTIONAL_W-1:0] acc_credit_buy,
    input wire [`PTR_NOTIONAL_W-1:0] acc_credit_sell,
    input wire [`PTR_NOTIONAL_W-1:0] acc_max_notional,
    input wire [`PTR_QTY_W-1:0] acc_max_long,
    input wire [`PTR_QTY_W-1:0] acc_max_short,
    input wire acc_error,
    // Kill and reject-new lookup, index driven in c15
    output wire [SESSION_W-1:0] kq_session,
    output wire [SESSION_W-1:0] kq_account,
    input wire kq_session_kill,
    input wire kq_account_kill,
    input wire kq_global_kill,
    input wire kq_account_reject_new,
    input wire kq_global_reject_new,
    // Order op, c12
    output wire op_valid,
    output wire [`PTR_OPK_W-1:0] op_kind,
    output wire [SESSION_W-1:0] op_session,
    output wire [SESSION_W-1:0] op_account,
    output wire [`PTR_CLORD_W-1:0] op_clord,
    output wire [INSTR_W-1:0] op_instrument,
    output wire op_side,
    output wire [`PTR_PRICE_W-1:0] op_price,
    output wire [`PTR_QTY_W-1:0] op_quantity,
    output wire [`PTR_NOTIONAL_W-1:0] op_notional,
    output wire [`PTR_NOTIONAL_W-1:0] op_credit_thr,
    output wire [`PTR_BIG_W-1:0] op_position_thr,
    // Table checks, c15
    input wire exp_credit_ok,
    input wire exp_position_ok,
    input wire exp_full,
    input wire exp_error,
    input wire [`PTR_OST_W-1:0] ord_status,
    input wire ord_error,
    // Commit, c16
    output wire commit_valid,
    output wire commit_accept,
    // Outcome, c17
    output wire out_valid,
    output wire [`PTR_OUT_W-1:0] out_kind,
    output wire [`PTR_REASON_W-1:0] out_reason,
    output wire [`PTR_BUF_W-1:0] out_buf,
    output wire [`PTR_RAW_SESSION_W-1:0] out_session,
    output wire [SESSION_W-1:0] out_account,
    output wire out_account_ok,
    // Host table access
    input wire host_req_valid,
    input wire [`PTR_TBL_W-1:0] host_req_table,
    input wire [`PTR_HOP_W-1:0] host_req_op,
    input wire [`PTR_HOST_INDEX_W-1:0] host_req_index,
    input wire [`PTR_HOST_KEY_W-1:0] host_req_key,
    input wire [`PTR_HOST_DATA_W-1:0] host_req_data,
    output wire host_rsp_valid,
    output wire [`PTR_HST_W-1:0] host_rsp_status,
    output wire [`PTR_HOST_DATA_W-1:0] host_rsp_data,
    // Faults and init
    output wire [`PTR_FAULT_W-1:0] fault,
    output wire init_done
);

  localparam LAST_STAGE = 16;
  localparam [31:0] SESSION_COUNT = NUM_SESSIONS;
  localparam [`PTR_RAW_SESSION_W-1:0] SESSION_LIMIT = SESSION_COUNT[`PTR_RAW_SESSION_W-1:0];
  localparam [`PTR_NOTIONAL_W-1:0] NOTIONAL_ZERO = 0;
  localparam [`PTR_BIG_W-`PTR_QTY_W-1:0] QTY_PAD = 0;

  // Slot pipeline, one bit per cycle of the order timeline
  reg [LAST_STAGE:2] stage_reg;
  reg [`PTR_OPK_W-1:0] kind;

  // Slot start, c1
  reg gen_a_reg;
  reg [`PTR_BUF_W-1:0] buf_a_reg;
  reg [`PTR_RAW_SESSION_W-1:0] session_a_reg;
  reg [`PTR_OPK_W-1:0] kind_a_reg;

  // Session entry, c4
  reg [SESSION_W-1:0] account_b_reg;
  reg ses_ok_b_reg;
  reg ses_error_b_reg;
  reg account_ok_b_reg;

  // Reference entries and product, c7
  wire product_valid;
  wire [`PTR_NOTIONAL_W-1:0] product;
  reg [`PTR_NOTIONAL_W-1:0] product_c_reg;
  reg instrument_bad_c_reg;
  reg restricted_c_reg;
  reg reference_error_c_reg;
  reg [`PTR_PRICE_W-1:0] band_low_c_reg;
  reg [`PTR_PRICE_W-1:0] band_high_c_reg;
  reg [`PTR_QTY_W-1:0] max_qty_c_reg;
  reg [`PTR_NOTIONAL_W-1:0] max_notional_c_reg;
  reg [`PTR_NOTIONAL_W-1:0] credit_limit_c_reg;
  reg [`PTR_QTY_W-1:0] position_limit_c_reg;
  reg [`PTR_PRICE_W-1:0] price_c_reg;
  reg [`PTR_QTY_W-1:0] quantity_c_reg;
  reg [`PTR_CLORD_W-1:0] clord_c_reg;
  reg [INSTR_W-1:0] instrument_c_reg;
  reg side_c_reg;

  // Static checks and thresholds, c8
  reg instrument_bad_d_reg;
  reg restricted_d_reg;
  reg reference_error_d_reg;
  reg collar_d_reg;
  reg max_qty_d_reg;
  reg max_notional_d_reg;
  reg credit_static_d_reg;
  reg [`PTR_NOTIONAL_W-1:0] credit_thr_d_reg;
  reg [`PTR_BIG_W-1:0] position_thr_d_reg;

  // Format verdict, c9
  reg gen_e_reg;
  reg void_e_reg;
  reg [`PTR_BUF_W-1:0] buf_e_reg;
  reg [`PTR_RAW_SESSION_W-1:0] session_e_reg;
  reg [`PTR_OPK_W-1:0] kind_e_reg;
  reg in_range_e_reg;
  reg [`PTR_REASON_W-1:0] format_reason_e_reg;
  reg [`PTR_REASON_W-1:0] no_op_reason_e_reg;

  // Order op, c11 into c12
  wire op_ok;
  reg op_valid_reg;
  reg op_issued_reg;
  reg [`PTR_OPK_W-1:0] op_kind_reg;
  reg [SESSION_W-1:0] op_session_reg;
  reg [SESSION_W-1:0] op_account_reg;
  reg op_account_ok_reg;
  reg [`PTR_CLORD_W-1:0] op_clord_reg;
  reg [INSTR_W-1:0] op_instrument_reg;
  reg op_side_reg;
  reg [`PTR_PRICE_W-1:0] op_price_reg;
  reg [`PTR_QTY_W-1:0] op_quantity_reg;
  reg [`PTR_NOTIONAL_W-1:0] op_notional_reg;
  reg [`PTR_NOTIONAL_W-1:0] op_credit_thr_reg;
  reg [`PTR_BIG_W-1:0] op_position_thr_reg;

  // Table answers and kill state, c15
  reg credit_ok_f_reg;
  reg position_ok_f_reg;
  reg full_f_reg;
  reg exposure_error_f_reg;
  reg [`PTR_OST_W-1:0] order_status_f_reg;
  reg order_error_f_reg;
  reg session_kill_f_reg;
  reg account_kill_f_reg;
  reg global_kill_f_reg;
  reg reject_new_f_reg;

  // Decision, c16
  wire is_order;
  wire throttle_pass;
  wire throttle_error;
  wire status_unused_code;
  wire fail_table_error;
  wire fail_global_kill;
  wire fail_account_kill;
  wire fail_session_kill;
  wire fail_reject_new;
  wire fail_throttle;
  wire fail_instrument;
  wire fail_restricted;
  wire fail_collar;
  wire fail_max_qty;
  wire fail_max_notional;
  wire fail_duplicate;
  wire fail_unknown;
  wire fail_pending;
  wire fail_mismatch;
  wire fail_too_small;
  wire fail_credit;
  wire fail_position;
  wire fail_full;
  wire accept;
  reg [`PTR_REASON_W-1:0] lowest_reason;

  // Outcome, c17
  reg out_valid_reg;
  reg [`PTR_OUT_W-1:0] out_kind_reg;
  reg [`PTR_REASON_W-1:0] out_reason_reg;
  reg [`PTR_BUF_W-1:0] out_buf_reg;
  reg [`PTR_RAW_SESSION_W-1:0] out_session_reg;
  reg [SESSION_W-1:0] out_account_reg;
  reg out_account_ok_reg;

  // Fields this unit leaves to other units
  // The sequence number is checked by ingress, the valid strobes are checked by
  // the bound checker only, and the upper field bits are range checked by
  // ptr_ref and ingress.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, fld_seq, ses_valid, lim_valid, fmt_valid, fld_side[7:1],
      fld_instrument[31:INSTR_W], host_req_key, host_req_data[`PTR_HOST_DATA_W-1:`PTR_TIME_W]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Advance the slot pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= {(LAST_STAGE - 1) {1'b0}};
    end else begin
      stage_reg <= {stage_reg[LAST_STAGE-1:2], slot_valid};
    end
  end

  // Map the message type to an op kind
  always @(*) begin
    case (fld_type)
      `PTR_MSG_NEW: kind = `PTR_OPK_NEW;
      `PTR_MSG_CANCEL: kind = `PTR_OPK_CANCEL;
      `PTR_MSG_REPLACE: kind = `PTR_OPK_REPLACE;
      default: kind = `PTR_OPK_NONE;
    endcase
  end

  // Capture the slot, c1
  always @(posedge clk) begin
    if (slot_valid) begin
      gen_a_reg <= slot_gen;
      buf_a_reg <= slot_buf;
      session_a_reg <= fld_session;
      kind_a_reg <= kind;
    end
  end

  // Capture the session entry, c4
  always @(posedge clk) begin
    if (stage_reg[4]) begin
      account_b_reg <= ses_account;
      ses_ok_b_reg <= ses_enabled && !ses_error;
      ses_error_b_reg <= ses_error;
      account_ok_b_reg <= ses_account_ok;
    end
  end

  // Multiply price by quantity, c4 to c7
  ptr_mul32 u_notional (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stage_reg[4]),
      .a(fld_price),
      .b(fld_quantity),
      .out_valid(product_valid),
      .product(product)
  );

  // Hold the product
  always @(posedge clk) begin
    if (product_valid) begin
      product_c_reg <= product;
    end
  end

  // Capture the instrument and account entries, c7
  always @(posedge clk) begin
    if (stage_reg[7]) begin
      instrument_bad_c_reg <= !ins_in_range || !ins_enabled;
      restricted_c_reg <= ins_restricted;
      reference_error_c_reg <= ins_error || acc_error;
      band_low_c_reg <= ins_band_low;
      band_high_c_reg <= ins_band_high;
      max_qty_c_reg <= ins_max_qty;
      max_notional_c_reg <= acc_max_notional;
      credit_limit_c_reg <= fld_side[0] ? acc_credit_sell : acc_credit_buy;
      position_limit_c_reg <= fld_side[0] ? acc_max_short : acc_max_long;
      price_c_reg <= fld_price;
      quantity_c_reg <= fld_quantity;
      clord_c_reg <= fld_clord;
      instrument_c_reg <= fld_instrument[INSTR_W-1:0];
      side_c_reg <= fld_side[0];
    end
  end

  // Run the static checks and form the thresholds, c8
  // The credit threshold is clamped to zero when the notional alone exceeds
  // the limit, and that case is failed here. The position threshold is the
  // signed difference of two 32-bit values.
  always @(posedge clk) begin
    if (stage_reg[8]) begin
      instrument_bad_d_reg <= instrument_bad_c_reg;
      restricted_d_reg <= restricted_c_reg;
      reference_error_d_reg <= reference_error_c_reg;
      collar_d_reg <= (price_c_reg < band_low_c_reg) || (price_c_reg > band_high_c_reg);
      max_qty_d_reg <= quantity_c_reg > max_qty_c_reg;
      max_notional_d_reg <= product_c_reg > max_notional_c_reg;
      credit_static_d_reg <= product_c_reg > credit_limit_c_reg;
      credit_thr_d_reg <= (product_c_reg > credit_limit_c_reg) ? NOTIONAL_ZERO :
          credit_limit_c_reg - product_c_reg;
      position_thr_d_reg <= {QTY_PAD, position_limit_c_reg} - {QTY_PAD, quantity_c_reg};
    end
  end

  // Capture the format verdict, c9
  always @(posedge clk) begin
    if (stage_reg[9]) begin
      gen_e_reg <= gen_a_reg;
      void_e_reg <= fmt_void;
      buf_e_reg <= buf_a_reg;
      session_e_reg <= session_a_reg;
      kind_e_reg <= kind_a_reg;
      in_range_e_reg <= session_a_reg < SESSION_LIMIT;
      format_reason_e_reg <= fmt_reason;
      no_op_reason_e_reg <= (fmt_reason != `PTR_RSN_NONE) ? fmt_reason :
          ses_error_b_reg ? `PTR_RSN_TABLE_ERROR : `PTR_RSN_BAD_SESSION;
    end
  end

  // Issue the order op, c12
  assign op_ok = !gen_e_reg && !void_e_reg && (format_reason_e_reg == `PTR_RSN_NONE) && ses_ok_b_reg &&
      in_range_e_reg && (kind_e_reg != `PTR_OPK_NONE);

  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= stage_reg[11] && op_ok;
    end
  end

  // Register the op fields
  always @(posedge clk) begin
    if (stage_reg[11]) begin
      op_issued_reg <= op_ok;
      op_kind_reg <= kind_e_reg;
      op_session_reg <= session_e_reg[SESSION_W-1:0];
      op_account_reg <= account_b_reg;
      op_account_ok_reg <= account_ok_b_reg;
      op_clord_reg <= clord_c_reg;
      op_instrument_reg <= instrument_c_reg;
      op_side_reg <= side_c_reg;
      op_price_reg <= price_c_reg;
      op_quantity_reg <= quantity_c_reg;
      op_notional_reg <= product_c_reg;
      op_credit_thr_reg <= credit_thr_d_reg;
      op_position_thr_reg <= position_thr_d_reg;
    end
  end

  // Register the table answers and the kill state, c15
  always @(posedge clk) begin
    if (stage_reg[15]) begin
      credit_ok_f_reg <= exp_credit_ok;
      position_ok_f_reg <= exp_position_ok;
      full_f_reg <= exp_full;
      exposure_error_f_reg <= exp_error;
      order_status_f_reg <= ord_status;
      order_error_f_reg <= ord_error;
      session_kill_f_reg <= kq_session_kill;
      account_kill_f_reg <= kq_account_kill;
      global_kill_f_reg <= kq_global_kill;
      reject_new_f_reg <= kq_account_reject_new || kq_global_reject_new;
    end
  end

  // Collect the failed checks, c16
  // Kill, throttle, reference and limit checks apply to new and replace only.
  // An order status that does not fit the message type still rejects it.
  assign is_order = (kind_e_reg == `PTR_OPK_NEW) || (kind_e_reg == `PTR_OPK_REPLACE);
  assign status_unused_code = (order_status_f_reg > `PTR_OST_FULL);
  assign fail_table_error = throttle_error || order_error_f_reg || status_unused_code ||
      (is_order && (reference_error_d_reg || exposure_error_f_reg));
  assign fail_global_kill = is_order && global_kill_f_reg;
  assign fail_account_kill = is_order && account_kill_f_reg;
  assign fail_session_kill = is_order && session_kill_f_reg;
  assign fail_reject_new = is_order && reject_new_f_reg;
  assign fail_throttle = is_order && !throttle_pass;
  assign fail_instrument = is_order && instrument_bad_d_reg;
  assign fail_restricted = is_order && restricted_d_reg;
  assign fail_collar = is_order && collar_d_reg;
  assign fail_max_qty = is_order && max_qty_d_reg;
  assign fail_max_notional = is_order && max_notional_d_reg;
  assign fail_duplicate = order_status_f_reg == `PTR_OST_DUPLICATE;
  assign fail_unknown = order_status_f_reg == `PTR_OST_UNKNOWN;
  assign fail_pending = order_status_f_reg == `PTR_OST_PENDING;
  assign fail_mismatch = order_status_f_reg == `PTR_OST_MISMATCH;
  assign fail_too_small = order_status_f_reg == `PTR_OST_TOO_SMALL;
  assign fail_credit = is_order && (!credit_ok_f_reg || credit_static_d_reg);
  assign fail_position = is_order && !position_ok_f_reg;
  assign fail_full = (order_status_f_reg == `PTR_OST_FULL) || (is_order && full_f_reg);

  assign accept = !(fail_table_error || fail_global_kill || fail_account_kill || fail_session_kill ||
      fail_reject_new || fail_throttle || fail_instrument || fail_restricted || fail_collar ||
      fail_max_qty || fail_max_notional || fail_duplicate || fail_unknown || fail_pending ||
      fail_mismatch || fail_too_small || fail_credit || fail_position || fail_full);

  // Pick the lowest failed code
  always @(*) begin
    if (fail_table_error) begin
      lowest_reason = `PTR_RSN_TABLE_ERROR;
    end else if (fail_global_kill) begin
      lowest_reason = `PTR_RSN_GLOBAL_KILL;
    end else if (fail_account_kill) begin
      lowest_reason = `PTR_RSN_ACCOUNT_KILL;
    end else if (fail_session_kill) begin
      lowest_reason = `PTR_RSN_SESSION_KILL;
    end else if (fail_reject_new) begin
      lowest_reason = `PTR_RSN_REJECT_NEW;
    end else if (fail_throttle) begin
      lowest_reason = `PTR_RSN_THROTTLE;
    end else if (fail_instrument) begin
      lowest_reason = `PTR_RSN_BAD_INSTRUMENT;
    end else if (fail_restricted) begin
      lowest_reason = `PTR_RSN_RESTRICTED;
    end else if (fail_collar) begin
      lowest_reason = `PTR_RSN_PRICE_COLLAR;
    end else if (fail_max_qty) begin
      lowest_reason = `PTR_RSN_MAX_QUANTITY;
    end else if (fail_max_notional) begin
      lowest_reason = `PTR_RSN_MAX_NOTIONAL;
    end else if (fail_duplicate) begin
      lowest_reason = `PTR_RSN_DUPLICATE_ID;
    end else if (fail_unknown) begin
      lowest_reason = `PTR_RSN_UNKNOWN_ORDER;
    end else if (fail_pending) begin
      lowest_reason = `PTR_RSN_REQUEST_PENDING;
    end else if (fail_mismatch) begin
      lowest_reason = `PTR_RSN_REPLACE_MISMATCH;
    end else if (fail_too_small) begin
      lowest_reason = `PTR_RSN_REPLACE_TOO_SMALL;
    end else if (fail_credit) begin
      lowest_reason = `PTR_RSN_CREDIT;
    end else if (fail_position) begin
      lowest_reason = `PTR_RSN_POSITION;
    end else begin
      lowest_reason = `PTR_RSN_TABLE_FULL;
    end
  end

  // Commit the decision with the tables, c16
  assign commit_valid  = stage_reg[16] && op_issued_reg;
  assign commit_accept = commit_valid && accept;

  // Register the outcome, c17
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= stage_reg[16];
    end
  end

  // Pick the outcome kind and reason
  always @(posedge clk) begin
    if (stage_reg[16]) begin
      out_buf_reg <= buf_e_reg;
      out_session_reg <= gen_e_reg ? {`PTR_RAW_SESSION_W{1'b0}} : session_e_reg;
      out_account_reg <= op_account_reg;
      out_account_ok_reg <= op_account_ok_reg;
      if (gen_e_reg) begin
        out_kind_reg   <= `PTR_OUT_GEN_CANCEL;
        out_reason_reg <= `PTR_RSN_NONE;
      end else if (void_e_reg) begin
        out_kind_reg   <= `PTR_OUT_VOID;
        out_reason_reg <= `PTR_RSN_NONE;
      end else if (!op_issued_reg) begin
        out_kind_reg   <= `PTR_OUT_REJECT;
        out_reason_reg <= no_op_reason_e_reg;
      end else if (accept) begin
        out_kind_reg   <= `PTR_OUT_FORWARD;
        out_reason_reg <= `PTR_RSN_NONE;
      end else begin
        out_kind_reg   <= `PTR_OUT_REJECT;
        out_reason_reg <= lowest_reason;
      end
    end
  end

  // Throttle table
  ptr_chk_throttle #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_throttle (
      .clk(clk),
      .rst_n(rst_n),
      .phase(phase),
      .now(now),
      .slot_valid(slot_valid),
      .slot_gen(slot_gen),
      .fld_session(fld_session),
      .ses_account(ses_account),
      .ses_owner_known(ses_enabled && !ses_error),
      .ses_interval(ses_interval),
      .ses_burst(ses_burst),
      .order_accept(commit_accept && is_order),
      .throttle_pass(throttle_pass),
      .throttle_error(throttle_error),
      .host_req_valid(host_req_valid),
      .host_req_table(host_req_table),
      .host_req_op(host_req_op),
      .host_req_index(host_req_index),
      .host_req_tat(host_req_data[`PTR_TIME_W-1:0]),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp_status(host_rsp_status),
      .host_rsp_data(host_rsp_data),
      .fault(fault),
      .init_done(init_done)
  );

  // Drive the order op and the kill lookup
  assign op_valid = op_valid_reg;
  assign op_kind = op_kind_reg;
  assign op_session = op_session_reg;
  assign op_account = op_account_reg;
  assign op_clord = op_clord_reg;
  assign op_instrument = op_instrument_reg;
  assign op_side = op_side_reg;
  assign op_price = op_price_reg;
  assign op_quantity = op_quantity_reg;
  assign op_notional = op_notional_reg;
  assign op_credit_thr = op_credit_thr_reg;
  assign op_position_thr = op_position_thr_reg;
  assign kq_session = op_session_reg;
  assign kq_account = op_account_reg;

  // Drive the outcome
  assign out_valid = out_valid_reg;
  assign out_kind = out_kind_reg;
  assign out_reason = out_reason_reg;
  assign out_buf = out_buf_reg;
  assign out_session = out_session_reg;
  assign out_account = out_account_reg;
  assign out_account_ok = out_account_ok_reg;

endmodule
