// Order key bucket write-back

`include "ptr_defs.vh"

module ptr_ord_key_write #(
    parameter SESSION_W = 10,
    parameter SLOT_W = 15,
    // Derived, never overridden
    parameter ROW_BITS = 4 * 4 * 2 * `PTR_WORD_W,
    parameter ROW_WORDS = 4 * 4 * 2
) (
    // Commit of one record's op, X2
    input wire commit,
    input wire commit_insert,
    input wire [SLOT_W-1:0] commit_slot,
    input wire commit_delete,
    // Buckets and search results of the committing record
    input wire [ROW_BITS-1:0] row_data,
    input wire [ROW_WORDS-1:0] row_poison,
    input wire [3:0] row_dirty,
    input wire [SESSION_W-1:0] key_session,
    input wire [`PTR_CLORD_W-1:0] key_clord,
    input wire [15:0] match,
    input wire insert_found,
    input wire [3:0] insert_index,
    input wire clear,
    input wire [3:0] clear_way,
    // Bucket writes
    output wire [3:0] update_en,
    output wire [ROW_BITS-1:0] update_data,
    output wire [ROW_WORDS-1:0] update_poison
);

  localparam BANKS = 4;
  localparam WAYS = 4;
  localparam WORD_W = `PTR_WORD_W;
  localparam WAY_BITS = 2 * WORD_W;

  // Second word of a way
  localparam WAY_SLOT_LSB = 0;
  localparam WAY_SESSION_LSB = 16;
  localparam WAY_VALID_BIT = 31;

  // Fields of a way, as the records keep them
  localparam [WORD_W-1:0] SLOT_FIELD = (32'd1 << SLOT_W) - 32'd1;
  localparam [WORD_W-1:0] SESSION_FIELD = ((32'd1 << SESSION_W) - 32'd1) << WAY_SESSION_LSB;
  localparam [WORD_W-1:0] WORD1_FIELDS = SLOT_FIELD | SESSION_FIELD | (32'd1 << WAY_VALID_BIT);
  localparam [ROW_BITS-1:0] ROW_FIELDS = {(ROW_WORDS / 2) {WORD1_FIELDS, {WORD_W{1'b1}}}};

  reg [BANKS-1:0] modified;
  reg [ROW_BITS-1:0] update_data_value;
  reg [ROW_WORDS-1:0] update_poison_value;
  integer update_bank;
  integer update_way;

  // Build the buckets to write back
  always @(*) begin
    update_data_value = row_data;
    update_poison_value = row_poison;
    modified = {BANKS{1'b0}};

    if (commit_insert && insert_found) begin
      update_data_value[insert_index*WAY_BITS+:WORD_W] = key_clord;
      update_data_value[insert_index*WAY_BITS+WORD_W+:WORD_W] = {WORD_W{1'b0}};
      update_data_value[insert_index*WAY_BITS+WORD_W+WAY_SLOT_LSB+:SLOT_W] = commit_slot;
      update_data_value[insert_index*WAY_BITS+WORD_W+WAY_SESSION_LSB+:SESSION_W] = key_session;
      update_data_value[insert_index*WAY_BITS+WORD_W+WAY_VALID_BIT] = 1'b1;
      update_poison_value[2*insert_index+:2] = 2'b00;
      modified[insert_index[3:2]] = 1'b1;
    end

    // A clear empties its way whatever it holds
    if (clear) begin
      update_data_value[clear_way*WAY_BITS+:WAY_BITS] = {WAY_BITS{1'b0}};
      update_poison_value[2*clear_way+:2] = 2'b00;
      modified[clear_way[3:2]] = 1'b1;
    end

    for (update_bank = 0; update_bank < BANKS; update_bank = update_bank + 1) begin
      for (update_way = 0; update_way < WAYS; update_way = update_way + 1) begin
        if (commit_delete && match[update_bank*WAYS+update_way]) begin
          update_data_value[(update_bank*WAYS+update_way)*WAY_BITS+:WAY_BITS] = {WAY_BITS{1'b0}};
          update_poison_value[2*(update_bank*WAYS+update_way)+:2] = 2'b00;
          modified[update_bank] = 1'b1;
        end
      end
    end
  end

  // Write the changed banks and those holding a corrected word
  assign update_en = {BANKS{commit}} & (modified | row_dirty);
  // Clear the other bits here as well, so that no register downstream keeps them
  assign update_data = update_data_value & ROW_FIELDS;
  assign update_poison = update_poison_value;

endmodule
