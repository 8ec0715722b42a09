// ptr_exp issue, handshake and forwarding checker

module ptr_exp_checker #(
    parameter int SESSION_W = 10,
    parameter int SET_W = 11,
    parameter int ENTRY_W = 256,
    parameter int BANK_W = 900,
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
    input logic position_s2_valid,
    input logic position_s3_valid,
    input logic position_s4_valid,
    input logic [1:0] position_from_sram,
    input logic [1:0] position_forward_x2,
    input logic [1:0] position_forward_write,
    input logic [1:0] position_new_double,
    input logic [2*SET_W-1:0] position_merge_set,
    input logic [2*SET_W-1:0] position_set,
    input logic [2*BANK_W-1:0] position_sram_ways,
    input logic [7:0] position_forward_new,
    input logic [7:0] position_forward_written,
    input logic [BANK_W/4-1:0] position_new_way,
    input logic [BANK_W/4-1:0] position_held_way,
    input logic [7:0] position_target_way,
    input logic position_apply,
    input logic position_s5_valid,
    input logic [2*SET_W-1:0] position_write_set,
    input logic [2*BANK_W-1:0] position_write_ways,
    input logic [7:0] position_write_clean,
    input logic [7:0] position_write_apply
);

  localparam int WATCH_W = $clog2(WATCH);
  localparam int WAY_W = BANK_W / 4;

  logic [WATCH_W-1:0] exposure_merge_slot;
  logic [WATCH_W-1:0] exposure_slot;
  logic [WATCH_W-1:0] position_merge_slot[2];
  logic [WATCH_W-1:0] position_slot[2];
  logic [ENTRY_W-1:0] exposure_model[WATCH];
  logic exposure_model_poison[WATCH];
  logic exposure_skip[WATCH];
  logic [BANK_W-1:0] position_model[2][WATCH];
  logic position_skip[2][WATCH];
  logic [2*BANK_W-1:0] position_merged;
  logic [2*BANK_W-1:0] position_ways;
  logic [2*BANK_W-1:0] position_result;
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

  // Rebuild the merged position sets
  // The pipeline merges only key words and the hit way's fields, so the
  // whole sets are rebuilt here from the SRAM sets and the forwarded ways.
  always_comb begin
    for (int way = 0; way < 8; way++) begin
      position_merged[way*WAY_W+:WAY_W] = position_forward_new[way] ? position_new_way :
          (position_forward_written[way] ? position_held_way : position_sram_ways[way*WAY_W+:WAY_W]);
    end
  end

  always_ff @(posedge clk) begin
    if (position_s2_valid) begin
      position_ways <= position_merged;
    end
  end

  always_comb begin
    for (int way = 0; way < 8; way++) begin
      position_result[way*WAY_W+:WAY_W] = (position_apply && position_target_way[way]) ? position_new_way :
          position_ways[way*WAY_W+:WAY_W];
    end
  end

  // Index the watched entries
  assign exposure_merge_slot = exposure_merge_account[WATCH_W-1:0];
  assign exposure_slot = exposure_account[WATCH_W-1:0];
  assign position_merge_slot[0] = position_merge_set[WATCH_W-1:0];
  assign position_merge_slot[1] = position_merge_set[SET_W+:WATCH_W];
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
        position_skip[0][entry] <= 1'b0;
        position_skip[1][entry] <= 1'b0;
        position_model[0][entry] <= '0;
        position_model[1][entry] <= '0;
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
        if (position_s2_valid && 32'(position_merge_set[bank*SET_W+:SET_W]) < WATCH) begin
          position_skip[bank][position_merge_slot[bank]] <=
              position_from_sram[bank] && position_new_double[bank];
        end
        if (position_s4_valid && 32'(position_set[bank*SET_W+:SET_W]) < WATCH) begin
          position_model[bank][position_slot[bank]] <= position_result[bank*BANK_W+:BANK_W];
        end
      end
    end
  end

  exposure_forwarding :
  assert property (@(posedge clk) disable iff (!rst_n)
      exposure_s3_valid && 32'(exposure_account) < WATCH && !exposure_skip[exposure_slot] |->
      exposure_value == exposure_model[exposure_slot] &&
      exposure_poison == exposure_model_poison[exposure_slot]);

  position_forwarding_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      position_s3_valid && 32'(position_set[SET_W-1:0]) < WATCH && !position_skip[0][position_slot[0]] |->
      position_ways[BANK_W-1:0] == position_model[0][position_slot[0]]);

  position_forwarding_high :
  assert property (@(posedge clk) disable iff (!rst_n)
      position_s3_valid && 32'(position_set[2*SET_W-1:SET_W]) < WATCH &&
      !position_skip[1][position_slot[1]] |->
      position_ways[2*BANK_W-1:BANK_W] == position_model[1][position_slot[1]]);

  // A corrected way is written back with the value the last op left
  // The write-back skips ways that an older op wrote after the read, so the
  // value written must still be the current one.
  for (genvar bank = 0; bank < 2; bank++) begin : g_clean
    for (genvar way = 0; way < 4; way++) begin : g_way
      localparam int INDEX = bank * 4 + way;

      position_clean_write_current :
      assert property (@(posedge clk) disable iff (!rst_n)
          position_s5_valid && position_write_clean[INDEX] && !position_write_apply[INDEX] &&
          32'(position_write_set[bank*SET_W+:SET_W]) < WATCH |->
          position_write_ways[INDEX*WAY_W+:WAY_W] ==
          position_model[bank][position_write_set[bank*SET_W+:WATCH_W]][way*WAY_W+:WAY_W]);
    end
  end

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

  // Cover a corrected position way written back
  position_corrected_write :
  cover property (@(posedge clk) rst_n && position_s5_valid && |(position_write_clean & ~position_write_apply));

endmodule
