// Order key way write-back

`include "ptr_defs.vh"

module ptr_ord_key_write #(
    parameter SESSION_W = 10,
    parameter SLOT_W = 15,
    parameter BUCKET_W = 12,
    parameter RECORDS = 5,
    // Derived, never overridden
    parameter ROW_BITS = 4 * 4 * 2 * `PTR_WORD_W,
    parameter ROW_WORDS = 4 * 4 * 2
) (
    input wire clk,
    input wire rst_n,
    // Commit of one record's op, X2
    input wire commit,
    input wire [2:0] commit_record,
    input wire commit_insert,
    input wire [SLOT_W-1:0] commit_slot,
    input wire commit_delete,
    // Search results of the committing record
    input wire [4*BUCKET_W-1:0] bucket,
    input wire [ROW_WORDS-1:0] row_dirty,
    input wire [SESSION_W-1:0] key_session,
    input wire [`PTR_CLORD_W-1:0] key_clord,
    input wire [15:0] match,
    input wire insert_found,
    input wire [3:0] insert_index,
    input wire clear,
    input wire [3:0] clear_way,
    // Corrected words held by every record
    input wire [RECORDS*ROW_BITS-1:0] rec_row_data,
    // Word writes in the following write cycle, and the ways they fill or empty
    output wire [ROW_WORDS-1:0] write_en,
    output wire [4*BUCKET_W-1:0] write_bucket,
    output wire [ROW_BITS-1:0] write_data,
    output wire write_insert,
    output wire [3:0] write_insert_way,
    output wire [SESSION_W-1:0] write_session,
    output wire [`PTR_CLORD_W-1:0] write_clord,
    output wire [SLOT_W-1:0] write_slot,
    output wire [15:0] write_empty
);

  localparam ROW_WAYS = 16;
  localparam WORD_W = `PTR_WORD_W;
  localparam WAY_BITS = 2 * WORD_W;

  // Second word of a way
  localparam WAY_SLOT_LSB = 0;
  localparam WAY_SESSION_LSB = 16;
  localparam WAY_VALID_BIT = 31;

  wire insert;
  reg [ROW_WAYS-1:0] empty;
  reg [ROW_WAYS-1:0] filled;
  reg [ROW_WAYS-1:0] written;
  wire [ROW_WORDS-1:0] update_en;
  integer update_way;

  reg [ROW_WORDS-1:0] write_en_reg;
  reg [4*BUCKET_W-1:0] bucket_reg;
  reg [RECORDS-1:0] record_reg;
  reg insert_reg;
  reg [3:0] insert_way_reg;
  reg [SESSION_W-1:0] session_reg;
  reg [`PTR_CLORD_W-1:0] clord_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [ROW_WAYS-1:0] empty_reg;

  reg [ROW_BITS-1:0] held_data;
  integer held_record;
  reg [WAY_BITS-1:0] entry;
  reg [ROW_BITS-1:0] write_data_value;
  integer data_way;

  assign insert = commit_insert && insert_found;

  // Empty the cleared and deleted ways, else fill the free one
  always @(*) begin
    for (update_way = 0; update_way < ROW_WAYS; update_way = update_way + 1) begin
      empty[update_way] = (clear && (clear_way == update_way[3:0])) || (commit_delete && match[update_way]);
      filled[update_way] = !empty[update_way] && insert && (insert_index == update_way[3:0]);
      written[update_way] = empty[update_way] || filled[update_way];
    end
  end

  // Write every word of a changed way and every corrected word
  genvar word;
  generate
    for (word = 0; word < ROW_WORDS; word = word + 1) begin : g_word
      assign update_en[word] = commit && (written[word/2] || row_dirty[word]);
    end
  endgenerate

  // Hold the commit for the write cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      write_en_reg <= {ROW_WORDS{1'b0}};
      insert_reg   <= 1'b0;
      empty_reg    <= {ROW_WAYS{1'b0}};
    end else begin
      write_en_reg <= update_en;
      insert_reg   <= commit && |filled;
      empty_reg    <= {ROW_WAYS{commit}} & empty;
    end
  end

  always @(posedge clk) begin
    if (commit) begin
      bucket_reg     <= bucket;
      record_reg     <= {{(RECORDS - 1) {1'b0}}, 1'b1} << commit_record;
      insert_way_reg <= insert_index;
      session_reg    <= key_session;
      clord_reg      <= key_clord;
      slot_reg       <= commit_slot;
    end
  end

  // Read the corrected words of the committed record, which holds them
  // until its next lookup loads, two cycles after this write at the earliest
  always @(*) begin
    held_data = {ROW_BITS{1'b0}};
    for (held_record = 0; held_record < RECORDS; held_record = held_record + 1) begin
      if (record_reg[held_record]) begin
        held_data = held_data | rec_row_data[held_record*ROW_BITS+:ROW_BITS];
      end
    end
  end

  // Build the new way
  always @(*) begin
    entry = {WAY_BITS{1'b0}};
    entry[0+:WORD_W] = clord_reg;
    entry[WORD_W+WAY_SLOT_LSB+:SLOT_W] = slot_reg;
    entry[WORD_W+WAY_SESSION_LSB+:SESSION_W] = session_reg;
    entry[WORD_W+WAY_VALID_BIT] = 1'b1;
  end

  // Write emptied ways as zero, the filled way as the new entry, and
  // corrected words as held
  always @(*) begin
    for (data_way = 0; data_way < ROW_WAYS; data_way = data_way + 1) begin
      write_data_value[data_way*WAY_BITS+:WAY_BITS] =
          empty_reg[data_way] ? {WAY_BITS{1'b0}} :
          (insert_reg && (insert_way_reg == data_way[3:0])) ? entry : held_data[data_way*WAY_BITS+:WAY_BITS];
    end
  end

  assign write_en = write_en_reg;
  assign write_bucket = bucket_reg;
  assign write_data = write_data_value;
  assign write_insert = insert_reg;
  assign write_insert_way = insert_way_reg;
  assign write_session = session_reg;
  assign write_clord = clord_reg;
  assign write_slot = slot_reg;
  assign write_empty = empty_reg;

endmodule
