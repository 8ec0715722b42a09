// Checker binds for ptr_ord

`include "ptr_defs.vh"

bind ptr_ord ptr_ord_checker #(
    .NUM_ORDERS(NUM_ORDERS),
    .SLOT_W(SLOT_W),
    .RECORDS(RECORDS),
    .FAULT_SOURCES(FAULT_SOURCES)
) u_ptr_ord_checker (
    .clk(clk),
    .rst_n(rst_n),
    .phase(phase),
    .init_done(init_done),
    .op_valid(op_valid),
    .match_issue(match_issue),
    .host_issue(host_issue),
    .walk_issue(walk_issue),
    .issue_valid(issue_valid),
    .issue_op(issue_op),
    .track_issue_cycle(track_issue_cycle),
    .track_looked(u_track.track_looked_reg),
    .rec_alloc(rec_alloc),
    .rec_busy(rec_busy),
    .rec_commit(rec_commit),
    .key_write_en(key_write_en),
    .key_scrub(u_keys.scrub_reg),
    .match_valid(match_valid),
    .match_ready(match_ready),
    .mres_valid(mres_valid),
    .alloc(alloc),
    .supply_valid(supply_valid),
    .supply_slot(supply_slot),
    .free_valid(free_valid),
    .free_slot(free_slot),
    .free_count(free_count),
    .free_refused(free_refused),
    .age_push_valid(age_push_valid),
    .age_mark_valid(age_mark_valid),
    .fault_dropped(fault_dropped),
    .key_fault(key_fault),
    .ord_status(ord_status),
    .check_full(check_full),
    .check_quantity(u_pipe.e_quantity),
    .check_executed(u_pipe.merged[5*`PTR_WORD_W+:`PTR_WORD_W])
);

bind ptr_ord ptr_ord_key_write_checker #(
    .ROW_CODE_BITS(ROW_CODE_BITS),
    .ROW_WORDS(ROW_WORDS)
) u_ptr_ord_key_write_checker (
    .clk(clk),
    .rst_n(rst_n),
    .commit(key_commit),
    .commit_insert(commit_insert),
    .commit_delete(commit_delete),
    .clear(u_key_write.clear),
    .clear_way(u_key_write.clear_way),
    .insert_found(u_key_write.insert_found),
    .insert_index(u_key_write.insert_index),
    .way_match(u_key_write.match),
    .update_en(u_key_write.update_en),
    .write_en(key_write_en),
    .write_code(key_write_code)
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
