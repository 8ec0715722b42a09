// Checker binds for the order stream ingress and egress

`include "ptr_defs.vh"

bind ptr_top ptr_axis_checker #(
    .DATA_WIDTH(64)
) u_s_ord_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s_ord_tvalid),
    .tready(s_ord_tready),
    .tdata (s_ord_tdata),
    .tkeep (s_ord_tkeep),
    .tlast (s_ord_tlast)
);

bind ptr_top ptr_axis_checker #(
    .DATA_WIDTH(64)
) u_m_exch_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_exch_tvalid),
    .tready(m_exch_tready),
    .tdata (m_exch_tdata),
    .tkeep (m_exch_tkeep),
    .tlast (m_exch_tlast)
);

bind ptr_top ptr_axis_checker #(
    .DATA_WIDTH(64)
) u_m_client_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_client_tvalid),
    .tready(m_client_tready),
    .tdata (m_client_tdata),
    .tkeep (m_client_tkeep),
    .tlast (m_client_tlast)
);

bind ptr_top ptr_io_checker u_io_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gate_ready(gate_ready),
    .s_ord_tready(s_ord_tready),
    .s_fb_tready(s_fb_tready),
    .m_exch_tvalid(m_exch_tvalid),
    .m_client_tvalid(m_client_tvalid),
    .slot_valid(slot_valid),
    .slot_gen(slot_gen),
    .out_valid(out_valid),
    .out_kind(out_kind),
    .buf_alloc(buf_alloc),
    .buf_free(buf_free),
    .buf_free_slot(buf_free_slot),
    .buf_busy(u_egress.busy_reg),
    .pay_valid(pay_valid),
    .pay_buf(pay_buf),
    .pay_beat(pay_beat),
    .payload_read(u_egress.read_valid),
    .payload_write(u_egress.write_valid_reg),
    .payload_write_addr({u_egress.write_buf_reg, u_egress.write_beat_reg}),
    .exch_read_addr({u_egress.read_buf[0], u_egress.read_beat[0]}),
    .client_read_addr({u_egress.read_buf[1], u_egress.read_beat[1]}),
    .exch_backlog(exch_backlog),
    .client_backlog(client_backlog),
    .gc_push_valid(gc_push_valid),
    .gc_room(gc_room),
    .gc_claim(gc_claim),
    .gc_pending(gc_pending),
    .gc_queue_valid(u_egress.gc_valid),
    .exch_queue_push(u_egress.u_exch.push_valid),
    .exch_queue_ready(u_egress.u_exch.queue_ready),
    .client_queue_push(u_egress.u_client.push_valid),
    .client_queue_ready(u_egress.u_client.queue_ready),
    .event_push({u_egress.u_seq.g_table[1].event_push, u_egress.u_seq.g_table[0].event_push}),
    .event_ready(u_egress.u_seq.event_ready),
    .message_start(u_ingress.message_start),
    .gc_start(u_ingress.gc_start),
    .last_gc(u_ingress.last_gc_reg),
    .replay_start(u_ingress.replay_start),
    .frame_in_body(u_ingress.u_framer.state_reg == 2'd1),
    .kill_write(u_ctl.u_kill.session_kill_write || u_ctl.u_kill.account_kill_write ||
                (u_ctl.u_kill.control_write && u_ctl.u_kill.control_global_kill)),
    .fb_frame_start(u_fb.u_framer.frame_start)
);

bind ptr_ingress ptr_ingress_props u_ptr_ingress_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .phase         (phase),
    .gate_ready    (gate_ready),
    .init_done     (init_done),
    .s_ord_tvalid  (s_ord_tvalid),
    .s_ord_tready  (s_ord_tready),
    .s_ord_tlast   (s_ord_tlast),
    .exch_backlog  (exch_backlog),
    .client_backlog(client_backlog),
    .buf_free      (buf_free),
    .gc_pending    (gc_pending),
    .buf_alloc     (buf_alloc),
    .gc_claim      (gc_claim),
    .slot_valid    (slot_valid),
    .slot_gen      (slot_gen)
);

bind ptr_egress ptr_egress_props u_ptr_egress_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .out_valid      (out_valid),
    .out_kind       (out_kind),
    .out_buf        (out_buf),
    .pay_valid      (pay_valid),
    .pay_buf        (pay_buf),
    .pay_beat       (pay_beat),
    .pay_tag        (pay_data[63:32]),
    .gc_push_valid  (gc_push_valid),
    .gc_push_tag    (gc_push_clord),
    .gc_room        (gc_room),
    .m_exch_tag     (m_exch_tdata[63:32]),
    .m_exch_tlast   (m_exch_tlast),
    .m_exch_tvalid  (m_exch_tvalid),
    .m_exch_tready  (m_exch_tready),
    .m_client_tag   (m_client_tdata[63:32]),
    .m_client_tlast (m_client_tlast),
    .m_client_tvalid(m_client_tvalid),
    .m_client_tready(m_client_tready),
    .exch_backlog   (exch_backlog),
    .client_backlog (client_backlog)
);
