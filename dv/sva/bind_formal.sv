// Binds of the properties that the formal proofs also check

`include "ptr_defs.vh"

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

bind ptr_chk ptr_chk_props u_ptr_chk_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .slot_valid   (slot_valid),
    .slot_gen     (slot_gen),
    .slot_buf     (slot_buf),
    .op_valid     (op_valid),
    .commit_valid (commit_valid),
    .commit_accept(commit_accept),
    .out_valid    (out_valid),
    .out_kind     (out_kind),
    .out_buf      (out_buf)
);

bind ptr_exp_exposure ptr_exposure_props #(
    .NUM_SESSIONS(NUM_SESSIONS),
    .SESSION_W   (SESSION_W)
) u_ptr_exposure_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .issue_valid     (issue_valid),
    .issue_order     (issue_order),
    .issue_order_kind(issue_order_kind),
    .issue_increase  (issue_increase),
    .issue_release   (issue_release),
    .issue_host      (issue_host),
    .issue_host_op   (issue_host_op),
    .issue_scrub     (issue_scrub),
    .issue_account   (issue_account),
    .scrub_account   (scrub_index_reg),
    .issue_side      (issue_side),
    .issue_amount    (issue_amount),
    .issue_credit_thr(issue_credit_thr),
    .issue_host_data (issue_host_data),
    .commit_valid    (commit_valid),
    .commit_accept   (commit_accept),
    .check_credit_ok (check_credit_ok),
    .check_error     (check_error),
    .merged_value    (x_value_reg),
    .merged_poison   (x_poison_reg),
    .result_value    (result_value),
    .result_poison   (result_poison)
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

bind ptr_ord_free ptr_free_props #(
    .NUM_ORDERS(NUM_ORDERS),
    .SLOT_W    (SLOT_W)
) u_ptr_free_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .init_write  (init_write),
    .init_index  (init_index),
    .supply_valid(supply_valid),
    .supply_slot (supply_slot),
    .alloc       (alloc),
    .free_valid  (free_valid),
    .free_slot   (free_slot),
    .free_count  (free_count),
    .free_refused(free_refused),
    .fault_valid (fault[`PTR_FAULT_VALID]),
    .fault_cause (fault[`PTR_FAULT_CAUSE])
);
