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
    input wire [15:0] mc_index,
    output wire mc_done,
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
  localparam ENTRY_BITS = 8 * WORD_W;
  localparam RECORDS = 5;
  localparam FAULT_SOURCES = 6;
  localparam [31:0] LAST_INDEX = NUM_ORDERS - 1;
  localparam [31:0] ORDERS_VALUE = NUM_ORDERS;
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_INDEX[SLOT_W-1:0];
  localparam [SLOT_W:0] ALL_SLOTS = ORDERS_VALUE[SLOT_W:0];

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

  // Order slot cycles, numbered from c0
  localparam TRACK_W = 5;
  localparam [TRACK_W-1:0] C_SLOT = `PTR_C_SLOT;
  localparam [TRACK_W-1:0] C_KEY = 5'd2;
  localparam [TRACK_W-1:0] C_HASH = 5'd3;
  localparam [TRACK_W-1:0] C_LOOKUP = 5'd4;
  localparam [TRACK_W-1:0] C_LOOKUP_LATE = 5'd6;
  localparam [TRACK_W-1:0] C_ISSUE = `PTR_C_OP;
  localparam [TRACK_W-1:0] C_COMMIT = `PTR_C_X2;

  // Host command states
  localparam [2:0] H_IDLE = 3'd0;
  localparam [2:0] H_HOLD = 3'd1;
  localparam [2:0] H_READ = 3'd2;
  localparam [2:0] H_LOOKUP = 3'd3;
  localparam [2:0] H_ISSUE = 3'd4;
  localparam [2:0] H_DELETE = 3'd5;

  // Host read masks of the internal fields
  localparam STATE_VALID_BIT = 16;
  localparam [WORD_W-1:0] STATE_MASK = 32'h001f_ffff;
  localparam [WORD_W-1:0] INSTRUMENT_MASK = (32'd1 << INSTR_W) - 32'd1;

  wire read_cycle;

  // Init sweep
  reg [SLOT_W-1:0] init_index_reg;
  reg init_done_reg;
  wire init_write;

  assign read_cycle = !phase;
  assign init_write = rst_n && !init_done_reg;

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
  wire [RECORDS*BANKS-1:0] rec_load_single;
  wire [RECORDS*BANKS-1:0] rec_load_double;
  wire [RECORDS*BANKS*BUCKET_W-1:0] rec_bucket;
  wire [RECORDS*BANKS-1:0] rec_update_en;
  wire [RECORDS*ROW_BITS-1:0] rec_update_data;
  wire [RECORDS*ROW_WORDS-1:0] rec_update_poison;
  wire [RECORDS*BANKS*BUCKET_W-1:0] rec_alloc_bucket;
  wire [RECORDS*SESSION_W-1:0] rec_alloc_session;
  wire [RECORDS*`PTR_CLORD_W-1:0] rec_alloc_clord;

  // Key table and its write bus
  wire key_read_en;
  wire [BANKS*BUCKET_W-1:0] key_read_bucket;
  wire [ROW_BITS-1:0] key_read_data;
  wire [ROW_WORDS-1:0] key_read_single;
  wire [ROW_WORDS-1:0] key_read_double;
  reg [BANKS-1:0] key_write_en_reg;
  reg [BANKS*BUCKET_W-1:0] key_write_bucket_reg;
  reg [ROW_BITS-1:0] key_write_data_reg;
  reg [ROW_WORDS-1:0] key_write_poison_reg;

  // Pipeline connections
  wire issue_valid;
  reg [2:0] issue_op;
  reg [SLOT_W-1:0] issue_slot;
  reg issue_hit;
  reg [2:0] issue_record;
  reg [SESSION_W-1:0] issue_session;
  reg [`PTR_CLORD_W-1:0] issue_clord;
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
  wire age_push_ok;
  wire [AGE_PTR_W-1:0] age_push_index;
  wire age_mark_valid;
  wire [AGE_PTR_W-1:0] age_mark_index;
  wire walk_done;
  wire walk_epoch;
  wire walk_leftover;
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
  reg [`PTR_FAULT_W-1:0] key_fault_reg;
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
  wire unused_inputs = &{1'b0, fld_session[`PTR_RAW_SESSION_W-1:SESSION_W], host_req_key, host_req_data};
  /* verilator lint_on UNUSEDSIGNAL */

  // Order slot trackers, one per message in the c1 to c16 window
  reg [1:0] track_active_reg;
  reg [TRACK_W-1:0] track_age_reg[0:1];
  reg [1:0] track_looked_reg;
  reg [SESSION_W-1:0] track_session_reg[0:1];
  reg [`PTR_CLORD_W-1:0] track_clord_reg[0:1];
  reg [BANKS*BUCKET_W-1:0] track_bucket_reg[0:1];
  reg track_next_reg;
  wire [BANKS*BUCKET_W-1:0] track_hash[0:1];
  wire [1:0] track_want_lookup;
  wire [1:0] track_issue_cycle;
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
  wire match_issue;

  // Host path
  reg [2:0] host_state_reg;
  reg [`PTR_HOP_W-1:0] host_op_reg;
  reg host_index_ok_reg;
  reg [SLOT_W-1:0] host_slot_reg;
  reg [SESSION_W-1:0] host_session_reg;
  reg [`PTR_CLORD_W-1:0] host_clord_reg;
  reg host_rsp_valid_reg;
  reg [`PTR_HST_W-1:0] host_rsp_status_reg;
  reg [`PTR_HOST_DATA_W-1:0] host_rsp_data_reg;
  wire [BANKS*BUCKET_W-1:0] host_hash;
  wire host_op_known;
  wire host_command_ok;
  wire host_start;
  wire host_want_slot;
  wire host_issue;
  wire host_lookup;
  wire [ENTRY_BITS-1:0] host_read_data;

  // Walker and mass cancel
  reg [SLOT_W-1:0] walk_slot_reg;
  reg [BUCKET_W-1:0] walk_bucket_reg;
  reg mc_active_reg;
  reg [`PTR_MC_SCOPE_W-1:0] mc_scope_reg;
  reg [15:0] mc_index_reg;
  reg mc_epoch_reg;
  reg [SLOT_W:0] mc_visits_reg;
  reg mc_leftover_reg;
  reg mc_done_reg;
  reg [2:0] gc_recent_reg;
  wire [1:0] gc_recent;
  wire walk_issue;
  wire walk_key;
  wire any_lookup_first;
  reg [2:0] last_alloc_reg;

  // Hash the sampled keys of both trackers
  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < 2; slot_index = slot_index + 1) begin : g_track
      ptr_ord_hash #(
          .SESSION_W(SESSION_W),
          .BUCKET_W (BUCKET_W)
      ) u_hash (
          .session(track_session_reg[slot_index]),
          .clord  (track_clord_reg[slot_index]),
          .bucket (track_hash[slot_index])
      );

      assign track_want_lookup[slot_index] = track_active_reg[slot_index] && !track_looked_reg[slot_index] &&
          ((track_age_reg[slot_index] == C_LOOKUP) || (track_age_reg[slot_index] == C_LOOKUP_LATE));
      assign track_issue_cycle[slot_index] = track_active_reg[slot_index] && (track_age_reg[slot_index] == C_ISSUE);

      // Follow the slot from c1 to its commit
      always @(posedge clk) begin
        if (!rst_n) begin
          track_active_reg[slot_index] <= 1'b0;
          track_looked_reg[slot_index] <= 1'b0;
          track_age_reg[slot_index] <= {TRACK_W{1'b0}};
        end else if (slot_start && (track_next_reg == slot_index)) begin
          track_active_reg[slot_index] <= 1'b1;
          track_looked_reg[slot_index] <= 1'b0;
          track_age_reg[slot_index] <= C_SLOT + 1'b1;
        end else if (track_active_reg[slot_index]) begin
          track_age_reg[slot_index] <= track_age_reg[slot_index] + 1'b1;
          if (order_lookup[slot_index]) begin
            track_looked_reg[slot_index] <= 1'b1;
          end
          if ((track_issue_cycle[slot_index] && !op_valid) || (track_age_reg[slot_index] == C_COMMIT)) begin
            track_active_reg[slot_index] <= 1'b0;
          end
        end
      end

      // Sample the key in c2 and its buckets in c3
      always @(posedge clk) begin
        if (track_active_reg[slot_index] && (track_age_reg[slot_index] == C_KEY)) begin
          track_session_reg[slot_index] <= fld_session[SESSION_W-1:0];
          track_clord_reg[slot_index]   <= fld_clord;
        end
        if (track_active_reg[slot_index] && (track_age_reg[slot_index] == C_HASH)) begin
          track_bucket_reg[slot_index] <= track_hash[slot_index];
        end
      end
    end
  endgenerate

  assign slot_start = slot_valid && !slot_gen && init_done_reg;
  assign order_track = track_issue_cycle[1];

  // Key port, read cycles: match, then order, then host, then walker
  assign match_lookup = read_cycle && init_done_reg && match_valid && !match_busy_reg;
  assign order_lookup[0] = read_cycle && track_want_lookup[0] && !match_lookup;
  assign order_lookup[1] = read_cycle && track_want_lookup[1] && !match_lookup;
  assign any_lookup_first = match_lookup || (|order_lookup);
  assign host_lookup = read_cycle && (host_state_reg == H_LOOKUP) && !rec_busy[REC_AUX] && !any_lookup_first;

  // Data slot, read cycles: order, then match, then host, then walker
  assign match_issue = read_cycle && match_busy_reg && !op_valid;
  assign host_op_known = (host_op_reg == `PTR_HOP_READ) || (host_op_reg == `PTR_HOP_INVALIDATE);
  assign host_command_ok = host_op_known && host_index_ok_reg;
  assign host_start = (host_state_reg == H_HOLD) && init_done_reg && host_command_ok;
  assign host_want_slot = host_start || (host_state_reg == H_ISSUE);
  assign host_issue = read_cycle && host_want_slot && !op_valid && !match_issue;
  assign walk_issue = read_cycle && init_done_reg && !op_valid && !match_issue && !host_want_slot;
  assign walk_key = walk_issue && !rec_busy[REC_AUX] && !any_lookup_first && (host_state_reg != H_LOOKUP);

  assign match_ready = match_issue;

  // Hand each new order slot to the next tracker
  always @(posedge clk) begin
    if (!rst_n) begin
      track_next_reg <= 1'b0;
    end else if (slot_start) begin
      track_next_reg <= !track_next_reg;
    end
  end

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

  always @(posedge clk) begin
    if (match_lookup) begin
      match_kind_reg <= match_kind;
      match_session_reg <= match_session;
      match_clord_reg <= match_clord;
      match_quantity_reg <= match_quantity;
    end
  end

  // Run host commands on the order table
  ptr_ord_hash #(
      .SESSION_W(SESSION_W),
      .BUCKET_W (BUCKET_W)
  ) u_host_hash (
      .session(host_session_reg),
      .clord  (host_clord_reg),
      .bucket (host_hash)
  );

  assign host_read_data = {
    host_entry[ENTRY_BITS-1:3*WORD_W],
    host_entry[2*WORD_W+:WORD_W] & INSTRUMENT_MASK,
    host_entry[WORD_W+:WORD_W],
    host_entry[0+:WORD_W] & STATE_MASK
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      host_state_reg <= H_IDLE;
      host_rsp_valid_reg <= 1'b0;
      host_rsp_status_reg <= `PTR_HST_OK;
    end else begin
      host_rsp_valid_reg <= 1'b0;
      case (host_state_reg)
        H_IDLE: begin
          if (host_req_valid && (host_req_table == `PTR_TBL_ORDER)) begin
            host_state_reg <= H_HOLD;
          end
        end
        H_HOLD: begin
          if (init_done_reg && !host_command_ok) begin
            host_rsp_valid_reg <= 1'b1;
            host_rsp_status_reg <= host_index_ok_reg ? `PTR_HST_BAD_COMMAND : `PTR_HST_BAD_INDEX;
            host_state_reg <= H_IDLE;
          end else if (host_issue) begin
            host_state_reg <= H_READ;
          end
        end
        H_READ: begin
          if (host_done) begin
            if (host_op_reg == `PTR_HOP_READ) begin
              host_rsp_valid_reg <= 1'b1;
              host_rsp_status_reg <= host_poison ? `PTR_HST_ECC : `PTR_HST_OK;
              host_state_reg <= H_IDLE;
            end else if (host_poison_key) begin
              host_rsp_valid_reg <= 1'b1;
              host_rsp_status_reg <= `PTR_HST_ECC;
              host_state_reg <= H_IDLE;
            end else if (!host_entry[STATE_VALID_BIT]) begin
              host_rsp_valid_reg <= 1'b1;
              host_rsp_status_reg <= `PTR_HST_NOT_FOUND;
              host_state_reg <= H_IDLE;
            end else begin
              host_state_reg <= H_LOOKUP;
            end
          end
        end
        H_LOOKUP: begin
          if (host_lookup) begin
            host_state_reg <= H_ISSUE;
          end
        end
        H_ISSUE: begin
          if (host_issue) begin
            host_state_reg <= H_DELETE;
          end
        end
        H_DELETE: begin
          if (host_done) begin
            host_rsp_valid_reg <= 1'b1;
            host_rsp_status_reg <= host_deleted ? `PTR_HST_OK : `PTR_HST_NOT_FOUND;
            host_state_reg <= H_IDLE;
          end
        end
        default: begin
          host_state_reg <= H_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if ((host_state_reg == H_IDLE) && host_req_valid) begin
      host_op_reg <= host_req_op;
      host_index_ok_reg <= (host_req_index < ORDERS_VALUE[`PTR_HOST_INDEX_W-1:0]);
      host_slot_reg <= host_req_index[SLOT_W-1:0];
    end
    if ((host_state_reg == H_READ) && host_done) begin
      host_rsp_data_reg <= host_read_data;
      host_session_reg <= host_entry[SESSION_W-1:0];
      host_clord_reg <= host_entry[WORD_W+:WORD_W];
    end else if ((host_state_reg == H_HOLD) || (host_state_reg == H_DELETE)) begin
      host_rsp_data_reg <= {`PTR_HOST_DATA_W{1'b0}};
    end
  end

  // Start records on their lookups
  assign rec_alloc[REC_ORDER0] = order_lookup[0];
  assign rec_alloc[REC_ORDER1] = order_lookup[1];
  assign rec_alloc[REC_MATCH0] = match_lookup && !match_select_reg;
  assign rec_alloc[REC_MATCH1] = match_lookup && match_select_reg;
  assign rec_alloc[REC_AUX] = host_lookup || walk_key;

  assign rec_alloc_bucket = {
    host_lookup ? host_hash : {BANKS{walk_bucket_reg}},
    match_hash,
    match_hash,
    track_bucket_reg[1],
    track_bucket_reg[0]
  };
  assign rec_alloc_session = {
    host_session_reg, match_session, match_session, track_session_reg[1], track_session_reg[0]
  };
  assign rec_alloc_clord = {
    host_clord_reg, match_clord, match_clord, track_clord_reg[1], track_clord_reg[0]
  };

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
          .read_data(key_read_data),
          .read_single(key_read_single),
          .read_double(key_read_double),
          .write_en(key_write_en_reg),
          .write_bucket(key_write_bucket_reg),
          .write_data(key_write_data_reg),
          .write_poison(key_write_poison_reg),
          .commit(rec_commit[record]),
          .commit_insert(commit_insert),
          .commit_slot(supply_slot),
          .commit_delete(commit_delete),
          .release_record(rec_release[record]),
          .busy(rec_busy[record]),
          .hit(rec_hit[record]),
          .hit_slot(rec_hit_slot[record*SLOT_W+:SLOT_W]),
          .maybe(rec_maybe[record]),
          .full(rec_full[record]),
          .load_single(rec_load_single[record*BANKS+:BANKS]),
          .load_double(rec_load_double[record*BANKS+:BANKS]),
          .bucket(rec_bucket[record*BANKS*BUCKET_W+:BANKS*BUCKET_W]),
          .update_en(rec_update_en[record*BANKS+:BANKS]),
          .update_data(rec_update_data[record*ROW_BITS+:ROW_BITS]),
          .update_poison(rec_update_poison[record*ROW_WORDS+:ROW_WORDS])
      );
    end
  endgenerate

  // Read the key table for the lookup granted this cycle
  assign key_read_en = |rec_alloc;
  assign key_read_bucket = match_lookup ? match_hash :
      order_lookup[0] ? track_bucket_reg[0] :
      order_lookup[1] ? track_bucket_reg[1] :
      host_lookup ? host_hash : {BANKS{walk_bucket_reg}};

  ptr_ord_keys #(
      .BUCKETS(BUCKETS)
  ) u_keys (
      .clk(clk),
      .init_write(init_write),
      .init_index(init_index_reg[BUCKET_W-1:0]),
      .read_en(key_read_en),
      .read_bucket(key_read_bucket),
      .write_en(key_write_en_reg),
      .write_bucket(key_write_bucket_reg),
      .write_data(key_write_data_reg),
      .write_poison(key_write_poison_reg),
      .read_data(key_read_data),
      .read_single(key_read_single),
      .read_double(key_read_double)
  );

  // Write the committed buckets in the following write cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      key_write_en_reg <= {BANKS{1'b0}};
    end else if (read_cycle && commit_record_valid && (commit_record <= REC_AUX)) begin
      key_write_en_reg <= rec_update_en[commit_record*BANKS+:BANKS];
    end else begin
      key_write_en_reg <= {BANKS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (read_cycle && commit_record_valid && (commit_record <= REC_AUX)) begin
      key_write_bucket_reg <= rec_bucket[commit_record*BANKS*BUCKET_W+:BANKS*BUCKET_W];
      key_write_data_reg   <= rec_update_data[commit_record*ROW_BITS+:ROW_BITS];
      key_write_poison_reg <= rec_update_poison[commit_record*ROW_WORDS+:ROW_WORDS];
    end
  end

  // Report key table read errors of the record loaded this cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      last_alloc_reg <= REC_NONE;
    end else begin
      last_alloc_reg <= rec_alloc[REC_ORDER0] ? REC_ORDER0 :
          rec_alloc[REC_ORDER1] ? REC_ORDER1 :
          rec_alloc[REC_MATCH0] ? REC_MATCH0 :
          rec_alloc[REC_MATCH1] ? REC_MATCH1 :
          rec_alloc[REC_AUX] ? REC_AUX : REC_NONE;
    end
  end

  reg [BANKS-1:0] load_single;
  reg [BANKS-1:0] load_double;
  reg [BANKS*BUCKET_W-1:0] load_bucket;
  reg load_found;
  wire load_has_double;
  reg [1:0] load_bank;
  integer bank_index;

  always @(*) begin
    load_single = {BANKS{1'b0}};
    load_double = {BANKS{1'b0}};
    load_bucket = {(BANKS * BUCKET_W) {1'b0}};
    if (last_alloc_reg <= REC_AUX) begin
      load_single = rec_load_single[last_alloc_reg*BANKS+:BANKS];
      load_double = rec_load_double[last_alloc_reg*BANKS+:BANKS];
      load_bucket = rec_bucket[last_alloc_reg*BANKS*BUCKET_W+:BANKS*BUCKET_W];
    end
    load_found = 1'b0;
    load_bank  = 2'd0;
    for (bank_index = BANKS - 1; bank_index >= 0; bank_index = bank_index - 1) begin
      if ((load_double != {BANKS{1'b0}}) ? load_double[bank_index] : load_single[bank_index]) begin
        load_found = 1'b1;
        load_bank  = bank_index[1:0];
      end
    end
  end

  assign load_has_double = (load_double != {BANKS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      key_fault_reg <= {`PTR_FAULT_W{1'b0}};
    end else begin
      key_fault_reg <= {`PTR_FAULT_W{1'b0}};
      if (load_found) begin
        key_fault_reg[`PTR_FAULT_VALID] <= 1'b1;
        key_fault_reg[`PTR_FAULT_GLOBAL] <= load_has_double;
        key_fault_reg[`PTR_FAULT_CAUSE] <= load_has_double ? `PTR_CAUSE_ECC_DOUBLE : `PTR_CAUSE_ECC_SINGLE;
        key_fault_reg[`PTR_FAULT_TABLE] <= `PTR_TBL_ORDER_KEY;
        key_fault_reg[`PTR_FAULT_ENTRY] <= {
          {(`PTR_FAULT_ENTRY_W - BUCKET_W - 2) {1'b0}},
          load_bank,
          load_bucket[load_bank*BUCKET_W+:BUCKET_W]
        };
      end
    end
  end

  // Choose the op issued this cycle
  assign issue_valid = op_valid || match_issue || host_issue || walk_issue;

  always @(*) begin
    issue_op = OP_WALK;
    issue_slot = walk_slot_reg;
    issue_hit = 1'b0;
    issue_record = walk_key ? REC_AUX : REC_NONE;
    issue_session = {SESSION_W{1'b0}};
    issue_clord = {`PTR_CLORD_W{1'b0}};
    if (op_valid) begin
      issue_op = OP_ORDER;
      issue_session = op_session;
      issue_clord = op_clord;
      if (track_issue_cycle != 2'b00) begin
        issue_record = order_track ? REC_ORDER1 : REC_ORDER0;
        issue_slot = rec_hit_slot[issue_record*SLOT_W+:SLOT_W];
        issue_hit = rec_hit[issue_record];
      end else begin
        issue_record = REC_NONE;
        issue_slot   = {SLOT_W{1'b0}};
      end
    end else if (match_issue) begin
      issue_op = OP_MATCH;
      issue_record = match_select_reg ? REC_MATCH1 : REC_MATCH0;
      issue_slot = rec_hit_slot[issue_record*SLOT_W+:SLOT_W];
      issue_hit = rec_hit[issue_record];
      issue_session = match_session_reg;
      issue_clord = match_clord_reg;
    end else if (host_issue) begin
      issue_session = host_session_reg;
      issue_clord   = host_clord_reg;
      if (host_state_reg == H_ISSUE) begin
        issue_op = OP_HOST_DELETE;
        issue_record = REC_AUX;
        issue_slot = rec_hit_slot[REC_AUX*SLOT_W+:SLOT_W];
        issue_hit = rec_hit[REC_AUX];
      end else begin
        issue_op = (host_op_reg == `PTR_HOP_READ) ? OP_HOST_READ : OP_HOST_CHECK;
        issue_record = REC_NONE;
        issue_slot = host_slot_reg;
      end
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
      .issue_epoch(mc_epoch_reg),
      .issue_session(issue_session),
      .issue_clord(issue_clord),
      .issue_order_kind(op_kind),
      .issue_account(op_account),
      .issue_instrument(op_instrument),
      .issue_side(op_side),
      .issue_price(op_price),
      .issue_quantity(match_issue ? match_quantity_reg : op_quantity),
      .issue_match_kind(match_kind_reg),
      .issue_expected_slot(host_slot_reg),
      .check_record(check_record),
      .check_maybe(check_maybe),
      .check_full(check_full),
      .supply_valid(supply_valid),
      .ord_status(ord_status),
      .ord_error(ord_error),
      .commit_valid(commit_valid),
      .commit_accept(commit_accept),
      .supply_slot(supply_slot),
      .age_push_ok(age_push_ok),
      .age_push_index(age_push_index),
      .mark_room(mark_room),
      .mc_active(mc_active_reg),
      .mc_scope(mc_scope_reg),
      .mc_index(mc_index_reg),
      .commit_record_valid(commit_record_valid),
      .commit_record(commit_record),
      .commit_insert(commit_insert),
      .commit_delete(commit_delete),
      .alloc(alloc),
      .free_valid(free_valid),
      .free_slot(free_slot),
      .age_push_valid(age_push_valid),
      .age_push_account(age_push_account),
      .age_mark_valid(age_mark_valid),
      .age_mark_index(age_mark_index),
      .walk_done(walk_done),
      .walk_epoch(walk_epoch),
      .walk_leftover(walk_leftover),
      .host_done(host_done),
      .host_deleted(host_deleted),
      .host_poison(host_poison),
      .host_poison_key(host_poison_key),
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
      .push_ok(age_push_ok),
      .push_index(age_push_index),
      .mark_valid(age_mark_valid),
      .mark_index(age_mark_index),
      .count(age_count),
      .fault_head(age_fault_head),
      .fault_read(age_fault_read),
      .fault_push(age_fault_push)
  );

  // Walk every data slot and key bucket
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_slot_reg   <= {SLOT_W{1'b0}};
      walk_bucket_reg <= {BUCKET_W{1'b0}};
    end else begin
      if (walk_issue) begin
        walk_slot_reg <= walk_slot_reg + 1'b1;
      end
      if (walk_key) begin
        walk_bucket_reg <= walk_bucket_reg + 1'b1;
      end
    end
  end

  // Mark mass-cancel matches only while the egress queue has room.
  // Pushes of the last three cycles may not show in gc_room yet.
  assign gc_recent = {1'b0, gc_recent_reg[0]} + {1'b0, gc_recent_reg[1]} + {1'b0, gc_recent_reg[2]};
  assign mark_room = (gc_room > {2'b00, gc_recent});

  always @(posedge clk) begin
    if (!rst_n) begin
      gc_recent_reg <= 3'b000;
    end else begin
      gc_recent_reg <= {gc_recent_reg[1:0], gc_push_valid};
    end
  end

  // Count full walker passes of the mass cancel
  always @(posedge clk) begin
    if (!rst_n) begin
      mc_active_reg <= 1'b0;
      mc_epoch_reg <= 1'b0;
      mc_visits_reg <= {(SLOT_W + 1) {1'b0}};
      mc_leftover_reg <= 1'b0;
      mc_done_reg <= 1'b0;
    end else begin
      mc_done_reg <= 1'b0;
      if (mc_valid) begin
        mc_active_reg <= 1'b1;
        mc_epoch_reg <= !mc_epoch_reg;
        mc_visits_reg <= {(SLOT_W + 1) {1'b0}};
        mc_leftover_reg <= 1'b0;
      end else if (mc_active_reg && walk_done && (walk_epoch == mc_epoch_reg)) begin
        if (mc_visits_reg == ALL_SLOTS - 1'b1) begin
          mc_visits_reg   <= {(SLOT_W + 1) {1'b0}};
          mc_leftover_reg <= 1'b0;
          if (!mc_leftover_reg && !walk_leftover) begin
            mc_active_reg <= 1'b0;
            mc_done_reg   <= 1'b1;
          end
        end else begin
          mc_visits_reg   <= mc_visits_reg + 1'b1;
          mc_leftover_reg <= mc_leftover_reg || walk_leftover;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (mc_valid) begin
      mc_scope_reg <= mc_scope;
      mc_index_reg <= mc_index;
    end
  end

  // Queue the fault events of every source
  ptr_ord_faults #(
      .SOURCES(FAULT_SOURCES)
  ) u_faults (
      .clk(clk),
      .rst_n(rst_n),
      .source_fault({
        age_fault_push, age_fault_read, age_fault_head, free_fault, key_fault_reg, pipe_fault
      }),
      .dropped(fault_dropped),
      .fault(fault)
  );

  assign mc_done = mc_done_reg;
  assign host_rsp_valid = host_rsp_valid_reg;
  assign host_rsp_status = host_rsp_status_reg;
  assign host_rsp_data = host_rsp_data_reg;
  assign init_done = init_done_reg;

endmodule
