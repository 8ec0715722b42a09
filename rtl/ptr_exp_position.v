// Position table pipeline

`include "ptr_defs.vh"

module ptr_exp_position #(
    parameter NUM_SESSIONS = 1024,
    parameter NUM_INSTRUMENTS = 16384,
    parameter SESSION_W = $clog2(NUM_SESSIONS),
    parameter INSTR_W = $clog2(NUM_INSTRUMENTS)
) (
    input wire clk,
    input wire rst_n,
    // Op issue, read cycles only
    input wire issue_valid,
    input wire issue_order,
    input wire [`PTR_OPK_W-1:0] issue_order_kind,
    input wire issue_increase,
    input wire issue_release,
    input wire issue_host,
    input wire [`PTR_HOP_W-1:0] issue_host_op,
    input wire issue_scrub,
    input wire [SESSION_W-1:0] issue_account,
    input wire [INSTR_W-1:0] issue_instrument,
    input wire issue_side,
    input wire [`PTR_BIG_W-1:0] issue_amount,
    input wire [`PTR_BIG_W-1:0] issue_position_thr,
    // Host data, held from the request until the response
    input wire [3*`PTR_BIG_W-1:0] issue_host_data,
    // Order commit at X2
    input wire commit_valid,
    input wire commit_accept,
    // Checks at X1
    output wire check_position_ok,
    output wire check_full,
    output wire check_error,
    // Host response
    output wire host_rsp_valid,
    output wire [`PTR_HST_W-1:0] host_rsp_status,
    output wire [`PTR_HOST_DATA_W-1:0] host_rsp_data,
    // Snapshot tracker
    input wire tracker_cancel,
    output wire snapshot_start,
    // Fault events
    output wire [`PTR_FAULT_W-1:0] fault_ecc,
    output wire [`PTR_FAULT_W-1:0] fault_full,
    output wire init_done
);

  // Table shape
  localparam SET_W = INSTR_W - 3;
  localparam SETS = NUM_INSTRUMENTS / 8;
  localparam BANKS = 2;
  localparam WAYS = 4;
  localparam ALL_WAYS = BANKS * WAYS;
  localparam WAY_WORDS = 7;
  localparam RAM_W = WAYS * WAY_WORDS * `PTR_CODE_W;
  localparam CHECK_W = `PTR_CODE_W - `PTR_WORD_W;
  localparam [31:0] LAST_SET_VALUE = SETS - 1;
  localparam [SET_W-1:0] LAST_SET = LAST_SET_VALUE[SET_W-1:0];

  // Way layout in the pipeline: key word, net, open buy, open sell, poison
  localparam KEY_W = `PTR_WORD_W;
  localparam FIELD_W = 64;
  localparam FIELDS = 3;
  localparam FIELDS_W = FIELDS * FIELD_W;
  localparam WAY_W = KEY_W + FIELDS_W + 1;
  localparam POISON_BIT = WAY_W - 1;

  // Key word: account in 15:0, instrument in 29:16, valid in 31
  localparam KEY_INSTR_W = 14;
  localparam KEY_MATCH_W = `PTR_ACCOUNT_W + KEY_INSTR_W;
  localparam KEY_VALID_BIT = 31;
  localparam KEY_UNKNOWN_BIT = 30;

  // Data words of one way, still encoded
  localparam DATA_WORDS = WAY_WORDS - 1;
  localparam DATA_CODE_W = DATA_WORDS * `PTR_CODE_W;
  localparam WAY_CODE_W = WAY_WORDS * `PTR_CODE_W;

  // Scrub walk: the four ways of bank 0, then of bank 1, at each set
  localparam STEP_W = 3;

  // An unknown-key marker holds the valid and unknown bits, with stored
  // poison and zero data words, so it is occupied and never hits.
  localparam [KEY_W-1:0] MARKER_KEY = 32'hC000_0000;

  // Field selects: net, open buy, open sell
  localparam FIELD_SEL_W = 2;
  localparam [FIELD_SEL_W-1:0] FIELD_NET = 2'd0;
  localparam [FIELD_SEL_W-1:0] FIELD_OPEN_BUY = 2'd1;
  localparam [FIELD_SEL_W-1:0] FIELD_OPEN_SELL = 2'd2;

  localparam ACC_W = 67;
  localparam SUM_W = 68;
  localparam CHECK_SUM_W = 67;

  // Set hash inputs: instrument bits above the set index, then account
  localparam MIX_W = (INSTR_W - SET_W) + SESSION_W;
  localparam [63:0] HASH_MULTIPLIER = 64'h9E37_79B9_7F4A_7C15;

  // Stored poison: the key word of the way is written with every check bit
  // inverted. No one- or two-bit error gives that weight-seven syndrome, and
  // the key data stays readable.
  localparam [CHECK_W-1:0] POISON_SYNDROME = {CHECK_W{1'b1}};

  // Pick the hash mask of one input bit
  // The mask is the top SET_W bits of (64 * bank + bit + 1) times the 64-bit
  // golden-ratio constant. Bank 0 XORs the masks onto the low instrument
  // bits and bank 1 onto the same bits reversed, so each hash spreads the
  // instruments of one account evenly over the sets.
  function [SET_W-1:0] hash_mask;
    input integer bank_index;
    input integer bit_index;
    reg [31:0] seed;
    // Only the top SET_W bits of the product are kept.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [63:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      seed = bank_index * 64 + bit_index + 1;
      product = {32'd0, seed} * HASH_MULTIPLIER;
      hash_mask = product[63:64-SET_W];
    end
  endfunction

  // Saturate a signed sum to an unsigned 64-bit field
  function [FIELD_W-1:0] clamp_unsigned;
    input [SUM_W-1:0] value;
    begin
      if (value[SUM_W-1]) begin
        clamp_unsigned = {FIELD_W{1'b0}};
      end else if (|value[SUM_W-2:FIELD_W]) begin
        clamp_unsigned = {FIELD_W{1'b1}};
      end else begin
        clamp_unsigned = value[FIELD_W-1:0];
      end
    end
  endfunction

  // Saturate a signed sum to a signed 64-bit field
  function [FIELD_W-1:0] clamp_signed;
    input [SUM_W-1:0] value;
    begin
      if (value[SUM_W-1] && !(&value[SUM_W-2:FIELD_W-1])) begin
        clamp_signed = {1'b1, {(FIELD_W - 1) {1'b0}}};
      end else if (!value[SUM_W-1] && (|value[SUM_W-2:FIELD_W-1])) begin
        clamp_signed = {1'b0, {(FIELD_W - 1) {1'b1}}};
      end else begin
        clamp_signed = value[FIELD_W-1:0];
      end
    end
  endfunction

  // Saturate a signed sum to the tracker width
  function [ACC_W-1:0] clamp_tracker;
    input [SUM_W-1:0] value;
    begin
      if (value[SUM_W-1] != value[ACC_W-1]) begin
        clamp_tracker = {value[SUM_W-1], {(ACC_W - 1) {!value[SUM_W-1]}}};
      end else begin
        clamp_tracker = value[ACC_W-1:0];
      end
    end
  endfunction

  // Build the key word of a way
  function [KEY_W-1:0] key_word;
    input valid;
    input [SESSION_W-1:0] account;
    input [INSTR_W-1:0] instrument;
    begin
      key_word = {KEY_W{1'b0}};
      key_word[KEY_VALID_BIT] = valid;
      key_word[SESSION_W-1:0] = account;
      key_word[`PTR_ACCOUNT_W+:INSTR_W] = instrument;
    end
  endfunction

  // Count the set bits of a way mask
  function [3:0] count_ways;
    input [7:0] mask;
    integer index;
    begin
      count_ways = 4'd0;
      for (index = 0; index < 8; index = index + 1) begin
        count_ways = count_ways + {3'd0, mask[index]};
      end
    end
  endfunction

  // Pipeline stage valids, one per cycle after issue
  reg s1_valid_reg;
  reg s2_valid_reg;
  reg s3_valid_reg;
  reg s4_valid_reg;
  reg s5_valid_reg;

  // Op fields from issue to merge
  reg re_keyed_reg;
  reg re_order_reg;
  reg [`PTR_OPK_W-1:0] re_kind_reg;
  reg re_increase_reg;
  reg re_release_reg;
  reg re_host_reg;
  reg [`PTR_HOP_W-1:0] re_host_op_reg;
  reg [SESSION_W-1:0] re_account_reg;
  reg [INSTR_W-1:0] re_instrument_reg;
  reg re_side_reg;
  reg [FIELD_W-1:0] re_amount_reg;
  reg [FIELD_W-1:0] re_thr_reg;
  reg [BANKS*SET_W-1:0] re_set_reg;
  reg [STEP_W-1:0] re_step_reg;

  // Forwarding matches
  reg [BANKS-1:0] forward_x2_reg;
  reg [BANKS-1:0] forward_write_reg;

  // Lookup result and op fields at X1 and X2
  reg x_reserve_reg;
  reg x_increase_reg;
  reg x_release_reg;
  reg x_host_reg;
  reg [`PTR_HOP_W-1:0] x_host_op_reg;
  reg [SESSION_W-1:0] x_account_reg;
  reg [INSTR_W-1:0] x_instrument_reg;
  reg x_side_reg;
  reg [ACC_W-1:0] x_delta_reg;
  reg [FIELD_W-1:0] x_thr_reg;
  reg [BANKS*SET_W-1:0] x_set_reg;
  reg [ALL_WAYS-1:0] x_target_way_reg;
  reg [ALL_WAYS-1:0] x_mark_reg;
  reg x_found_reg;
  reg x_full_reg;
  reg x_room_reg;
  reg x_blocked_reg;
  reg x_dirty_reg;
  reg [KEY_W-1:0] x_key_reg;
  reg [FIELDS_W-1:0] x_target_reg;
  reg x_target_poison_reg;

  // Speculative results from X1
  reg [FIELDS_W-1:0] n_fields_reg;
  reg [ACC_W-1:0] n_tracker_sum_reg;
  reg n_restore_ok_reg;
  reg n_tracked_reg;

  // Write-back way, held as the forwarding record of the op
  reg [BANKS*SET_W-1:0] w_set_reg;
  reg [WAY_W-1:0] w_new_reg;
  reg [ALL_WAYS-1:0] w_apply_reg;
  reg [ALL_WAYS-1:0] w_mark_reg;

  // Snapshot tracker
  reg tracker_active_reg;
  reg [SESSION_W-1:0] tracker_account_reg;
  reg [INSTR_W-1:0] tracker_instrument_reg;
  reg [FIELDS*ACC_W-1:0] tracker_acc_reg;

  // Init sweep, scrub walk, host response and faults
  reg init_done_reg;
  reg [SET_W-1:0] init_index_reg;
  reg [SET_W-1:0] scrub_index_reg;
  reg [STEP_W-1:0] scrub_step_reg;
  reg host_rsp_valid_reg;
  reg [`PTR_HST_W-1:0] host_rsp_status_reg;
  reg [FIELDS_W-1:0] host_rsp_data_reg;
  reg [`PTR_FAULT_W-1:0] fault_ecc_reg;
  reg [`PTR_FAULT_W-1:0] fault_full_reg;

  wire [MIX_W-1:0] mix_input;
  wire [BANKS*SET_W-1:0] issue_set;
  wire ram_read;
  wire [ALL_WAYS-1:0] ram_en;
  wire [ALL_WAYS-1:0] ram_we;
  wire [BANKS*RAM_W-1:0] ram_rdata;
  wire [BANKS*RAM_W-1:0] ram_wdata;
  wire [WAY_CODE_W-1:0] write_code;
  wire [`PTR_CODE_W-1:0] marker_code;
  wire [WAY_CODE_W-1:0] marker_way;
  wire [WAY_W-1:0] write_way;

  wire [KEY_MATCH_W-1:0] lookup_key;
  wire [ALL_WAYS-1:0] key_match;
  wire [ALL_WAYS-1:0] key_occupied;
  wire [ALL_WAYS-1:0] key_unknown;
  wire [ALL_WAYS-1:0] key_bad;
  wire [ALL_WAYS-1:0] key_single;
  wire [ALL_WAYS-1:0] data_select;
  wire data_marked;
  wire [KEY_W-1:0] data_key;
  wire [DATA_CODE_W-1:0] data_code;

  wire [FIELDS_W-1:0] data_fields;
  wire [DATA_WORDS-1:0] data_single;
  wire [DATA_WORDS-1:0] data_double;

  wire [ALL_WAYS-1:0] x2_bank_ways;
  wire [ALL_WAYS-1:0] write_bank_ways;
  wire held_match;
  wire held_occupied;
  wire merged_host_write;
  wire select_bad;
  wire select_owned;
  wire merged_reserve;
  wire merged_negative;
  wire [ACC_W-1:0] merged_delta;

  // Merge results for both outcomes of the commit at X2
  wire [2*ALL_WAYS-1:0] outcome_forward_marked;
  wire [2*ALL_WAYS-1:0] outcome_from_sram;
  wire [2*ALL_WAYS-1:0] outcome_way_hit;
  wire [2*ALL_WAYS-1:0] outcome_way_occupied;
  wire [2*ALL_WAYS-1:0] outcome_way_unknown;
  wire [2*ALL_WAYS-1:0] outcome_target_way;
  wire [2*ALL_WAYS-1:0] outcome_mark_way;
  wire [1:0] outcome_data_used;
  wire [1:0] outcome_found;
  wire [1:0] outcome_full;
  wire [1:0] outcome_blocked;
  wire [1:0] outcome_room;
  wire [1:0] outcome_dirty;
  wire [2*FIELDS_W-1:0] outcome_target;
  wire [1:0] outcome_target_poison;
  wire [2*`PTR_FAULT_W-1:0] outcome_ecc;

  // Merge results of the outcome taken
  // Only the bound checker reads the merged way states, so they are kept as
  // named nets and left out of lint's unused check.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ALL_WAYS-1:0] forward_marked;
  wire [ALL_WAYS-1:0] from_sram;
  wire [ALL_WAYS-1:0] way_hit;
  wire [ALL_WAYS-1:0] way_occupied;
  wire [ALL_WAYS-1:0] way_unknown;
  wire data_used;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ALL_WAYS-1:0] target_way;
  wire [ALL_WAYS-1:0] mark_way;
  wire lookup_found;
  wire lookup_full;
  wire lookup_blocked;
  wire lookup_room;
  wire lookup_dirty;
  wire [FIELDS_W-1:0] lookup_target;
  wire lookup_target_poison;
  wire [`PTR_FAULT_W-1:0] ecc_event;

  wire x_host_write;
  wire x_host_restore;
  wire x_host_read;
  wire x_host_snapshot;
  wire x_replace;
  wire x_changes;
  wire [FIELD_SEL_W-1:0] x_field;
  wire position_ok;
  wire [FIELDS_W-1:0] new_fields;
  wire [ACC_W-1:0] tracker_field;
  wire [ACC_W-1:0] tracker_sum;
  wire restore_ok;
  wire tracked;

  wire commit_taken;
  wire slot_ok;
  wire apply_fixed;
  wire apply_order;
  wire apply;
  wire write_target;
  wire new_poison;
  wire new_keep;
  wire [WAY_W-1:0] applied_way;
  wire [WAY_W-1:0] read_way;
  wire [WAY_W-1:0] new_way;

  genvar bank;
  genvar way;
  genvar word;
  genvar hash_bit;
  genvar outcome;

  // Hash the key into one set per bank
  assign mix_input = {issue_account, issue_instrument[INSTR_W-1:SET_W]};

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_hash
      wire [SET_W-1:0] low;
      wire [(MIX_W+1)*SET_W-1:0] chain;

      for (hash_bit = 0; hash_bit < SET_W; hash_bit = hash_bit + 1) begin : g_low
        if (bank == 0) begin : g_straight
          assign low[hash_bit] = issue_instrument[hash_bit];
        end else begin : g_reversed
          assign low[hash_bit] = issue_instrument[SET_W-1-hash_bit];
        end
      end

      assign chain[SET_W-1:0] = low;

      for (hash_bit = 0; hash_bit < MIX_W; hash_bit = hash_bit + 1) begin : g_mix
        localparam [SET_W-1:0] MASK = hash_mask(bank, hash_bit);

        assign chain[(hash_bit+1)*SET_W+:SET_W] =
            chain[hash_bit*SET_W+:SET_W] ^ (mix_input[hash_bit] ? MASK : {SET_W{1'b0}});
      end

      assign issue_set[bank*SET_W+:SET_W] = issue_scrub ? scrub_index_reg : chain[MIX_W*SET_W+:SET_W];
    end
  endgenerate

  // Read every way in issue cycles, write the chosen and marked ways in write cycles
  assign ram_read = !init_done_reg || issue_valid;
  assign ram_we = {ALL_WAYS{!init_done_reg}} | ({ALL_WAYS{s5_valid_reg}} & (w_apply_reg | w_mark_reg));
  assign ram_en = {ALL_WAYS{ram_read}} | ram_we;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [SET_W-1:0] ram_addr;

      assign ram_addr = !init_done_reg ? init_index_reg :
          (s5_valid_reg ? w_set_reg[bank*SET_W+:SET_W] : issue_set[bank*SET_W+:SET_W]);

      ptr_ram_ways #(
          .DEPTH(SETS),
          .WAYS(WAYS),
          .WAY_WIDTH(WAY_WORDS * `PTR_CODE_W)
      ) u_ram (
          .clk(clk),
          .en(ram_en[bank*WAYS+:WAYS]),
          .we(ram_we[bank*WAYS+:WAYS]),
          .addr(ram_addr),
          .wdata(ram_wdata[bank*RAM_W+:RAM_W]),
          .rdata(ram_rdata[bank*RAM_W+:RAM_W])
      );
    end
  endgenerate

  // Encode the written way once
  // The sweep clears the way, and zero data encodes as the zero code word.
  assign write_way = init_done_reg ? w_new_reg : {WAY_W{1'b0}};

  generate
    for (word = 0; word < WAY_WORDS; word = word + 1) begin : g_encode
      wire [`PTR_CODE_W-1:0] code;
      wire [CHECK_W-1:0] mark;

      ptr_secded_enc u_enc (
          .data(write_way[word*`PTR_WORD_W+:`PTR_WORD_W]),
          .code(code)
      );

      if (word == 0) begin : g_mark
        assign mark = write_way[POISON_BIT] ? POISON_SYNDROME : {CHECK_W{1'b0}};
      end else begin : g_plain
        assign mark = {CHECK_W{1'b0}};
      end

      assign write_code[word*`PTR_CODE_W+:`PTR_CODE_W] = {
        code[`PTR_CODE_W-1:`PTR_WORD_W] ^ mark, code[`PTR_WORD_W-1:0]
      };
    end
  endgenerate

  // Build the marker way
  ptr_secded_enc u_marker_enc (
      .data(MARKER_KEY),
      .code(marker_code)
  );

  assign marker_way = {
    {DATA_CODE_W{1'b0}}, marker_code[`PTR_CODE_W-1:`PTR_WORD_W] ^ POISON_SYNDROME, marker_code[`PTR_WORD_W-1:0]
  };

  // Form the key that the op looks up
  assign lookup_key = {
    {(KEY_INSTR_W - INSTR_W) {1'b0}},
    re_instrument_reg,
    {(`PTR_ACCOUNT_W - SESSION_W) {1'b0}},
    re_account_reg
  };

  // Write the chosen way, the marker or the sweep
  generate
    for (way = 0; way < ALL_WAYS; way = way + 1) begin : g_way
      assign ram_wdata[way*WAY_CODE_W+:WAY_CODE_W] = (init_done_reg && w_mark_reg[way]) ? marker_way : write_code;
    end
  endgenerate

  // Read the key words of both sets
  ptr_exp_position_keys #(
      .ALL_WAYS(ALL_WAYS),
      .WAY_WORDS(WAY_WORDS),
      .KEY_MATCH_W(KEY_MATCH_W),
      .STEP_W(STEP_W)
  ) u_keys (
      .clk(clk),
      .ram_rdata(ram_rdata),
      .keyed(re_keyed_reg),
      .lookup_key(lookup_key),
      .step(re_step_reg),
      .key_match(key_match),
      .key_occupied(key_occupied),
      .key_unknown(key_unknown),
      .key_bad(key_bad),
      .key_single(key_single),
      .data_select(data_select),
      .data_marked(data_marked),
      .data_key(data_key),
      .data_code(data_code)
  );

  // Advance stage valids
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
      s5_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue_valid;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
      s5_valid_reg <= s4_valid_reg;
    end
  end

  // Capture the issued op
  always @(posedge clk) begin
    if (issue_valid) begin
      re_keyed_reg <= !issue_scrub;
      re_order_reg <= issue_order;
      re_kind_reg <= issue_order_kind;
      re_increase_reg <= issue_increase;
      re_release_reg <= issue_release;
      re_host_reg <= issue_host;
      re_host_op_reg <= issue_host_op;
      re_account_reg <= issue_account;
      re_instrument_reg <= issue_instrument;
      re_side_reg <= issue_side;
      re_amount_reg <= issue_amount;
      re_thr_reg <= issue_position_thr;
      re_set_reg <= issue_set;
      re_step_reg <= scrub_step_reg;
    end
  end

  // Register the forwarding matches
  // The write match also needs an op in its read-data cycle, so it stays low
  // through reset and the init sweep, whatever the stage 5 valid holds.
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_forward
      always @(posedge clk) begin
        if (s1_valid_reg) begin
          forward_x2_reg[bank] <= s3_valid_reg &&
              (x_set_reg[bank*SET_W+:SET_W] == re_set_reg[bank*SET_W+:SET_W]);
          forward_write_reg[bank] <= s5_valid_reg &&
              (w_set_reg[bank*SET_W+:SET_W] == re_set_reg[bank*SET_W+:SET_W]);
        end
      end
    end
  endgenerate

  // Decode the data way
  generate
    for (word = 0; word < DATA_WORDS; word = word + 1) begin : g_data
      ptr_secded_dec u_dec (
          .code(data_code[word*`PTR_CODE_W+:`PTR_CODE_W]),
          .data(data_fields[word*`PTR_WORD_W+:`PTR_WORD_W]),
          .single_error(data_single[word]),
          .double_error(data_double[word])
      );
    end
  endgenerate

  // Split the merge on the order commit at X2
  // The accept of the op at X2 arrives late in the cycle, so the merge of
  // the op two cycles younger is built for both outcomes of that commit, and
  // the accept picks one just ahead of the registers.
  assign commit_taken = commit_valid && commit_accept;
  assign slot_ok = x_room_reg;
  assign apply_fixed = (slot_ok && (x_increase_reg || x_host_write)) ||
      (x_found_reg && (x_release_reg || (x_host_restore && n_restore_ok_reg)));
  assign apply_order = slot_ok && x_reserve_reg;

  // Form the way the op at X2 writes, applied or as read
  // A way is kept while it holds a quantity, is poisoned or is tracked.
  assign new_poison = x_target_poison_reg && !x_replace;
  assign new_keep = (|n_fields_reg) || new_poison || (n_tracked_reg && !x_host_restore);
  assign applied_way = {new_poison, n_fields_reg, key_word(new_keep, x_account_reg, x_instrument_reg)};
  assign read_way = {x_target_poison_reg, x_target_reg, x_key_reg};

  // Find the ways that the two ops ahead write or mark after the read
  // The op at X2 writes after this op's read, and the op four cycles older
  // has just written. Its record is still held in the write-back register.
  assign x2_bank_ways = {{WAYS{forward_x2_reg[1]}}, {WAYS{forward_x2_reg[0]}}};
  assign write_bank_ways = {{WAYS{forward_write_reg[1]}}, {WAYS{forward_write_reg[0]}}};

  // Match the way held from the last write
  assign held_match = w_new_reg[KEY_VALID_BIT] && !w_new_reg[KEY_UNKNOWN_BIT] &&
      (w_new_reg[KEY_MATCH_W-1:0] == lookup_key);
  assign held_occupied = w_new_reg[KEY_VALID_BIT] || w_new_reg[POISON_BIT];

  // Classify the key of the data way
  assign select_bad = |(data_select & key_bad);
  assign select_owned = data_key[KEY_VALID_BIT] && !(|(data_select & key_unknown));
  assign merged_host_write = re_host_reg && (re_host_op_reg == `PTR_HOP_WRITE);

  generate
    for (outcome = 0; outcome < 2; outcome = outcome + 1) begin : g_outcome
      wire outcome_apply;
      wire outcome_write;
      wire [WAY_W-1:0] outcome_way;
      wire [ALL_WAYS-1:0] forward_new;
      wire [ALL_WAYS-1:0] forward_new_mark;
      wire [ALL_WAYS-1:0] forward_written;
      wire [ALL_WAYS-1:0] forward_written_mark;
      wire [ALL_WAYS-1:0] marked;
      wire [ALL_WAYS-1:0] unchanged;
      wire new_match;
      wire new_occupied;
      wire [ALL_WAYS-1:0] hit;
      wire [ALL_WAYS-1:0] occupied;
      wire [ALL_WAYS-1:0] unknown;
      wire [ALL_WAYS-1:0] hit_first;
      wire [ALL_WAYS-1:0] unknown_first;
      wire [2:0] load_low;
      wire [2:0] load_high;
      wire [WAYS-1:0] free_low;
      wire [WAYS-1:0] free_high;
      wire [ALL_WAYS-1:0] alloc_way;
      wire found;
      wire full;
      wire blocked;
      wire take_unknown;
      wire [ALL_WAYS-1:0] target;
      wire used;
      wire report_data;
      wire [ALL_WAYS-1:0] bad;
      wire [ALL_WAYS-1:0] bad_first;
      wire [ALL_WAYS-1:0] single;
      wire [ALL_WAYS-1:0] single_first;
      wire single_used;
      wire single_counted;
      wire [3:0] single_keys;
      wire [3:0] single_data;

      // Form the record of the op at X2 for this outcome
      if (outcome == 0) begin : g_refused
        assign outcome_apply = apply_fixed;
      end else begin : g_taken
        assign outcome_apply = apply_fixed || apply_order;
      end

      assign outcome_write = outcome_apply || x_dirty_reg;
      assign outcome_way = outcome_apply ? applied_way : read_way;

      // Sort the ways by their source
      assign forward_new = x2_bank_ways & x_target_way_reg & {ALL_WAYS{outcome_write}};
      assign forward_new_mark = x2_bank_ways & x_mark_reg & ~forward_new;
      assign forward_written = write_bank_ways & w_apply_reg & ~(forward_new | forward_new_mark);
      assign forward_written_mark = write_bank_ways & w_mark_reg & ~(forward_new | forward_new_mark);
      assign marked = forward_new_mark | forward_written_mark;
      assign unchanged = ~(forward_new | forward_written | marked);

      // Match the forwarded way of the op at X2
      assign new_match = outcome_way[KEY_VALID_BIT] && !outcome_way[KEY_UNKNOWN_BIT] &&
          (outcome_way[KEY_MATCH_W-1:0] == lookup_key);
      assign new_occupied = outcome_way[KEY_VALID_BIT] || outcome_way[POISON_BIT];

      // Merge the match, occupancy and unknown key of every way
      // A marked way may hold any key, so it never hits and stays occupied.
      for (way = 0; way < ALL_WAYS; way = way + 1) begin : g_merge
        assign hit[way] = re_keyed_reg && (forward_new[way] ? new_match :
            (forward_written[way] ? held_match : (!marked[way] && key_match[way])));
        assign occupied[way] = forward_new[way] ? new_occupied :
            (forward_written[way] ? held_occupied : (marked[way] || key_occupied[way]));
        assign unknown[way] = forward_new[way] ? outcome_way[KEY_UNKNOWN_BIT] :
            (forward_written[way] ? w_new_reg[KEY_UNKNOWN_BIT] : (marked[way] || key_unknown[way]));
      end

      // Choose the less loaded set for a new key, bank 0 on a tie
      assign hit_first = hit & (~hit + 1'b1);
      assign unknown_first = unknown & (~unknown + 1'b1);
      assign load_low = {2'b00, occupied[0]} + {2'b00, occupied[1]} + {2'b00, occupied[2]} +
          {2'b00, occupied[3]};
      assign load_high = {2'b00, occupied[4]} + {2'b00, occupied[5]} + {2'b00, occupied[6]} +
          {2'b00, occupied[7]};
      assign free_low = ~occupied[WAYS-1:0] & (occupied[WAYS-1:0] + 1'b1);
      assign free_high = ~occupied[ALL_WAYS-1:WAYS] & (occupied[ALL_WAYS-1:WAYS] + 1'b1);
      assign alloc_way = (load_high < load_low) ? {free_high, {WAYS{1'b0}}} : {{WAYS{1'b0}}, free_low};
      assign found = |hit;
      assign full = &occupied;

      // Fail closed beside an unknown key
      // A key not found may be in a way whose key can't be read, so nothing
      // is allocated. A host write takes that way instead, to clear the
      // marker.
      assign blocked = !found && (|unknown);
      assign take_unknown = merged_host_write && blocked;
      assign target = !re_keyed_reg ? data_select : (found ? hit_first : (take_unknown ? unknown_first : alloc_way));

      // Select the fields of the target way, zero for a new key
      // A key found in a way that no op ahead writes was found by the read,
      // so the data way read is the hit way.
      assign used = |(data_select & target & unchanged);
      assign outcome_target[outcome*FIELDS_W+:FIELDS_W] = (|(target & forward_new)) ? outcome_way[KEY_W+:FIELDS_W] :
          ((|(target & forward_written)) ? w_new_reg[KEY_W+:FIELDS_W] :
          (used ? data_fields : {FIELDS_W{1'b0}}));
      assign outcome_target_poison[outcome] = (|(target & forward_new)) ? outcome_way[POISON_BIT] :
          ((|(target & forward_written)) ? w_new_reg[POISON_BIT] :
          (used && (data_marked || select_bad || (select_owned && (|data_double)))));
      assign outcome_dirty[outcome] = used && !select_bad &&
          ((|(data_select & key_single)) || (|data_single) || (|data_double));

      // Report one uncorrectable word per op, the data way first
      // Only a reported key word is marked. Any other bad key word keeps
      // failing ops closed until a later op or scrub reports it.
      assign report_data = used && !select_bad && (|data_double);
      assign bad = key_bad & unchanged & (re_keyed_reg ? {ALL_WAYS{1'b1}} : data_select);
      assign bad_first = bad & (~bad + 1'b1);

      // Count the corrected words the op uses
      assign single = key_single & unchanged & (re_keyed_reg ? {ALL_WAYS{1'b1}} : data_select);
      assign single_first = single & (~single + 1'b1);
      assign single_used = used && !select_bad;
      assign single_counted = single_used && (|data_single);
      assign single_keys = count_ways(single);
      assign single_data = single_used ? count_ways({2'b00, data_single}) : 4'd0;

      // Name the reported entry
      // A way that names no owner (free, marked or with an unreadable key)
      // is named by its place instead: bank, set and way, in the same number
      // of bits as an instrument.
      reg [ALL_WAYS-1:0] report_way;
      reg report_global;
      reg report_owned;
      reg [`PTR_FAULT_ENTRY_W-1:0] report_entry;
      reg [`PTR_FAULT_W-1:0] report_event;
      integer report_index;

      always @(*) begin
        if (report_data) begin
          report_way   = data_select;
          report_owned = select_owned;
        end else if (|bad) begin
          report_way   = bad_first;
          report_owned = 1'b0;
        end else if (single_counted || (|(single & data_select))) begin
          report_way   = data_select;
          report_owned = select_owned;
        end else begin
          report_way   = single_first;
          report_owned = 1'b0;
        end
        report_global = (report_data || (|bad)) && !report_owned;
        report_entry = {
          {(`PTR_FAULT_ENTRY_W - INSTR_W) {1'b0}}, data_key[`PTR_ACCOUNT_W+:INSTR_W]
        };
        for (report_index = 0; report_index < ALL_WAYS; report_index = report_index + 1) begin
          if (report_way[report_index] && !report_owned) begin
            report_entry = {
              {(`PTR_FAULT_ENTRY_W - SET_W - 3) {1'b0}},
              report_index[2],
              re_set_reg[report_index[2]*SET_W+:SET_W],
              report_index[1:0]
            };
          end
        end

        report_event = {`PTR_FAULT_W{1'b0}};
        if (s2_valid_reg && (report_data || (|bad) || (|single) || single_counted)) begin
          report_event[`PTR_FAULT_VALID]   = 1'b1;
          report_event[`PTR_FAULT_GLOBAL]  = report_global;
          report_event[`PTR_FAULT_WORDS]   = {{(`PTR_FAULT_WORDS_W - 4) {1'b0}}, single_keys + single_data};
          report_event[`PTR_FAULT_CAUSE]   = (report_data || (|bad)) ? `PTR_CAUSE_ECC_DOUBLE : `PTR_CAUSE_ECC_SINGLE;
          report_event[`PTR_FAULT_TABLE]   = `PTR_TBL_POSITION;
          report_event[`PTR_FAULT_ACCOUNT] = report_owned ? data_key[`PTR_ACCOUNT_W-1:0] : {`PTR_ACCOUNT_W{1'b0}};
          report_event[`PTR_FAULT_ENTRY]   = report_entry;
        end
      end

      // Pack the results of this outcome
      assign outcome_forward_marked[outcome*ALL_WAYS+:ALL_WAYS] = marked;
      assign outcome_from_sram[outcome*ALL_WAYS+:ALL_WAYS] = unchanged;
      assign outcome_way_hit[outcome*ALL_WAYS+:ALL_WAYS] = hit;
      assign outcome_way_occupied[outcome*ALL_WAYS+:ALL_WAYS] = occupied;
      assign outcome_way_unknown[outcome*ALL_WAYS+:ALL_WAYS] = unknown;
      assign outcome_target_way[outcome*ALL_WAYS+:ALL_WAYS] = target;
      assign outcome_mark_way[outcome*ALL_WAYS+:ALL_WAYS] = report_data ? {ALL_WAYS{1'b0}} : bad_first;
      assign outcome_data_used[outcome] = used;
      assign outcome_found[outcome] = found;
      assign outcome_full[outcome] = full;
      assign outcome_blocked[outcome] = blocked;
      assign outcome_room[outcome] = found || take_unknown || (!full && !blocked);
      assign outcome_ecc[outcome*`PTR_FAULT_W+:`PTR_FAULT_W] = report_event;
    end
  endgenerate

  // Pick the outcome of the commit at X2
  assign forward_marked = commit_taken ? outcome_forward_marked[ALL_WAYS+:ALL_WAYS] :
      outcome_forward_marked[0+:ALL_WAYS];
  assign from_sram = commit_taken ? outcome_from_sram[ALL_WAYS+:ALL_WAYS] : outcome_from_sram[0+:ALL_WAYS];
  assign way_hit = commit_taken ? outcome_way_hit[ALL_WAYS+:ALL_WAYS] : outcome_way_hit[0+:ALL_WAYS];
  assign way_occupied = commit_taken ? outcome_way_occupied[ALL_WAYS+:ALL_WAYS] : outcome_way_occupied[0+:ALL_WAYS];
  assign way_unknown = commit_taken ? outcome_way_unknown[ALL_WAYS+:ALL_WAYS] : outcome_way_unknown[0+:ALL_WAYS];
  assign target_way = commit_taken ? outcome_target_way[ALL_WAYS+:ALL_WAYS] : outcome_target_way[0+:ALL_WAYS];
  assign mark_way = commit_taken ? outcome_mark_way[ALL_WAYS+:ALL_WAYS] : outcome_mark_way[0+:ALL_WAYS];
  assign data_used = commit_taken ? outcome_data_used[1] : outcome_data_used[0];
  assign lookup_found = commit_taken ? outcome_found[1] : outcome_found[0];
  assign lookup_full = commit_taken ? outcome_full[1] : outcome_full[0];
  assign lookup_blocked = commit_taken ? outcome_blocked[1] : outcome_blocked[0];
  assign lookup_room = commit_taken ? outcome_room[1] : outcome_room[0];
  assign lookup_dirty = commit_taken ? outcome_dirty[1] : outcome_dirty[0];
  assign lookup_target = commit_taken ? outcome_target[FIELDS_W+:FIELDS_W] : outcome_target[0+:FIELDS_W];
  assign lookup_target_poison = commit_taken ? outcome_target_poison[1] : outcome_target_poison[0];
  assign ecc_event = commit_taken ? outcome_ecc[`PTR_FAULT_W+:`PTR_FAULT_W] : outcome_ecc[0+:`PTR_FAULT_W];

  // Form the signed delta of the op
  assign merged_reserve = re_order_reg && ((re_kind_reg == `PTR_OPK_NEW) || (re_kind_reg == `PTR_OPK_REPLACE));
  assign merged_negative = re_release_reg || (re_increase_reg && re_side_reg);
  assign merged_delta = merged_negative ? -{3'b000, re_amount_reg} : {3'b000, re_amount_reg};

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      x_reserve_reg <= merged_reserve;
      x_increase_reg <= re_increase_reg;
      x_release_reg <= re_release_reg;
      x_host_reg <= re_host_reg;
      x_host_op_reg <= re_host_op_reg;
      x_account_reg <= re_account_reg;
      x_instrument_reg <= re_instrument_reg;
      x_side_reg <= re_side_reg;
      x_delta_reg <= merged_delta;
      x_thr_reg <= re_thr_reg;
      x_set_reg <= re_set_reg;
      x_target_way_reg <= target_way;
      x_mark_reg <= mark_way;
      x_found_reg <= lookup_found;
      x_full_reg <= lookup_full;
      x_room_reg <= lookup_room;
      x_blocked_reg <= lookup_blocked;
      x_dirty_reg <= lookup_dirty;
      x_key_reg <= data_key;
      x_target_reg <= lookup_target;
      x_target_poison_reg <= lookup_target_poison;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_ecc_reg <= {`PTR_FAULT_W{1'b0}};
    end else begin
      fault_ecc_reg <= ecc_event;
    end
  end

  // Classify the op at X1
  assign x_host_write = x_host_reg && (x_host_op_reg == `PTR_HOP_WRITE);
  assign x_host_restore = x_host_reg && (x_host_op_reg == `PTR_HOP_RESTORE);
  assign x_host_read = x_host_reg && (x_host_op_reg == `PTR_HOP_READ);
  assign x_host_snapshot = x_host_reg && (x_host_op_reg == `PTR_HOP_SNAPSHOT);
  assign x_replace = x_host_write || x_host_restore;
  assign x_changes = x_reserve_reg || x_increase_reg || x_release_reg;
  assign x_field = x_increase_reg ? FIELD_NET : (x_side_reg ? FIELD_OPEN_SELL : FIELD_OPEN_BUY);

  // Check the position with a signed carry-save compare
  // Buy: thr - net - open buy >= 0, as thr + ~net + ~open + 2.
  // Sell: thr + net - open sell >= 0, as thr + net + ~open + 1.
  wire [FIELD_W-1:0] target_net;
  wire [FIELD_W-1:0] target_open;
  wire [CHECK_SUM_W-1:0] position_a;
  wire [CHECK_SUM_W-1:0] position_b;
  wire [CHECK_SUM_W-1:0] position_c;
  wire [CHECK_SUM_W-1:0] position_sum;
  wire [CHECK_SUM_W-1:0] position_carry;
  wire [CHECK_SUM_W-1:0] position_total;
  wire [CHECK_SUM_W-1:0] net_extended;

  assign target_net = x_target_reg[0+:FIELD_W];
  assign target_open = x_side_reg ? x_target_reg[2*FIELD_W+:FIELD_W] : x_target_reg[FIELD_W+:FIELD_W];
  assign net_extended = {{(CHECK_SUM_W - FIELD_W) {target_net[FIELD_W-1]}}, target_net};
  assign position_a = {{(CHECK_SUM_W - FIELD_W) {x_thr_reg[FIELD_W-1]}}, x_thr_reg};
  assign position_b = x_side_reg ? net_extended : ~net_extended;
  assign position_c = ~{{(CHECK_SUM_W - FIELD_W) {1'b0}}, target_open};
  assign position_sum = position_a ^ position_b ^ position_c;
  assign position_carry = {
    (position_a[CHECK_SUM_W-2:0] & position_b[CHECK_SUM_W-2:0]) |
                           (position_a[CHECK_SUM_W-2:0] & position_c[CHECK_SUM_W-2:0]) |
                           (position_b[CHECK_SUM_W-2:0] & position_c[CHECK_SUM_W-2:0]),
    1'b1
  };
  assign position_total = position_sum + position_carry + {{(CHECK_SUM_W - 1) {1'b0}}, !x_side_reg};
  assign position_ok = !position_total[CHECK_SUM_W-1];

  assign check_position_ok = !x_reserve_reg || position_ok;
  assign check_full = x_reserve_reg && !x_found_reg && x_full_reg;
  assign check_error = x_reserve_reg && (x_found_reg ? x_target_poison_reg : x_blocked_reg);

  // Add the delta to every field
  // A host write or restore takes its data straight from the held request.
  // Only one host op is outstanding at a time, so the data cannot change
  // before the response, and the pipeline keeps no copy of it.
  genvar field;
  generate
    for (field = 0; field < FIELDS; field = field + 1) begin : g_field
      localparam [FIELD_SEL_W-1:0] FIELD_INDEX = field;

      wire [FIELD_W-1:0] base;
      wire [  ACC_W-1:0] addend;
      wire [  SUM_W-1:0] base_extended;
      wire [  SUM_W-1:0] sum;

      assign base = x_replace ? issue_host_data[field*FIELD_W+:FIELD_W] : x_target_reg[field*FIELD_W+:FIELD_W];
      assign addend = x_host_restore ? tracker_acc_reg[field*ACC_W+:ACC_W] :
          ((x_changes && (x_field == FIELD_INDEX)) ? x_delta_reg : {ACC_W{1'b0}});

      if (field == 0) begin : g_signed
        assign base_extended = {{(SUM_W - FIELD_W) {base[FIELD_W-1]}}, base};
        assign sum = base_extended + {addend[ACC_W-1], addend};
        assign new_fields[field*FIELD_W+:FIELD_W] = clamp_signed(sum);
      end else begin : g_unsigned
        assign base_extended = {{(SUM_W - FIELD_W) {1'b0}}, base};
        assign sum = base_extended + {addend[ACC_W-1], addend};
        assign new_fields[field*FIELD_W+:FIELD_W] = clamp_unsigned(sum);
      end
    end
  endgenerate

  // Add the delta to the tracked field
  assign tracker_field = tracker_acc_reg[x_field*ACC_W+:ACC_W];
  assign tracker_sum = clamp_tracker(
      {tracker_field[ACC_W-1], tracker_field} + {x_delta_reg[ACC_W-1], x_delta_reg}
  );
  assign tracked = tracker_active_reg && (tracker_account_reg == x_account_reg) &&
      (tracker_instrument_reg == x_instrument_reg);
  assign restore_ok = tracked;

  // Register the X1 results in every cycle
  // Only the op at X2 reads them, so they need no enable.
  always @(posedge clk) begin
    n_fields_reg <= new_fields;
    n_tracker_sum_reg <= tracker_sum;
    n_restore_ok_reg <= restore_ok;
    n_tracked_reg <= tracked;
  end

  // Commit at X2
  // A way that the op does not change goes back as read when its read
  // corrected or poisoned it.
  assign apply = apply_fixed || (apply_order && commit_taken);
  assign write_target = apply || x_dirty_reg;
  assign new_way = apply ? applied_way : read_way;

  // Hold the write-back way until the next op reaches X2
  // The merge of the op four cycles younger reads it in the cycle after the
  // write.
  always @(posedge clk) begin
    if (s4_valid_reg) begin
      w_set_reg <= x_set_reg;
      w_new_reg <= new_way;
      w_apply_reg <= write_target ? x_target_way_reg : {ALL_WAYS{1'b0}};
      w_mark_reg <= x_mark_reg & ~(write_target ? x_target_way_reg : {ALL_WAYS{1'b0}});
    end
  end

  // Start, update and stop the tracker
  always @(posedge clk) begin
    if (!rst_n) begin
      tracker_active_reg <= 1'b0;
    end else if (s4_valid_reg && x_host_snapshot && x_found_reg) begin
      tracker_active_reg <= 1'b1;
    end else if (tracker_cancel || (s4_valid_reg && x_host_restore && apply)) begin
      tracker_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s4_valid_reg && x_host_snapshot && x_found_reg) begin
      tracker_account_reg <= x_account_reg;
      tracker_instrument_reg <= x_instrument_reg;
      tracker_acc_reg <= {(FIELDS * ACC_W) {1'b0}};
    end else if (s4_valid_reg && apply && x_changes && n_tracked_reg) begin
      tracker_acc_reg[x_field*ACC_W+:ACC_W] <= n_tracker_sum_reg;
    end
  end

  assign snapshot_start = s4_valid_reg && x_host_snapshot && x_found_reg;

  // Answer host ops
  always @(posedge clk) begin
    if (!rst_n) begin
      host_rsp_valid_reg <= 1'b0;
    end else begin
      host_rsp_valid_reg <= s4_valid_reg && x_host_reg;
    end
  end

  // Load the response in every cycle
  // The outputs are forced to zero outside the cycle after a host op's X2.
  always @(posedge clk) begin
    host_rsp_data_reg <= (x_replace && apply) ? n_fields_reg : x_target_reg;
    if (x_host_restore && !n_restore_ok_reg) begin
      host_rsp_status_reg <= `PTR_HST_REFUSED;
    end else if (x_host_write && !slot_ok) begin
      host_rsp_status_reg <= `PTR_HST_REFUSED;
    end else if (!x_host_write && !x_found_reg) begin
      host_rsp_status_reg <= x_blocked_reg ? `PTR_HST_ECC : `PTR_HST_NOT_FOUND;
    end else if ((x_host_read || x_host_snapshot) && x_target_poison_reg) begin
      host_rsp_status_reg <= `PTR_HST_ECC;
    end else begin
      host_rsp_status_reg <= `PTR_HST_OK;
    end
  end

  assign host_rsp_valid = host_rsp_valid_reg;
  assign host_rsp_status = host_rsp_valid_reg ? host_rsp_status_reg : {`PTR_HST_W{1'b0}};
  assign host_rsp_data = host_rsp_valid_reg ? {{(`PTR_HOST_DATA_W - FIELDS_W) {1'b0}}, host_rsp_data_reg} :
      {`PTR_HOST_DATA_W{1'b0}};

  // Report an increase that found no room
  always @(posedge clk) begin
    if (!rst_n) begin
      fault_full_reg <= {`PTR_FAULT_W{1'b0}};
    end else begin
      fault_full_reg <= {`PTR_FAULT_W{1'b0}};
      if (s4_valid_reg && x_increase_reg && !slot_ok) begin
        fault_full_reg[`PTR_FAULT_VALID] <= 1'b1;
        fault_full_reg[`PTR_FAULT_CAUSE] <= `PTR_CAUSE_POSITION_FULL;
        fault_full_reg[`PTR_FAULT_TABLE] <= `PTR_TBL_POSITION;
        fault_full_reg[`PTR_FAULT_ACCOUNT] <= {
          {(`PTR_ACCOUNT_W - SESSION_W) {1'b0}}, x_account_reg
        };
        fault_full_reg[`PTR_FAULT_ENTRY] <= {
          {(`PTR_FAULT_ENTRY_W - INSTR_W) {1'b0}}, x_instrument_reg
        };
      end
    end
  end

  // Sweep every set after reset, then walk every way for scrub
  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg   <= 1'b0;
      init_index_reg  <= {SET_W{1'b0}};
      scrub_index_reg <= {SET_W{1'b0}};
      scrub_step_reg  <= {STEP_W{1'b0}};
    end else begin
      if (!init_done_reg) begin
        init_index_reg <= init_index_reg + 1'b1;
        init_done_reg  <= (init_index_reg == LAST_SET);
      end
      if (issue_valid && issue_scrub) begin
        scrub_step_reg <= scrub_step_reg + 1'b1;
        if (&scrub_step_reg) begin
          scrub_index_reg <= (scrub_index_reg == LAST_SET) ? {SET_W{1'b0}} : scrub_index_reg + 1'b1;
        end
      end
    end
  end

  assign fault_ecc  = fault_ecc_reg;
  assign fault_full = fault_full_reg;
  assign init_done  = init_done_reg;

endmodule
