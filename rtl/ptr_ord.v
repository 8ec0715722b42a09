// Open-order tracker

`include "ptr_defs.vh"

module ptr_ord #(
    parameter NUM_SESSIONS = 1024,
    parameter NUM_INSTRUMENTS = 16384,
    parameter NUM_ORDERS = 32768,
    parameter SESSION_W = $clog2(NUM_SESSIONS),
    parameter INSTR_W = $clog2(NUM_INSTRUMENTS)
) (
    input wire clk,
    input wire rst_n,
    input wire phase,
    input wire [`PTR_TIME_W-1:0] now,
    input wire [31:0] age_timeout,
    // Slot start, c1, and held message fields
    input wire slot_valid,
    input wire slot_gen,
    input wire [`PTR_RAW_SESSION_W-1:0] fld_session,
    input wire [`PTR_CLORD_W-1:0] fld_clord,
    // Order op, c12
    input wire op_valid,
    input wire [`PTR_OPK_W-1:0] op_kind,
    input wire [SESSION_W-1:0] op_session,
    input wire [SESSION_W-1:0] op_account,
    input wire [`PTR_CLORD_W-1:0] op_clord,
    input wire [INSTR_W-1:0] op_instrument,
    input wire op_side,
    input wire [`PTR_PRICE_W-1:0] op_price,
    input wire [`PTR_QTY_W-1:0] op_quantity,
    // Table check, c15
    output wire [`PTR_OST_W-1:0] ord_status,
    output wire ord_error,
    // Commit, c16
    input wire commit_valid,
    input wire commit_accept,
    // Feedback match
    input wire match_valid,
    output wire match_ready,
    input wire [`PTR_MK_W-1:0] match_kind,
    input wire [SESSION_W-1:0] match_session,
    input wire [`PTR_CLORD_W-1:0] match_clord,
    input wire [`PTR_QTY_W-1:0] match_quantity,
    // Match result, the entry as it was
    output wire mres_valid,
    output wire mres_found,
    output wire mres_applied,
    output wire mres_error,
    output wire [SESSION_W-1:0] mres_account,
    output wire [INSTR_W-1:0] mres_instrument,
    output wire mres_side,
    output wire [`PTR_PRICE_W-1:0] mres_price,
    output wire [`PTR_QTY_W-1:0] mres_quantity,
    output wire [`PTR_QTY_W-1:0] mres_executed,
    output wire [`PTR_PEND_W-1:0] mres_pending,
    output wire [`PTR_PRICE_W-1:0] mres_new_price,
    output wire [`PTR_QTY_W-1:0] mres_new_quantity,
    output wire mres_closed,
    // Mass cancel
    input wire mc_valid,
    input wire [`PTR_MC_SCOPE_W-1:0] mc_scope,
    input wire [SESSION_W-1:0] mc_index,
    output wire mc_busy,
    output wire [`PTR_MC_KINDS_W-1:0] mc_kinds,
    output wire mc_done,
    output wire [NUM_SESSIONS-1:0] mc_session_pending,
    output wire [NUM_SESSIONS-1:0] mc_account_pending,
    // Generated cancels to egress
    output wire gc_push_valid,
    output wire [SESSION_W-1:0] gc_push_session,
    output wire [SESSION_W-1:0] gc_push_account,
    output wire [`PTR_CLORD_W-1:0] gc_push_clord,
    output wire [INSTR_W-1:0] gc_push_instrument,
    output wire gc_push_side,
    output wire [`PTR_MC_SCOPE_W-1:0] gc_push_scope,
    input wire [3:0] gc_room,
    // Host table access
    input wire host_req_valid,
    input wire [`PTR_TBL_W-1:0] host_req_table,
    input wire [`PTR_HOP_W-1:0] host_req_op,
    input wire [`PTR_HOST_INDEX_W-1:0] host_req_index,
    input wire [`PTR_HOST_KEY_W-1:0] host_req_key,
    input wire [`PTR_HOST_DATA_W-1:0] host_req_data,
    output wire host_rsp_valid,
    output wire [`PTR_HST_W-1:0] host_rsp_status,
    output wire [`PTR_HOST_DATA_W-1:0] host_rsp_data,
    // Faults and init
    output wire [`PTR_FAULT_W-1:0] fault,
    output wire init_done
);

  localparam SLOT_W = $clog2(NUM_ORDERS);
  localparam BUCKETS = NUM_ORDERS / 8;
  localparam BUCKET_W = $clog2(BUCKETS);
  localparam AGE_PTR_W = SLOT_W;
  localparam BANKS = 4;
  localparam WORD_W = `PTR_WORD_W;
  localparam ROW_WORDS = 32;
  localparam ROW_BITS = ROW_WORDS * WORD_W;
  localparam ROW_CODE_BITS = ROW_WORDS * `PTR_CODE_W;
  localparam ROW_WAYS = ROW_WORDS / 2;
  localparam ENTRY_BITS = 8 * WORD_W;
  localparam RECORDS = 5;
  localparam FAULT_SOURCES = 6;
  localparam [31:0] LAST_INDEX = NUM_ORDERS - 1;
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_INDEX[SLOT_W-1:0];

  // Key records
  localparam [2:0] REC_ORDER0 = 3'd0;
  localparam [2:0] REC_ORDER1 = 3'd1;
  localparam [2:0] REC_MATCH0 = 3'd2;
  localparam [2:0] REC_MATCH1 = 3'd3;
  localparam [2:0] REC_AUX = 3'd4;
  localparam [2:0] REC_NONE = 3'd7;

  // Pipeline op kinds
  localparam [2:0] OP_ORDER = 3'd0;
  localparam [2:0] OP_MATCH = 3'd1;
  localparam [2:0] OP_HOST_READ = 3'd2;
  localparam [2:0] OP_HOST_CHECK = 3'd3;
  localparam [2:0] OP_HOST_DELETE = 3'd4;
  localparam [2:0] OP_WALK = 3'd5;
  localparam [2:0] OP_HOST_CLEAR = 3'd6;
  localparam [2:0] OP_EXPIRE = 3'd7;
  localparam EXPIRE_DEPTH = 16;

  reg read_cycle_reg;
  wire read_cycle;

  // Init sweep
  reg [SLOT_W-1:0] init_index_reg;
  reg init_done_reg;
  wire init_write;

  // Follow phase in a local flop
  // ptr_ctl holds phase at 0 in reset and toggles it every cycle, so the flop
  // equals !phase and keeps the phase port off the table enables.
  always @(posedge clk) begin
    if (!rst_n) begin
      read_cycle_reg <= 1'b1;
    end else begin
      read_cycle_reg <= phase;
    end
  end

  assign read_cycle = read_cycle_reg;

  // Sweep whenever init is not done
  // Reset holds the sweep at entry 0, which it writes again after reset, so
  // rst_n is kept off the macro pins.
  assign init_write = !init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_index_reg <= {SLOT_W{1'b0}};
      init_done_reg  <= 1'b0;
    end else if (!init_done_reg) begin
      init_index_reg <= init_index_reg + 1'b1;
      if (init_index_reg == LAST_SLOT) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  // Record outputs
  wire [RECORDS-1:0] rec_alloc;
  wire [RECORDS-1:0] rec_release;
  wire [RECORDS-1:0] rec_commit;
  wire [RECORDS-1:0] rec_busy;
  wire [RECORDS-1:0] rec_hit;
  wire [RECORDS-1:0] rec_maybe;
  wire [RECORDS-1:0] rec_full;
  wire [RECORDS*SLOT_W-1:0] rec_hit_slot;
  wire [RECORDS*ROW_WORDS-1:0] rec_load_kept;
  wire [RECORDS*BANKS*BUCKET_W-1:0] rec_bucket;
  wire [RECORDS*SESSION_W-1:0] rec_key_session;
  wire [RECORDS*`PTR_CLORD_W-1:0] rec_key_clord;
  wire [RECORDS*ROW_WAYS-1:0] rec_match;
  wire [RECORDS*ROW_WAYS-1:0] rec_used;
  wire [RECORDS-1:0] rec_clear;
  wire [RECORDS*4-1:0] rec_clear_way;
  wire [RECORDS*BANKS*BUCKET_W-1:0] rec_alloc_bucket;
  wire [RECORDS*SESSION_W-1:0] rec_alloc_session;
  wire [RECORDS*`PTR_CLORD_W-1:0] rec_alloc_clord;
  wire [RECORDS-1:0] rec_alloc_clear;
  // Only the auxiliary record serves clears, so the others leave these open.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RECORDS-1:0] rec_way_valid;
  wire [RECORDS*SLOT_W-1:0] rec_way_slot;
  wire [RECORDS-1:0] rec_way_lost;
  wire [RECORDS-1:0] rec_way_poison;
  /* verilator lint_on UNUSEDSIGNAL */

  // Key table and its write bus
  wire key_read_en;
  wire [BANKS*BUCKET_W-1:0] key_read_bucket;
  wire [ROW_BITS-1:0] key_read_data;
  wire [ROW_WORDS-1:0] key_read_single;
  wire [ROW_WORDS-1:0] key_read_double;
  wire [ROW_WAYS-1:0] key_read_match;
  wire [ROW_WAYS-1:0] key_read_used;
  wire [ROW_WAYS-1:0] key_read_maybe;
  wire [SLOT_W-1:0] key_read_slot;
  reg [SESSION_W-1:0] key_search_session_reg;
  reg [`PTR_CLORD_W-1:0] key_search_clord_reg;
  wire [ROW_WORDS-1:0] key_write_en;
  wire [BANKS*BUCKET_W-1:0] key_write_bucket;
  wire [ROW_CODE_BITS-1:0] key_write_code;
  wire key_write_insert;
  wire [3:0] key_write_insert_way;
  wire [SESSION_W-1:0] key_write_session;
  wire [`PTR_CLORD_W-1:0] key_write_clord;
  wire [SLOT_W-1:0] key_write_slot;
  wire [ROW_WAYS-1:0] key_write_empty;
  wire key_commit;
  reg [SESSION_W-1:0] commit_key_session;
  reg [`PTR_CLORD_W-1:0] commit_key_clord;
  reg [ROW_WAYS-1:0] commit_match;
  reg [ROW_WAYS-1:0] commit_used;
  reg commit_clear;
  reg [3:0] commit_clear_way;
  integer select_record;

  // Pipeline connections
  wire issue_valid;
  reg [2:0] issue_op;
  reg [SLOT_W-1:0] issue_slot;
  reg issue_hit;
  reg [2:0] issue_record;
  reg [SESSION_W-1:0] issue_session;
  reg [`PTR_CLORD_W-1:0] issue_clord;
  reg [`PTR_QTY_W-1:0] issue_quantity;
  reg [SLOT_W-1:0] issue_expected;
  reg [2:0] order_record;
  reg [SLOT_W-1:0] order_slot;
  reg order_hit;
  reg [2:0] turn_op;
  reg [SLOT_W-1:0] turn_slot;
  reg turn_hit;
  reg [2:0] turn_record;
  reg [SESSION_W-1:0] turn_session;
  reg [`PTR_CLORD_W-1:0] turn_clord;
  reg [`PTR_QTY_W-1:0] turn_quantity;
  reg [SLOT_W-1:0] turn_expected;
  wire [2:0] check_record;
  wire check_maybe;
  wire check_full;
  wire commit_record_valid;
  wire [2:0] commit_record;
  wire commit_insert;
  wire commit_delete;
  wire alloc;
  wire free_valid;
  wire [SLOT_W-1:0] free_slot;
  wire supply_valid;
  wire [SLOT_W-1:0] supply_slot;
  wire age_push_valid;
  wire [SESSION_W-1:0] age_push_account;
  wire [SLOT_W-1:0] age_push_slot;
  wire age_push_ok;
  wire [AGE_PTR_W-1:0] age_push_index;
  wire age_mark_valid;
  wire [AGE_PTR_W-1:0] age_mark_index;
  wire [SLOT_W-1:0] age_mark_slot;
  wire expire_valid;
  wire [SLOT_W-1:0] expire_slot;
  wire [AGE_PTR_W-1:0] expire_index;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire expire_room;
  wire [$clog2(EXPIRE_DEPTH+1)-1:0] expire_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire expire_pending;
  wire [SLOT_W-1:0] expire_issue_slot;
  wire [AGE_PTR_W-1:0] expire_issue_index;
  wire expire_turn;
  wire expire_issue;
  wire walk_done;
  wire walk_open;
  wire walk_poison;
  wire [SESSION_W-1:0] walk_session;
  wire [SESSION_W-1:0] walk_account;
  wire host_done;
  wire host_deleted;
  wire host_poison;
  wire host_poison_key;
  wire [ENTRY_BITS-1:0] host_entry;
  wire mark_room;

  // Fault sources
  wire [`PTR_FAULT_W-1:0] pipe_fault;
  wire [`PTR_FAULT_W-1:0] free_fault;
  wire [`PTR_FAULT_W-1:0] age_fault_head;
  wire [`PTR_FAULT_W-1:0] age_fault_read;
  wire [`PTR_FAULT_W-1:0] age_fault_push;
  wire [`PTR_FAULT_W-1:0] key_fault;
  // Read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FAULT_SOURCES-1:0] fault_dropped;
  wire [SLOT_W:0] free_count;
  wire free_refused;
  wire [AGE_PTR_W-1:0] age_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Session bits above SESSION_W never reach an op, and the order table
  // takes no host writes, so these inputs are left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, fld_session[`PTR_RAW_SESSION_W-1:SESSION_W], host_req_data};
  /* verilator lint_on UNUSEDSIGNAL */

  // Order slot trackers
  wire [1:0] track_want_lookup;
  wire [1:0] track_issue_cycle;
  wire [2*SESSION_W-1:0] track_session;
  wire [2*`PTR_CLORD_W-1:0] track_clord;
  wire [2*BANKS*BUCKET_W-1:0] track_bucket;
  wire [1:0] order_lookup;
  wire slot_start;
  wire order_track;

  // Feedback match path
  reg match_busy_reg;
  reg match_select_reg;
  reg [`PTR_MK_W-1:0] match_kind_reg;
  reg [SESSION_W-1:0] match_session_reg;
  reg [`PTR_CLORD_W-1:0] match_clord_reg;
  reg [`PTR_QTY_W-1:0] match_quantity_reg;
  wire [BANKS*BUCKET_W-1:0] match_hash;
  wire match_lookup;
  wire match_turn;
  wire match_issue;

  // Host path
  wire host_want_lookup;
  wire host_want_slot;
  wire host_keyed;
  wire host_read;
  wire [SLOT_W-1:0] host_slot;
  wire [SESSION_W-1:0] host_session;
  wire [`PTR_CLORD_W-1:0] host_clord;
  wire [BANKS*BUCKET_W-1:0] host_hash;
  wire [BANKS*BUCKET_W-1:0] aux_bucket;
  wire host_turn;
  wire host_issue;
  wire host_lookup;
  wire host_clear;
  wire [3:0] host_clear_way;
  wire host_way_poison;

  // Walker and mass cancel
  wire [SLOT_W-1:0] walk_slot;
  wire [BUCKET_W-1:0] walk_bucket;
  wire scope_hit;
  wire [`PTR_MC_SCOPE_W-1:0] scope_code;
  wire walk_turn;
  wire walk_issue;
  wire walk_key_turn;
  wire walk_key;
  wire any_lookup_first;

  // Follow each order slot to its lookup and commit
  ptr_ord_track #(
      .SESSION_W(SESSION_W),
      .BUCKET_W (BUCKET_W)
  ) u_track (
      .clk(clk),
      .rst_n(rst_n),
      .slot_start(slot_start),
      .fld_session(fld_session[SESSION_W-1:0]),
      .fld_clord(fld_clord),
      .op_valid(op_valid),
      .order_lookup(order_lookup),
      .track_want_lookup(track_want_lookup),
      .track_issue_cycle(track_issue_cycle),
      .track_session(track_session),
      .track_clord(track_clord),
      .track_bucket(track_bucket)
  );

  assign slot_start = slot_valid && !slot_gen && init_done_reg;
  assign order_track = track_issue_cycle[1];

  // Key port, read cycles: match, then order, then host, then walker. The
  // auxiliary record writes its corrected words back in the cycle after its
  // lookup, so it never looks up while a commit takes that write cycle.
  assign match_lookup = read_cycle && init_done_reg && match_valid && !match_busy_reg;
  assign order_lookup[0] = read_cycle && track_want_lookup[0] && !match_lookup;
  assign order_lookup[1] = read_cycle && track_want_lookup[1] && !match_lookup;
  assign any_lookup_first = match_lookup || (|order_lookup);
  assign host_lookup = read_cycle && host_want_lookup && !rec_busy[REC_AUX] && !any_lookup_first && !key_commit;

  // Data slot, read cycles: order, then match, then expiry, then host, then walker
  // The turns of the other sources leave out the order op, which arrives
  // late from its port, so it can take the slot in the last mux.
  assign match_turn = read_cycle && match_busy_reg;
  assign expire_turn = read_cycle && expire_pending && !match_turn;
  assign host_turn = read_cycle && host_want_slot && !match_turn && !expire_pending;
  assign walk_turn = read_cycle && init_done_reg && !match_turn && !expire_pending && !host_want_slot;
  assign walk_key_turn = walk_turn && !rec_busy[REC_AUX] && !any_lookup_first && !host_want_lookup && !key_commit;

  assign match_issue = match_turn && !op_valid;
  assign expire_issue = expire_turn && !op_valid;
  assign host_issue = host_turn && !op_valid;
  assign walk_issue = walk_turn && !op_valid;
  assign walk_key = walk_key_turn && !op_valid;

  assign match_ready = match_issue;

  // Hold a feedback match from its lookup to its issue
  ptr_ord_hash #(
      .SESSION_W(SESSION_W),
      .BUCKET_W (BUCKET_W)
  ) u_match_hash (
      .session(match_session),
      .clord  (match_clord),
      .bucket (match_hash)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      match_busy_reg   <= 1'b0;
      match_select_reg <= 1'b0;
    end else begin
      if (match_lookup) begin
        match_busy_reg <= 1'b1;
      end else if (match_issue) begin
        match_busy_reg   <= 1'b0;
        match_select_reg <= !match_select_reg;
      end
    end
  end

  // Take the match fields in every cycle until a lookup holds them, so that
  // match_valid stays off their enables
  always @(posedge clk) begin
    if (!match_busy_reg) begin
      match_kind_reg <= match_kind;
      match_session_reg <= match_session;
      match_clord_reg <= match_clord;
      match_quantity_reg <= match_quantity;
    end
  end

  // Run host commands on the order table
  ptr_ord_host #(
      .NUM_ORDERS(NUM_ORDERS),
      .SESSION_W (SESSION_W),
      .INSTR_W   (INSTR_W)
  ) u_host (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done_reg),
      .host_req_valid(host_req_valid),
      .host_req_table(host_req_table),
      .host_req_op(host_req_op),
      .host_req_index(host_req_index),
      .host_req_key(host_req_key),
      .want_lookup(host_want_lookup),
      .host_lookup(host_lookup),
      .want_slot(host_want_slot),
      .host_issue(host_issue),
      .issue_keyed(host_keyed),
      .issue_read(host_read),
      .issue_clear(host_clear),
      .clear_way(host_clear_way),
      .issue_slot(host_slot),
      .issue_session(host_session),
      .issue_clord(host_clord),
      .lookup_bucket(host_hash),
      .host_done(host_done),
      .host_deleted(host_deleted),
      .host_poison(host_poison),
      .host_poison_key(host_poison_key),
      .host_way_poison(host_way_poison),
      .host_entry(host_entry),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp_status(host_rsp_status),
      .host_rsp_data(host_rsp_data)
  );

  // Start records on their lookups
  assign rec_alloc[REC_ORDER0] = order_lookup[0];
  assign rec_alloc[REC_ORDER1] = order_lookup[1];
  assign rec_alloc[REC_MATCH0] = match_lookup && !match_select_reg;
  assign rec_alloc[REC_MATCH1] = match_lookup && match_select_reg;
  assign rec_alloc[REC_AUX] = host_lookup || walk_key;
  assign rec_alloc_clear = {host_lookup && host_clear, {(RECORDS - 1) {1'b0}}};

  // Pick the auxiliary bucket by the host request alone
  // A walker visit looks up only while no host lookup is wanted, so the
  // grant need not steer this mux.
  assign aux_bucket = host_want_lookup ? host_hash : {BANKS{walk_bucket}};

  assign rec_alloc_bucket = {aux_bucket, match_hash, match_hash, track_bucket};
  assign rec_alloc_session = {host_session, match_session, match_session, track_session};
  assign rec_alloc_clord = {host_clord, match_clord, match_clord, track_clord};

  assign rec_release[REC_ORDER0] = rec_commit[REC_ORDER0] || (track_issue_cycle[0] && !op_valid);
  assign rec_release[REC_ORDER1] = rec_commit[REC_ORDER1] || (track_issue_cycle[1] && !op_valid);
  assign rec_release[REC_MATCH0] = rec_commit[REC_MATCH0];
  assign rec_release[REC_MATCH1] = rec_commit[REC_MATCH1];
  assign rec_release[REC_AUX] = rec_commit[REC_AUX];

  genvar record;
  generate
    for (record = 0; record < RECORDS; record = record + 1) begin : g_record
      localparam [2:0] RECORD_ID = record;

      assign rec_commit[record] = commit_record_valid && (commit_record == RECORD_ID);

      ptr_ord_record #(
          .SESSION_W(SESSION_W),
          .SLOT_W(SLOT_W),
          .BUCKET_W(BUCKET_W)
      ) u_record (
          .clk(clk),
          .rst_n(rst_n),
          .alloc(rec_alloc[record]),
          .alloc_bucket(rec_alloc_bucket[record*BANKS*BUCKET_W+:BANKS*BUCKET_W]),
          .alloc_session(rec_alloc_session[record*SESSION_W+:SESSION_W]),
          .alloc_clord(rec_alloc_clord[record*`PTR_CLORD_W+:`PTR_CLORD_W]),
          .alloc_clear(rec_alloc_clear[record]),
          .alloc_way(rec_alloc_clear[record] ? host_clear_way : 4'd0),
          .read_data(key_read_data),
          .read_double(key_read_double),
          .read_match(key_read_match),
          .read_used(key_read_used),
          .read_maybe(key_read_maybe),
          .read_slot(key_read_slot),
          .write_en(key_write_en),
          .write_bucket(key_write_bucket),
          .write_insert(key_write_insert),
          .write_insert_way(key_write_insert_way),
          .write_session(key_write_session),
          .write_clord(key_write_clord),
          .write_slot(key_write_slot),
          .write_empty(key_write_empty),
          .release_record(rec_release[record]),
          .busy(rec_busy[record]),
          .hit(rec_hit[record]),
          .hit_slot(rec_hit_slot[record*SLOT_W+:SLOT_W]),
          .maybe(rec_maybe[record]),
          .full(rec_full[record]),
          .load_kept(rec_load_kept[record*ROW_WORDS+:ROW_WORDS]),
          .bucket(rec_bucket[record*BANKS*BUCKET_W+:BANKS*BUCKET_W]),
          .way_valid(rec_way_valid[record]),
          .way_slot(rec_way_slot[record*SLOT_W+:SLOT_W]),
          .way_lost(rec_way_lost[record]),
          .way_poison(rec_way_poison[record]),
          .key_session(rec_key_session[record*SESSION_W+:SESSION_W]),
          .key_clord(rec_key_clord[record*`PTR_CLORD_W+:`PTR_CLORD_W]),
          .match(rec_match[record*ROW_WAYS+:ROW_WAYS]),
          .used(rec_used[record*ROW_WAYS+:ROW_WAYS]),
          .clear(rec_clear[record]),
          .clear_way(rec_clear_way[record*4+:4])
      );
    end
  endgenerate

  // Read the key table for the lookup granted this cycle
  assign key_read_en = |rec_alloc;
  assign key_read_bucket = match_lookup ? match_hash :
      order_lookup[0] ? track_bucket[0+:BANKS*BUCKET_W] :
      order_lookup[1] ? track_bucket[BANKS*BUCKET_W+:BANKS*BUCKET_W] :
      host_lookup ? host_hash : {BANKS{walk_bucket}};

  // Keep the looked-up key for the search of its buckets
  always @(posedge clk) begin
    if (key_read_en) begin
      key_search_session_reg <= match_lookup ? match_session :
          order_lookup[0] ? track_session[0+:SESSION_W] :
          order_lookup[1] ? track_session[SESSION_W+:SESSION_W] : host_session;
      key_search_clord_reg <= match_lookup ? match_clord :
          order_lookup[0] ? track_clord[0+:`PTR_CLORD_W] :
          order_lookup[1] ? track_clord[`PTR_CLORD_W+:`PTR_CLORD_W] : host_clord;
    end
  end

  ptr_ord_keys #(
      .BUCKETS  (BUCKETS),
      .SESSION_W(SESSION_W),
      .SLOT_W   (SLOT_W)
  ) u_keys (
      .clk(clk),
      .rst_n(rst_n),
      .init_write(init_write),
      .init_index(init_index_reg[BUCKET_W-1:0]),
      .read_en(key_read_en),
      .read_scrub(rec_alloc[REC_AUX]),
      .read_bucket(key_read_bucket),
      .scrub_bucket(aux_bucket),
      .search_session(key_search_session_reg),
      .search_clord(key_search_clord_reg),
      .write_en(key_write_en),
      .write_bucket(key_write_bucket),
      .write_code(key_write_code),
      .read_data(key_read_data),
      .read_single(key_read_single),
      .read_double(key_read_double),
      .read_match(key_read_match),
      .read_used(key_read_used),
      .read_maybe(key_read_maybe),
      .read_slot(key_read_slot)
  );

  // Select the committing record's buckets and search results
  always @(*) begin
    commit_key_session = {SESSION_W{1'b0}};
    commit_key_clord = {`PTR_CLORD_W{1'b0}};
    commit_match = {ROW_WAYS{1'b0}};
    commit_used = {ROW_WAYS{1'b0}};
    commit_clear = 1'b0;
    commit_clear_way = 4'd0;
    for (select_record = 0; select_record < RECORDS; select_record = select_record + 1) begin
      if (rec_commit[select_record]) begin
        commit_key_session = commit_key_session | rec_key_session[select_record*SESSION_W+:SESSION_W];
        commit_key_clord = commit_key_clord | rec_key_clord[select_record*`PTR_CLORD_W+:`PTR_CLORD_W];
        commit_match = commit_match | rec_match[select_record*ROW_WAYS+:ROW_WAYS];
        commit_used = commit_used | rec_used[select_record*ROW_WAYS+:ROW_WAYS];
        commit_clear = commit_clear | rec_clear[select_record];
        commit_clear_way = commit_clear_way | rec_clear_way[select_record*4+:4];
      end
    end
  end

  // Write its words in the following write cycle
  assign key_commit = read_cycle && commit_record_valid && (commit_record <= REC_AUX);

  ptr_ord_key_write #(
      .SESSION_W(SESSION_W),
      .SLOT_W(SLOT_W),
      .BUCKET_W(BUCKET_W)
  ) u_key_write (
      .clk(clk),
      .rst_n(rst_n),
      .commit(key_commit),
      .commit_insert(commit_insert),
      .commit_slot(supply_slot),
      .commit_delete(commit_delete),
      .bucket(rec_bucket[commit_record*BANKS*BUCKET_W+:BANKS*BUCKET_W]),
      .key_session(commit_key_session),
      .key_clord(commit_key_clord),
      .match(commit_match),
      .used(commit_used),
      .clear(commit_clear),
      .clear_way(commit_clear_way),
      .write_en(key_write_en),
      .write_bucket(key_write_bucket),
      .write_code(key_write_code),
      .write_insert(key_write_insert),
      .write_insert_way(key_write_insert_way),
      .write_session(key_write_session),
      .write_clord(key_write_clord),
      .write_slot(key_write_slot),
      .write_empty(key_write_empty)
  );

  // Report key table read errors
  ptr_ord_key_errors #(
      .BUCKET_W(BUCKET_W)
  ) u_key_errors (
      .clk(clk),
      .rst_n(rst_n),
      .rec_alloc(rec_alloc),
      .rec_load_kept(rec_load_kept),
      .rec_bucket(rec_bucket),
      .read_single(key_read_single),
      .read_double(key_read_double),
      .read_match(key_read_match),
      .alloc_clear(rec_alloc_clear[REC_AUX]),
      .clear_way(rec_alloc_clear[REC_AUX] ? host_clear_way : 4'd0),
      .fault(key_fault)
  );

  // Choose the op of the other sources
  always @(*) begin
    turn_op = OP_WALK;
    turn_slot = walk_slot;
    turn_hit = 1'b0;
    turn_record = walk_key_turn ? REC_AUX : REC_NONE;
    turn_session = {SESSION_W{1'b0}};
    turn_clord = {`PTR_CLORD_W{1'b0}};
    turn_quantity = op_quantity;
    turn_expected = host_slot;
    if (match_turn) begin
      turn_op = OP_MATCH;
      turn_record = match_select_reg ? REC_MATCH1 : REC_MATCH0;
      turn_slot = rec_hit_slot[turn_record*SLOT_W+:SLOT_W];
      turn_hit = rec_hit[turn_record];
      turn_session = match_session_reg;
      turn_clord = match_clord_reg;
      turn_quantity = match_quantity_reg;
    end else if (expire_turn) begin
      turn_op = OP_EXPIRE;
      turn_record = REC_NONE;
      turn_slot = expire_issue_slot;
      turn_expected = expire_issue_index;
    end else if (host_turn) begin
      turn_session = host_session;
      turn_clord   = host_clord;
      if (host_keyed && host_clear) begin
        turn_op = OP_HOST_CLEAR;
        turn_record = REC_AUX;
        turn_slot = rec_way_slot[REC_AUX*SLOT_W+:SLOT_W];
      end else if (host_keyed) begin
        turn_op = OP_HOST_DELETE;
        turn_record = REC_AUX;
        turn_slot = rec_hit_slot[REC_AUX*SLOT_W+:SLOT_W];
        turn_hit = rec_hit[REC_AUX];
      end else begin
        turn_op = host_read ? OP_HOST_READ : OP_HOST_CHECK;
        turn_record = REC_NONE;
        turn_slot = host_slot;
      end
    end
  end

  // Find the record of the order op
  always @(*) begin
    order_record = REC_NONE;
    order_slot = {SLOT_W{1'b0}};
    order_hit = 1'b0;
    if (track_issue_cycle != 2'b00) begin
      order_record = order_track ? REC_ORDER1 : REC_ORDER0;
      order_slot = rec_hit_slot[order_record*SLOT_W+:SLOT_W];
      order_hit = rec_hit[order_record];
    end
  end

  // Issue the order op ahead of every other source
  assign issue_valid = op_valid || match_turn || expire_turn || host_turn || walk_turn;

  always @(*) begin
    if (op_valid) begin
      issue_op = OP_ORDER;
      issue_slot = order_slot;
      issue_hit = order_hit;
      issue_record = order_record;
      issue_session = op_session;
      issue_clord = op_clord;
      issue_quantity = op_quantity;
      issue_expected = host_slot;
    end else begin
      issue_op = turn_op;
      issue_slot = turn_slot;
      issue_hit = turn_hit;
      issue_record = turn_record;
      issue_session = turn_session;
      issue_clord = turn_clord;
      issue_quantity = turn_quantity;
      issue_expected = turn_expected;
    end
  end

  // An order without a record cannot be checked, so it reads as an error.
  assign check_maybe = (check_record <= REC_AUX) ? rec_maybe[check_record] : 1'b1;
  assign check_full  = (check_record <= REC_AUX) ? rec_full[check_record] : 1'b1;

  ptr_ord_pipe #(
      .NUM_ORDERS(NUM_ORDERS),
      .SESSION_W (SESSION_W),
      .INSTR_W   (INSTR_W)
  ) u_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .read_cycle(read_cycle),
      .init_write(init_write),
      .init_index(init_index_reg),
      .issue_valid(issue_valid),
      .issue_op(issue_op),
      .issue_slot(issue_slot),
      .issue_hit(issue_hit),
      .issue_record(issue_record),
      .issue_session(issue_session),
      .issue_clord(issue_clord),
      .issue_order_kind(op_kind),
      .issue_account(op_account),
      .issue_instrument(op_instrument),
      .issue_side(op_side),
      .issue_price(op_price),
      .issue_quantity(issue_quantity),
      .issue_match_kind(match_kind_reg),
      .issue_expected_slot(issue_expected),
      .check_record(check_record),
      .check_maybe(check_maybe),
      .check_full(check_full),
      .check_way_valid(rec_way_valid[REC_AUX]),
      .check_way_slot(rec_way_slot[REC_AUX*SLOT_W+:SLOT_W]),
      .check_way_lost(rec_way_lost[REC_AUX]),
      .check_way_poison(rec_way_poison[REC_AUX]),
      .supply_valid(supply_valid),
      .ord_status(ord_status),
      .ord_error(ord_error),
      .commit_valid(commit_valid),
      .commit_accept(commit_accept),
      .supply_slot(supply_slot),
      .age_push_ok(age_push_ok),
      .age_push_index(age_push_index),
      .mark_room(mark_room),
      .scope_hit(scope_hit),
      .scope_code(scope_code),
      .commit_record_valid(commit_record_valid),
      .commit_record(commit_record),
      .commit_insert(commit_insert),
      .commit_delete(commit_delete),
      .alloc(alloc),
      .free_valid(free_valid),
      .free_slot(free_slot),
      .age_push_valid(age_push_valid),
      .age_push_account(age_push_account),
      .age_push_slot(age_push_slot),
      .age_mark_valid(age_mark_valid),
      .age_mark_index(age_mark_index),
      .age_mark_slot(age_mark_slot),
      .walk_done(walk_done),
      .walk_open(walk_open),
      .walk_poison(walk_poison),
      .walk_session(walk_session),
      .walk_account(walk_account),
      .host_done(host_done),
      .host_deleted(host_deleted),
      .host_poison(host_poison),
      .host_poison_key(host_poison_key),
      .host_way_poison(host_way_poison),
      .host_entry(host_entry),
      .mres_valid(mres_valid),
      .mres_found(mres_found),
      .mres_applied(mres_applied),
      .mres_error(mres_error),
      .mres_account(mres_account),
      .mres_instrument(mres_instrument),
      .mres_side(mres_side),
      .mres_price(mres_price),
      .mres_quantity(mres_quantity),
      .mres_executed(mres_executed),
      .mres_pending(mres_pending),
      .mres_new_price(mres_new_price),
      .mres_new_quantity(mres_new_quantity),
      .mres_closed(mres_closed),
      .gc_push_valid(gc_push_valid),
      .gc_push_session(gc_push_session),
      .gc_push_account(gc_push_account),
      .gc_push_clord(gc_push_clord),
      .gc_push_instrument(gc_push_instrument),
      .gc_push_side(gc_push_side),
      .gc_push_scope(gc_push_scope),
      .fault(pipe_fault)
  );

  // Hand out and take back data slots
  ptr_ord_free #(
      .NUM_ORDERS(NUM_ORDERS)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .init_write(init_write),
      .init_index(init_index_reg),
      .supply_valid(supply_valid),
      .supply_slot(supply_slot),
      .alloc(alloc),
      .free_valid(free_valid),
      .free_slot(free_slot),
      .free_count(free_count),
      .free_refused(free_refused),
      .fault(free_fault)
  );

  // Time the forwarded requests
  ptr_ord_age #(
      .NUM_ORDERS(NUM_ORDERS),
      .SESSION_W (SESSION_W)
  ) u_age (
      .clk(clk),
      .rst_n(rst_n),
      .init_write(init_write),
      .init_index(init_index_reg[AGE_PTR_W-2:0]),
      .read_cycle(read_cycle),
      .now(now),
      .age_timeout(age_timeout),
      .push_valid(age_push_valid),
      .push_account(age_push_account),
      .push_slot(age_push_slot),
      .push_ok(age_push_ok),
      .push_index(age_push_index),
      .mark_valid(age_mark_valid),
      .mark_index(age_mark_index),
      .mark_slot(age_mark_slot),
      .expire_valid(expire_valid),
      .expire_slot(expire_slot),
      .expire_index(expire_index),
      .count(age_count),
      .fault_head(age_fault_head),
      .fault_read(age_fault_read),
      .fault_push(age_fault_push)
  );

  // Queue expiry marks for the data table
  // Requests arrive with admission slots, one per 8 cycles on average, and
  // marks issue in every read cycle left by the order op and the match, so
  // the queue stays far below its 16 entries.
  ptr_fifo #(
      .WIDTH(AGE_PTR_W + SLOT_W),
      .DEPTH(EXPIRE_DEPTH)
  ) u_expire (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(expire_valid),
      .s_ready(expire_room),
      .s_data({expire_index, expire_slot}),
      .m_valid(expire_pending),
      .m_ready(expire_issue),
      .m_data({expire_issue_index, expire_issue_slot}),
      .level(expire_level)
  );

  // Walk the table for scrub and mass cancel
  ptr_ord_walk #(
      .NUM_ORDERS  (NUM_ORDERS),
      .NUM_SESSIONS(NUM_SESSIONS)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .walk_issue(walk_issue),
      .walk_key(walk_key),
      .walk_slot(walk_slot),
      .walk_bucket(walk_bucket),
      .mc_valid(mc_valid),
      .mc_scope(mc_scope),
      .mc_index(mc_index),
      .mc_busy(mc_busy),
      .mc_kinds(mc_kinds),
      .mc_done(mc_done),
      .mc_session_pending(mc_session_pending),
      .mc_account_pending(mc_account_pending),
      .walk_done(walk_done),
      .walk_open(walk_open),
      .walk_poison(walk_poison),
      .walk_session(walk_session),
      .walk_account(walk_account),
      .scope_hit(scope_hit),
      .scope_code(scope_code),
      .gc_push_valid(gc_push_valid),
      .gc_room(gc_room),
      .mark_room(mark_room)
  );

  // Queue the fault events of every source
  ptr_ord_faults #(
      .SOURCES(FAULT_SOURCES)
  ) u_faults (
      .clk(clk),
      .rst_n(rst_n),
      .source_fault({age_fault_push, age_fault_read, age_fault_head, free_fault, key_fault, pipe_fault}),
      .dropped(fault_dropped),
      .fault(fault)
  );

  assign init_done = init_done_reg;

endmodule
