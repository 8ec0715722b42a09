// ptr_ref_table lookup repair checker

module ptr_ref_repair_checker #(
    parameter int DEPTH = 4,
    parameter int LEVEL_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic repair_request,
    input logic repair_push_ready,
    input logic [LEVEL_W-1:0] repair_level
);

  // Check that the queue takes every repair
  repair_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) repair_request |-> repair_push_ready);

  repair_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) repair_level < DEPTH);

  // Count the case that a single register used to drop
  repair_second_waits :
  cover property (@(posedge clk) rst_n && repair_level >= 2);

endmodule
