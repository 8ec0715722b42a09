// Order key lookup record

`include "ptr_defs.vh"

module ptr_ord_record #(
    parameter SESSION_W = 10,
    parameter SLOT_W = 15,
    parameter BUCKET_W = 12,
    // Derived, never overridden
    parameter ROW_BITS = 4 * 4 * 2 * `PTR_WORD_W,
    parameter ROW_WORDS = 4 * 4 * 2
) (
    input wire clk,
    input wire rst_n,
    // Lookup start, read cycle
    input wire alloc,
    input wire [4*BUCKET_W-1:0] alloc_bucket,
    input wire [SESSION_W-1:0] alloc_session,
    input wire [`PTR_CLORD_W-1:0] alloc_clord,
    input wire alloc_clear,
    input wire [3:0] alloc_way,
    // Decoded key table data and its search, the cycle after alloc
    input wire [ROW_BITS-1:0] read_data,
    input wire [ROW_WORDS-1:0] read_double,
    input wire [15:0] read_match,
    input wire [15:0] read_used,
    input wire [15:0] read_maybe,
    input wire [SLOT_W-1:0] read_slot,
    // Key table write in progress
    input wire [ROW_WORDS-1:0] write_en,
    input wire [4*BUCKET_W-1:0] write_bucket,
    input wire write_insert,
    input wire [3:0] write_insert_way,
    input wire [SESSION_W-1:0] write_session,
    input wire [`PTR_CLORD_W-1:0] write_clord,
    input wire [SLOT_W-1:0] write_slot,
    input wire [15:0] write_empty,
    // End of the owning op
    input wire release_record,
    // State and search results
    output wire busy,
    output wire hit,
    output wire [SLOT_W-1:0] hit_slot,
    output wire maybe,
    output wire full,
    output wire [ROW_WORDS-1:0] load_kept,
    output wire [4*BUCKET_W-1:0] bucket,
    // Way named by a clear, as it stands now
    output wire way_valid,
    output wire [SLOT_W-1:0] way_slot,
    output wire way_lost,
    output wire way_poison,
    // Search results for the write stage
    output wire [SESSION_W-1:0] key_session,
    output wire [`PTR_CLORD_W-1:0] key_clord,
    output wire [15:0] match,
    output wire [15:0] used,
    output wire clear,
    output wire [3:0] clear_way
);

  localparam BANKS = 4;
  localparam WAYS = 4;
  localparam ROW_WAYS = BANKS * WAYS;
  localparam WORD_W = `PTR_WORD_W;
  localparam WAY_BITS = 2 * WORD_W;
  localparam BANK_WORDS = 2 * WAYS;

  // Second word of a way
  localparam WAY_SLOT_LSB = 0;
  localparam WAY_VALID_BIT = 31;

  reg busy_reg;
  reg load_reg;
  reg [4*BUCKET_W-1:0] bucket_reg;
  reg [SESSION_W-1:0] session_reg;
  reg [`PTR_CLORD_W-1:0] clord_reg;
  reg clear_reg;
  reg [3:0] way_reg;
  reg [ROW_WAYS-1:0] match_reg;
  reg [ROW_WAYS-1:0] used_reg;
  reg [ROW_WAYS-1:0] maybe_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg way_valid_reg;
  reg [SLOT_W-1:0] way_slot_reg;
  reg [1:0] way_poison_reg;

  reg [BANKS-1:0] snoop;
  reg [ROW_WORDS-1:0] word_snoop;
  reg [ROW_WAYS-1:0] way_insert;
  reg [ROW_WAYS-1:0] way_empty;
  wire key_equal;
  wire own_insert;

  reg [ROW_WAYS-1:0] match_next;
  reg [ROW_WAYS-1:0] used_next;
  reg [ROW_WAYS-1:0] maybe_next;
  wire [SLOT_W-1:0] slot_next;
  wire [WORD_W-1:0] read_word1;
  wire way_valid_base;
  wire [SLOT_W-1:0] way_slot_base;
  wire [1:0] way_poison_base;
  reg way_valid_next;
  reg [SLOT_W-1:0] way_slot_next;
  reg [1:0] way_poison_next;
  reg [ROW_WAYS-1:0] used_held;
  reg [ROW_WAYS-1:0] maybe_held;
  reg way_valid_held;
  reg [SLOT_W-1:0] way_slot_held;
  reg [1:0] way_poison_held;

  integer snoop_bank;
  integer snoop_way;
  integer state_way;
  integer held_way;

  // Find the writes that land on the held buckets this cycle
  always @(*) begin
    for (snoop_bank = 0; snoop_bank < BANKS; snoop_bank = snoop_bank + 1) begin
      snoop[snoop_bank] = busy_reg && |write_en[snoop_bank*BANK_WORDS+:BANK_WORDS] &&
          (write_bucket[snoop_bank*BUCKET_W+:BUCKET_W] == bucket_reg[snoop_bank*BUCKET_W+:BUCKET_W]);
      word_snoop[snoop_bank*BANK_WORDS+:BANK_WORDS] =
          write_en[snoop_bank*BANK_WORDS+:BANK_WORDS] & {BANK_WORDS{snoop[snoop_bank]}};
    end
    for (snoop_way = 0; snoop_way < ROW_WAYS; snoop_way = snoop_way + 1) begin
      way_insert[snoop_way] = snoop[snoop_way/WAYS] && write_insert && (write_insert_way == snoop_way[3:0]);
      way_empty[snoop_way]  = snoop[snoop_way/WAYS] && write_empty[snoop_way];
    end
  end

  assign key_equal  = (write_session == session_reg) && (write_clord == clord_reg);
  assign own_insert = |way_insert && key_equal;

  // Track lookup and load
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      load_reg  <= 1'b0;
      clear_reg <= 1'b0;
    end else begin
      if (alloc) begin
        busy_reg  <= 1'b1;
        load_reg  <= 1'b1;
        clear_reg <= alloc_clear;
      end else begin
        load_reg <= 1'b0;
        if (release_record) begin
          busy_reg <= 1'b0;
        end
      end
    end
  end

  // Apply a snooped write to the loaded or held search results. A write
  // leaves the words of every other way as they were, so their state stands.
  always @(*) begin
    for (state_way = 0; state_way < ROW_WAYS; state_way = state_way + 1) begin
      if (way_insert[state_way]) begin
        match_next[state_way] = key_equal;
        used_next[state_way]  = 1'b1;
        maybe_next[state_way] = 1'b0;
      end else if (way_empty[state_way]) begin
        match_next[state_way] = 1'b0;
        used_next[state_way]  = 1'b0;
        maybe_next[state_way] = 1'b0;
      end else begin
        match_next[state_way] = load_reg ? read_match[state_way] : match_reg[state_way];
        used_next[state_way]  = load_reg ? read_used[state_way] : used_reg[state_way];
        maybe_next[state_way] = load_reg ? read_maybe[state_way] : maybe_reg[state_way];
      end
    end
  end

  // Keep the slot of the matching way only, because a key is held in at
  // most one way
  assign slot_next = own_insert ? write_slot : load_reg ? read_slot : slot_reg;

  // Follow the way a clear names
  assign read_word1 = read_data[way_reg*WAY_BITS+WORD_W+:WORD_W];
  assign way_valid_base = load_reg ? read_word1[WAY_VALID_BIT] : way_valid_reg;
  assign way_slot_base = load_reg ? read_word1[WAY_SLOT_LSB+:SLOT_W] : way_slot_reg;
  assign way_poison_base = load_reg ? read_double[2*way_reg+:2] : way_poison_reg;

  always @(*) begin
    way_valid_next  = way_valid_base;
    way_slot_next   = way_slot_base;
    way_poison_next = way_poison_base;
    if (way_insert[way_reg]) begin
      way_valid_next  = 1'b1;
      way_slot_next   = write_slot;
      way_poison_next = 2'b00;
    end else if (way_empty[way_reg]) begin
      way_valid_next  = 1'b0;
      way_slot_next   = {SLOT_W{1'b0}};
      way_poison_next = 2'b00;
    end
  end

  // Hold the key, the buckets and the search state
  // A free record takes the key and buckets offered in every cycle, so that
  // the lookup grant stays off these enables. Nothing reads them until the
  // record is busy.
  always @(posedge clk) begin
    if (!busy_reg) begin
      bucket_reg  <= alloc_bucket;
      session_reg <= alloc_session;
      clord_reg   <= alloc_clord;
    end
    if (alloc) begin
      way_reg <= alloc_way;
    end
    match_reg      <= match_next;
    used_reg       <= used_next;
    maybe_reg      <= maybe_next;
    slot_reg       <= slot_next;
    way_valid_reg  <= way_valid_next;
    way_slot_reg   <= way_slot_next;
    way_poison_reg <= way_poison_next;
  end

  // Answer from the held state and the write in progress
  // The results leave out the words being loaded, because none is used in
  // the load cycle. Ops issue and commit in read cycles, in which no key
  // write is in progress, so only the results read at X1 follow the write.
  always @(*) begin
    for (held_way = 0; held_way < ROW_WAYS; held_way = held_way + 1) begin
      used_held[held_way]  = way_insert[held_way] || (!way_empty[held_way] && used_reg[held_way]);
      maybe_held[held_way] = !way_insert[held_way] && !way_empty[held_way] && maybe_reg[held_way];
    end
    way_valid_held  = way_valid_reg;
    way_slot_held   = way_slot_reg;
    way_poison_held = way_poison_reg;
    if (way_insert[way_reg]) begin
      way_valid_held  = 1'b1;
      way_slot_held   = write_slot;
      way_poison_held = 2'b00;
    end else if (way_empty[way_reg]) begin
      way_valid_held  = 1'b0;
      way_slot_held   = {SLOT_W{1'b0}};
      way_poison_held = 2'b00;
    end
  end

  assign busy = busy_reg;
  assign hit = |match_reg;
  assign hit_slot = hit ? slot_reg : {SLOT_W{1'b0}};
  assign maybe = |maybe_held;
  assign full = &used_held;
  assign bucket = bucket_reg;

  assign way_valid = way_valid_held;
  assign way_slot = way_slot_held;
  assign way_lost = way_poison_held[1];
  assign way_poison = |way_poison_held;

  // Words of this load that no write replaced
  assign load_kept = {ROW_WORDS{load_reg}} & ~word_snoop;

  assign key_session = session_reg;
  assign key_clord = clord_reg;
  assign match = match_reg;
  assign used = used_reg;
  assign clear = clear_reg;
  assign clear_way = way_reg;

endmodule
