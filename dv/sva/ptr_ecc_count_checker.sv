// Corrected-word count checker

`include "ptr_defs.vh"

module ptr_ecc_count_checker (
    input logic                               clk,
    input logic                               rst_n,
    // APB
    input logic                               s_apb_psel,
    input logic                               s_apb_penable,
    input logic                               s_apb_pwrite,
    input logic [        `PTR_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [        `PTR_APB_DATA_W-1:0] s_apb_prdata,
    // Fault buses of the units and the counter
    input logic [`PTR_UNITS*`PTR_FAULT_W-1:0] fault_units,
    input logic [                       31:0] ecc_single_count
);

  logic [31:0] corrected_words;
  logic [1:0] settled_q;
  logic count_read;

  // Add up the corrected words of every unit
  always_comb begin
    logic [`PTR_FAULT_W-1:0] fault_event;
    corrected_words = '0;
    for (int unit = 0; unit < `PTR_UNITS; unit++) begin
      fault_event = fault_units[unit*`PTR_FAULT_W+:`PTR_FAULT_W];
      if (fault_event[`PTR_FAULT_VALID] && fault_event[`PTR_FAULT_CAUSE] == `PTR_CAUSE_ECC_SINGLE) begin
        corrected_words += 32'(fault_event[`PTR_FAULT_WORDS]);
      end
    end
  end

  // Count cycles out of reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else if (settled_q != 2'd2) begin
      settled_q <= settled_q + 2'd1;
    end
  end

  assign count_read = s_apb_psel && s_apb_penable && !s_apb_pwrite &&
      (s_apb_paddr & 16'hFFFC) == `PTR_REG_CNT_ECC_SINGLE;

  // Check the counter adds every event two cycles after the fault bus
  // Events of several units in one cycle land together, so the sum of the
  // cycle is checked rather than each event on its own.
  ecc_single_count_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q == 2'd2 |-> ecc_single_count == $past(ecc_single_count) + $past(corrected_words, 2));

  ecc_single_count_reset :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q == 2'd0 |-> ecc_single_count == '0);

  // Check a read returns the counter of its setup cycle
  ecc_single_count_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_read && $past(rst_n) |-> s_apb_prdata == $past(ecc_single_count));

endmodule
