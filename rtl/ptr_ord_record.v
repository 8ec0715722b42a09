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
    // Decoded key table data, the cycle after alloc
    input wire [ROW_BITS-1:0] read_data,
    input wire [ROW_WORDS-1:0] read_single,
    input wire [ROW_WORDS-1:0] read_double,
    // Key table write in progress
    input wire [3:0] write_en,
    input wire [4*BUCKET_W-1:0] write_bucket,
    input wire [ROW_BITS-1:0] write_data,
    input wire [ROW_WORDS-1:0] write_poison,
    // End of the owning op
    input wire release_record,
    // State and search results
    output wire busy,
    output wire hit,
    output wire [SLOT_W-1:0] hit_slot,
    output wire maybe,
    output wire full,
    output wire [3:0] load_single,
    output wire [3:0] load_double,
    output wire [4*BUCKET_W-1:0] bucket,
    // Way named by a clear, as it stands now
    output wire way_valid,
    output wire [SLOT_W-1:0] way_slot,
    output wire way_lost,
    output wire way_poison,
    // Held buckets and what a commit would change in them
    output wire [ROW_BITS-1:0] row_data,
    output wire [ROW_WORDS-1:0] row_poison,
    output wire [3:0] row_dirty,
    output wire [SESSION_W-1:0] key_session,
    output wire [`PTR_CLORD_W-1:0] key_clord,
    output wire [15:0] match,
    output wire insert_found,
    output wire [3:0] insert_index,
    output wire clear,
    output wire [3:0] clear_way
);

  localparam BANKS = 4;
  localparam WAYS = 4;
  localparam ROW_WAYS = BANKS * WAYS;
  localparam WORD_W = `PTR_WORD_W;
  localparam WAY_BITS = 2 * WORD_W;
  localparam BUCKET_BITS = WAYS * WAY_BITS;
  localparam BUCKET_WORDS = 2 * WAYS;

  // Second word of a way
  localparam WAY_SLOT_LSB = 0;
  localparam WAY_SESSION_LSB = 16;
  localparam WAY_VALID_BIT = 31;

  // Only the key, slot, session and valid bits of a way are ever read. The
  // record keeps just those, so every word goes back with the other bits
  // zero, including a poisoned word whose raw bits were not.
  localparam [WORD_W-1:0] SLOT_FIELD = (32'd1 << SLOT_W) - 32'd1;
  localparam [WORD_W-1:0] SESSION_FIELD = ((32'd1 << SESSION_W) - 32'd1) << WAY_SESSION_LSB;
  localparam [WORD_W-1:0] WORD1_FIELDS = SLOT_FIELD | SESSION_FIELD | (32'd1 << WAY_VALID_BIT);
  localparam [ROW_BITS-1:0] ROW_FIELDS = {ROW_WAYS{WORD1_FIELDS, {WORD_W{1'b1}}}};

  reg busy_reg;
  reg load_reg;
  reg [4*BUCKET_W-1:0] bucket_reg;
  reg [SESSION_W-1:0] session_reg;
  reg [`PTR_CLORD_W-1:0] clord_reg;
  reg [ROW_BITS-1:0] data_reg;
  reg [ROW_WORDS-1:0] poison_reg;
  reg [BANKS-1:0] dirty_reg;
  reg clear_reg;
  reg [3:0] way_reg;

  reg [BANKS-1:0] snoop;
  reg [ROW_BITS-1:0] next_data;
  wire [ROW_BITS-1:0] view_data;
  reg [ROW_WORDS-1:0] view_poison;

  reg hit_value;
  reg [SLOT_W-1:0] hit_slot_value;
  reg maybe_value;
  reg [ROW_WAYS-1:0] way_match;
  reg [ROW_WAYS-1:0] way_used;
  reg [2:0] bank_load[0:BANKS-1];
  reg [1:0] insert_bank;
  reg [1:0] insert_way;
  reg insert_found_value;
  reg [2:0] least_load;
  reg full_value;

  integer snoop_bank;
  integer state_bank;
  integer view_bank;
  integer search_way;
  integer load_bank;
  integer load_way;
  integer free_way;

  reg [WORD_W-1:0] word0;
  reg [WORD_W-1:0] word1;
  reg poison0;
  reg poison1;
  wire [WORD_W-1:0] clear_word1;
  wire [1:0] clear_poison;

  // Find writes that land on the held buckets this cycle
  always @(*) begin
    for (snoop_bank = 0; snoop_bank < BANKS; snoop_bank = snoop_bank + 1) begin
      snoop[snoop_bank] = busy_reg && write_en[snoop_bank] &&
          (write_bucket[snoop_bank*BUCKET_W+:BUCKET_W] == bucket_reg[snoop_bank*BUCKET_W+:BUCKET_W]);
    end
  end

  // Track lookup, load and snooped writes
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      load_reg  <= 1'b0;
      dirty_reg <= {BANKS{1'b0}};
      clear_reg <= 1'b0;
    end else begin
      if (alloc) begin
        busy_reg  <= 1'b1;
        load_reg  <= 1'b1;
        dirty_reg <= {BANKS{1'b0}};
        clear_reg <= alloc_clear;
      end else begin
        load_reg <= 1'b0;
        if (release_record) begin
          busy_reg <= 1'b0;
        end
        for (state_bank = 0; state_bank < BANKS; state_bank = state_bank + 1) begin
          if (snoop[state_bank]) begin
            dirty_reg[state_bank] <= 1'b0;
          end else if (load_reg) begin
            dirty_reg[state_bank] <= |read_single[state_bank*BUCKET_WORDS+:BUCKET_WORDS];
          end
        end
      end
    end
  end

  // Take a snooped write, else the loaded buckets, else the held ones. The
  // view shows the load in its own cycle, which no consumer samples, so the
  // held contents need no multiplexer of their own.
  always @(*) begin
    for (view_bank = 0; view_bank < BANKS; view_bank = view_bank + 1) begin
      if (snoop[view_bank]) begin
        next_data[view_bank*BUCKET_BITS+:BUCKET_BITS] = write_data[view_bank*BUCKET_BITS+:BUCKET_BITS];
        view_poison[view_bank*BUCKET_WORDS+:BUCKET_WORDS] =
            write_poison[view_bank*BUCKET_WORDS+:BUCKET_WORDS];
      end else if (load_reg) begin
        next_data[view_bank*BUCKET_BITS+:BUCKET_BITS] = read_data[view_bank*BUCKET_BITS+:BUCKET_BITS];
        view_poison[view_bank*BUCKET_WORDS+:BUCKET_WORDS] =
            read_double[view_bank*BUCKET_WORDS+:BUCKET_WORDS];
      end else begin
        next_data[view_bank*BUCKET_BITS+:BUCKET_BITS] = data_reg[view_bank*BUCKET_BITS+:BUCKET_BITS];
        view_poison[view_bank*BUCKET_WORDS+:BUCKET_WORDS] =
            poison_reg[view_bank*BUCKET_WORDS+:BUCKET_WORDS];
      end
    end
  end

  assign view_data = next_data & ROW_FIELDS;

  // Hold the key, the buckets and their current contents
  always @(posedge clk) begin
    if (alloc) begin
      bucket_reg  <= alloc_bucket;
      session_reg <= alloc_session;
      clord_reg   <= alloc_clord;
      way_reg     <= alloc_way;
    end
    data_reg   <= view_data;
    poison_reg <= view_poison;
  end

  // Search every way for the key and count the used ways
  always @(*) begin
    hit_value = 1'b0;
    hit_slot_value = {SLOT_W{1'b0}};
    maybe_value = 1'b0;
    for (search_way = ROW_WAYS - 1; search_way >= 0; search_way = search_way - 1) begin
      word0 = view_data[search_way*WAY_BITS+:WORD_W];
      word1 = view_data[search_way*WAY_BITS+WORD_W+:WORD_W];
      poison0 = view_poison[2*search_way];
      poison1 = view_poison[2*search_way+1];

      way_match[search_way] = !poison0 && !poison1 && word1[WAY_VALID_BIT] &&
          (word1[WAY_SESSION_LSB+:SESSION_W] == session_reg) && (word0 == clord_reg);
      way_used[search_way] = poison1 || word1[WAY_VALID_BIT];

      // A poisoned way could hold the key
      if (poison1 || (poison0 && word1[WAY_VALID_BIT] && (word1[WAY_SESSION_LSB+:SESSION_W] == session_reg))) begin
        maybe_value = 1'b1;
      end

      if (way_match[search_way]) begin
        hit_value = 1'b1;
        hit_slot_value = word1[WAY_SLOT_LSB+:SLOT_W];
      end
    end
  end

  // Pick the least loaded bank and its first free way
  always @(*) begin
    full_value = 1'b1;
    insert_found_value = 1'b0;
    insert_bank = 2'd0;
    insert_way = 2'd0;
    least_load = 3'd4;
    for (load_bank = 0; load_bank < BANKS; load_bank = load_bank + 1) begin
      bank_load[load_bank] = 3'd0;
      for (load_way = 0; load_way < WAYS; load_way = load_way + 1) begin
        bank_load[load_bank] = bank_load[load_bank] + {2'd0, way_used[load_bank*WAYS+load_way]};
      end
      if (bank_load[load_bank] < least_load) begin
        least_load  = bank_load[load_bank];
        insert_bank = load_bank[1:0];
        full_value  = 1'b0;
      end
    end
    for (free_way = WAYS - 1; free_way >= 0; free_way = free_way - 1) begin
      if (!way_used[{insert_bank, free_way[1:0]}]) begin
        insert_way = free_way[1:0];
        insert_found_value = 1'b1;
      end
    end
  end

  assign busy = busy_reg;
  assign hit = hit_value;
  assign hit_slot = hit_slot_value;
  assign maybe = maybe_value;
  assign full = full_value;
  assign bucket = bucket_reg;

  // Read the cleared way
  assign clear_word1 = view_data[way_reg*WAY_BITS+WORD_W+:WORD_W];
  assign clear_poison = view_poison[2*way_reg+:2];
  assign way_valid = clear_word1[WAY_VALID_BIT];
  assign way_slot = clear_word1[WAY_SLOT_LSB+:SLOT_W];
  assign way_lost = clear_poison[1];
  assign way_poison = |clear_poison;

  // Report read errors of the banks that no write replaced
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_load
      assign load_single[bank] = load_reg && !snoop[bank] && |read_single[bank*BUCKET_WORDS+:BUCKET_WORDS];
      assign load_double[bank] = load_reg && !snoop[bank] && |read_double[bank*BUCKET_WORDS+:BUCKET_WORDS];
    end
  endgenerate

  // Hand the buckets and the planned change to the shared write-back
  assign row_data = view_data;
  assign row_poison = view_poison;
  assign row_dirty = dirty_reg;
  assign key_session = session_reg;
  assign key_clord = clord_reg;
  assign match = way_match;
  assign insert_found = insert_found_value;
  assign insert_index = {insert_bank, insert_way};
  assign clear = clear_reg;
  assign clear_way = way_reg;

endmodule
