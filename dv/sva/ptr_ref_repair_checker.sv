// ptr_ref_table lookup repair checker

module ptr_ref_repair_checker #(
    parameter int DEPTH = 4,
    parameter int LEVEL_W = 3,
    parameter int WORDS = 2,
    parameter int INDEX_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic repair_request,
    input logic repair_push_ready,
    input logic [LEVEL_W-1:0] repair_level,
    input logic repair_valid,
    input logic repair_bank,
    input logic [INDEX_W-1:0] repair_index,
    input logic lookup_check_valid,
    input logic lookup_check_bank,
    input logic [INDEX_W-1:0] lookup_check_index,
    input logic [WORDS-1:0] lookup_word_single,
    input logic [WORDS-1:0] lookup_word_double,
    input logic lookup_fault_push
);

  logic lookup_corrected;
  logic repair_waits;

  assign lookup_corrected = lookup_check_valid && (|lookup_word_single) && !(|lookup_word_double);
  assign repair_waits = repair_valid && (repair_bank == lookup_check_bank) &&
      (repair_index == lookup_check_index);

  // Check that the queue takes every repair
  repair_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) repair_request |-> repair_push_ready);

  repair_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) repair_level < DEPTH);

  // Count and repair every corrected lookup read
  // A lookup that reads the word before an earlier repair of the entry lands
  // corrects its own copy, so it reports and repairs the word again.
  lookup_corrected_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_corrected |-> lookup_fault_push && repair_request);

  // Count the case that a single register used to drop
  repair_second_waits :
  cover property (@(posedge clk) rst_n && repair_level >= 2);

  // Count a second lookup that meets the waiting repair of its entry
  lookup_meets_repair :
  cover property (@(posedge clk) rst_n && lookup_corrected && repair_waits);

endmodule
