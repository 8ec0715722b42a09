// Expected slot of the order pipeline

`include "ptr_defs.vh"

`define SAME(name) (u_reference.name == u_altered.name)

module ptr_host_slot_formal #(
    parameter int NUM_ORDERS = 2,
    parameter int SESSION_W = 1,
    parameter int INSTR_W = 1,
    parameter int SLOT_W = $clog2(NUM_ORDERS),
    parameter int AGE_PTR_W = $clog2(NUM_ORDERS)
) (
    input logic clk,
    input logic rst_n,
    input logic read_cycle,
    input logic init_write,
    input logic [SLOT_W-1:0] init_index,
    input logic issue_valid,
    input logic [2:0] issue_op,
    input logic [SLOT_W-1:0] issue_slot,
    input logic issue_hit,
    input logic [2:0] issue_record,
    input logic [SESSION_W-1:0] issue_session,
    input logic [`PTR_CLORD_W-1:0] issue_clord,
    input logic [`PTR_OPK_W-1:0] issue_order_kind,
    input logic [SESSION_W-1:0] issue_account,
    input logic [INSTR_W-1:0] issue_instrument,
    input logic issue_side,
    input logic [`PTR_PRICE_W-1:0] issue_price,
    input logic [`PTR_QTY_W-1:0] issue_quantity,
    input logic [`PTR_MK_W-1:0] issue_match_kind,
    input logic [SLOT_W-1:0] expected_slot,
    input logic [SLOT_W-1:0] other_slot,
    input logic check_maybe,
    input logic check_full,
    input logic check_way_valid,
    input logic [SLOT_W-1:0] check_way_slot,
    input logic check_way_lost,
    input logic check_way_poison,
    input logic supply_valid,
    input logic commit_valid,
    input logic commit_accept,
    input logic [SLOT_W-1:0] supply_slot,
    input logic age_push_ok,
    input logic [AGE_PTR_W-1:0] age_push_index,
    input logic mark_room,
    input logic scope_hit,
    input logic [`PTR_MC_SCOPE_W-1:0] scope_code
);

  localparam logic [2:0] OP_HOST_DELETE = 3'd4;
  localparam logic [2:0] OP_HOST_CLEAR = 3'd6;
  localparam logic [2:0] OP_EXPIRE = 3'd7;
  localparam int DESC_W = 3 + SLOT_W + 1 + 3 + SESSION_W + `PTR_CLORD_W + `PTR_OPK_W + SESSION_W + INSTR_W + 1 +
      `PTR_PRICE_W + `PTR_QTY_W + `PTR_MK_W + SLOT_W;
  localparam int KEPT_W = DESC_W - SLOT_W;

  logic started_reg = 1'b0;
  logic reads_expected;
  logic [SLOT_W-1:0] altered_slot;
  logic outputs_agree;
  logic state_agrees;
  logic descriptors_agree;
  logic [NUM_ORDERS-1:0] rows_agree;
  logic [2:0] x2_op;

  // Reset in the first cycle only, so that every register of X2 was loaded
  // by an op before it is read
  always_ff @(posedge clk) started_reg <= 1'b1;

  always_comb assume (started_reg || !rst_n);

  // Change the expected slot of every op but a host delete, a clear way and an expiry
  assign reads_expected = (issue_op == OP_HOST_DELETE) || (issue_op == OP_HOST_CLEAR) || (issue_op == OP_EXPIRE);
  assign altered_slot = reads_expected ? expected_slot : other_slot;

  // Run both copies on the same inputs otherwise
  ptr_ord_pipe #(
      .NUM_ORDERS(NUM_ORDERS),
      .SESSION_W (SESSION_W),
      .INSTR_W   (INSTR_W)
  ) u_reference (
      .clk(clk),
      .rst_n(rst_n),
      .read_cycle(read_cycle),
      .init_write(init_write),
      .init_index(init_index),
      .issue_valid(issue_valid),
      .issue_op(issue_op),
      .issue_slot(issue_slot),
      .issue_hit(issue_hit),
      .issue_record(issue_record),
      .issue_session(issue_session),
      .issue_clord(issue_clord),
      .issue_order_kind(issue_order_kind),
      .issue_account(issue_account),
      .issue_instrument(issue_instrument),
      .issue_side(issue_side),
      .issue_price(issue_price),
      .issue_quantity(issue_quantity),
      .issue_match_kind(issue_match_kind),
      .issue_expected_slot(expected_slot),
      .check_record(),
      .check_maybe(check_maybe),
      .check_full(check_full),
      .check_way_valid(check_way_valid),
      .check_way_slot(check_way_slot),
      .check_way_lost(check_way_lost),
      .check_way_poison(check_way_poison),
      .supply_valid(supply_valid),
      .ord_status(),
      .ord_error(),
      .commit_valid(commit_valid),
      .commit_accept(commit_accept),
      .supply_slot(supply_slot),
      .age_push_ok(age_push_ok),
      .age_push_index(age_push_index),
      .mark_room(mark_room),
      .scope_hit(scope_hit),
      .scope_code(scope_code),
      .commit_record_valid(),
      .commit_record(),
      .commit_insert(),
      .commit_delete(),
      .alloc(),
      .free_valid(),
      .free_slot(),
      .age_push_valid(),
      .age_push_account(),
      .age_push_slot(),
      .age_mark_valid(),
      .age_mark_index(),
      .age_mark_slot(),
      .walk_done(),
      .walk_open(),
      .walk_poison(),
      .walk_session(),
      .walk_account(),
      .host_done(),
      .host_deleted(),
      .host_poison(),
      .host_poison_key(),
      .host_way_poison(),
      .host_entry(),
      .mres_valid(),
      .mres_found(),
      .mres_applied(),
      .mres_error(),
      .mres_account(),
      .mres_instrument(),
      .mres_side(),
      .mres_price(),
      .mres_quantity(),
      .mres_executed(),
      .mres_pending(),
      .mres_new_price(),
      .mres_new_quantity(),
      .mres_closed(),
      .gc_push_valid(),
      .gc_push_session(),
      .gc_push_account(),
      .gc_push_clord(),
      .gc_push_instrument(),
      .gc_push_side(),
      .gc_push_scope(),
      .fault()
  );

  ptr_ord_pipe #(
      .NUM_ORDERS(NUM_ORDERS),
      .SESSION_W (SESSION_W),
      .INSTR_W   (INSTR_W)
  ) u_altered (
      .clk(clk),
      .rst_n(rst_n),
      .read_cycle(read_cycle),
      .init_write(init_write),
      .init_index(init_index),
      .issue_valid(issue_valid),
      .issue_op(issue_op),
      .issue_slot(issue_slot),
      .issue_hit(issue_hit),
      .issue_record(issue_record),
      .issue_session(issue_session),
      .issue_clord(issue_clord),
      .issue_order_kind(issue_order_kind),
      .issue_account(issue_account),
      .issue_instrument(issue_instrument),
      .issue_side(issue_side),
      .issue_price(issue_price),
      .issue_quantity(issue_quantity),
      .issue_match_kind(issue_match_kind),
      .issue_expected_slot(altered_slot),
      .check_record(),
      .check_maybe(check_maybe),
      .check_full(check_full),
      .check_way_valid(check_way_valid),
      .check_way_slot(check_way_slot),
      .check_way_lost(check_way_lost),
      .check_way_poison(check_way_poison),
      .supply_valid(supply_valid),
      .ord_status(),
      .ord_error(),
      .commit_valid(commit_valid),
      .commit_accept(commit_accept),
      .supply_slot(supply_slot),
      .age_push_ok(age_push_ok),
      .age_push_index(age_push_index),
      .mark_room(mark_room),
      .scope_hit(scope_hit),
      .scope_code(scope_code),
      .commit_record_valid(),
      .commit_record(),
      .commit_insert(),
      .commit_delete(),
      .alloc(),
      .free_valid(),
      .free_slot(),
      .age_push_valid(),
      .age_push_account(),
      .age_push_slot(),
      .age_mark_valid(),
      .age_mark_index(),
      .age_mark_slot(),
      .walk_done(),
      .walk_open(),
      .walk_poison(),
      .walk_session(),
      .walk_account(),
      .host_done(),
      .host_deleted(),
      .host_poison(),
      .host_poison_key(),
      .host_way_poison(),
      .host_entry(),
      .mres_valid(),
      .mres_found(),
      .mres_applied(),
      .mres_error(),
      .mres_account(),
      .mres_instrument(),
      .mres_side(),
      .mres_price(),
      .mres_quantity(),
      .mres_executed(),
      .mres_pending(),
      .mres_new_price(),
      .mres_new_quantity(),
      .mres_closed(),
      .gc_push_valid(),
      .gc_push_session(),
      .gc_push_account(),
      .gc_push_clord(),
      .gc_push_instrument(),
      .gc_push_side(),
      .gc_push_scope(),
      .fault()
  );

  // Compare every output of the two copies
  assign outputs_agree =
      `SAME(check_record) &&
      `SAME(ord_status) &&
      `SAME(ord_error) &&
      `SAME(commit_record_valid) &&
      `SAME(commit_record) &&
      `SAME(commit_insert) &&
      `SAME(commit_delete) &&
      `SAME(alloc) &&
      `SAME(free_valid) &&
      `SAME(free_slot) &&
      `SAME(age_push_valid) &&
      `SAME(age_push_account) &&
      `SAME(age_push_slot) &&
      `SAME(age_mark_valid) &&
      `SAME(age_mark_index) &&
      `SAME(age_mark_slot) &&
      `SAME(walk_done) &&
      `SAME(walk_open) &&
      `SAME(walk_poison) &&
      `SAME(walk_session) &&
      `SAME(walk_account) &&
      `SAME(host_done) &&
      `SAME(host_deleted) &&
      `SAME(host_poison) &&
      `SAME(host_poison_key) &&
      `SAME(host_way_poison) &&
      `SAME(host_entry) &&
      `SAME(mres_valid) &&
      `SAME(mres_found) &&
      `SAME(mres_applied) &&
      `SAME(mres_error) &&
      `SAME(mres_account) &&
      `SAME(mres_instrument) &&
      `SAME(mres_side) &&
      `SAME(mres_price) &&
      `SAME(mres_quantity) &&
      `SAME(mres_executed) &&
      `SAME(mres_pending) &&
      `SAME(mres_new_price) &&
      `SAME(mres_new_quantity) &&
      `SAME(mres_closed) &&
      `SAME(gc_push_valid) &&
      `SAME(gc_push_session) &&
      `SAME(gc_push_account) &&
      `SAME(gc_push_clord) &&
      `SAME(gc_push_instrument) &&
      `SAME(gc_push_side) &&
      `SAME(gc_push_scope) &&
      `SAME(fault);

  // Compare the state, leaving out the expected slot of ops that may differ
  // and the host match of an op that is no host delete. These lemmas let
  // induction close.
  function automatic logic same_op(logic [DESC_W-1:0] reference, logic [DESC_W-1:0] altered);
    logic [2:0] op;
    op = reference[2:0];
    if ((op == OP_HOST_DELETE) || (op == OP_HOST_CLEAR) || (op == OP_EXPIRE)) begin
      return reference == altered;
    end
    return reference[KEPT_W-1:0] == altered[KEPT_W-1:0];
  endfunction

  assign x2_op = u_reference.x2_desc_reg[2:0];

  assign descriptors_agree = same_op(u_reference.r_desc_reg, u_altered.r_desc_reg) &&
      same_op(u_reference.e_desc_reg, u_altered.e_desc_reg) &&
      same_op(u_reference.x2_desc_reg, u_altered.x2_desc_reg) &&
      ((x2_op != OP_HOST_DELETE) || `SAME(x2_host_match_reg));

  assign state_agrees =
      `SAME(r_valid_reg) &&
      `SAME(e_valid_reg) &&
      `SAME(e_data_reg) &&
      `SAME(e_single_reg) &&
      `SAME(e_double_reg) &&
      `SAME(x2_valid_reg) &&
      `SAME(x2_entry_reg) &&
      `SAME(x2_target_reg) &&
      `SAME(x2_applied_reg) &&
      `SAME(x2_ok_reg) &&
      `SAME(x2_corrected_reg) &&
      `SAME(x2_corrected_words_reg) &&
      `SAME(x2_poison_reg) &&
      `SAME(x2_candidate_reg) &&
      `SAME(x2_walk_live_reg) &&
      `SAME(x2_walk_idle_reg) &&
      `SAME(x2_walk_poison_reg) &&
      `SAME(x2_way_live_reg) &&
      `SAME(x2_way_lost_reg) &&
      `SAME(x2_way_poison_reg) &&
      `SAME(x2_state_ok_reg) &&
      `SAME(x2_age_ok_reg) &&
      `SAME(fa_we_reg) &&
      `SAME(fa_insert_reg) &&
      `SAME(fa_slot_reg) &&
      `SAME(fa_entry_reg) &&
      `SAME(fb_we_reg) &&
      `SAME(fb_insert_reg) &&
      `SAME(fb_slot_reg) &&
      `SAME(fb_entry_reg) &&
      `SAME(u_ram.g_flop.rdata_reg) &&
      `SAME(u_report.mres_valid_reg) &&
      `SAME(u_report.mres_found_reg) &&
      `SAME(u_report.mres_applied_reg) &&
      `SAME(u_report.mres_error_reg) &&
      `SAME(u_report.mres_entry_reg) &&
      `SAME(u_report.gc_valid_reg) &&
      `SAME(u_report.gc_entry_reg) &&
      `SAME(u_report.gc_scope_reg) &&
      `SAME(u_report.fault_reg) &&
      (rows_agree == '1);

  for (genvar row = 0; row < NUM_ORDERS; row++) begin : g_row
    assign rows_agree[row] = `SAME(u_ram.g_flop.mem[row]);
  end

  // Start both copies from the same state
  always_comb begin
    if (!started_reg) begin
      assume (state_agrees && (u_reference.r_desc_reg == u_altered.r_desc_reg) &&
          (u_reference.e_desc_reg == u_altered.e_desc_reg) && (u_reference.x2_desc_reg == u_altered.x2_desc_reg) &&
          `SAME(x2_host_match_reg));
    end
  end

  // Check the outputs, the lemmas and that only a clear way reports a lost slot
  always_ff @(posedge clk) begin
    if (started_reg) begin
      assert (outputs_agree);
      assert (state_agrees);
      assert (descriptors_agree);
      assert (!u_reference.x2_valid_reg || !u_reference.x2_way_lost_reg || (x2_op == OP_HOST_CLEAR));
    end
  end

  // Show an op carrying a changed slot through X2, and each op that reads the slot acting on it
  always_ff @(posedge clk) begin
    if (started_reg) begin
      cover (u_reference.x2_active && (u_reference.x2_expected != u_altered.x2_expected) &&
          u_reference.commit_insert);
      cover (u_reference.x2_active && (x2_op == OP_HOST_DELETE) && u_reference.host_deleted);
      cover (u_reference.x2_active && (x2_op == OP_HOST_CLEAR) && u_reference.x2_way_lost_reg);
      cover (u_reference.x2_active && (x2_op == OP_EXPIRE) && u_reference.u_update.expire_match);
    end
  end

endmodule

`undef SAME
