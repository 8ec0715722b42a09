// Order key table error report

`include "ptr_defs.vh"

module ptr_ord_key_errors #(
    parameter BUCKET_W = 12,
    // Derived, never overridden
    parameter RECORDS = 5,
    parameter BANKS = 4,
    parameter ROW_WORDS = 4 * 4 * 2
) (
    input wire clk,
    input wire rst_n,
    // Lookups started last cycle, and the words they loaded that no write replaced
    input wire [RECORDS-1:0] rec_alloc,
    input wire [RECORDS*ROW_WORDS-1:0] rec_load_kept,
    input wire [RECORDS*BANKS*BUCKET_W-1:0] rec_bucket,
    // Decoded key table words of that load and the ways holding its key
    input wire [ROW_WORDS-1:0] read_single,
    input wire [ROW_WORDS-1:0] read_double,
    input wire [ROW_WORDS/2-1:0] read_match,
    // A clear way's own lookup, and the way it rewrites
    input wire alloc_clear,
    input wire [3:0] clear_way,
    // Fault event
    output wire [`PTR_FAULT_W-1:0] fault
);

  // Key records
  localparam [2:0] REC_ORDER0 = 3'd0;
  localparam [2:0] REC_ORDER1 = 3'd1;
  localparam [2:0] REC_MATCH0 = 3'd2;
  localparam [2:0] REC_MATCH1 = 3'd3;
  localparam [2:0] REC_AUX = 3'd4;
  localparam [2:0] REC_NONE = 3'd7;
  localparam BANK_WORDS = ROW_WORDS / BANKS;
  localparam WAYS = BANK_WORDS / 2;
  localparam ROW_WAYS = ROW_WORDS / 2;

  reg [2:0] last_alloc_reg;
  reg last_clear_reg;
  reg [3:0] last_way_reg;
  reg [ROW_WORDS-1:0] clear_mask;
  reg [`PTR_FAULT_W-1:0] key_fault_reg;
  reg [ROW_WORDS-1:0] kept;
  reg [ROW_WORDS-1:0] counted;
  reg [ROW_WORDS-1:0] word_single;
  reg [ROW_WORDS-1:0] word_double;
  reg [ROW_WAYS-1:0] way_double;
  reg [`PTR_FAULT_WORDS_W-1:0] load_words;
  reg [BANKS-1:0] load_single;
  reg [BANKS-1:0] load_double;
  reg [BANKS*BUCKET_W-1:0] load_bucket;
  reg load_found;
  wire load_has_double;
  reg [1:0] load_bank;
  wire [WAYS-1:0] load_ways;
  integer bank_index;
  integer split_bank;
  integer word_index;
  integer count_word;
  integer way_index;

  // Follow the record loaded this cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      last_alloc_reg <= REC_NONE;
      last_clear_reg <= 1'b0;
    end else begin
      last_clear_reg <= rec_alloc[REC_AUX] && alloc_clear;
      last_alloc_reg <= rec_alloc[REC_ORDER0] ? REC_ORDER0 :
          rec_alloc[REC_ORDER1] ? REC_ORDER1 :
          rec_alloc[REC_MATCH0] ? REC_MATCH0 :
          rec_alloc[REC_MATCH1] ? REC_MATCH1 :
          rec_alloc[REC_AUX] ? REC_AUX : REC_NONE;
    end
  end

  always @(posedge clk) begin
    last_way_reg <= clear_way;
  end

  // Leave out the two words of the way a clear rewrites
  always @(*) begin
    clear_mask = {ROW_WORDS{1'b0}};
    if (last_clear_reg && (last_alloc_reg == REC_AUX)) begin
      clear_mask[2*last_way_reg+:2] = 2'b11;
    end
  end

  // Count the way holding the key of an order or match, and every word of a scrub
  always @(*) begin
    kept = {ROW_WORDS{1'b0}};
    load_bucket = {(BANKS * BUCKET_W) {1'b0}};
    if (last_alloc_reg <= REC_AUX) begin
      kept = rec_load_kept[last_alloc_reg*ROW_WORDS+:ROW_WORDS] & ~clear_mask;
      load_bucket = rec_bucket[last_alloc_reg*BANKS*BUCKET_W+:BANKS*BUCKET_W];
    end
    for (count_word = 0; count_word < ROW_WORDS; count_word = count_word + 1) begin
      counted[count_word] = (last_alloc_reg == REC_AUX) || read_match[count_word/2];
    end
    word_single = read_single & kept & counted;
    word_double = read_double & kept;
    for (way_index = 0; way_index < ROW_WAYS; way_index = way_index + 1) begin
      way_double[way_index] = |word_double[2*way_index+:2];
    end
    for (split_bank = 0; split_bank < BANKS; split_bank = split_bank + 1) begin
      load_single[split_bank] = |word_single[split_bank*BANK_WORDS+:BANK_WORDS];
      load_double[split_bank] = |word_double[split_bank*BANK_WORDS+:BANK_WORDS];
    end
  end

  // Count every corrected word
  always @(*) begin
    load_words = {`PTR_FAULT_WORDS_W{1'b0}};
    for (word_index = 0; word_index < ROW_WORDS; word_index = word_index + 1) begin
      load_words = load_words + {{(`PTR_FAULT_WORDS_W - 1) {1'b0}}, word_single[word_index]};
    end
  end

  // Pick the bank to report, a double-bit error first
  always @(*) begin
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
  assign load_ways = way_double[load_bank*WAYS+:WAYS];

  // Raise one event per lookup
  always @(posedge clk) begin
    if (!rst_n) begin
      key_fault_reg <= {`PTR_FAULT_W{1'b0}};
    end else begin
      key_fault_reg <= {`PTR_FAULT_W{1'b0}};
      if (load_found) begin
        key_fault_reg[`PTR_FAULT_VALID] <= 1'b1;
        key_fault_reg[`PTR_FAULT_GLOBAL] <= load_has_double;
        key_fault_reg[`PTR_FAULT_WORDS] <= load_words;
        key_fault_reg[`PTR_FAULT_CAUSE] <= load_has_double ? `PTR_CAUSE_ECC_DOUBLE : `PTR_CAUSE_ECC_SINGLE;
        key_fault_reg[`PTR_FAULT_TABLE] <= `PTR_TBL_ORDER_KEY;
        key_fault_reg[`PTR_FAULT_ENTRY] <= {
          load_ways, {(`PTR_FAULT_ENTRY_W - WAYS - BUCKET_W - 2) {1'b0}}, load_bank,
          load_bucket[load_bank*BUCKET_W+:BUCKET_W]
        };
      end
    end
  end

  assign fault = key_fault_reg;

endmodule
