// Exposure unit fault merge checker

`include "ptr_defs.vh"

module ptr_exp_fault_checker (
    input logic                    clk,
    input logic                    rst_n,
    // Events into the holding registers
    input logic [`PTR_FAULT_W-1:0] exposure_fault,
    input logic [`PTR_FAULT_W-1:0] position_fault_ecc,
    input logic [`PTR_FAULT_W-1:0] position_fault_full,
    // Holding registers and the picks out of them
    input logic [`PTR_FAULT_W-1:0] pending_exposure_reg,
    input logic [`PTR_FAULT_W-1:0] pending_ecc_reg,
    input logic [`PTR_FAULT_W-1:0] pending_full_reg,
    input logic                    pick_full,
    input logic                    pick_exposure,
    input logic                    pick_ecc
);

  // Check no held event is overwritten before it is sent
  // A replaced corrected-error event is a count that CNT_ECC_SINGLE never
  // sees, and a replaced uncorrectable one is a fault that is never logged.
  exp_exposure_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      exposure_fault[`PTR_FAULT_VALID] && pending_exposure_reg[`PTR_FAULT_VALID] |-> pick_exposure);

  exp_position_ecc_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      position_fault_ecc[`PTR_FAULT_VALID] && pending_ecc_reg[`PTR_FAULT_VALID] |-> pick_ecc);

  exp_position_full_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      position_fault_full[`PTR_FAULT_VALID] && pending_full_reg[`PTR_FAULT_VALID] |-> pick_full);

endmodule
