// Order data table pipeline

`include "ptr_defs.vh"

module ptr_ord_pipe #(
    parameter NUM_ORDERS = 32768,
    parameter SESSION_W = 10,
    parameter INSTR_W = 14,
    // Derived, never overridden
    parameter SLOT_W = $clog2(NUM_ORDERS),
    parameter AGE_PTR_W = $clog2(NUM_ORDERS),
    parameter ENTRY_BITS = 8 * `PTR_WORD_W
) (
    input wire clk,
    input wire rst_n,
    input wire read_cycle,
    // Init sweep
    input wire init_write,
    input wire [SLOT_W-1:0] init_index,
    // Op issue, read cycle A
    input wire issue_valid,
    input wire [2:0] issue_op,
    input wire [SLOT_W-1:0] issue_slot,
    input wire issue_hit,
    input wire [2:0] issue_record,
    input wire [SESSION_W-1:0] issue_session,
    input wire [`PTR_CLORD_W-1:0] issue_clord,
    input wire [`PTR_OPK_W-1:0] issue_order_kind,
    input wire [SESSION_W-1:0] issue_account,
    input wire [INSTR_W-1:0] issue_instrument,
    input wire issue_side,
    input wire [`PTR_PRICE_W-1:0] issue_price,
    input wire [`PTR_QTY_W-1:0] issue_quantity,
    input wire [`PTR_MK_W-1:0] issue_match_kind,
    input wire [SLOT_W-1:0] issue_expected_slot,
    // Key record state of the op at X1
    output wire [2:0] check_record,
    input wire check_maybe,
    input wire check_full,
    input wire check_way_valid,
    input wire [SLOT_W-1:0] check_way_slot,
    input wire check_way_lost,
    input wire check_way_poison,
    input wire supply_valid,
    // Table check, X1
    output wire [`PTR_OST_W-1:0] ord_status,
    output wire ord_error,
    // Decision and resources, X2
    input wire commit_valid,
    input wire commit_accept,
    input wire [SLOT_W-1:0] supply_slot,
    input wire age_push_ok,
    input wire [AGE_PTR_W-1:0] age_push_index,
    input wire mark_room,
    input wire scope_hit,
    input wire [`PTR_MC_SCOPE_W-1:0] scope_code,
    // Commit results, X2
    output wire commit_record_valid,
    output wire [2:0] commit_record,
    output wire commit_insert,
    output wire commit_delete,
    output wire alloc,
    output wire free_valid,
    output wire [SLOT_W-1:0] free_slot,
    output wire age_push_valid,
    output wire [SESSION_W-1:0] age_push_account,
    output wire [SLOT_W-1:0] age_push_slot,
    output wire age_mark_valid,
    output wire [AGE_PTR_W-1:0] age_mark_index,
    output wire [SLOT_W-1:0] age_mark_slot,
    output wire walk_done,
    output wire walk_open,
    output wire walk_poison,
    output wire [SESSION_W-1:0] walk_session,
    output wire [SESSION_W-1:0] walk_account,
    output wire host_done,
    output wire host_deleted,
    output wire host_poison,
    output wire host_poison_key,
    output wire host_way_poison,
    output wire [ENTRY_BITS-1:0] host_entry,
    // Match result, X2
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
    // Generated cancel, the cycle after X2
    output wire gc_push_valid,
    output wire [SESSION_W-1:0] gc_push_session,
    output wire [SESSION_W-1:0] gc_push_account,
    output wire [`PTR_CLORD_W-1:0] gc_push_clord,
    output wire [INSTR_W-1:0] gc_push_instrument,
    output wire gc_push_side,
    output wire [`PTR_MC_SCOPE_W-1:0] gc_push_scope,
    // Fault event
    output wire [`PTR_FAULT_W-1:0] fault
);

  localparam WORDS = 8;
  localparam WORD_W = `PTR_WORD_W;
  localparam CODE_W = `PTR_CODE_W;
  localparam ROW_CODE_BITS = WORDS * CODE_W;

  // Pipeline op kinds
  localparam [2:0] OP_ORDER = 3'd0;
  localparam [2:0] OP_MATCH = 3'd1;
  localparam [2:0] OP_HOST_READ = 3'd2;
  localparam [2:0] OP_HOST_CHECK = 3'd3;
  localparam [2:0] OP_HOST_DELETE = 3'd4;
  localparam [2:0] OP_WALK = 3'd5;
  localparam [2:0] OP_HOST_CLEAR = 3'd6;
  localparam [2:0] RECORD_NONE = 3'd7;

  // Entry words and fields
  localparam W_STATE = 0;
  localparam W_CLORD = 1;
  localparam W_INSTRUMENT = 2;
  localparam W_EXECUTED = 5;
  localparam SESSION_LSB = 0;
  localparam VALID_BIT = 16;
  localparam CLOSED_BIT = 17;
  localparam PENDING_LSB = 18;
  localparam ACCOUNT_LSB = 21;
  localparam AGE_INDEX_LSB = 16;

  // Op descriptor carried down the pipe
  localparam D_OP = 0;
  localparam D_SLOT = D_OP + 3;
  localparam D_HIT = D_SLOT + SLOT_W;
  localparam D_RECORD = D_HIT + 1;
  localparam D_SESSION = D_RECORD + 3;
  localparam D_CLORD = D_SESSION + SESSION_W;
  localparam D_ORDER_KIND = D_CLORD + `PTR_CLORD_W;
  localparam D_ACCOUNT = D_ORDER_KIND + `PTR_OPK_W;
  localparam D_INSTRUMENT = D_ACCOUNT + SESSION_W;
  localparam D_SIDE = D_INSTRUMENT + INSTR_W;
  localparam D_PRICE = D_SIDE + 1;
  localparam D_QUANTITY = D_PRICE + `PTR_PRICE_W;
  localparam D_MATCH_KIND = D_QUANTITY + `PTR_QTY_W;
  localparam D_EXPECTED = D_MATCH_KIND + `PTR_MK_W;
  localparam DESC_W = D_EXPECTED + SLOT_W;


  // Stage registers
  reg r_valid_reg;
  reg [DESC_W-1:0] r_desc_reg;
  reg e_valid_reg;
  reg [DESC_W-1:0] e_desc_reg;
  reg [ENTRY_BITS-1:0] e_data_reg;
  reg [WORDS-1:0] e_single_reg;
  reg [WORDS-1:0] e_double_reg;
  reg x2_valid_reg;
  reg [DESC_W-1:0] x2_desc_reg;
  reg [ENTRY_BITS-1:0] x2_entry_reg;
  reg [SLOT_W-1:0] x2_target_reg;
  reg x2_applied_reg;
  reg x2_ok_reg;
  reg x2_corrected_reg;
  reg [`PTR_FAULT_WORDS_W-1:0] x2_corrected_words_reg;
  reg [WORDS-1:0] x2_poison_reg;
  reg x2_candidate_reg;
  reg x2_walk_live_reg;
  reg x2_walk_idle_reg;
  reg x2_walk_poison_reg;
  reg x2_host_match_reg;
  reg x2_way_live_reg;
  reg x2_way_lost_reg;
  reg x2_way_poison_reg;
  reg x2_state_ok_reg;
  reg x2_age_ok_reg;

  // Results of the two ops ahead
  reg fa_we_reg;
  reg fa_insert_reg;
  reg [SLOT_W-1:0] fa_slot_reg;
  reg [ENTRY_BITS-1:0] fa_entry_reg;
  reg fb_we_reg;
  reg fb_insert_reg;
  reg [SLOT_W-1:0] fb_slot_reg;
  reg [ENTRY_BITS-1:0] fb_entry_reg;


  wire [DESC_W-1:0] issue_desc;
  wire ram_write;
  wire ram_en;
  wire ram_we;
  wire [SLOT_W-1:0] ram_addr;
  wire [ROW_CODE_BITS-1:0] ram_wcode;
  wire [ROW_CODE_BITS-1:0] ram_rcode;
  wire [ENTRY_BITS-1:0] read_data;
  wire [WORDS-1:0] read_single;
  wire [WORDS-1:0] read_double;

  // Pack the op descriptor
  assign issue_desc[D_OP+:3] = issue_op;
  assign issue_desc[D_SLOT+:SLOT_W] = issue_slot;
  assign issue_desc[D_HIT] = issue_hit;
  assign issue_desc[D_RECORD+:3] = issue_record;
  assign issue_desc[D_SESSION+:SESSION_W] = issue_session;
  assign issue_desc[D_CLORD+:`PTR_CLORD_W] = issue_clord;
  assign issue_desc[D_ORDER_KIND+:`PTR_OPK_W] = issue_order_kind;
  assign issue_desc[D_ACCOUNT+:SESSION_W] = issue_account;
  assign issue_desc[D_INSTRUMENT+:INSTR_W] = issue_instrument;
  assign issue_desc[D_SIDE] = issue_side;
  assign issue_desc[D_PRICE+:`PTR_PRICE_W] = issue_price;
  assign issue_desc[D_QUANTITY+:`PTR_QTY_W] = issue_quantity;
  assign issue_desc[D_MATCH_KIND+:`PTR_MK_W] = issue_match_kind;
  assign issue_desc[D_EXPECTED+:SLOT_W] = issue_expected_slot;

  // Read in read cycles, write the result of X2 in the write cycle after
  assign ram_write = fa_we_reg && !read_cycle && !init_write;
  assign ram_en = init_write || issue_valid || ram_write;
  assign ram_we = init_write || ram_write;
  assign ram_addr = init_write ? init_index : ram_write ? fa_slot_reg : issue_slot;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      wire [CODE_W-1:0] code;

      ptr_secded_enc u_enc (
          .data(fa_entry_reg[word*WORD_W+:WORD_W]),
          .code(code)
      );

      assign ram_wcode[word*CODE_W+:CODE_W] = init_write ? {CODE_W{1'b0}} : code;

      ptr_secded_dec u_dec (
          .code(ram_rcode[word*CODE_W+:CODE_W]),
          .data(read_data[word*WORD_W+:WORD_W]),
          .single_error(read_single[word]),
          .double_error(read_double[word])
      );
    end
  endgenerate

  ptr_ram #(
      .DEPTH(NUM_ORDERS),
      .WIDTH(ROW_CODE_BITS)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wcode),
      .rdata(ram_rcode)
  );

  // Advance R and E
  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
      e_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= issue_valid;
      if (!read_cycle) begin
        e_valid_reg <= r_valid_reg;
      end
    end
  end

  // Take the descriptor in every read cycle, because E copies it only with r_valid_reg
  always @(posedge clk) begin
    if (read_cycle) begin
      r_desc_reg <= issue_desc;
    end
    if (!read_cycle && r_valid_reg) begin
      e_desc_reg   <= r_desc_reg;
      e_data_reg   <= read_data;
      e_single_reg <= read_single;
      e_double_reg <= read_double;
    end
  end

  // X1 descriptor fields
  wire x1_active = e_valid_reg && !read_cycle;
  wire [2:0] e_op = e_desc_reg[D_OP+:3];
  wire [SLOT_W-1:0] e_slot = e_desc_reg[D_SLOT+:SLOT_W];
  wire e_hit = e_desc_reg[D_HIT];
  wire [SESSION_W-1:0] e_session = e_desc_reg[D_SESSION+:SESSION_W];
  wire [`PTR_CLORD_W-1:0] e_clord = e_desc_reg[D_CLORD+:`PTR_CLORD_W];
  wire [`PTR_OPK_W-1:0] e_order_kind = e_desc_reg[D_ORDER_KIND+:`PTR_OPK_W];
  wire [INSTR_W-1:0] e_instrument = e_desc_reg[D_INSTRUMENT+:INSTR_W];
  wire e_side = e_desc_reg[D_SIDE];
  wire [`PTR_QTY_W-1:0] e_quantity = e_desc_reg[D_QUANTITY+:`PTR_QTY_W];
  wire [`PTR_MK_W-1:0] e_match_kind = e_desc_reg[D_MATCH_KIND+:`PTR_MK_W];
  wire [SLOT_W-1:0] e_expected = e_desc_reg[D_EXPECTED+:SLOT_W];
  wire e_keyed = (e_op == OP_ORDER) || (e_op == OP_MATCH) || (e_op == OP_HOST_DELETE);

  // A clear takes its slot from the way as it stands at X1. Any op that
  // wrote that way since the clear issued has its entry in a forwarding
  // register, so the merge below still finds the newest entry of the slot.
  wire e_clear = (e_op == OP_HOST_CLEAR);
  wire way_live = check_way_valid && !check_way_lost;
  wire [SLOT_W-1:0] read_slot = e_clear ? check_way_slot : e_slot;

  // Check the entry of every source in parallel
  wire fa_key_match;
  wire fa_busy;
  wire fa_mismatch;
  wire fa_too_small;
  wire [`PTR_PEND_W-1:0] fa_pending;
  wire fb_key_match;
  wire fb_busy;
  wire fb_mismatch;
  wire fb_too_small;
  wire [`PTR_PEND_W-1:0] fb_pending;
  wire ram_key_match;
  wire ram_busy;
  wire ram_mismatch;
  wire ram_too_small;
  wire [`PTR_PEND_W-1:0] ram_pending;

  ptr_ord_check #(
      .SESSION_W(SESSION_W),
      .INSTR_W  (INSTR_W)
  ) u_check_fa (
      .state(fa_entry_reg[W_STATE*WORD_W+:WORD_W]),
      .entry_clord(fa_entry_reg[W_CLORD*WORD_W+:WORD_W]),
      .entry_instrument(fa_entry_reg[W_INSTRUMENT*WORD_W+:INSTR_W]),
      .executed(fa_entry_reg[W_EXECUTED*WORD_W+:WORD_W]),
      .session(e_session),
      .clord(e_clord),
      .instrument(e_instrument),
      .side(e_side),
      .quantity(e_quantity),
      .key_match(fa_key_match),
      .busy(fa_busy),
      .mismatch(fa_mismatch),
      .too_small(fa_too_small),
      .pending(fa_pending)
  );

  ptr_ord_check #(
      .SESSION_W(SESSION_W),
      .INSTR_W  (INSTR_W)
  ) u_check_fb (
      .state(fb_entry_reg[W_STATE*WORD_W+:WORD_W]),
      .entry_clord(fb_entry_reg[W_CLORD*WORD_W+:WORD_W]),
      .entry_instrument(fb_entry_reg[W_INSTRUMENT*WORD_W+:INSTR_W]),
      .executed(fb_entry_reg[W_EXECUTED*WORD_W+:WORD_W]),
      .session(e_session),
      .clord(e_clord),
      .instrument(e_instrument),
      .side(e_side),
      .quantity(e_quantity),
      .key_match(fb_key_match),
      .busy(fb_busy),
      .mismatch(fb_mismatch),
      .too_small(fb_too_small),
      .pending(fb_pending)
  );

  ptr_ord_check #(
      .SESSION_W(SESSION_W),
      .INSTR_W  (INSTR_W)
  ) u_check_ram (
      .state(e_data_reg[W_STATE*WORD_W+:WORD_W]),
      .entry_clord(e_data_reg[W_CLORD*WORD_W+:WORD_W]),
      .entry_instrument(e_data_reg[W_INSTRUMENT*WORD_W+:INSTR_W]),
      .executed(e_data_reg[W_EXECUTED*WORD_W+:WORD_W]),
      .session(e_session),
      .clord(e_clord),
      .instrument(e_instrument),
      .side(e_side),
      .quantity(e_quantity),
      .key_match(ram_key_match),
      .busy(ram_busy),
      .mismatch(ram_mismatch),
      .too_small(ram_too_small),
      .pending(ram_pending)
  );

  // Take a key inserted by an op ahead, then the newest value of the slot.
  // The slot compares run beside the key compares to keep ord_status short.
  wire fa_key = fa_we_reg && fa_insert_reg && e_keyed && fa_key_match;
  wire fb_key = fb_we_reg && fb_insert_reg && e_keyed && fb_key_match;
  wire fa_same_read = (fa_slot_reg == read_slot);
  wire fb_same_read = (fb_slot_reg == read_slot);
  wire fa_same_fb = (fa_slot_reg == fb_slot_reg);
  wire fa_hit = fa_we_reg && (fa_key || (fb_key ? fa_same_fb : fa_same_read));
  wire fb_hit = fb_we_reg && (fa_key ? fa_same_fb : (fb_key || fb_same_read));
  wire from_ram = !fa_hit && !fb_hit;
  wire [SLOT_W-1:0] target = fa_key ? fa_slot_reg : fb_key ? fb_slot_reg : read_slot;
  wire [ENTRY_BITS-1:0] merged = fa_hit ? fa_entry_reg : fb_hit ? fb_entry_reg : e_data_reg;
  wire [WORDS-1:0] poison = from_ram ? e_double_reg : {WORDS{1'b0}};
  wire corrected = from_ram && (e_single_reg != {WORDS{1'b0}});
  reg [`PTR_FAULT_WORDS_W-1:0] corrected_words;

  // Count the corrected words of the entry
  always @(*) begin : count_words
    integer count_word;
    corrected_words = {`PTR_FAULT_WORDS_W{1'b0}};
    for (count_word = 0; count_word < WORDS; count_word = count_word + 1) begin
      corrected_words = corrected_words + {{(`PTR_FAULT_WORDS_W - 1) {1'b0}}, e_single_reg[count_word]};
    end
  end
  wire candidate = e_clear ? way_live : (!e_keyed || e_hit || fa_key || fb_key);

  // Merged entry fields
  wire [WORD_W-1:0] m_state = merged[W_STATE*WORD_W+:WORD_W];
  wire m_valid = m_state[VALID_BIT];
  wire m_closed = m_state[CLOSED_BIT];
  wire [`PTR_PEND_W-1:0] m_pending = m_state[PENDING_LSB+:`PTR_PEND_W];

  // Select the checks of the newest source
  wire key_ok = fa_hit ? fa_key_match : fb_hit ? fb_key_match :
      (ram_key_match && !e_double_reg[W_STATE] && !e_double_reg[W_CLORD]);
  wire busy_order = fa_hit ? fa_busy : fb_hit ? fb_busy : ram_busy;
  wire terms_differ = fa_hit ? fa_mismatch : fb_hit ? fb_mismatch : ram_mismatch;
  wire too_small = fa_hit ? fa_too_small : fb_hit ? fb_too_small : ram_too_small;
  wire [`PTR_PEND_W-1:0] check_pending = fa_hit ? fa_pending : fb_hit ? fb_pending : ram_pending;

  // Verify the key and classify errors
  wire found = e_keyed && candidate && key_ok;
  wire poison_any = candidate && (poison != {WORDS{1'b0}});
  wire lookup_error = e_keyed && (poison_any || (!found && check_maybe));

  // Check the order op
  reg [`PTR_OST_W-1:0] status;
  always @(*) begin
    status = `PTR_OST_OK;
    case (e_order_kind)
      `PTR_OPK_NEW: begin
        if (found) begin
          status = `PTR_OST_DUPLICATE;
        end else if (check_full || !supply_valid) begin
          status = `PTR_OST_FULL;
        end
      end
      `PTR_OPK_CANCEL: begin
        if (!found) begin
          status = `PTR_OST_UNKNOWN;
        end else if (busy_order) begin
          status = `PTR_OST_PENDING;
        end
      end
      `PTR_OPK_REPLACE: begin
        if (!found) begin
          status = `PTR_OST_UNKNOWN;
        end else if (busy_order) begin
          status = `PTR_OST_PENDING;
        end else if (terms_differ) begin
          status = `PTR_OST_MISMATCH;
        end else if (too_small) begin
          status = `PTR_OST_TOO_SMALL;
        end
      end
      default: begin
        status = `PTR_OST_OK;
      end
    endcase
  end

  wire x1_order = x1_active && (e_op == OP_ORDER);

  assign check_record = e_desc_reg[D_RECORD+:3];
  assign ord_status = x1_order ? status : `PTR_OST_OK;
  assign ord_error = x1_order && lookup_error;

  // Decide whether the match is allowed by the order state
  reg match_allowed;
  always @(*) begin
    case (e_match_kind)
      `PTR_MK_ACK_NEW, `PTR_MK_REJ_NEW: match_allowed = (check_pending == `PTR_PEND_NEW);
      `PTR_MK_ACK_REPLACE, `PTR_MK_REJ_REPLACE:
      match_allowed = (check_pending == `PTR_PEND_REPLACE);
      `PTR_MK_REJ_CANCEL: match_allowed = (check_pending == `PTR_PEND_CANCEL);
      `PTR_MK_CANCEL_ACK: match_allowed = (check_pending == `PTR_PEND_CANCEL);
      `PTR_MK_FILL, `PTR_MK_CANCEL_UNSOL: match_allowed = 1'b1;
      default: match_allowed = 1'b0;
    endcase
  end

  wire applied = found && !lookup_error && match_allowed;

  // Sort the walked entry for the mass cancel
  // A poisoned entry may hold an order of any scope unless its state word
  // reads as a free slot.
  wire walk_live = (e_op == OP_WALK) && m_valid && !poison_any;
  wire walk_idle = walk_live && !m_closed && (m_pending == `PTR_PEND_NONE);
  wire walk_blind = (e_op == OP_WALK) && poison_any && (poison[W_STATE] || m_valid);

  // Register X1 results for X2
  always @(posedge clk) begin
    if (!rst_n) begin
      x2_valid_reg <= 1'b0;
    end else if (!read_cycle) begin
      x2_valid_reg <= e_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (x1_active) begin
      x2_desc_reg <= e_desc_reg;
      x2_entry_reg <= merged;
      x2_target_reg <= target;
      x2_applied_reg <= applied;
      x2_ok_reg <= (status == `PTR_OST_OK) && !lookup_error;
      x2_corrected_reg <= corrected;
      x2_corrected_words_reg <= corrected_words;
      x2_poison_reg <= poison;
      x2_candidate_reg <= candidate;
      x2_walk_live_reg <= walk_live;
      x2_walk_idle_reg <= walk_idle;
      x2_walk_poison_reg <= walk_blind;
      x2_host_match_reg <= found && (target == e_expected);
      x2_way_live_reg <= e_clear && way_live;
      x2_way_lost_reg <= e_clear && check_way_lost;
      x2_way_poison_reg <= check_way_poison;
      x2_state_ok_reg <= !poison[W_STATE];
      x2_age_ok_reg <= !poison[W_STATE] && !poison[W_INSTRUMENT];
    end
  end

  // X2 descriptor fields
  wire x2_active = x2_valid_reg && read_cycle;
  wire [2:0] x2_op = x2_desc_reg[D_OP+:3];
  wire [2:0] x2_record = x2_desc_reg[D_RECORD+:3];
  wire [SESSION_W-1:0] x2_session = x2_desc_reg[D_SESSION+:SESSION_W];
  wire [`PTR_CLORD_W-1:0] x2_clord = x2_desc_reg[D_CLORD+:`PTR_CLORD_W];
  wire [`PTR_OPK_W-1:0] x2_order_kind = x2_desc_reg[D_ORDER_KIND+:`PTR_OPK_W];
  wire [SESSION_W-1:0] x2_account = x2_desc_reg[D_ACCOUNT+:SESSION_W];
  wire [INSTR_W-1:0] x2_instrument = x2_desc_reg[D_INSTRUMENT+:INSTR_W];
  wire x2_side = x2_desc_reg[D_SIDE];
  wire [`PTR_PRICE_W-1:0] x2_price = x2_desc_reg[D_PRICE+:`PTR_PRICE_W];
  wire [`PTR_QTY_W-1:0] x2_quantity = x2_desc_reg[D_QUANTITY+:`PTR_QTY_W];
  wire [`PTR_MK_W-1:0] x2_match_kind = x2_desc_reg[D_MATCH_KIND+:`PTR_MK_W];
  wire [SLOT_W-1:0] x2_expected = x2_desc_reg[D_EXPECTED+:SLOT_W];

  // X2 entry fields
  wire [WORD_W-1:0] x2_state = x2_entry_reg[W_STATE*WORD_W+:WORD_W];
  wire [SESSION_W-1:0] x2_owner = x2_state[ACCOUNT_LSB+:SESSION_W];
  wire [AGE_PTR_W-1:0] x2_age_index = x2_entry_reg[W_INSTRUMENT*WORD_W+AGE_INDEX_LSB+:AGE_PTR_W];
  wire x2_scrub = x2_corrected_reg && x2_candidate_reg && (x2_poison_reg == {WORDS{1'b0}});

  wire [ENTRY_BITS-1:0] next_entry;
  wire write;
  wire [SLOT_W-1:0] write_slot;
  wire insert;
  wire delete;
  wire release_slot;
  wire take_slot;
  wire push_age;
  wire mark_age;
  wire gc_mark;

  // Apply the op to the entry
  ptr_ord_update #(
      .SESSION_W(SESSION_W),
      .INSTR_W(INSTR_W),
      .SLOT_W(SLOT_W),
      .AGE_PTR_W(AGE_PTR_W)
  ) u_update (
      .op(x2_op),
      .entry(x2_entry_reg),
      .target(x2_target_reg),
      .scrub(x2_scrub),
      .order_accept(commit_valid && commit_accept && x2_ok_reg),
      .order_kind(x2_order_kind),
      .session(x2_session),
      .account(x2_account),
      .clord(x2_clord),
      .instrument(x2_instrument),
      .side(x2_side),
      .price(x2_price),
      .quantity(x2_quantity),
      .supply_slot(supply_slot),
      .applied(x2_applied_reg),
      .match_kind(x2_match_kind),
      .host_match(x2_host_match_reg),
      .clear_live(x2_way_live_reg),
      .state_ok(x2_state_ok_reg),
      .age_ok(x2_age_ok_reg),
      .walk_live(x2_walk_live_reg),
      .walk_idle(x2_walk_idle_reg),
      .scope_hit(scope_hit),
      .mark_room(mark_room),
      .expire_index(x2_expected),
      .age_push_ok(age_push_ok),
      .age_push_index(age_push_index),
      .next_entry(next_entry),
      .write(write),
      .write_slot(write_slot),
      .insert(insert),
      .delete(delete),
      .release_slot(release_slot),
      .take_slot(take_slot),
      .push_age(push_age),
      .mark_age(mark_age),
      .gc_mark(gc_mark),
      .walk_open(walk_open)
  );

  // Keep the results of the two ops ahead
  always @(posedge clk) begin
    if (!rst_n) begin
      fa_we_reg <= 1'b0;
      fb_we_reg <= 1'b0;
    end else if (read_cycle) begin
      fa_we_reg <= x2_active && write;
      fb_we_reg <= fa_we_reg;
    end
  end

  always @(posedge clk) begin
    if (read_cycle) begin
      fa_insert_reg <= insert;
      fa_slot_reg   <= write_slot;
      fa_entry_reg  <= next_entry;
      fb_insert_reg <= fa_insert_reg;
      fb_slot_reg   <= fa_slot_reg;
      fb_entry_reg  <= fa_entry_reg;
    end
  end

  // X2 results
  assign commit_record_valid = x2_active && (x2_record != RECORD_NONE);
  assign commit_record = x2_record;
  assign commit_insert = x2_active && insert;
  assign commit_delete = x2_active && delete;
  assign alloc = x2_active && take_slot;
  assign free_valid = x2_active && (delete || release_slot);
  assign free_slot = x2_target_reg;
  assign age_push_valid = x2_active && push_age;
  assign age_push_account = (x2_op == OP_ORDER) ? x2_account : x2_owner;
  assign age_push_slot = write_slot;
  assign age_mark_valid = x2_active && mark_age;
  assign age_mark_index = x2_age_index;
  assign age_mark_slot = x2_target_reg;
  assign walk_done = x2_active && (x2_op == OP_WALK);
  assign walk_poison = x2_walk_poison_reg;
  assign walk_session = x2_state[SESSION_LSB+:SESSION_W];
  assign walk_account = x2_owner;
  assign host_done = x2_active && ((x2_op == OP_HOST_READ) || (x2_op == OP_HOST_CHECK) || (x2_op == OP_HOST_DELETE) ||
      (x2_op == OP_HOST_CLEAR));
  assign host_deleted = delete;
  assign host_poison = (x2_poison_reg != {WORDS{1'b0}});
  assign host_poison_key = x2_poison_reg[W_STATE] || x2_poison_reg[W_CLORD];
  assign host_way_poison = x2_way_poison_reg;
  assign host_entry = x2_entry_reg;

  // Report match results, generated cancels and errors
  ptr_ord_report #(
      .NUM_ORDERS(NUM_ORDERS),
      .SESSION_W (SESSION_W),
      .INSTR_W   (INSTR_W)
  ) u_report (
      .clk(clk),
      .rst_n(rst_n),
      .match_valid(x1_active && (e_op == OP_MATCH)),
      .match_found(found),
      .match_applied(applied),
      .match_error(lookup_error),
      .match_entry(merged),
      .mark_valid(x2_active && gc_mark),
      .mark_entry(x2_entry_reg),
      .mark_scope(scope_code),
      .event_valid(x2_active && x2_candidate_reg),
      .event_poison(x2_poison_reg != {WORDS{1'b0}}),
      .event_corrected(x2_corrected_reg),
      .event_words(x2_corrected_words_reg),
      .event_owner_known(!x2_poison_reg[W_STATE] && x2_state[VALID_BIT]),
      .event_order(x2_op == OP_ORDER),
      .event_account(x2_account),
      .event_owner(x2_owner),
      .event_slot(x2_target_reg),
      .event_lost(x2_active && x2_way_lost_reg),
      .event_index(x2_expected),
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
      .fault(fault)
  );

endmodule
