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
    .read_cycle(read_cycle),
    .init_done(init_done),
    .op_valid(op_valid),
    .match_issue(match_issue),
    .host_issue(host_issue),
    .walk_issue(walk_issue),
    .expire_issue(expire_issue),
    .issue_valid(issue_valid),
    .issue_op(issue_op),
    .track_issue_cycle(track_issue_cycle),
    .track_looked(u_track.track_looked_reg),
    .issue_record(issue_record),
    .rec_alloc(rec_alloc),
    .rec_busy(rec_busy),
    .rec_load({
      g_record[4].u_record.load_reg,
      g_record[3].u_record.load_reg,
      g_record[2].u_record.load_reg,
      g_record[1].u_record.load_reg,
      g_record[0].u_record.load_reg
    }),
    .rec_commit(rec_commit),
    .x1_active(u_pipe.x1_active),
    .x1_record(u_pipe.check_record),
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

bind ptr_ord ptr_ord_walk_checker #(
    .NUM_SESSIONS(NUM_SESSIONS),
    .SESSION_W(SESSION_W),
    .SLOT_W(SLOT_W)
) u_ptr_ord_walk_checker (
    .clk(clk),
    .rst_n(rst_n),
    .session_request(u_walk.session_request_reg),
    .account_request(u_walk.account_request_reg),
    .global_request(u_walk.global_request_reg),
    .session_clean(u_walk.session_clean_reg),
    .account_clean(u_walk.account_clean_reg),
    .global_clean(u_walk.global_clean_reg),
    .mc_valid(mc_valid),
    .mc_scope(mc_scope),
    .mc_index(mc_index),
    .mc_busy(mc_busy),
    .pass_end(u_walk.pass_end),
    .done_session(u_walk.done_session),
    .done_account(u_walk.done_account),
    .done_global(u_walk.done_global),
    .walk_issue(walk_issue),
    .walk_done(walk_done),
    .walk_slot(walk_slot),
    .done_slot(u_walk.done_slot_reg),
    .gc_mark(u_pipe.gc_mark && u_pipe.x2_active),
    .scope_hit(scope_hit),
    .walk_poison(walk_done && walk_poison),
    .expire_valid(expire_valid),
    .expire_room(expire_room),
    .expire_mark(u_pipe.x2_active && u_pipe.x2_op == 3'd7 && u_pipe.u_update.expire_match)
);

bind ptr_ord ptr_ord_issue_props u_ptr_ord_issue_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .issue_valid (issue_valid),
    .issue_op    (issue_op),
    .host_issue  (host_issue),
    .expire_issue(expire_issue)
);

bind ptr_ord_age ptr_ord_age_checker #(
    .NUM_ORDERS(NUM_ORDERS),
    .AGE_PTR_W (AGE_PTR_W),
    .SLOT_W    (SLOT_W)
) u_ptr_ord_age_checker (
    .clk(clk),
    .rst_n(rst_n),
    .read_cycle(read_cycle),
    .enabled(enabled),
    .push(push),
    .push_index(push_index),
    .push_slot(push_slot),
    .mark_valid(mark_valid),
    .mark_index(mark_index),
    .mark_slot(mark_slot),
    .read_ptr(read_reg),
    .tail(tail_reg),
    .head_valid(head_valid_reg),
    .head_index0(head_index_reg[0]),
    .head_index1(head_index_reg[1]),
    .head_marked(head_marked),
    .mark_read(mark_read),
    .inflight_marked(inflight_marked),
    .inflight_index(inflight_index_reg),
    .check_read(check_read),
    .answer_ok(answer_ok),
    .slot_lost(read_slot_double),
    .answer_write(answer_write),
    .answer_addr(answer_addr_reg)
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
