// ptr_ord scheduling, match, slot and key checkers

module ptr_ord_checker #(
    parameter int NUM_ORDERS = 32768,
    parameter int SLOT_W = $clog2(NUM_ORDERS),
    parameter int RECORDS = 5,
    parameter int FAULT_SOURCES = 6
) (
    input logic clk,
    input logic rst_n,
    input logic phase,
    input logic init_done,
    // Data slot grants and the op issued
    input logic op_valid,
    input logic match_issue,
    input logic host_issue,
    input logic walk_issue,
    input logic issue_valid,
    input logic [2:0] issue_op,
    input logic [1:0] track_issue_cycle,
    input logic [1:0] track_looked,
    // Key table port
    input logic [RECORDS-1:0] rec_alloc,
    input logic [RECORDS-1:0] rec_busy,
    input logic [RECORDS-1:0] rec_commit,
    input logic [31:0] key_write_en,
    input logic key_scrub,
    // Feedback match handshake
    input logic match_valid,
    input logic match_ready,
    input logic mres_valid,
    // Slot supply and return
    input logic alloc,
    input logic supply_valid,
    input logic [SLOT_W-1:0] supply_slot,
    input logic free_valid,
    input logic [SLOT_W-1:0] free_slot,
    input logic [SLOT_W:0] free_count,
    input logic free_refused,
    // Age queue and faults
    input logic age_push_valid,
    input logic age_mark_valid,
    input logic [FAULT_SOURCES-1:0] fault_dropped,
    input logic [55:0] key_fault,
    // Order check result
    input logic [2:0] ord_status,
    input logic check_full,
    input logic [31:0] check_quantity,
    input logic [31:0] check_executed
);

  localparam logic [2:0] OP_ORDER = 3'd0;

  logic in_use[NUM_ORDERS];
  logic tracking;

  // Follow which slots are handed out, all free after the sweep
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      for (int slot = 0; slot < NUM_ORDERS; slot++) begin
        in_use[slot] <= 1'b0;
      end
    end else begin
      tracking <= init_done;
      if (alloc) begin
        in_use[supply_slot] <= 1'b1;
      end
      if (free_valid) begin
        in_use[free_slot] <= 1'b0;
      end
    end
  end

  // One op per read cycle on the data table, none in write cycles
  one_data_op :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {op_valid, match_issue, host_issue, walk_issue}
  ));

  data_op_in_read_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> !phase);

  // The order op issues in its own c12 with its lookup record
  order_op_not_delayed :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> issue_valid && issue_op == OP_ORDER && !phase);

  order_op_has_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> track_issue_cycle != 2'b00);

  order_op_looked_up :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> (track_issue_cycle & ~track_looked) == 2'b00);

  // One key lookup per read cycle, key writes in write cycles only
  one_key_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rec_alloc));

  key_lookup_in_read_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rec_alloc != '0 |-> !phase);

  lookup_into_free_record :
  assert property (@(posedge clk) disable iff (!rst_n) (rec_alloc & rec_busy) == '0);

  commit_on_busy_record :
  assert property (@(posedge clk) disable iff (!rst_n) (rec_commit & ~rec_busy) == '0);

  key_write_in_write_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) key_write_en != '0 |-> phase);

  scrub_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) key_scrub |-> key_write_en == '0);

  // Match results four cycles after the issue, and only then
  match_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) match_ready |-> match_valid && !phase);

  result_after_match :
  assert property (@(posedge clk) disable iff (!rst_n) match_valid && match_ready |-> ##4 mres_valid);

  result_only_after_match :
  assert property (@(posedge clk) disable iff (!rst_n) mres_valid |-> $past(
      match_valid && match_ready, 4
  ));

  // A slot is handed out only while free and comes back only once
  slot_supplied :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> supply_valid);

  slot_not_handed_out_twice :
  assert property (@(posedge clk) disable iff (!rst_n) tracking && alloc |-> !in_use[supply_slot]);

  slot_freed_once :
  assert property (@(posedge clk) disable iff (!rst_n) tracking && free_valid |-> in_use[free_slot]);

  free_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !free_refused);

  free_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) <= NUM_ORDERS);

  // One age queue change per X2, and no fault event lost
  one_age_change :
  assert property (@(posedge clk) disable iff (!rst_n) !(age_push_valid && age_mark_valid));

  no_fault_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) fault_dropped == '0);

  // An order-key error names the uncorrectable ways of its bank, a count none
  localparam logic [7:0] CAUSE_ECC_SINGLE = 8'h01;
  localparam logic [7:0] CAUSE_ECC_DOUBLE = 8'h02;

  key_double_names_ways :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_fault[55] && key_fault[47:40] == CAUSE_ECC_DOUBLE |-> key_fault[19:16] != '0);

  key_single_names_no_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_fault[55] && key_fault[47:40] == CAUSE_ECC_SINGLE |-> key_fault[19:16] == '0);

  // Cover the refusals of the order check
  localparam logic [2:0] OST_TOO_SMALL = 3'd5;
  localparam logic [2:0] OST_FULL = 3'd6;

  replace_below_executed :
  cover property (@(posedge clk)
      rst_n && ord_status == OST_TOO_SMALL && check_quantity < check_executed);

  full_bucket_reject :
  cover property (@(posedge clk) rst_n && ord_status == OST_FULL && check_full && supply_valid);

endmodule

// Key uniqueness and eviction checker of the key write stage
module ptr_ord_key_write_checker #(
    parameter int ROW_CODE_BITS = 1248,
    parameter int ROW_WORDS = 32
) (
    input logic clk,
    input logic rst_n,
    input logic commit,
    input logic commit_insert,
    input logic commit_delete,
    input logic clear,
    input logic [3:0] clear_way,
    input logic insert_found,
    input logic [3:0] insert_index,
    input logic [15:0] way_match,
    input logic [ROW_WORDS-1:0] update_en,
    input logic [ROW_WORDS-1:0] write_en,
    input logic [ROW_CODE_BITS-1:0] write_code
);

  localparam int WAYS = 16;
  localparam int WAY_BITS = 78;

  logic [WAYS-1:0] way_changed;
  logic [WAYS-1:0] way_whole;
  logic [WAYS-1:0] way_inserted;
  logic [WAYS-1:0] way_cleared;

  // A commit writes only the ways it fills or empties
  always_comb begin
    way_inserted = commit_insert ? WAYS'(1) << insert_index : '0;
    way_cleared = clear ? WAYS'(1) << clear_way : '0;
    for (int way = 0; way < WAYS; way++) begin
      way_changed[way] = |update_en[2*way+:2];
      way_whole[way] = &update_en[2*way+:2];
    end
  end

  // An insert needs a free way and a key not already present
  key_never_present_twice :
  assert property (@(posedge clk) disable iff (!rst_n) commit && commit_insert |-> way_match == '0);

  insert_never_evicts :
  assert property (@(posedge clk) disable iff (!rst_n) commit && commit_insert |-> insert_found);

  // A clear empties its way with good check bits and changes nothing else
  clear_empties_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && clear |=> write_en[2*$past(clear_way)+:2] == 2'b11 &&
      write_code[$past(clear_way)*WAY_BITS+:WAY_BITS] == '0);

  clear_only_its_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && clear |-> !commit_insert && !commit_delete && (way_changed & ~way_cleared) == '0);

  // A delete removes exactly the one way of its key
  delete_finds_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) commit && commit_delete |-> $onehot(
      way_match
  ));

  only_free_or_deleted_ways_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> (way_changed & ~way_inserted & ~way_cleared & ~(commit_delete ? way_match : '0)) == '0);

  whole_ways_written :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> way_changed == way_whole);

  fill_or_empty :
  assert property (@(posedge clk) disable iff (!rst_n) commit && commit_insert |-> !commit_delete && !clear);

endmodule
