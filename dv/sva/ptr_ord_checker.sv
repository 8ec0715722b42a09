// ptr_ord scheduling, match, slot and key checkers

`include "ptr_defs.vh"

module ptr_ord_checker #(
    parameter int NUM_ORDERS = 32768,
    parameter int SLOT_W = $clog2(NUM_ORDERS),
    parameter int RECORDS = 5,
    parameter int FAULT_SOURCES = 6
) (
    input logic clk,
    input logic rst_n,
    input logic phase,
    input logic read_cycle,
    input logic init_done,
    // Data slot grants and the op issued
    input logic op_valid,
    input logic match_issue,
    input logic host_issue,
    input logic walk_issue,
    input logic expire_issue,
    input logic issue_valid,
    input logic [2:0] issue_op,
    input logic [1:0] track_issue_cycle,
    input logic [1:0] track_looked,
    input logic [2:0] issue_record,
    // Key table port
    input logic [RECORDS-1:0] rec_alloc,
    input logic [RECORDS-1:0] rec_busy,
    input logic [RECORDS-1:0] rec_load,
    input logic [RECORDS-1:0] rec_commit,
    input logic x1_active,
    input logic [2:0] x1_record,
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

  // The local read-cycle flop follows phase
  read_cycle_follows_phase :
  assert property (@(posedge clk) disable iff (!rst_n) read_cycle == !phase);

  // One op per read cycle on the data table, none in write cycles
  one_data_op :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {op_valid, match_issue, expire_issue, host_issue, walk_issue}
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

  // No op reads a record in its load cycle
  issue_record_not_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && 32'(issue_record) < RECORDS |-> !rec_load[issue_record]);

  x1_record_not_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
      x1_active && 32'(x1_record) < RECORDS |-> !rec_load[x1_record]);

  commit_record_not_loading :
  assert property (@(posedge clk) disable iff (!rst_n) (rec_commit & rec_load) == '0);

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

// Age queue mark checker
module ptr_ord_age_checker #(
    parameter int NUM_ORDERS = 32768,
    parameter int AGE_PTR_W = $clog2(NUM_ORDERS),
    parameter int SLOT_W = $clog2(NUM_ORDERS)
) (
    input logic clk,
    input logic rst_n,
    input logic read_cycle,
    input logic enabled,
    input logic push,
    input logic [AGE_PTR_W-1:0] push_index,
    input logic [SLOT_W-1:0] push_slot,
    input logic mark_valid,
    input logic [AGE_PTR_W-1:0] mark_index,
    input logic [SLOT_W-1:0] mark_slot,
    input logic [AGE_PTR_W-1:0] read_ptr,
    input logic [AGE_PTR_W-1:0] tail,
    input logic [1:0] head_valid,
    input logic [AGE_PTR_W-1:0] head_index0,
    input logic [AGE_PTR_W-1:0] head_index1,
    input logic [1:0] head_marked,
    input logic mark_read,
    input logic inflight_marked,
    input logic [AGE_PTR_W-1:0] inflight_index,
    input logic check_read,
    input logic answer_ok,
    input logic slot_lost,
    input logic answer_write,
    input logic [AGE_PTR_W-2:0] answer_addr
);

  localparam int ADDR_W = AGE_PTR_W - 1;

  logic [SLOT_W-1:0] owner[NUM_ORDERS];
  logic [3:1] past_valid;
  logic [AGE_PTR_W-1:0] past_index[3:1];
  logic [SLOT_W-1:0] past_slot[3:1];
  logic [1:0] answer_wait;
  logic [AGE_PTR_W-1:0] written_index;
  logic [SLOT_W-1:0] written_slot;
  logic written_valid;

  function automatic logic in_ram(logic [AGE_PTR_W-1:0] index);
    return AGE_PTR_W'(index - read_ptr) < AGE_PTR_W'(tail - read_ptr);
  endfunction

  function automatic logic held(logic [AGE_PTR_W-1:0] index);
    return in_ram(index) || (head_valid[0] && head_index0 == index) || (head_valid[1] && head_index1 == index);
  endfunction

  // Record the slot of every push and the marks of the last three cycles
  always_ff @(posedge clk) begin
    if (push) begin
      owner[push_index] <= push_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid <= '0;
    end else begin
      past_valid <= {past_valid[2:1], mark_valid};
    end
    past_index[1] <= mark_index;
    past_slot[1] <= mark_slot;
    for (int depth = 2; depth <= 3; depth++) begin
      past_index[depth] <= past_index[depth-1];
      past_slot[depth] <= past_slot[depth-1];
    end
  end

  // Count the cycles a checked mark waits for its write
  always_ff @(posedge clk) begin
    if (!rst_n || !enabled) begin
      answer_wait <= 2'd0;
    end else if (answer_ok) begin
      answer_wait <= 2'd1;
    end else if (answer_write) begin
      answer_wait <= 2'd0;
    end else if (answer_wait != 2'd0) begin
      answer_wait <= answer_wait + 2'd1;
    end
  end

  // Find the mark that an answer write carries out
  always_comb begin
    written_valid = read_cycle ? past_valid[2] : past_valid[3];
    written_index = read_cycle ? past_index[2] : past_index[3];
    written_slot = read_cycle ? past_slot[2] : past_slot[3];
  end

  // A mark lands only on a held request pushed by the answering slot
  age_head_mark_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!head_marked[0] || owner[head_index0] == mark_slot) && (!head_marked[1] || owner[head_index1] == mark_slot));

  age_arrival_mark_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      inflight_marked |-> past_valid[1] && past_index[1] == inflight_index && owner[inflight_index] == past_slot[1]);

  age_ram_mark_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_write |-> written_valid && written_index[ADDR_W-1:0] == answer_addr && in_ram(written_index) &&
      owner[written_index] == written_slot);

  // A held request is always marked by its own answer
  age_owned_mark_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      enabled && mark_valid && held(mark_index) && owner[mark_index] == mark_slot |->
      head_marked != 2'b00 || mark_read || check_read);

  age_read_mark_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      enabled && mark_read && owner[mark_index] == mark_slot |=> !enabled || inflight_marked || slot_lost);

  age_checked_mark_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      enabled && check_read && owner[mark_index] == mark_slot |=> !enabled || answer_ok || slot_lost);

  age_answer_written_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) answer_wait <= 2'd2);

  // Cover a mark refused for another slot and a mark written to the RAM
  age_foreign_mark_refused :
  cover property (@(posedge clk) rst_n && enabled && mark_valid && held(mark_index) && owner[mark_index] != mark_slot);

  age_answer_written :
  cover property (@(posedge clk) rst_n && answer_write);

endmodule

// Mass-cancel scope checker of the walker
module ptr_ord_walk_checker #(
    parameter int NUM_SESSIONS = 1024,
    parameter int SESSION_W = 10,
    parameter int SLOT_W = 15
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_SESSIONS-1:0] session_request,
    input logic [NUM_SESSIONS-1:0] account_request,
    input logic global_request,
    input logic [NUM_SESSIONS-1:0] session_clean,
    input logic [NUM_SESSIONS-1:0] account_clean,
    input logic global_clean,
    input logic mc_valid,
    input logic [1:0] mc_scope,
    input logic [SESSION_W-1:0] mc_index,
    input logic mc_busy,
    input logic pass_end,
    input logic [NUM_SESSIONS-1:0] done_session,
    input logic [NUM_SESSIONS-1:0] done_account,
    input logic done_global,
    input logic walk_issue,
    input logic walk_done,
    input logic [SLOT_W-1:0] walk_slot,
    input logic [SLOT_W-1:0] done_slot,
    input logic gc_mark,
    input logic scope_hit,
    input logic walk_poison,
    input logic expire_valid,
    input logic expire_room,
    input logic expire_mark
);

  logic [2:0] in_flight;

  // Count walker ops between issue and X2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 3'd0;
    end else begin
      in_flight <= in_flight + 3'(walk_issue) - 3'(walk_done);
    end
  end

  // Every walker op reaches X2, in issue order, so the slot count at X2
  // marks the pass boundary
  walker_ops_complete_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight <= 3'd3 && done_slot + SLOT_W'(in_flight) == walk_slot);

  // Only requested scopes are armed, and busy follows the requests
  clean_only_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      (session_clean & ~session_request) == '0 && (account_clean & ~account_request) == '0 &&
      (!global_clean || global_request));

  busy_is_any_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      mc_busy == (session_request != '0 || account_request != '0 || global_request));

  // A new request is never armed for the pass already running
  session_request_unarmed :
  assert property (@(posedge clk) disable iff (!rst_n)
      mc_valid && !pass_end && mc_scope == `PTR_MC_SESSION |=> session_request[$past(mc_index)] &&
      !session_clean[$past(mc_index)]);

  account_request_unarmed :
  assert property (@(posedge clk) disable iff (!rst_n)
      mc_valid && !pass_end && mc_scope == `PTR_MC_ACCOUNT |=> account_request[$past(mc_index)] &&
      !account_clean[$past(mc_index)]);

  global_request_unarmed :
  assert property (@(posedge clk) disable iff (!rst_n)
      mc_valid && !pass_end && mc_scope == `PTR_MC_GLOBAL |=> global_request && !global_clean);

  // A request in the boundary cycle is armed for the new pass and not done
  session_request_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      mc_valid && pass_end && mc_scope == `PTR_MC_SESSION |->
      !done_session[mc_index] ##1 session_request[$past(mc_index)] && session_clean[$past(mc_index)]);

  account_request_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      mc_valid && pass_end && mc_scope == `PTR_MC_ACCOUNT |->
      !done_account[mc_index] ##1 account_request[$past(mc_index)] && account_clean[$past(mc_index)]);

  global_request_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      mc_valid && pass_end && mc_scope == `PTR_MC_GLOBAL |-> !done_global ##1 global_request && global_clean);

  // A generated cancel only for an order in a requested scope
  mark_in_scope :
  assert property (@(posedge clk) disable iff (!rst_n) gc_mark |-> scope_hit);

  // A poisoned entry holds every scope for the pass
  poison_holds_all_scopes :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_poison && !pass_end |=> session_clean == '0 && account_clean == '0 && !global_clean);

  poison_finishes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_poison |-> done_session == '0 && done_account == '0 && !done_global);

  // Expiry marks never find their queue full
  expiry_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) expire_valid |-> expire_room);

  // Cover scopes meeting in one pass and an expired request
  two_scopes_done_together :
  cover property (@(posedge clk)
      rst_n && pass_end && $countones({done_session, done_account, done_global}) >= 2);

  scope_requested_mid_pass :
  cover property (@(posedge clk) rst_n && mc_valid && mc_busy && !pass_end);

  expired_request_marked :
  cover property (@(posedge clk) rst_n && expire_mark);

  poisoned_entry_walked :
  cover property (@(posedge clk) rst_n && walk_poison);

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
