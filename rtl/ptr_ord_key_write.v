// Order key way write stage

`include "ptr_defs.vh"

module ptr_ord_key_write #(
    parameter SESSION_W = 10,
    parameter SLOT_W = 15,
    parameter BUCKET_W = 12,
    // Derived, never overridden
    parameter ROW_WORDS = 4 * 4 * 2,
    parameter ROW_CODE_BITS = ROW_WORDS * `PTR_CODE_W
) (
    input wire clk,
    input wire rst_n,
    // Commit of one record's op, X2
    input wire commit,
    input wire commit_insert,
    input wire [SLOT_W-1:0] commit_slot,
    input wire commit_delete,
    // Search results of the committing record
    input wire [4*BUCKET_W-1:0] bucket,
    input wire [SESSION_W-1:0] key_session,
    input wire [`PTR_CLORD_W-1:0] key_clord,
    input wire [15:0] match,
    input wire [15:0] used,
    input wire clear,
    input wire [3:0] clear_way,
    // Word writes in the following write cycle, and the ways they fill or empty
    output wire [ROW_WORDS-1:0] write_en,
    output wire [4*BUCKET_W-1:0] write_bucket,
    output wire [ROW_CODE_BITS-1:0] write_code,
    output wire write_insert,
    output wire [3:0] write_insert_way,
    output wire [SESSION_W-1:0] write_session,
    output wire [`PTR_CLORD_W-1:0] write_clord,
    output wire [SLOT_W-1:0] write_slot,
    output wire [15:0] write_empty
);

  localparam BANKS = 4;
  localparam WAYS = 4;
  localparam ROW_WAYS = 16;
  localparam WORD_W = `PTR_WORD_W;
  localparam CODE_W = `PTR_CODE_W;
  localparam WAY_CODE_BITS = 2 * CODE_W;

  // Second word of a way
  localparam WAY_SLOT_LSB = 0;
  localparam WAY_SESSION_LSB = 16;
  localparam WAY_VALID_BIT = 31;

  reg [2:0] bank_load[0:BANKS-1];
  reg [1:0] insert_bank;
  reg [1:0] insert_way;
  reg insert_found;
  reg [2:0] least_load;
  wire [3:0] insert_index;
  integer load_bank;
  integer load_way;
  integer free_way;

  wire insert;
  reg [ROW_WAYS-1:0] empty;
  reg [ROW_WAYS-1:0] filled;
  reg [ROW_WAYS-1:0] written;
  wire [ROW_WORDS-1:0] update_en;
  integer update_way;

  reg [ROW_WORDS-1:0] write_en_reg;
  reg [4*BUCKET_W-1:0] bucket_reg;
  reg insert_reg;
  reg [3:0] insert_way_reg;
  reg [SESSION_W-1:0] session_reg;
  reg [`PTR_CLORD_W-1:0] clord_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [ROW_WAYS-1:0] empty_reg;

  reg [WORD_W-1:0] entry_word1;
  wire [WAY_CODE_BITS-1:0] entry_code;
  reg [ROW_CODE_BITS-1:0] write_code_value;
  integer code_way;

  // Pick the least loaded bank and its first free way
  always @(*) begin
    insert_found = 1'b0;
    insert_bank = 2'd0;
    insert_way = 2'd0;
    least_load = 3'd4;
    for (load_bank = 0; load_bank < BANKS; load_bank = load_bank + 1) begin
      bank_load[load_bank] = 3'd0;
      for (load_way = 0; load_way < WAYS; load_way = load_way + 1) begin
        bank_load[load_bank] = bank_load[load_bank] + {2'd0, used[load_bank*WAYS+load_way]};
      end
      if (bank_load[load_bank] < least_load) begin
        least_load  = bank_load[load_bank];
        insert_bank = load_bank[1:0];
      end
    end
    for (free_way = WAYS - 1; free_way >= 0; free_way = free_way - 1) begin
      if (!used[{insert_bank, free_way[1:0]}]) begin
        insert_way = free_way[1:0];
        insert_found = 1'b1;
      end
    end
  end

  assign insert_index = {insert_bank, insert_way};
  assign insert = commit_insert && insert_found;

  // Empty the cleared and deleted ways, else fill the free one
  always @(*) begin
    for (update_way = 0; update_way < ROW_WAYS; update_way = update_way + 1) begin
      empty[update_way] = (clear && (clear_way == update_way[3:0])) || (commit_delete && match[update_way]);
      filled[update_way] = !empty[update_way] && insert && (insert_index == update_way[3:0]);
      written[update_way] = empty[update_way] || filled[update_way];
    end
  end

  // Write both words of a changed way
  genvar word;
  generate
    for (word = 0; word < ROW_WORDS; word = word + 1) begin : g_word
      assign update_en[word] = commit && written[word/2];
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
      insert_way_reg <= insert_index;
      session_reg    <= key_session;
      clord_reg      <= key_clord;
      slot_reg       <= commit_slot;
    end
  end

  // Build and encode the new way
  always @(*) begin
    entry_word1 = {WORD_W{1'b0}};
    entry_word1[WAY_SLOT_LSB+:SLOT_W] = slot_reg;
    entry_word1[WAY_SESSION_LSB+:SESSION_W] = session_reg;
    entry_word1[WAY_VALID_BIT] = 1'b1;
  end

  ptr_secded_enc u_enc_clord (
      .data(clord_reg),
      .code(entry_code[0+:CODE_W])
  );

  ptr_secded_enc u_enc_slot (
      .data(entry_word1),
      .code(entry_code[CODE_W+:CODE_W])
  );

  // Offer the new entry to every way, or the zero code word when the commit
  // empties. A commit never both fills and empties, and only its own ways
  // are enabled.
  always @(*) begin
    for (code_way = 0; code_way < ROW_WAYS; code_way = code_way + 1) begin
      write_code_value[code_way*WAY_CODE_BITS+:WAY_CODE_BITS] = insert_reg ? entry_code : {WAY_CODE_BITS{1'b0}};
    end
  end

  assign write_en = write_en_reg;
  assign write_bucket = bucket_reg;
  assign write_code = write_code_value;
  assign write_insert = insert_reg;
  assign write_insert_way = insert_way_reg;
  assign write_session = session_reg;
  assign write_clord = clord_reg;
  assign write_slot = slot_reg;
  assign write_empty = empty_reg;

endmodule
