// ptr_exp issue, handshake and forwarding checker

module ptr_exp_checker #(
    parameter int SESSION_W = 10,
    parameter int SET_W = 11,
    parameter int ENTRY_W = 256,
    parameter int WAY_W = 225,
    parameter int FAULT_W = 56,
    parameter int FAULT_VALID = 55,
    // Entries followed by the shadow model: accounts and sets 0 to WATCH-1
    parameter int WATCH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic phase,
    input logic tables_ready,
    // Requests
    input logic op_valid,
    input logic [1:0] op_kind,
    input logic [SESSION_W-1:0] op_account,
    input logic inc_valid,
    input logic [SESSION_W-1:0] inc_account,
    input logic inc_ready,
    input logic rel_valid,
    input logic rel_ready,
    input logic commit_valid,
    input logic host_req_valid,
    input logic host_take,
    input logic host_rsp_valid,
    input logic [FAULT_W-1:0] fault,
    // Issue decisions
    input logic order_issue,
    input logic increase_issue,
    input logic release_issue,
    input logic exposure_scrub,
    input logic exposure_host,
    input logic position_scrub,
    input logic position_host,
    // Exposure pipeline
    input logic exposure_s2_valid,
    input logic exposure_s3_valid,
    input logic exposure_s4_valid,
    input logic exposure_from_sram,
    input logic exposure_forward_x2,
    input logic exposure_forward_write,
    input logic exposure_new_double,
    input logic [SESSION_W-1:0] exposure_merge_account,
    input logic [SESSION_W-1:0] exposure_account,
    input logic [ENTRY_W-1:0] exposure_value,
    input logic exposure_poison,
    input logic [ENTRY_W-1:0] exposure_result,
    input logic exposure_result_poison,
    // Position pipeline
    input logic position_init_done,
    input logic position_s2_valid,
    input logic position_s3_valid,
    input logic position_s4_valid,
    input logic position_s5_valid,
    input logic [1:0] position_forward_x2,
    input logic [1:0] position_forward_write,
    input logic [7:0] position_forward_marked,
    input logic position_keyed,
    input logic [31:0] position_lookup_key,
    input logic [7:0] position_way_hit,
    input logic [7:0] position_way_occupied,
    input logic [7:0] position_way_unknown,
    input logic [7:0] position_new_bad,
    input logic position_data_double,
    input logic position_blocked,
    input logic [2*SET_W-1:0] position_set,
    input logic position_found,
    input logic [7:0] position_target_way,
    input logic [WAY_W-2-32:0] position_target,
    input logic position_target_poison,
    input logic [7:0] position_mark,
    input logic position_apply,
    input logic position_write_target,
    input logic [WAY_W-1:0] position_new_way,
    input logic [7:0] position_ram_we,
    input logic [7:0] position_write_apply,
    input logic [7:0] position_write_mark
);

  localparam int WATCH_W = $clog2(WATCH);
  localparam int KEY_W = 32;
  localparam int FIELDS_W = WAY_W - KEY_W - 1;
  localparam logic [WAY_W-1:0] MARKER_WAY = {1'b1, {FIELDS_W{1'b0}}, 32'hC000_0000};

  logic [WATCH_W-1:0] exposure_merge_slot;
  logic [WATCH_W-1:0] exposure_slot;
  logic [WATCH_W-1:0] position_slot[2];
  logic [ENTRY_W-1:0] exposure_model[WATCH];
  logic exposure_model_poison[WATCH];
  logic exposure_skip[WATCH];
  logic [WAY_W-1:0] position_model[2][WATCH][4];
  logic [7:0] position_hit;
  logic [7:0] position_occupied;
  logic [7:0] position_unknown;
  logic [7:0] position_skip;
  logic position_skip_data;
  logic position_was_keyed;
  logic [31:0] position_key;
  logic [WAY_W-1:0] position_expected[8];
  logic [WAY_W-1:0] position_target_expected;
  logic position_target_watched;
  logic host_outstanding;
  logic [2:0] order_history;

  // Issue rules
  exposure_one_op_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {order_issue, increase_issue, release_issue, exposure_scrub, exposure_host}
  ));

  position_one_op_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {order_issue, increase_issue, release_issue, position_scrub, position_host}
  ));

  ops_in_read_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      (order_issue || increase_issue || release_issue || exposure_scrub || exposure_host ||
       position_scrub || position_host) |-> !phase);

  ops_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      (order_issue || increase_issue || release_issue || exposure_scrub || exposure_host ||
       position_scrub || position_host) |-> tables_ready);

  // The order op is never delayed
  order_op_in_read_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> !phase && tables_ready);

  order_op_issued_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> order_issue);

  // Feedback handshakes
  increase_ready_in_read_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) inc_ready |-> !phase && inc_valid);

  release_ready_in_read_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rel_ready |-> !phase && rel_valid);

  increase_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n) inc_valid && !inc_ready |=> inc_valid);

  release_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid && !rel_ready |=> rel_valid);

  // Commit arrives exactly at X2 of every order op
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_history <= '0;
    end else begin
      order_history <= {order_history[1:0], order_issue};
    end
  end

  commit_at_x2 :
  assert property (@(posedge clk) disable iff (!rst_n) order_history[2] |=> commit_valid);

  commit_only_at_x2 :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> $past(order_history[2]));

  // One response per host request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_outstanding <= 1'b0;
    end else if (host_take) begin
      host_outstanding <= 1'b1;
    end else if (host_rsp_valid) begin
      host_outstanding <= 1'b0;
    end
  end

  host_one_request_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_valid |-> !host_outstanding);

  host_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp_valid |-> host_outstanding);

  no_x_on_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {inc_ready, rel_ready, host_rsp_valid, fault[FAULT_VALID]}
  ));

  // Capture the merged position view
  // The merge only keeps each way's match, occupancy and unknown key, and
  // the target way's fields, so those are checked against the model at X1.
  always_ff @(posedge clk) begin
    if (position_s2_valid) begin
      position_hit <= position_way_hit;
      position_occupied <= position_way_occupied;
      position_unknown <= position_way_unknown;
      position_skip <= position_new_bad;
      position_skip_data <= position_data_double;
      position_was_keyed <= position_keyed;
      position_key <= position_lookup_key;
    end
  end

  // Index the watched entries
  assign exposure_merge_slot = exposure_merge_account[WATCH_W-1:0];
  assign exposure_slot = exposure_account[WATCH_W-1:0];
  assign position_slot[0] = position_set[WATCH_W-1:0];
  assign position_slot[1] = position_set[SET_W+:WATCH_W];

  // Shadow model of the watched entries
  // Each watched entry keeps the value the last op wrote for it. An op at
  // X1 must see exactly that value, whichever path it came by, unless its
  // merge took an SRAM word with a new uncorrectable error.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < WATCH; entry++) begin
        exposure_model[entry] <= '0;
        exposure_model_poison[entry] <= 1'b0;
        exposure_skip[entry] <= 1'b0;
        for (int way = 0; way < 4; way++) begin
          position_model[0][entry][way] <= '0;
          position_model[1][entry][way] <= '0;
        end
      end
    end else begin
      if (exposure_s2_valid && 32'(exposure_merge_account) < WATCH) begin
        exposure_skip[exposure_merge_slot] <= exposure_from_sram && exposure_new_double;
      end
      if (exposure_s4_valid && 32'(exposure_account) < WATCH) begin
        exposure_model[exposure_slot] <= exposure_result;
        exposure_model_poison[exposure_slot] <= exposure_result_poison;
      end
      for (int bank = 0; bank < 2; bank++) begin
        if (position_s4_valid && 32'(position_set[bank*SET_W+:SET_W]) < WATCH) begin
          for (int way = 0; way < 4; way++) begin
            if (position_write_target && position_target_way[bank*4+way]) begin
              position_model[bank][position_slot[bank]][way] <= position_new_way;
            end else if (position_mark[bank*4+way]) begin
              position_model[bank][position_slot[bank]][way] <= MARKER_WAY;
            end
          end
        end
      end
    end
  end

  exposure_forwarding :
  assert property (@(posedge clk) disable iff (!rst_n)
      exposure_s3_valid && 32'(exposure_account) < WATCH && !exposure_skip[exposure_slot] |->
      exposure_value == exposure_model[exposure_slot] &&
      exposure_poison == exposure_model_poison[exposure_slot]);

  // Expected ways of the op at X1
  always_comb begin
    position_target_expected = '0;
    position_target_watched = 1'b0;
    for (int way = 0; way < 8; way++) begin
      position_expected[way] = position_model[way / 4][position_slot[way / 4]][way % 4];
      if (position_target_way[way]) begin
        position_target_expected = position_expected[way];
        position_target_watched = 32'(position_set[(way / 4)*SET_W+:SET_W]) < WATCH;
      end
    end
  end

  // Every way the op did not newly find unreadable matches the model
  for (genvar way = 0; way < 8; way++) begin : g_forward
    localparam int BANK = way / 4;

    position_forwarding :
    assert property (@(posedge clk) disable iff (!rst_n)
        position_s3_valid && 32'(position_set[BANK*SET_W+:SET_W]) < WATCH && !position_skip[way] |->
        position_occupied[way] == (position_expected[way][31] || position_expected[way][WAY_W-1]) &&
        position_unknown[way] == position_expected[way][30] &&
        position_hit[way] == (position_was_keyed && position_expected[way][31] && !position_expected[way][30] &&
                              position_expected[way][29:0] == position_key[29:0]));
  end

  position_forwarding_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      position_s3_valid && (position_found || !position_was_keyed) && !position_skip_data &&
      !(|(position_target_way & position_skip)) && position_target_watched |->
      position_target == position_target_expected[WAY_W-2:KEY_W] &&
      position_target_poison == position_target_expected[WAY_W-1]);

  position_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) position_s2_valid |-> $onehot0(position_way_hit));

  // A way written as read holds the value the last op left
  position_clean_write_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      position_s4_valid && position_write_target && !position_apply && !position_skip_data &&
      position_target_watched |->
      position_new_way == position_target_expected);

  // Only the chosen way and the marked way are written
  position_write_chosen_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      position_init_done |->
      position_ram_we == (position_s5_valid ? (position_write_apply | position_write_mark) : 8'd0) &&
      (!position_s5_valid || ($onehot0(position_write_apply) && $onehot0(position_write_mark) &&
                              (position_write_apply & position_write_mark) == '0)));

  // Cover a fill increase and a new order on one account together
  localparam logic [1:0] OPK_NEW = 2'd1;

  fill_and_new_order_same_account :
  cover property (@(posedge clk)
      rst_n && op_valid && op_kind == OPK_NEW && inc_valid && op_account == inc_account);

  // Cover forwarding from the op at X1 and the op that has just written
  exposure_forward_from_x1 :
  cover property (@(posedge clk) rst_n && exposure_s2_valid && exposure_forward_x2);

  exposure_forward_from_write :
  cover property (@(posedge clk)
      rst_n && exposure_s2_valid && exposure_forward_write && !exposure_forward_x2);

  position_forward_from_x1 :
  cover property (@(posedge clk) rst_n && position_s2_valid && |position_forward_x2);

  position_forward_from_write :
  cover property (@(posedge clk)
      rst_n && position_s2_valid && |(position_forward_write & ~position_forward_x2));

  // Cover a position way written as read, a forwarded marker and a blocked key
  position_corrected_write :
  cover property (@(posedge clk) rst_n && position_s4_valid && position_write_target && !position_apply);

  position_forward_marker :
  cover property (@(posedge clk) rst_n && position_s2_valid && |position_forward_marked);

  position_blocked_key :
  cover property (@(posedge clk) rst_n && position_s2_valid && position_keyed && position_blocked);

endmodule
