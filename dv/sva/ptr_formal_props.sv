// Properties shared by the formal proofs and simulation

`include "ptr_defs.vh"

// The properties of several units share this file, which the proofs read.
/* verilator lint_off DECLFILENAME */

// One output stream of ptr_egress against the outcomes that use it. A tag is
// the low TAG_W bits of the client order ID field (beat 1, bits 63:32), which
// forwards, rejects and generated cancels all carry. The tag inputs are those
// bits of every beat.
module ptr_stream_props #(
    parameter int TAG_W = 32,
    parameter int MAX_MESSAGES = 4,
    parameter int READY_RUN = 24,
    parameter int DRAIN = 34
) (
    input logic             clk,
    input logic             rst_n,
    input logic             commit,
    input logic [TAG_W-1:0] commit_tag,
    input logic [TAG_W-1:0] tag,
    input logic             tlast,
    input logic             tvalid,
    input logic             tready,
    input logic [      5:0] backlog
);

  localparam int OUT_TO_FIRST_BEAT = 7;
  localparam int RUN_W = 6;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  logic [TAG_W-1:0] tag_queue[4];
  logic [TAG_W-1:0] head_tag;
  logic [1:0] head;
  logic [1:0] tail;
  logic [3:0] messages;
  logic [2:0] beat;
  logic [OUT_TO_FIRST_BEAT-1:0] commit_history;
  logic [RUN_W-1:0] ready_run;
  logic [RUN_W-1:0] quiet_run;
  logic handshake;
  logic done;
  logic [8:0] expected_backlog;

  assign handshake = tvalid && tready;
  assign done = handshake && tlast;
  assign expected_backlog = {2'b00, messages, 3'b000} - {6'd0, beat};
  assign head_tag = tag_queue[head];

  // Queue the tags of committed messages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= 2'd0;
      tail <= 2'd0;
      messages <= 4'd0;
      beat <= 3'd0;
    end else begin
      if (commit) begin
        tag_queue[tail] <= commit_tag;
        tail <= tail + 2'd1;
      end
      if (done && messages != 4'd0) begin
        head <= head + 2'd1;
      end
      messages <= messages + {3'd0, commit} - {3'd0, done && messages != 4'd0};
      if (handshake) begin
        beat <= beat + 3'd1;
      end
    end
  end

  // Count ready cycles and quiet cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_history <= '0;
      ready_run <= '0;
      quiet_run <= '0;
    end else begin
      commit_history <= {commit_history[OUT_TO_FIRST_BEAT-2:0], commit};
      ready_run <= !tready ? '0 : (ready_run == RUN_MAX) ? RUN_MAX : ready_run + 1'b1;
      quiet_run <= (!tready || commit) ? '0 : (quiet_run == RUN_MAX) ? RUN_MAX : quiet_run + 1'b1;
    end
  end

  // Check that nothing is sent without an outcome
  message_has_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !handshake || messages != 4'd0);

  // Check that every message has exactly eight beats
  eight_beats :
  assert property (@(posedge clk) disable iff (!rst_n) !handshake || (tlast == (beat == 3'd7)));

  // Check commit order by the tag of beat 1
  commit_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(handshake && beat == 3'd1) || tag == head_tag);

  // Check the outstanding messages against the backlog rule
  messages_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(messages) <= MAX_MESSAGES);

  backlog_counts_beats :
  assert property (@(posedge clk) disable iff (!rst_n) {3'd0, backlog} == expected_backlog);

  // Check the first beat at c24 after a ready window from c0
  first_beat_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(commit_history[OUT_TO_FIRST_BEAT-1] && 32'(ready_run) >= READY_RUN) ||
      (tvalid && beat == 3'd0 && messages == 4'd1));

  // Check that the backlog drains while ready with no new outcome
  backlog_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(quiet_run) < DRAIN || (backlog == 6'd0 && !tvalid));

endmodule

// ptr_egress: every non-void outcome leaves once on each stream it uses. The
// tags are bits 32 and up of the payload beats and the stream beats, and the
// low bits of the generated cancel's client order ID.
module ptr_egress_props #(
    parameter int TAG_W = 32,
    parameter int READY_RUN = 24,
    parameter int DRAIN = 34
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   out_valid,
    input logic [ `PTR_OUT_W-1:0] out_kind,
    input logic [ `PTR_BUF_W-1:0] out_buf,
    input logic                   pay_valid,
    input logic [ `PTR_BUF_W-1:0] pay_buf,
    input logic [`PTR_BEAT_W-1:0] pay_beat,
    input logic [      TAG_W-1:0] pay_tag,
    input logic                   gc_push_valid,
    input logic [      TAG_W-1:0] gc_push_tag,
    input logic [            3:0] gc_room,
    input logic [      TAG_W-1:0] m_exch_tag,
    input logic                   m_exch_tlast,
    input logic                   m_exch_tvalid,
    input logic                   m_exch_tready,
    input logic [      TAG_W-1:0] m_client_tag,
    input logic                   m_client_tlast,
    input logic                   m_client_tvalid,
    input logic                   m_client_tready,
    input logic [            5:0] exch_backlog,
    input logic [            5:0] client_backlog
);

  logic [TAG_W-1:0] payload_tag[`PTR_BUF_SLOTS];
  logic [TAG_W-1:0] cancel_tag[8];
  logic [2:0] cancel_head;
  logic [2:0] cancel_tail;
  logic [3:0] cancels;
  logic cancel_push;
  logic generated;
  logic [TAG_W-1:0] commit_tag;
  logic exch_commit;
  logic client_commit;

  assign cancel_push = gc_push_valid && gc_room != 4'd0;
  assign generated = out_valid && out_kind == `PTR_OUT_GEN_CANCEL;
  assign commit_tag = generated ? cancel_tag[cancel_head] : payload_tag[out_buf];
  assign exch_commit = out_valid && (out_kind == `PTR_OUT_FORWARD || generated);
  assign client_commit = out_valid && (out_kind == `PTR_OUT_REJECT || generated);

  // Mirror the beat 1 tag of every payload slot
  always_ff @(posedge clk) begin
    if (pay_valid && pay_beat == 3'd1) begin
      payload_tag[pay_buf] <= pay_tag;
    end
  end

  // Mirror the generated-cancel queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_head <= 3'd0;
      cancel_tail <= 3'd0;
      cancels <= 4'd0;
    end else begin
      if (cancel_push) begin
        cancel_tag[cancel_tail] <= gc_push_tag;
        cancel_tail <= cancel_tail + 3'd1;
      end
      if (generated && cancels != 4'd0) begin
        cancel_head <= cancel_head + 3'd1;
      end
      cancels <= cancels + {3'd0, cancel_push} - {3'd0, generated && cancels != 4'd0};
    end
  end

  // Check that a generated cancel outcome has a queued cancel
  cancel_queued :
  assert property (@(posedge clk) disable iff (!rst_n) !generated || cancels != 4'd0);

  // Check each stream
  ptr_stream_props #(
      .TAG_W(TAG_W),
      .READY_RUN(READY_RUN),
      .DRAIN(DRAIN)
  ) u_exch (
      .clk(clk),
      .rst_n(rst_n),
      .commit(exch_commit),
      .commit_tag(commit_tag),
      .tag(m_exch_tag),
      .tlast(m_exch_tlast),
      .tvalid(m_exch_tvalid),
      .tready(m_exch_tready),
      .backlog(exch_backlog)
  );

  ptr_stream_props #(
      .TAG_W(TAG_W),
      .READY_RUN(READY_RUN),
      .DRAIN(DRAIN)
  ) u_client (
      .clk(clk),
      .rst_n(rst_n),
      .commit(client_commit),
      .commit_tag(commit_tag),
      .tag(m_client_tag),
      .tlast(m_client_tlast),
      .tvalid(m_client_tvalid),
      .tready(m_client_tready),
      .backlog(client_backlog)
  );

endmodule

// ptr_ingress: admission only in read cycles, eight cycles apart, within the
// backlog rule, and every first beat on s_ord starts a slot
module ptr_ingress_props (
    input logic       clk,
    input logic       rst_n,
    input logic       phase,
    input logic       gate_ready,
    input logic       init_done,
    input logic       s_ord_tvalid,
    input logic       s_ord_tready,
    input logic       s_ord_tlast,
    input logic [5:0] exch_backlog,
    input logic [5:0] client_backlog,
    input logic       buf_free,
    input logic       gc_pending,
    input logic       buf_alloc,
    input logic       gc_claim,
    input logic       slot_valid,
    input logic       slot_gen
);

  localparam int OUT_DELAY = `PTR_C_OUTCOME;
  localparam logic [7:0] WINDOW_BEATS = 8'd24;

  logic admit;
  logic [3:0] spacing;
  logic [OUT_DELAY-1:0] admit_history;
  logic claim_last;
  logic in_frame;
  logic first_beat;
  logic [7:0] window_load;
  logic exch_fits;
  logic client_fits;

  assign admit = buf_alloc || gc_claim;
  assign first_beat = s_ord_tvalid && s_ord_tready && !in_frame;
  assign window_load = {5'($countones(admit_history)), 3'b000};
  assign exch_fits = {2'b00, exch_backlog} + window_load <= WINDOW_BEATS;
  assign client_fits = {2'b00, client_backlog} + window_load <= WINDOW_BEATS;

  // Track admissions and frames on the port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spacing <= 4'd8;
      admit_history <= '0;
      claim_last <= 1'b0;
      in_frame <= 1'b0;
    end else begin
      spacing <= admit ? 4'd1 : (spacing[3] ? spacing : spacing + 4'd1);
      admit_history <= {admit_history[OUT_DELAY-2:0], admit};
      claim_last <= gc_claim;
      if (s_ord_tvalid && s_ord_tready) begin
        in_frame <= !s_ord_tlast;
      end
    end
  end

  // Check the admission rule
  admit_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(buf_alloc && gc_claim));

  admit_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !admit || (gate_ready && init_done));

  admit_read_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !admit || !phase);

  admit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) !admit || spacing[3]);

  admit_backlog :
  assert property (@(posedge clk) disable iff (!rst_n) !admit || (exch_fits && client_fits));

  admit_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) !buf_alloc || buf_free);

  admit_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) !gc_claim || gc_pending);

  // Check that every first beat is an admission and starts one slot
  first_beat_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) !first_beat || buf_alloc);

  slot_follows_admission :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid == admit_history[0]);

  slot_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_valid || slot_gen == claim_last);

endmodule

// ptr_chk: every slot gets exactly one outcome 16 cycles later
module ptr_chk_props (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  slot_valid,
    input logic                  slot_gen,
    input logic [`PTR_BUF_W-1:0] slot_buf,
    input logic                  op_valid,
    input logic                  commit_valid,
    input logic                  commit_accept,
    input logic                  out_valid,
    input logic [`PTR_OUT_W-1:0] out_kind,
    input logic [`PTR_BUF_W-1:0] out_buf
);

  localparam int SLOT_TO_OUT = `PTR_C_OUTCOME - `PTR_C_SLOT;
  localparam int SLOT_TO_OP = `PTR_C_OP - `PTR_C_SLOT;
  localparam int OP_TO_COMMIT = `PTR_C_X2 - `PTR_C_OP;

  logic [SLOT_TO_OUT:1] slot_history;
  logic [SLOT_TO_OUT:1] gen_history;
  logic [`PTR_BUF_W-1:0] buf_history[SLOT_TO_OUT+1];
  logic [OP_TO_COMMIT:1] op_history;
  logic accept_last;
  logic [`PTR_BUF_W-1:0] slot_buf_then;

  assign slot_buf_then = buf_history[SLOT_TO_OUT];

  // Keep the recent slots and ops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_history <= '0;
      gen_history  <= '0;
      op_history   <= '0;
      accept_last  <= 1'b0;
    end else begin
      slot_history <= {slot_history[SLOT_TO_OUT-1:1], slot_valid};
      gen_history  <= {gen_history[SLOT_TO_OUT-1:1], slot_valid && slot_gen};
      op_history   <= {op_history[OP_TO_COMMIT-1:1], op_valid};
      accept_last  <= commit_accept;
    end
  end

  always_ff @(posedge clk) begin
    buf_history[1] <= slot_buf;
    for (int stage = 2; stage <= SLOT_TO_OUT; stage++) begin
      buf_history[stage] <= buf_history[stage-1];
    end
  end

  // Check one outcome per slot, of the slot's kind and buffer
  outcome_follows_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_history[SLOT_TO_OUT] || out_valid);

  outcome_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid || slot_history[SLOT_TO_OUT]);

  outcome_generated :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_valid || ((out_kind == `PTR_OUT_GEN_CANCEL) == gen_history[SLOT_TO_OUT]));

  outcome_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(out_valid && !gen_history[SLOT_TO_OUT]) || out_buf == slot_buf_then);

  // Check that the op and the commit belong to a message slot
  op_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !op_valid || (slot_history[SLOT_TO_OP] && !gen_history[SLOT_TO_OP]));

  commit_follows_op :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid == op_history[OP_TO_COMMIT]);

  forward_is_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_valid || ((out_kind == `PTR_OUT_FORWARD) == accept_last));

endmodule

// ptr_exp_exposure: every op sees at X1 the result of the last earlier op on
// its entry, and every op's result is its change applied once to that value.
// Restores are not modelled, so only their forwarding is checked.
module ptr_exposure_props #(
    parameter int NUM_SESSIONS = 1024,
    parameter int SESSION_W = $clog2(NUM_SESSIONS)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        issue_valid,
    input logic                        issue_order,
    input logic [      `PTR_OPK_W-1:0] issue_order_kind,
    input logic                        issue_increase,
    input logic                        issue_release,
    input logic                        issue_host,
    input logic [      `PTR_HOP_W-1:0] issue_host_op,
    input logic                        issue_scrub,
    input logic [       SESSION_W-1:0] issue_account,
    input logic [       SESSION_W-1:0] scrub_account,
    input logic                        issue_side,
    input logic [ `PTR_NOTIONAL_W-1:0] issue_amount,
    input logic [ `PTR_NOTIONAL_W-1:0] issue_credit_thr,
    input logic [`PTR_HOST_DATA_W-1:0] issue_host_data,
    input logic                        commit_valid,
    input logic                        commit_accept,
    input logic                        check_credit_ok,
    input logic                        check_error,
    input logic [`PTR_HOST_DATA_W-1:0] merged_value,
    input logic                        merged_poison,
    input logic [`PTR_HOST_DATA_W-1:0] result_value,
    input logic                        result_poison
);

  localparam int X1 = 3;
  localparam int X2 = 4;
  localparam int FIELD_W = 64;

  logic [X2:1] valid;
  logic [X2:1] reserves;
  logic [X2:1] increases;
  logic [X2:1] releases;
  logic [X2:1] host_write;
  logic [X2:1] host_restore;
  logic [X2:1] side;
  logic [SESSION_W-1:0] account[X2+1];
  logic [FIELD_W-1:0] amount[X2+1];
  logic [FIELD_W-1:0] threshold[X2+1];
  logic [`PTR_HOST_DATA_W-1:0] host_data[X2+1];

  logic [`PTR_HOST_DATA_W-1:0] last_result[NUM_SESSIONS];
  logic [NUM_SESSIONS-1:0] last_poison;
  logic [`PTR_HOST_DATA_W-1:0] seen;
  logic seen_poison;
  logic [SESSION_W-1:0] x1_account;
  logic [SESSION_W-1:0] x2_account;
  logic x1_side;
  logic [FIELD_W-1:0] x1_threshold;
  logic [FIELD_W+1:0] exposure;
  logic credit_expected;
  logic [1:0] field;
  logic [FIELD_W-1:0] x2_amount;
  logic [`PTR_HOST_DATA_W-1:0] x2_host_data;
  logic [FIELD_W-1:0] field_before;
  logic [FIELD_W+1:0] field_sum;
  logic [FIELD_W-1:0] field_after;
  logic x2_changes;
  logic [`PTR_HOST_DATA_W-1:0] expected_result;

  // Carry every op to X2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[X2-1:1], issue_valid};
    end
    reserves <= {
      reserves[X2-1:1],
      issue_order && (issue_order_kind == `PTR_OPK_NEW || issue_order_kind == `PTR_OPK_REPLACE)
    };
    increases <= {increases[X2-1:1], issue_increase};
    releases <= {releases[X2-1:1], issue_release};
    host_write <= {host_write[X2-1:1], issue_host && issue_host_op == `PTR_HOP_WRITE};
    host_restore <= {host_restore[X2-1:1], issue_host && issue_host_op == `PTR_HOP_RESTORE};
    side <= {side[X2-1:1], issue_side};
    account[1] <= issue_scrub ? scrub_account : issue_account;
    amount[1] <= issue_amount;
    threshold[1] <= issue_credit_thr;
    host_data[1] <= issue_host_data;
    for (int stage = 2; stage <= X2; stage++) begin
      account[stage] <= account[stage-1];
      amount[stage] <= amount[stage-1];
      threshold[stage] <= threshold[stage-1];
      host_data[stage] <= host_data[stage-1];
    end
  end

  assign x1_account = account[X1];
  assign x1_side = side[X1];
  assign x1_threshold = threshold[X1];
  assign x2_account = account[X2];
  assign x2_amount = amount[X2];
  assign x2_host_data = host_data[X2];
  assign seen = last_result[x1_account];
  assign seen_poison = last_poison[x1_account];

  // Keep the result of the last op on every entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < NUM_SESSIONS; entry++) begin
        last_result[entry] <= '0;
      end
      last_poison <= '0;
    end else if (valid[X2]) begin
      last_result[x2_account] <= result_value;
      last_poison[x2_account] <= result_poison;
    end
  end

  // Work out the credit check from the merged value
  assign exposure = {2'b00, merged_value[x1_side*FIELD_W+:FIELD_W]} +
      {2'b00, merged_value[(2+x1_side)*FIELD_W+:FIELD_W]};
  assign credit_expected = exposure <= {2'b00, x1_threshold};

  // Apply the op to its own field once, saturating
  assign field = {increases[X2], side[X2]};
  assign field_before = merged_value[field*FIELD_W+:FIELD_W];
  assign field_sum = releases[X2] ? {2'b00, field_before} - {2'b00, x2_amount} :
      {2'b00, field_before} + {2'b00, x2_amount};
  assign x2_changes = (reserves[X2] && commit_valid && commit_accept) || increases[X2] || releases[X2];

  always_comb begin
    if (field_sum[FIELD_W+1]) begin
      field_after = '0;
    end else if (field_sum[FIELD_W]) begin
      field_after = '1;
    end else begin
      field_after = field_sum[FIELD_W-1:0];
    end
    expected_result = merged_value;
    if (host_write[X2]) begin
      expected_result = x2_host_data;
    end else if (x2_changes) begin
      expected_result[field*FIELD_W+:FIELD_W] = field_after;
    end
  end

  // Check the merged value and the checks made on it at X1
  x1_sees_last_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      !valid[X1] || merged_poison || (!seen_poison && merged_value == seen));

  x1_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(valid[X1] && reserves[X1] && !merged_poison) || check_credit_ok == credit_expected);

  x1_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      !valid[X1] || check_error == (reserves[X1] && merged_poison));

  // Check the result of every op at X2
  x2_applies_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(valid[X2] && !merged_poison && !host_restore[X2]) || (result_value == expected_result && !result_poison));

endmodule

// ptr_ord_free: a slot is never handed out while it is in use, a freed slot
// is never refused, and every slot is either free, in use or reported lost
module ptr_free_props #(
    parameter int NUM_ORDERS = 32768,
    parameter int SLOT_W = $clog2(NUM_ORDERS)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    init_write,
    input logic [      SLOT_W-1:0] init_index,
    input logic                    supply_valid,
    input logic [      SLOT_W-1:0] supply_slot,
    input logic                    alloc,
    input logic                    free_valid,
    input logic [      SLOT_W-1:0] free_slot,
    input logic [        SLOT_W:0] free_count,
    input logic                    free_refused,
    input logic                    fault_valid,
    input logic [`PTR_CAUSE_W-1:0] fault_cause
);

  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(NUM_ORDERS - 1);

  logic ready;
  logic [NUM_ORDERS-1:0] in_use;
  logic [SLOT_W:0] in_use_count;
  logic [SLOT_W:0] lost_count;
  logic slot_lost;
  logic [SLOT_W+1:0] accounted;

  assign slot_lost = fault_valid && fault_cause == `PTR_CAUSE_SLOT_LOST;

  // A lost slot leaves the free count one cycle before its fault event is
  // counted, so the event of this cycle is added in.
  assign accounted = {1'b0, free_count} + {1'b0, in_use_count} + {1'b0, lost_count} + (SLOT_W + 2)'(slot_lost);

  // Track the slots in use from the sweep on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= 1'b0;
      // The map has one bit per slot, 32,768 at the default size.
      /* verilator lint_off WIDTHCONCAT */
      in_use <= '0;
      /* verilator lint_on WIDTHCONCAT */
      in_use_count <= '0;
      lost_count <= '0;
    end else begin
      if (init_write && init_index == LAST_SLOT) begin
        ready <= 1'b1;
      end
      if (alloc && supply_valid) begin
        in_use[supply_slot] <= 1'b1;
      end
      if (free_valid) begin
        in_use[free_slot] <= 1'b0;
      end
      in_use_count <= in_use_count + (SLOT_W + 1)'(alloc && supply_valid) - (SLOT_W + 1)'(free_valid);
      lost_count <= lost_count + (SLOT_W + 1)'(slot_lost);
    end
  end

  // Check that a slot is handed out only while free
  supply_is_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(alloc && supply_valid) || !in_use[supply_slot]);

  // Check that no freed slot is dropped
  free_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !free_refused);

  // Check that every slot is accounted for once the sweep is done
  slots_accounted :
  assert property (@(posedge clk) disable iff (!rst_n) !ready || accounted == (SLOT_W + 2)'(NUM_ORDERS));

endmodule

// Data slot grants of the host ops and expiries of ptr_ord. Every op but an
// expiry carries the slot of ptr_ord_host as its expected slot, so these
// grants bound the cycles in which that slot can reach the pipeline.
module ptr_ord_issue_props (
    input logic       clk,
    input logic       rst_n,
    input logic       issue_valid,
    input logic [2:0] issue_op,
    input logic       host_issue,
    input logic       expire_issue
);

  localparam logic [2:0] OP_HOST_READ = 3'd2;
  localparam logic [2:0] OP_HOST_CHECK = 3'd3;
  localparam logic [2:0] OP_HOST_DELETE = 3'd4;
  localparam logic [2:0] OP_HOST_CLEAR = 3'd6;
  localparam logic [2:0] OP_EXPIRE = 3'd7;

  logic host_op;

  assign host_op = (issue_op == OP_HOST_READ) || (issue_op == OP_HOST_CHECK) || (issue_op == OP_HOST_DELETE) ||
      (issue_op == OP_HOST_CLEAR);

  // Check that every host op issues on the data slot grant
  host_op_granted :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue_valid && host_op) || host_issue);

  // Check that an expiry issues only on its own grant
  expire_op_granted :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue_valid && (issue_op == OP_EXPIRE)) || expire_issue);

endmodule

/* verilator lint_on DECLFILENAME */
