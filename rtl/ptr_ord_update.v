// Order entry update at commit

`include "ptr_defs.vh"

module ptr_ord_update #(
    parameter SESSION_W = 10,
    parameter INSTR_W = 14,
    parameter SLOT_W = 15,
    parameter AGE_PTR_W = 15,
    // Derived, never overridden
    parameter ENTRY_BITS = 8 * `PTR_WORD_W
) (
    // Op and the entry as merged at X1
    input wire [2:0] op,
    input wire [ENTRY_BITS-1:0] entry,
    input wire [SLOT_W-1:0] target,
    input wire scrub,
    // Order op and its decision
    input wire order_accept,
    input wire [`PTR_OPK_W-1:0] order_kind,
    input wire [SESSION_W-1:0] session,
    input wire [SESSION_W-1:0] account,
    input wire [`PTR_CLORD_W-1:0] clord,
    input wire [INSTR_W-1:0] instrument,
    input wire side,
    input wire [`PTR_PRICE_W-1:0] price,
    input wire [`PTR_QTY_W-1:0] quantity,
    input wire [SLOT_W-1:0] supply_slot,
    // Match, host delete and walker decisions
    input wire applied,
    input wire [`PTR_MK_W-1:0] match_kind,
    input wire host_match,
    input wire clear_live,
    input wire state_ok,
    input wire age_ok,
    input wire walk_live,
    input wire walk_idle,
    input wire scope_hit,
    input wire mark_room,
    // Expiry mark and the queue index it names
    input wire [AGE_PTR_W-1:0] expire_index,
    // Age queue slot for a new request
    input wire age_push_ok,
    input wire [AGE_PTR_W-1:0] age_push_index,
    // New entry and its side effects
    output reg [ENTRY_BITS-1:0] next_entry,
    output reg write,
    output reg [SLOT_W-1:0] write_slot,
    output reg insert,
    output reg delete,
    output reg release_slot,
    output reg take_slot,
    output reg push_age,
    output reg mark_age,
    output reg gc_mark,
    output reg walk_open
);

  localparam WORD_W = `PTR_WORD_W;

  // Pipeline op kinds
  localparam [2:0] OP_ORDER = 3'd0;
  localparam [2:0] OP_MATCH = 3'd1;
  localparam [2:0] OP_HOST_DELETE = 3'd4;
  localparam [2:0] OP_WALK = 3'd5;
  localparam [2:0] OP_HOST_CLEAR = 3'd6;
  localparam [2:0] OP_EXPIRE = 3'd7;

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
  localparam VALID_BIT = 16;
  localparam CLOSED_BIT = 17;
  localparam PENDING_LSB = 18;
  localparam SIDE_BIT = 20;
  localparam ACCOUNT_LSB = 21;
  localparam EXPIRED_BIT = 31;
  localparam AGE_INDEX_LSB = 16;
  localparam AGE_VALID_BIT = 31;

  localparam [WORD_W-1:0] ALL_ONES = {WORD_W{1'b1}};

  wire closed;
  wire [`PTR_PEND_W-1:0] pending;
  wire [WORD_W-1:0] total;
  wire [WORD_W-1:0] executed;
  wire [WORD_W-1:0] new_total;
  wire age_valid;
  wire [AGE_PTR_W-1:0] age_index;
  wire expired;
  wire expire_match;
  wire [WORD_W:0] fill_sum;
  wire [WORD_W-1:0] fill_executed;
  reg clear_age;

  assign closed = entry[W_STATE*WORD_W+CLOSED_BIT];
  assign pending = entry[W_STATE*WORD_W+PENDING_LSB+:`PTR_PEND_W];
  assign total = entry[W_TOTAL*WORD_W+:WORD_W];
  assign executed = entry[W_EXECUTED*WORD_W+:WORD_W];
  assign new_total = entry[W_NEW_TOTAL*WORD_W+:WORD_W];
  assign age_valid = entry[W_INSTRUMENT*WORD_W+AGE_VALID_BIT];
  assign age_index = entry[W_INSTRUMENT*WORD_W+AGE_INDEX_LSB+:AGE_PTR_W];
  assign expired = entry[W_STATE*WORD_W+EXPIRED_BIT];

  // Match an expiry to the request still pending on the entry
  assign expire_match = age_ok && entry[W_STATE*WORD_W+VALID_BIT] && (pending != `PTR_PEND_NONE) && age_valid &&
      (age_index == expire_index);

  // Saturate the executed quantity of a fill
  assign fill_sum = {1'b0, executed} + {1'b0, quantity};
  assign fill_executed = fill_sum[WORD_W] ? ALL_ONES : fill_sum[WORD_W-1:0];

  // Apply the op to the entry
  always @(*) begin
    next_entry = entry;
    write = 1'b0;
    write_slot = target;
    insert = 1'b0;
    delete = 1'b0;
    release_slot = 1'b0;
    take_slot = 1'b0;
    push_age = 1'b0;
    mark_age = 1'b0;
    clear_age = 1'b0;
    gc_mark = 1'b0;
    walk_open = 1'b0;

    case (op)
      OP_ORDER: begin
        if (order_accept) begin
          write = 1'b1;
          push_age = 1'b1;
          case (order_kind)
            `PTR_OPK_NEW: begin
              next_entry = {ENTRY_BITS{1'b0}};
              next_entry[W_STATE*WORD_W+SESSION_LSB+:SESSION_W] = session;
              next_entry[W_STATE*WORD_W+VALID_BIT] = 1'b1;
              next_entry[W_STATE*WORD_W+PENDING_LSB+:`PTR_PEND_W] = `PTR_PEND_NEW;
              next_entry[W_STATE*WORD_W+SIDE_BIT] = side;
              next_entry[W_STATE*WORD_W+ACCOUNT_LSB+:SESSION_W] = account;
              next_entry[W_CLORD*WORD_W+:WORD_W] = clord;
              next_entry[W_INSTRUMENT*WORD_W+:INSTR_W] = instrument;
              next_entry[W_PRICE*WORD_W+:WORD_W] = price;
              next_entry[W_TOTAL*WORD_W+:WORD_W] = quantity;
              write_slot = supply_slot;
              insert = 1'b1;
              take_slot = 1'b1;
            end
            `PTR_OPK_CANCEL: begin
              next_entry[W_STATE*WORD_W+PENDING_LSB+:`PTR_PEND_W] = `PTR_PEND_CANCEL;
            end
            default: begin
              next_entry[W_STATE*WORD_W+PENDING_LSB+:`PTR_PEND_W] = `PTR_PEND_REPLACE;
              next_entry[W_NEW_PRICE*WORD_W+:WORD_W] = price;
              next_entry[W_NEW_TOTAL*WORD_W+:WORD_W] = quantity;
            end
          endcase
        end
      end

      OP_MATCH: begin
        if (applied) begin
          write = 1'b1;
          mark_age = (match_kind != `PTR_MK_FILL) && (match_kind != `PTR_MK_CANCEL_UNSOL) &&
              (pending != `PTR_PEND_NONE) && age_valid;
          case (match_kind)
            `PTR_MK_ACK_NEW, `PTR_MK_REJ_CANCEL: begin
              next_entry[W_STATE*WORD_W+PENDING_LSB+:`PTR_PEND_W] = `PTR_PEND_NONE;
              clear_age = 1'b1;
              delete = closed;
            end
            `PTR_MK_ACK_REPLACE: begin
              next_entry[W_PRICE*WORD_W+:WORD_W] = entry[W_NEW_PRICE*WORD_W+:WORD_W];
              next_entry[W_TOTAL*WORD_W+:WORD_W] = new_total;
              next_entry[W_NEW_PRICE*WORD_W+:WORD_W] = {WORD_W{1'b0}};
              next_entry[W_NEW_TOTAL*WORD_W+:WORD_W] = {WORD_W{1'b0}};
              next_entry[W_STATE*WORD_W+PENDING_LSB+:`PTR_PEND_W] = `PTR_PEND_NONE;
              next_entry[W_STATE*WORD_W+CLOSED_BIT] = 1'b0;
              clear_age = 1'b1;
              delete = (executed >= new_total);
            end
            `PTR_MK_REJ_REPLACE: begin
              next_entry[W_NEW_PRICE*WORD_W+:WORD_W] = {WORD_W{1'b0}};
              next_entry[W_NEW_TOTAL*WORD_W+:WORD_W] = {WORD_W{1'b0}};
              next_entry[W_STATE*WORD_W+PENDING_LSB+:`PTR_PEND_W] = `PTR_PEND_NONE;
              clear_age = 1'b1;
              delete = closed;
            end
            `PTR_MK_FILL: begin
              next_entry[W_EXECUTED*WORD_W+:WORD_W] = fill_executed;
              if (fill_executed >= total) begin
                if (pending == `PTR_PEND_NONE) begin
                  delete = 1'b1;
                end else begin
                  next_entry[W_STATE*WORD_W+CLOSED_BIT] = 1'b1;
                end
              end
            end
            // Close the order instead of deleting it while a request is
            // pending, because the exchange still answers that request. The
            // request stays in the age queue until then.
            `PTR_MK_CANCEL_UNSOL: begin
              if (pending == `PTR_PEND_NONE) begin
                delete = 1'b1;
              end else begin
                next_entry[W_STATE*WORD_W+CLOSED_BIT] = 1'b1;
                next_entry[W_TOTAL*WORD_W+:WORD_W] = executed;
              end
            end
            default: begin
              delete = 1'b1;
            end
          endcase
        end
      end

      OP_HOST_DELETE: begin
        if (host_match) begin
          write = 1'b1;
          delete = 1'b1;
          mark_age = (pending != `PTR_PEND_NONE) && age_valid;
        end
      end

      // Free the slot only when its entry shows it in use, because a slot
      // freed twice would later hold two orders.
      OP_HOST_CLEAR: begin
        if (clear_live) begin
          write = 1'b1;
          release_slot = state_ok && entry[W_STATE*WORD_W+VALID_BIT];
          mark_age = age_ok && (pending != `PTR_PEND_NONE) && age_valid;
          next_entry = {ENTRY_BITS{1'b0}};
        end
      end

      OP_WALK: begin
        if (walk_idle && scope_hit && mark_room) begin
          write = 1'b1;
          push_age = 1'b1;
          gc_mark = 1'b1;
          next_entry[W_STATE*WORD_W+PENDING_LSB+:`PTR_PEND_W] = `PTR_PEND_CANCEL;
        end
        // An order marked here counts as open, because its cancel is still to
        // be answered.
        walk_open = walk_live && !(expired && (pending != `PTR_PEND_NONE));
      end

      // Clear the age index with the expired mark, because the queue may hand
      // that index to a newer request that a late answer must not mark.
      OP_EXPIRE: begin
        if (expire_match) begin
          write = 1'b1;
          clear_age = 1'b1;
          next_entry[W_STATE*WORD_W+EXPIRED_BIT] = 1'b1;
        end
      end

      default: begin
      end
    endcase

    // Record where the age queue holds the new request
    if (push_age) begin
      next_entry[W_INSTRUMENT*WORD_W+AGE_INDEX_LSB+:AGE_PTR_W] = age_push_ok ? age_push_index : {AGE_PTR_W{1'b0}};
      next_entry[W_INSTRUMENT*WORD_W+AGE_VALID_BIT] = age_push_ok;
    end
    if (clear_age) begin
      next_entry[W_INSTRUMENT*WORD_W+AGE_INDEX_LSB+:AGE_PTR_W] = {AGE_PTR_W{1'b0}};
      next_entry[W_INSTRUMENT*WORD_W+AGE_VALID_BIT] = 1'b0;
    end
    if (clear_age && op == OP_MATCH) begin
      next_entry[W_STATE*WORD_W+EXPIRED_BIT] = 1'b0;
    end
    if (delete) begin
      next_entry = {ENTRY_BITS{1'b0}};
    end

    // Write back a corrected entry that nothing else rewrites
    if (!write && scrub) begin
      write = 1'b1;
    end
  end

endmodule
