// ptr_exp_exposure formal harness

`include "ptr_defs.vh"

module ptr_exposure_formal #(
    parameter int NUM_SESSIONS = 2,
    parameter int SESSION_W = $clog2(NUM_SESSIONS)
) (
    input logic                        clk,
    input logic                        order_request,
    input logic [      `PTR_OPK_W-1:0] order_kind,
    input logic                        accept,
    input logic                        other_request,
    input logic [                 1:0] other_kind,
    input logic                        host_write,
    input logic [       SESSION_W-1:0] account,
    input logic                        side,
    input logic [ `PTR_NOTIONAL_W-1:0] amount,
    input logic [ `PTR_NOTIONAL_W-1:0] credit_thr,
    input logic [`PTR_HOST_DATA_W-1:0] host_data
);

  localparam logic [1:0] OTHER_INCREASE = 2'd0;
  localparam logic [1:0] OTHER_RELEASE = 2'd1;
  localparam logic [1:0] OTHER_HOST = 2'd2;
  localparam logic [1:0] OTHER_SCRUB = 2'd3;

  logic started_reg = 1'b0;
  logic rst_n;
  logic [2:0] cycle_reg;
  logic [3:0] order_history;
  logic init_done;
  logic read_cycle;
  logic order_issue;
  logic other_issue;
  logic issue_valid;
  logic issue_increase;
  logic issue_release;
  logic issue_host;
  logic issue_scrub;
  logic [`PTR_HOP_W-1:0] issue_host_op;
  logic commit_valid;
  logic check_credit_ok;
  logic check_error;

  // Hold reset in the first cycle only
  always_ff @(posedge clk) started_reg <= 1'b1;
  assign rst_n = started_reg;

  // Give the order op the first read cycle of every eight and the other
  // ops any read cycle it leaves
  assign read_cycle = rst_n && init_done && !cycle_reg[0];
  assign order_issue = read_cycle && cycle_reg == 3'd0 && order_request;
  assign other_issue = read_cycle && !order_issue && other_request;
  assign issue_valid = order_issue || other_issue;
  assign issue_increase = other_issue && other_kind == OTHER_INCREASE;
  assign issue_release = other_issue && other_kind == OTHER_RELEASE;
  assign issue_host = other_issue && other_kind == OTHER_HOST;
  assign issue_scrub = other_issue && other_kind == OTHER_SCRUB;
  assign issue_host_op = host_write ? `PTR_HOP_WRITE : `PTR_HOP_READ;

  // Issue orders of the three kinds only
  always_comb assume (order_kind != `PTR_OPK_NONE);

  // Hold the host data while a host write is in the pipeline, as ptr_exp
  // holds its request until the response
  for (genvar stage = 1; stage <= 4; stage++) begin : g_hold
    always_comb begin
      if (u_props.valid[stage] && u_props.host_write[stage]) begin
        assume (host_data == u_props.host_data[stage]);
      end
    end
  end

  // Commit every order op at X2 with a free decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg <= 3'd0;
      order_history <= 4'd0;
    end else begin
      cycle_reg <= cycle_reg + 3'd1;
      order_history <= {order_history[2:0], order_issue};
    end
  end

  assign commit_valid = order_history[3];

  ptr_exp_exposure #(
      .NUM_SESSIONS(NUM_SESSIONS)
  ) u_exposure (
      .clk(clk),
      .rst_n(rst_n),
      .issue_valid(issue_valid),
      .issue_order(order_issue),
      .issue_order_kind(order_kind),
      .issue_increase(issue_increase),
      .issue_release(issue_release),
      .issue_host(issue_host),
      .issue_host_op(issue_host_op),
      .issue_scrub(issue_scrub),
      .issue_account(account),
      .issue_side(side),
      .issue_amount(amount),
      .issue_credit_thr(credit_thr),
      .issue_host_data(host_data),
      .commit_valid(commit_valid),
      .commit_accept(commit_valid && accept),
      .check_credit_ok(check_credit_ok),
      .check_error(check_error),
      .host_rsp_valid(),
      .host_rsp_status(),
      .host_rsp_data(),
      .tracker_cancel(1'b0),
      .snapshot_start(),
      .fault_ecc(),
      .init_done(init_done)
  );

  ptr_exposure_props #(
      .NUM_SESSIONS(NUM_SESSIONS)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .issue_valid(issue_valid),
      .issue_order(order_issue),
      .issue_order_kind(order_kind),
      .issue_increase(issue_increase),
      .issue_release(issue_release),
      .issue_host(issue_host),
      .issue_host_op(issue_host_op),
      .issue_scrub(issue_scrub),
      .issue_account(account),
      .scrub_account(u_exposure.scrub_index_reg),
      .issue_side(side),
      .issue_amount(amount),
      .issue_credit_thr(credit_thr),
      .issue_host_data(host_data),
      .commit_valid(commit_valid),
      .commit_accept(commit_valid && accept),
      .check_credit_ok(check_credit_ok),
      .check_error(check_error),
      .merged_value(u_exposure.x_value_reg),
      .merged_poison(u_exposure.x_poison_reg),
      .result_value(u_exposure.result_value),
      .result_poison(u_exposure.result_poison)
  );

  // State, for k-induction only, that the SRAM holds the last result encoded,
  // or the last result waits in the write-back register. No errors are injected, so
  // nothing is poisoned.
  genvar entry;
  genvar word;
  generate
    for (entry = 0; entry < NUM_SESSIONS; entry++) begin : g_entry
      localparam logic [SESSION_W-1:0] INDEX = entry;
      logic [`PTR_HOST_DATA_W-1:0] shadow;
      logic [8*`PTR_CODE_W-1:0] stored;
      logic [8*`PTR_CODE_W-1:0] encoded;
      logic writing;

      assign shadow  = u_props.last_result[entry];
      assign stored  = u_exposure.u_ram.g_flop.mem[entry];
      assign writing = u_exposure.s5_valid_reg && u_exposure.w_account_reg == INDEX;

      for (word = 0; word < 8; word++) begin : g_word
        ptr_secded_enc u_enc (
            .data(shadow[word*`PTR_WORD_W+:`PTR_WORD_W]),
            .code(encoded[word*`PTR_CODE_W+:`PTR_CODE_W])
        );
      end

      always_ff @(posedge clk) begin
        if (rst_n) begin
          if (!init_done) begin
            assert (shadow == '0 && (u_exposure.init_index_reg <= INDEX || stored == '0));
          end else if (writing) begin
            assert (u_exposure.w_value_reg == shadow && !u_exposure.w_poison_reg);
          end else begin
            assert (stored == encoded);
          end
        end
      end
    end
  endgenerate

  // Match the op fields held in the pipeline with those of the checker
  logic [4:2] one_kind;
  logic re_matches;
  logic [4:3] x_matches;

  for (genvar stage = 2; stage <= 4; stage++) begin : g_kind
    assign one_kind[stage] = 3'($countones(
        {u_props.reserves[stage], u_props.increases[stage],
        u_props.releases[stage], u_props.host_write[stage]}
    )) <= 3'd1;
  end

  assign re_matches = u_exposure.re_account_reg == u_props.account[2] &&
      (u_exposure.re_order_reg && (u_exposure.re_kind_reg == `PTR_OPK_NEW ||
      u_exposure.re_kind_reg == `PTR_OPK_REPLACE)) == u_props.reserves[2] &&
      u_exposure.re_increase_reg == u_props.increases[2] &&
      u_exposure.re_release_reg == u_props.releases[2] &&
      u_exposure.re_side_reg == u_props.side[2] &&
      u_exposure.re_amount_reg == u_props.amount[2] &&
      (u_exposure.re_host_reg && u_exposure.re_host_op_reg == `PTR_HOP_WRITE) == u_props.host_write[2] &&
      !(u_exposure.re_host_reg && u_exposure.re_host_op_reg == `PTR_HOP_RESTORE);

  for (genvar stage = 3; stage <= 4; stage++) begin : g_stage
    assign x_matches[stage] = u_exposure.x_account_reg == u_props.account[stage] &&
        u_exposure.x_reserve_reg == u_props.reserves[stage] &&
        u_exposure.x_increase_reg == u_props.increases[stage] &&
        u_exposure.x_release_reg == u_props.releases[stage] &&
        u_exposure.x_side_reg == u_props.side[stage] &&
        u_exposure.x_delta_reg == (u_props.releases[stage] ? -{3'b000, u_props.amount[stage]} :
        {3'b000, u_props.amount[stage]}) &&
        (u_exposure.x_host_reg && u_exposure.x_host_op_reg == `PTR_HOP_WRITE) == u_props.host_write[stage] &&
        !(u_exposure.x_host_reg && u_exposure.x_host_op_reg == `PTR_HOP_RESTORE);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (u_props.last_poison == '0);
      assert (init_done || !(u_exposure.s1_valid_reg || u_exposure.s2_valid_reg ||
          u_exposure.s3_valid_reg || u_exposure.s4_valid_reg || u_exposure.s5_valid_reg));
      assert (!(u_exposure.s1_valid_reg || u_exposure.s3_valid_reg || u_exposure.s5_valid_reg) || cycle_reg[0]);
      assert (!(u_exposure.s2_valid_reg || u_exposure.s4_valid_reg) || !cycle_reg[0]);
      assert (u_props.valid == {u_exposure.s4_valid_reg, u_exposure.s3_valid_reg, u_exposure.s2_valid_reg,
          u_exposure.s1_valid_reg});
      assert (!u_exposure.s2_valid_reg || (!u_exposure.d_poison_reg && re_matches && one_kind[2]));
      assert (!u_exposure.s3_valid_reg || (!u_exposure.x_poison_reg && x_matches[3] && one_kind[3]));
      assert (!u_exposure.s4_valid_reg || (!u_exposure.x_poison_reg && x_matches[4] && one_kind[4]));
      assert (!u_exposure.s5_valid_reg ||
          (!u_exposure.w_poison_reg && u_exposure.w_value_reg == u_props.last_result[u_exposure.w_account_reg]));
    end
  end

  // Show back-to-back ops on one entry taking both forwarding paths
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (u_exposure.s2_valid_reg && u_exposure.forward_x2_reg && u_exposure.re_increase_reg);
      cover (u_exposure.s2_valid_reg && u_exposure.forward_write_reg && u_exposure.re_order_reg);
      cover (commit_valid && accept && u_exposure.x_reserve_reg);
    end
  end

endmodule
