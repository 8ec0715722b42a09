// Checker bind for ptr_chk

`include "ptr_defs.vh"

bind ptr_chk ptr_chk_checker #(
    .SESSION_W(SESSION_W)
) u_ptr_chk_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .phase         (phase),
    .slot_valid    (slot_valid),
    .slot_gen      (slot_gen),
    .ses_valid     (ses_valid),
    .lim_valid     (lim_valid),
    .fmt_valid     (fmt_valid),
    .op_valid      (op_valid),
    .op_kind       (op_kind),
    .op_session    (op_session),
    .op_clord      (op_clord),
    .commit_valid  (commit_valid),
    .commit_accept (commit_accept),
    .out_valid     (out_valid),
    .out_kind      (out_kind),
    .out_reason    (out_reason),
    .host_req_valid(host_req_valid),
    .host_req_table(host_req_table),
    .host_rsp_valid(host_rsp_valid),
    .fault_valid   (fault[`PTR_FAULT_VALID]),
    .fault_cause   (fault[`PTR_FAULT_CAUSE]),
    .init_done     (init_done)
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

bind ptr_chk_throttle ptr_throttle_checker u_ptr_throttle_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .decode_valid (decode_valid),
    .read_single  (read_single),
    .count_single (count_single),
    .record_repair(record_repair),
    .repair_found (repair_found),
    .repair_room  (repair_room),
    .maint_write  (maint_write),
    .message_write(message_write_reg),
    .repair_valid (repair_valid_reg)
);
