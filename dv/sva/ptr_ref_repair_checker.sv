// ptr_ref_table lookup repair checker

module ptr_ref_repair_checker #(
    parameter int DEPTH = 4,
    parameter int LEVEL_W = 3,
    parameter int WORDS = 2,
    parameter int INDEX_W = 10,
    parameter int RECORDS = 13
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
    input logic lookup_fault_push,
    input logic [WORDS-1:0] lookup_new_words,
    input logic check_valid,
    input logic check_counts,
    input logic [WORDS-1:0] check_word_single,
    input logic [WORDS-1:0] check_new_words,
    input logic lookup_record_new,
    input logic check_record_new,
    input logic [RECORDS-1:0] lookup_alloc,
    input logic [RECORDS-1:0] check_alloc,
    input logic [RECORDS-1:0] record_valid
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

  // Repair every corrected lookup read, and report the words not yet counted
  lookup_corrected_repaired :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_corrected |-> repair_request);

  lookup_new_words_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_corrected && (|lookup_new_words) |-> lookup_fault_push);

  // Check a new record always finds a free slot, and two new records two slots
  lookup_record_room :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_record_new |-> (|lookup_alloc));

  check_record_room :
  assert property (@(posedge clk) disable iff (!rst_n) check_record_new |-> (|check_alloc));

  record_slots_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_record_new && check_record_new |-> (lookup_alloc & check_alloc) == '0);

  // Count the case that a single register used to drop
  repair_second_waits :
  cover property (@(posedge clk) rst_n && repair_level >= 2);

  // See a second lookup that meets the waiting repair of its entry, and
  // corrected reads that are not counted again
  lookup_meets_repair :
  cover property (@(posedge clk) rst_n && lookup_corrected && repair_waits);

  lookup_repeat_read :
  cover property (@(posedge clk) rst_n && lookup_corrected && lookup_new_words == '0);

  records_three_held :
  cover property (@(posedge clk) rst_n && $countones(record_valid) >= 3);

  check_repeat_read :
  cover property (@(posedge clk) rst_n && check_valid && check_counts && (|check_word_single) &&
      check_new_words == '0);

endmodule
