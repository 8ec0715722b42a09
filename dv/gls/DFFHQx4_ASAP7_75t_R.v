// ASAP7 DFFHQx4 model with a random start

// The platform's model starts at X, and a gate-level netlist spreads X from
// data flops that are never written (host data, tracker sums) through logic
// whose output does not depend on them, because the cell models give X for
// X | ~X. The real flop powers up with an arbitrary bit, so the netlist test
// passes +flop_random to start each one at a random value, as the RTL tests
// start every register. The reset test keeps the platform's model and X.
`timescale 1ns / 10ps
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input wire D,
    input wire CLK
);

  // Draw the power-up value
  integer draw;
  initial begin
    if ($test$plusargs("flop_random")) begin
      draw = $random;
      Q = draw[0];
    end
  end

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
