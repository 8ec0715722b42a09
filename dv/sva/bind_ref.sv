// Checker bind for ptr_ref

bind ptr_ref ptr_ref_checker #(
    .NUM_SESSIONS(NUM_SESSIONS),
    .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
) u_ptr_ref_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .slot_valid(slot_valid),
    .slot_gen(slot_gen),
    .fld_session(fld_session),
    .ses_valid(ses_valid),
    .lim_valid(lim_valid),
    .fbs_req_valid(fbs_req_valid),
    .fbs_session(fbs_session),
    .fbs_rsp_valid(fbs_rsp_valid),
    .active_bank(active_bank),
    .order_lookup(order_lookup),
    .session_lookup(session_lookup),
    .feedback_lookup(feedback_lookup),
    .session_bank(session_lookup_bank),
    .instrument_lookup(instrument_lookup),
    .instrument_bank(instrument_lookup_bank),
    .account_lookup(account_lookup),
    .account_bank(account_lookup_bank),
    .host_req_valid(host_req_valid),
    .host_req_table(host_req_table),
    .host_req_op(host_req_op),
    .host_req_index(host_req_index),
    .host_rsp_valid(host_rsp_valid),
    .table_write_valid(table_write_valid),
    .table_write_bank(table_write_bank),
    .session_write_index(session_write_index),
    .instrument_write_index(instrument_write_index),
    .account_write_index(account_write_index),
    .table_write_kind(table_write_kind),
    .table_copy_busy(table_copy_busy),
    .table_fault_lost(table_fault_lost),
    .fault(fault)
);

bind ptr_ref_table ptr_ref_repair_checker #(
    .DEPTH(REPAIR_DEPTH),
    .LEVEL_W(REPAIR_LEVEL_W),
    .WORDS(WORDS),
    .INDEX_W(INDEX_W)
) u_ptr_ref_repair_checker (
    .clk(clk),
    .rst_n(rst_n),
    .repair_request(repair_request),
    .repair_push_ready(repair_push_ready),
    .repair_level(repair_level),
    .repair_valid(repair_valid),
    .repair_bank(repair_bank),
    .repair_index(repair_index),
    .lookup_check_valid(lookup_check_valid_reg),
    .lookup_check_bank(lookup_check_bank_reg),
    .lookup_check_index(lookup_check_index_reg),
    .lookup_word_single(lookup_word_single_reg),
    .lookup_word_double(lookup_word_double_reg),
    .lookup_fault_push(lookup_fault_push)
);
