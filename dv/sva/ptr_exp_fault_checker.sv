// Exposure unit fault queue checker

`include "ptr_defs.vh"

module ptr_exp_fault_checker (
    input logic                    clk,
    input logic                    rst_n,
    // Events into the queues and the room of each queue
    input logic [`PTR_FAULT_W-1:0] exposure_fault,
    input logic [`PTR_FAULT_W-1:0] position_fault_ecc,
    input logic [`PTR_FAULT_W-1:0] position_fault_full,
    input logic                    exposure_event_ready,
    input logic                    ecc_event_ready,
    input logic                    full_event_ready
);

  // Check every event finds room in its queue
  // A refused corrected-error event is a count that CNT_ECC_SINGLE never
  // sees, and a refused uncorrectable one is a fault that is never logged.
  exp_exposure_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      exposure_fault[`PTR_FAULT_VALID] |-> exposure_event_ready);

  exp_position_ecc_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      position_fault_ecc[`PTR_FAULT_VALID] |-> ecc_event_ready);

  exp_position_full_event_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      position_fault_full[`PTR_FAULT_VALID] |-> full_event_ready);

endmodule
