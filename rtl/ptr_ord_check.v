// Order entry check against one op

`include "ptr_defs.vh"

module ptr_ord_check #(
    parameter SESSION_W = 10,
    parameter INSTR_W   = 14
) (
    // Words of the entry that the checks read
    input wire [`PTR_WORD_W-1:0] state,
    input wire [`PTR_WORD_W-1:0] entry_clord,
    input wire [INSTR_W-1:0] entry_instrument,
    input wire [`PTR_WORD_W-1:0] executed,
    // Key and terms of the op
    input wire [SESSION_W-1:0] session,
    input wire [`PTR_CLORD_W-1:0] clord,
    input wire [INSTR_W-1:0] instrument,
    input wire side,
    input wire [`PTR_QTY_W-1:0] quantity,
    output wire key_match,
    output wire busy,
    output wire mismatch,
    output wire too_small,
    output wire [`PTR_PEND_W-1:0] pending
);

  localparam VALID_BIT = 16;
  localparam CLOSED_BIT = 17;
  localparam PENDING_LSB = 18;
  localparam SIDE_BIT = 20;

  assign pending = state[PENDING_LSB+:`PTR_PEND_W];

  // Compare the key, request state and terms of the entry
  assign key_match = state[VALID_BIT] && (state[15:0] == {{(16 - SESSION_W) {1'b0}}, session}) &&
      (entry_clord == clord);
  assign busy = (pending != `PTR_PEND_NONE) || state[CLOSED_BIT];
  assign mismatch = (entry_instrument != instrument) || (state[SIDE_BIT] != side);
  assign too_small = (quantity <= executed);

endmodule
