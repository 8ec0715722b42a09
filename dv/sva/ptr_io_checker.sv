// Ingress and egress invariant checker

module ptr_io_checker #(
    parameter int BUF_SLOTS = 8,
    parameter int BUF_W = 3,
    parameter int BACKLOG_LIMIT = 32
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 gate_ready,
    input logic                 s_ord_tready,
    input logic                 s_fb_tready,
    input logic                 m_exch_tvalid,
    input logic                 m_client_tvalid,
    input logic                 slot_valid,
    input logic                 slot_gen,
    input logic                 out_valid,
    input logic [          1:0] out_kind,
    input logic                 buf_alloc,
    input logic                 buf_free,
    input logic [    BUF_W-1:0] buf_free_slot,
    input logic [BUF_SLOTS-1:0] buf_busy,
    input logic                 pay_valid,
    input logic [    BUF_W-1:0] pay_buf,
    input logic [          2:0] pay_beat,
    input logic [          1:0] payload_read,
    input logic                 payload_write,
    input logic [    BUF_W+2:0] payload_write_addr,
    input logic [    BUF_W+2:0] exch_read_addr,
    input logic [    BUF_W+2:0] client_read_addr,
    input logic [          5:0] exch_backlog,
    input logic [          5:0] client_backlog,
    input logic                 gc_push_valid,
    input logic [          3:0] gc_room,
    input logic                 gc_claim,
    input logic                 gc_pending,
    input logic                 gc_queue_valid,
    input logic                 exch_queue_push,
    input logic                 exch_queue_ready,
    input logic                 client_queue_push,
    input logic                 client_queue_ready,
    input logic [          1:0] event_push,
    input logic [          1:0] event_ready,
    input logic                 message_start,
    input logic                 gc_start,
    input logic                 last_gc,
    input logic                 replay_start,
    input logic                 frame_in_body,
    input logic                 kill_write,
    input logic                 fb_frame_start
);

  localparam logic [1:0] OUT_GEN_CANCEL = 2'd3;
  localparam int SLOT_TO_OUTCOME = 16;

  logic [SLOT_TO_OUTCOME-1:0] slot_history;
  logic [SLOT_TO_OUTCOME-1:0] gen_history;

  // Remember the slots of the last 16 cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_history <= '0;
      gen_history  <= '0;
    end else begin
      slot_history <= {slot_history[SLOT_TO_OUTCOME-2:0], slot_valid};
      gen_history  <= {gen_history[SLOT_TO_OUTCOME-2:0], slot_valid && slot_gen};
    end
  end

  // Check one outcome per slot, 16 cycles after slot_valid
  outcome_follows_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_history[SLOT_TO_OUTCOME-1] |-> out_valid);

  outcome_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> slot_history[SLOT_TO_OUTCOME-1]);

  generated_cancel_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && (out_kind == OUT_GEN_CANCEL) |-> gen_history[SLOT_TO_OUTCOME-1]);

  // Check payload slot ownership
  payload_write_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) pay_valid |-> buf_busy[pay_buf]);

  allocate_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) buf_alloc |-> buf_free && !buf_busy[buf_free_slot]);

  // Check payload reads: a claimed slot, and never the word being written,
  // whose read data the register file leaves undefined
  exch_read_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) payload_read[0] |-> buf_busy[exch_read_addr[BUF_W+2:3]]);

  client_read_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) payload_read[1] |-> buf_busy[client_read_addr[BUF_W+2:3]]);

  exch_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) payload_read[0] && payload_write |-> exch_read_addr != payload_write_addr);

  client_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) payload_read[1] && payload_write |-> client_read_addr != payload_write_addr);

  // Check the backlog bound that admission guarantees
  exch_backlog_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(exch_backlog) <= BACKLOG_LIMIT);

  client_backlog_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(client_backlog) <= BACKLOG_LIMIT);

  // Check the generated-cancel queue handshakes
  push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) gc_push_valid |-> gc_room != 4'd0);

  claim_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) gc_claim |-> gc_pending);

  generated_cancel_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && (out_kind == OUT_GEN_CANCEL) |-> gc_queue_valid);

  // Check the egress queues never drop an entry
  exch_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) exch_queue_push |-> exch_queue_ready);

  client_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) client_queue_push |-> client_queue_ready);

  fault_queues_have_room :
  assert property (@(posedge clk) disable iff (!rst_n) (event_push & ~event_ready) == 2'b00);

  // Keep the streams idle until the init sweep is done
  idle_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !gate_ready |-> !s_ord_tready && !m_exch_tvalid && !m_client_tvalid);

  // Take no beat in reset, its first cycle included
  ord_tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_ord_tready);

  fb_tready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_fb_tready);

  // Keep control outputs known out of reset
  known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_ord_tready,
        m_exch_tvalid,
        m_client_tvalid,
        buf_free,
        buf_free_slot,
        exch_backlog,
        client_backlog,
        gc_room,
        gc_pending
      }
  ));

  // Cover the admission cases
  logic [8:1] fb_start_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fb_start_history <= '0;
    end else begin
      fb_start_history <= {fb_start_history[7:1], fb_frame_start};
    end
  end

  generated_cancel_alternates :
  cover property (@(posedge clk) rst_n && message_start && last_gc && gc_pending);

  tvalid_gap_replay :
  cover property (@(posedge clk) rst_n && replay_start);

  kill_during_frame :
  cover property (@(posedge clk) rst_n && kill_write && frame_in_body);

  feedback_full_rate :
  cover property (@(posedge clk) rst_n && fb_frame_start && fb_start_history[8]);

endmodule
