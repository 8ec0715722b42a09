// Order pipeline results and fault events

`include "ptr_defs.vh"

module ptr_ord_report #(
    parameter NUM_ORDERS = 32768,
    parameter SESSION_W = 10,
    parameter INSTR_W = 14,
    // Derived, never overridden
    parameter SLOT_W = $clog2(NUM_ORDERS),
    parameter ENTRY_BITS = 8 * `PTR_WORD_W
) (
    input wire clk,
    input wire rst_n,
    // Match at X1 and the entry as it was
    input wire match_valid,
    input wire match_found,
    input wire match_applied,
    input wire match_error,
    input wire [ENTRY_BITS-1:0] match_entry,
    // Walker mark at X2
    input wire mark_valid,
    input wire [ENTRY_BITS-1:0] mark_entry,
    input wire [`PTR_MC_SCOPE_W-1:0] mark_scope,
    // Errors of the op at X2
    input wire event_valid,
    input wire event_poison,
    input wire event_corrected,
    input wire [`PTR_FAULT_WORDS_W-1:0] event_words,
    input wire event_owner_known,
    input wire event_order,
    input wire [SESSION_W-1:0] event_account,
    input wire [SESSION_W-1:0] event_owner,
    input wire [SLOT_W-1:0] event_slot,
    input wire event_lost,
    input wire [SLOT_W-1:0] event_index,
    // Match result, the entry as it was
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
    // Generated cancel
    output wire gc_push_valid,
    output wire [SESSION_W-1:0] gc_push_session,
    output wire [SESSION_W-1:0] gc_push_account,
    output wire [`PTR_CLORD_W-1:0] gc_push_clord,
    output wire [INSTR_W-1:0] gc_push_instrument,
    output wire gc_push_side,
    output wire [`PTR_MC_SCOPE_W-1:0] gc_push_scope,
    // Fault event
    output wire [`PTR_FAULT_W-1:0] fault
);

  localparam WORD_W = `PTR_WORD_W;

  // Entry words and fields
  localparam W_STATE = 0;
  localparam W_CLORD = 1;
  localparam W_INSTRUMENT = 2;
  localparam W_PRICE = 3;
  localparam W_TOTAL = 4;
  localparam W_EXECUTED = 5;
  localparam W_NEW_PRICE = 6;
  localparam W_NEW_TOTAL = 7;
  localparam SESSION_LSB = 0;
  localparam CLOSED_BIT = 17;
  localparam PENDING_LSB = 18;
  localparam SIDE_BIT = 20;
  localparam ACCOUNT_LSB = 21;

  reg mres_valid_reg;
  reg mres_found_reg;
  reg mres_applied_reg;
  reg mres_error_reg;
  reg [ENTRY_BITS-1:0] mres_entry_reg;
  reg gc_valid_reg;
  reg [ENTRY_BITS-1:0] gc_entry_reg;
  reg [`PTR_MC_SCOPE_W-1:0] gc_scope_reg;
  reg [`PTR_FAULT_W-1:0] fault_reg;

  // Return the match result, the entry as it was
  always @(posedge clk) begin
    if (!rst_n) begin
      mres_valid_reg <= 1'b0;
    end else begin
      mres_valid_reg <= match_valid;
    end
  end

  always @(posedge clk) begin
    if (match_valid) begin
      mres_found_reg   <= match_found;
      mres_applied_reg <= match_applied;
      mres_error_reg   <= match_error;
      mres_entry_reg   <= match_found ? match_entry : {ENTRY_BITS{1'b0}};
    end
  end

  // Send the generated cancel of a marked order
  always @(posedge clk) begin
    if (!rst_n) begin
      gc_valid_reg <= 1'b0;
    end else begin
      gc_valid_reg <= mark_valid;
    end
  end

  always @(posedge clk) begin
    if (mark_valid) begin
      gc_entry_reg <= mark_entry;
      gc_scope_reg <= mark_scope;
    end
  end

  // Raise the ECC event of the entry read, or the slot a clear lost
  always @(posedge clk) begin
    if (!rst_n) begin
      fault_reg <= {`PTR_FAULT_W{1'b0}};
    end else begin
      fault_reg <= {`PTR_FAULT_W{1'b0}};
      if (event_valid && event_poison) begin
        fault_reg[`PTR_FAULT_VALID] <= 1'b1;
        fault_reg[`PTR_FAULT_CAUSE] <= `PTR_CAUSE_ECC_DOUBLE;
        fault_reg[`PTR_FAULT_TABLE] <= `PTR_TBL_ORDER;
        fault_reg[`PTR_FAULT_ENTRY] <= {{(`PTR_FAULT_ENTRY_W - SLOT_W) {1'b0}}, event_slot};
        if (event_order) begin
          fault_reg[`PTR_FAULT_ACCOUNT] <= {{(`PTR_ACCOUNT_W - SESSION_W) {1'b0}}, event_account};
        end else if (event_owner_known) begin
          fault_reg[`PTR_FAULT_ACCOUNT] <= {{(`PTR_ACCOUNT_W - SESSION_W) {1'b0}}, event_owner};
        end else begin
          fault_reg[`PTR_FAULT_GLOBAL] <= 1'b1;
        end
      end else if (event_valid && event_corrected) begin
        fault_reg[`PTR_FAULT_VALID] <= 1'b1;
        fault_reg[`PTR_FAULT_WORDS] <= event_words;
        fault_reg[`PTR_FAULT_CAUSE] <= `PTR_CAUSE_ECC_SINGLE;
        fault_reg[`PTR_FAULT_TABLE] <= `PTR_TBL_ORDER;
        fault_reg[`PTR_FAULT_ENTRY] <= {{(`PTR_FAULT_ENTRY_W - SLOT_W) {1'b0}}, event_slot};
      end else if (event_lost) begin
        fault_reg[`PTR_FAULT_VALID] <= 1'b1;
        fault_reg[`PTR_FAULT_CAUSE] <= `PTR_CAUSE_SLOT_LOST;
        fault_reg[`PTR_FAULT_TABLE] <= `PTR_TBL_ORDER_KEY;
        fault_reg[`PTR_FAULT_ENTRY] <= {{(`PTR_FAULT_ENTRY_W - SLOT_W) {1'b0}}, event_index};
      end
    end
  end

  // Match result fields
  assign mres_valid = mres_valid_reg;
  assign mres_found = mres_found_reg;
  assign mres_applied = mres_applied_reg;
  assign mres_error = mres_error_reg;
  assign mres_account = mres_entry_reg[W_STATE*WORD_W+ACCOUNT_LSB+:SESSION_W];
  assign mres_instrument = mres_entry_reg[W_INSTRUMENT*WORD_W+:INSTR_W];
  assign mres_side = mres_entry_reg[W_STATE*WORD_W+SIDE_BIT];
  assign mres_price = mres_entry_reg[W_PRICE*WORD_W+:WORD_W];
  assign mres_quantity = mres_entry_reg[W_TOTAL*WORD_W+:WORD_W];
  assign mres_executed = mres_entry_reg[W_EXECUTED*WORD_W+:WORD_W];
  assign mres_pending = mres_entry_reg[W_STATE*WORD_W+PENDING_LSB+:`PTR_PEND_W];
  assign mres_new_price = mres_entry_reg[W_NEW_PRICE*WORD_W+:WORD_W];
  assign mres_new_quantity = mres_entry_reg[W_NEW_TOTAL*WORD_W+:WORD_W];
  assign mres_closed = mres_entry_reg[W_STATE*WORD_W+CLOSED_BIT];

  // Generated cancel fields
  assign gc_push_valid = gc_valid_reg;
  assign gc_push_session = gc_entry_reg[W_STATE*WORD_W+SESSION_LSB+:SESSION_W];
  assign gc_push_account = gc_entry_reg[W_STATE*WORD_W+ACCOUNT_LSB+:SESSION_W];
  assign gc_push_clord = gc_entry_reg[W_CLORD*WORD_W+:WORD_W];
  assign gc_push_instrument = gc_entry_reg[W_INSTRUMENT*WORD_W+:INSTR_W];
  assign gc_push_side = gc_entry_reg[W_STATE*WORD_W+SIDE_BIT];
  assign gc_push_scope = gc_scope_reg;

  assign fault = fault_reg;

endmodule
