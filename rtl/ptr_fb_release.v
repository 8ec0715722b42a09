// Feedback match result and release

`include "ptr_defs.vh"

module ptr_fb_release #(
    parameter SESSION_W = 10,
    parameter INSTR_W   = 14
) (
    input wire clk,
    input wire rst_n,
    // Match result
    input wire mres_valid,
    input wire mres_found,
    input wire mres_applied,
    input wire mres_error,
    input wire [SESSION_W-1:0] mres_account,
    input wire [INSTR_W-1:0] mres_instrument,
    input wire mres_side,
    input wire [`PTR_PRICE_W-1:0] mres_price,
    input wire [`PTR_QTY_W-1:0] mres_quantity,
    input wire [`PTR_QTY_W-1:0] mres_executed,
    input wire [`PTR_PRICE_W-1:0] mres_new_price,
    input wire [`PTR_QTY_W-1:0] mres_new_quantity,
    input wire mres_closed,
    // Match op the result answers, oldest first
    input wire context_valid,
    output wire context_pop,
    input wire [`PTR_MK_W-1:0] context_kind,
    input wire [SESSION_W-1:0] context_account,
    input wire [SESSION_W-1:0] context_session,
    input wire [INSTR_W-1:0] context_instrument,
    input wire context_side,
    input wire [`PTR_QTY_W-1:0] context_quantity,
    // Release op
    output wire release_valid,
    output wire [SESSION_W-1:0] release_account,
    output wire [INSTR_W-1:0] release_instrument,
    output wire release_side,
    output wire [`PTR_NOTIONAL_W-1:0] release_notional,
    output wire [`PTR_BIG_W-1:0] release_quantity,
    // Fault event
    output wire [`PTR_FAULT_W-1:0] fault
);

  localparam QTY_W = `PTR_QTY_W;
  localparam [`PTR_ACCOUNT_W-SESSION_W-1:0] ACCOUNT_PAD = 0;
  localparam [`PTR_FAULT_ENTRY_W-SESSION_W-1:0] ENTRY_PAD = 0;
  localparam [`PTR_BIG_W-QTY_W-2:0] QUANTITY_PAD = 0;
  localparam [`PTR_NOTIONAL_W-1:0] NOTIONAL_MAX = {`PTR_NOTIONAL_W{1'b1}};

  // Captured result
  reg result_valid_reg;
  reg [`PTR_MK_W-1:0] result_kind_reg;
  reg result_matched_reg;
  reg result_unmatched_reg;
  reg result_account_differs_reg;
  reg result_fill_differs_reg;
  reg [SESSION_W-1:0] result_account_reg;
  reg [SESSION_W-1:0] result_session_reg;
  reg [SESSION_W-1:0] result_order_account_reg;
  reg [INSTR_W-1:0] result_instrument_reg;
  reg result_side_reg;
  reg [`PTR_PRICE_W-1:0] result_price_reg;
  reg [QTY_W-1:0] result_total_reg;
  reg [QTY_W-1:0] result_executed_reg;
  reg [`PTR_PRICE_W-1:0] result_new_price_reg;
  reg [QTY_W-1:0] result_new_total_reg;
  reg result_closed_reg;
  reg [QTY_W-1:0] result_fill_reg;

  // Remaining quantity
  reg remain_valid_reg;
  reg [`PTR_MK_W-1:0] remain_kind_reg;
  reg remain_matched_reg;
  reg remain_unmatched_reg;
  reg remain_account_differs_reg;
  reg remain_fill_differs_reg;
  reg [SESSION_W-1:0] remain_account_reg;
  reg [SESSION_W-1:0] remain_session_reg;
  reg [SESSION_W-1:0] remain_order_account_reg;
  reg [INSTR_W-1:0] remain_instrument_reg;
  reg remain_side_reg;
  reg [`PTR_PRICE_W-1:0] remain_price_reg;
  reg [`PTR_PRICE_W-1:0] remain_new_price_reg;
  reg [QTY_W-1:0] remain_new_total_reg;
  reg [QTY_W-1:0] remain_held_reg;
  reg [QTY_W-1:0] remain_kept_reg;
  reg [QTY_W-1:0] remain_fill_reg;

  // Multiplier operands, old terms first and new terms a cycle later
  reg first_valid_reg;
  reg [`PTR_PRICE_W-1:0] first_price_reg;
  reg [QTY_W-1:0] first_quantity_reg;
  reg [`PTR_PRICE_W-1:0] second_price_reg;
  reg [QTY_W-1:0] second_quantity_reg;
  reg [QTY_W:0] quantity_sum_reg;
  reg [SESSION_W-1:0] first_account_reg;
  reg [INSTR_W-1:0] first_instrument_reg;
  reg first_side_reg;
  reg second_valid_reg;

  // Release waiting for its products
  reg [3:0] product_valid_reg;
  reg [`PTR_NOTIONAL_W-1:0] first_product_reg;
  reg [QTY_W:0] quantity_delay_reg[0:3];
  reg [SESSION_W-1:0] account_delay_reg[0:3];
  reg [INSTR_W-1:0] instrument_delay_reg[0:3];
  reg [3:0] side_delay_reg;

  reg fault_valid_reg;
  reg [`PTR_FAULT_VALID-1:0] fault_event_reg;

  reg release_kind;
  reg [`PTR_PRICE_W-1:0] first_price_next;
  reg [QTY_W-1:0] first_quantity_next;
  reg [`PTR_PRICE_W-1:0] second_price_next;
  reg [QTY_W-1:0] second_quantity_next;
  reg [`PTR_CAUSE_W-1:0] fault_cause;
  reg fault_raise;

  wire capture;
  wire [QTY_W:0] remaining_difference;
  wire remaining_none;
  wire [QTY_W-1:0] remaining;
  wire [QTY_W-1:0] kept;
  wire [QTY_W-1:0] fill_released;
  wire overfill;
  wire is_fill;
  wire [`PTR_PRICE_W-1:0] multiplier_a;
  wire [QTY_W-1:0] multiplier_b;
  /* verilator lint_off UNUSEDSIGNAL */
  // The valid bit of the multiplier is tracked here by product_valid_reg.
  wire multiplier_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`PTR_NOTIONAL_W-1:0] product;
  wire [`PTR_NOTIONAL_W:0] notional_sum;

  // Pair each result with the oldest match op
  assign capture = mres_valid && context_valid;
  assign context_pop = capture;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid_reg <= 1'b0;
    end else begin
      result_valid_reg <= capture;
    end
  end

  always @(posedge clk) begin
    if (capture) begin
      result_kind_reg <= context_kind;
      result_matched_reg <= mres_found && mres_applied && !mres_error;
      result_unmatched_reg <= !mres_error && !(mres_found && mres_applied);
      result_account_differs_reg <= (mres_account != context_account);
      result_fill_differs_reg <= (mres_instrument != context_instrument) || (mres_side != context_side);
      result_account_reg <= context_account;
      result_session_reg <= context_session;
      result_order_account_reg <= mres_account;
      result_instrument_reg <= mres_instrument;
      result_side_reg <= mres_side;
      result_price_reg <= mres_price;
      result_total_reg <= mres_quantity;
      result_executed_reg <= mres_executed;
      result_new_price_reg <= mres_new_price;
      result_new_total_reg <= mres_new_quantity;
      result_closed_reg <= mres_closed;
      result_fill_reg <= context_quantity;
    end
  end

  // Find R, which a closed order holds none of, and min(E, T')
  assign remaining_difference = {1'b0, result_total_reg} - {1'b0, result_executed_reg};
  assign remaining_none = result_closed_reg || remaining_difference[QTY_W];
  assign remaining = remaining_none ? {QTY_W{1'b0}} : remaining_difference[QTY_W-1:0];
  assign kept = (result_executed_reg < result_new_total_reg) ? result_executed_reg : result_new_total_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      remain_valid_reg <= 1'b0;
    end else begin
      remain_valid_reg <= result_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (result_valid_reg) begin
      remain_kind_reg <= result_kind_reg;
      remain_matched_reg <= result_matched_reg;
      remain_unmatched_reg <= result_unmatched_reg;
      remain_account_differs_reg <= result_account_differs_reg;
      remain_fill_differs_reg <= result_fill_differs_reg;
      remain_account_reg <= result_account_reg;
      remain_session_reg <= result_session_reg;
      remain_order_account_reg <= result_order_account_reg;
      remain_instrument_reg <= result_instrument_reg;
      remain_side_reg <= result_side_reg;
      remain_price_reg <= result_price_reg;
      remain_new_price_reg <= result_new_price_reg;
      remain_new_total_reg <= result_new_total_reg;
      remain_held_reg <= remaining;
      remain_kept_reg <= kept;
      remain_fill_reg <= result_fill_reg;
    end
  end

  // Classify the result
  assign is_fill = (remain_kind_reg == `PTR_MK_FILL);
  assign overfill = (remain_fill_reg > remain_held_reg);
  assign fill_released = overfill ? remain_held_reg : remain_fill_reg;

  always @(*) begin
    fault_raise = 1'b1;
    fault_cause = `PTR_CAUSE_FB_UNMATCHED;
    if (remain_unmatched_reg) begin
      fault_cause = `PTR_CAUSE_FB_UNMATCHED;
    end else if (!remain_matched_reg) begin
      fault_raise = 1'b0;
    end else if (remain_account_differs_reg) begin
      fault_cause = `PTR_CAUSE_FB_ACCOUNT;
    end else if (is_fill && remain_fill_differs_reg) begin
      fault_cause = `PTR_CAUSE_FB_UNMATCHED;
    end else if (is_fill && overfill) begin
      fault_cause = `PTR_CAUSE_FB_OVERFILL;
    end else begin
      fault_raise = 1'b0;
    end
  end

  // Pick the two terms of the release. Kinds that release nothing send no op.
  always @(*) begin
    release_kind = 1'b1;
    first_price_next = remain_price_reg;
    first_quantity_next = remain_held_reg;
    second_price_next = remain_new_price_reg;
    second_quantity_next = {QTY_W{1'b0}};
    case (remain_kind_reg)
      `PTR_MK_ACK_REPLACE: begin
        second_quantity_next = remain_kept_reg;
      end
      `PTR_MK_FILL: begin
        first_quantity_next = fill_released;
      end
      `PTR_MK_CANCEL_ACK, `PTR_MK_CANCEL_UNSOL, `PTR_MK_REJ_NEW: begin
        second_quantity_next = {QTY_W{1'b0}};
      end
      `PTR_MK_REJ_REPLACE: begin
        first_quantity_next  = {QTY_W{1'b0}};
        second_quantity_next = remain_new_total_reg;
      end
      default: begin
        release_kind = 1'b0;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid_reg  <= 1'b0;
      second_valid_reg <= 1'b0;
      fault_valid_reg  <= 1'b0;
    end else begin
      first_valid_reg  <= remain_valid_reg && remain_matched_reg && release_kind;
      second_valid_reg <= first_valid_reg;
      fault_valid_reg  <= remain_valid_reg && fault_raise;
    end
  end

  always @(posedge clk) begin
    if (remain_valid_reg) begin
      first_price_reg <= first_price_next;
      first_quantity_reg <= first_quantity_next;
      second_price_reg <= second_price_next;
      second_quantity_reg <= second_quantity_next;
      quantity_sum_reg <= {1'b0, first_quantity_next} + {1'b0, second_quantity_next};
      first_account_reg <= remain_order_account_reg;
      first_instrument_reg <= remain_instrument_reg;
      first_side_reg <= remain_side_reg;

      fault_event_reg <= {
        1'b0,
        {`PTR_FAULT_WORDS_W{1'b0}},
        fault_cause,
        `PTR_TBL_NONE,
        ACCOUNT_PAD,
        remain_account_reg,
        ENTRY_PAD,
        remain_session_reg
      };
    end
  end

  // Use one multiplier for both products, a cycle apart
  assign multiplier_a = second_valid_reg ? second_price_reg : first_price_reg;
  assign multiplier_b = second_valid_reg ? second_quantity_reg : first_quantity_reg;

  ptr_mul32 u_multiplier (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(first_valid_reg || second_valid_reg),
      .a(multiplier_a),
      .b(multiplier_b),
      .out_valid(multiplier_valid),
      .product(product)
  );

  // Wait out the multiplier with the rest of the op
  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      product_valid_reg <= 4'd0;
    end else begin
      product_valid_reg <= {product_valid_reg[2:0], first_valid_reg};
    end
  end

  always @(posedge clk) begin
    quantity_delay_reg[0] <= quantity_sum_reg;
    account_delay_reg[0] <= first_account_reg;
    instrument_delay_reg[0] <= first_instrument_reg;
    side_delay_reg[0] <= first_side_reg;
    for (stage = 1; stage < 4; stage = stage + 1) begin
      quantity_delay_reg[stage] <= quantity_delay_reg[stage-1];
      account_delay_reg[stage] <= account_delay_reg[stage-1];
      instrument_delay_reg[stage] <= instrument_delay_reg[stage-1];
      side_delay_reg[stage] <= side_delay_reg[stage-1];
    end
    if (product_valid_reg[2]) begin
      first_product_reg <= product;
    end
  end

  // Add the products, saturating at the top of the field
  assign notional_sum = {1'b0, first_product_reg} + {1'b0, product};

  assign release_valid = product_valid_reg[3];
  assign release_account = account_delay_reg[3];
  assign release_instrument = instrument_delay_reg[3];
  assign release_side = side_delay_reg[3];
  assign release_notional = notional_sum[`PTR_NOTIONAL_W] ? NOTIONAL_MAX : notional_sum[`PTR_NOTIONAL_W-1:0];
  assign release_quantity = {QUANTITY_PAD, quantity_delay_reg[3]};

  assign fault = {fault_valid_reg, fault_event_reg};

endmodule
