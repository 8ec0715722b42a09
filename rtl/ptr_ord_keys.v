// Order key table banks

`include "ptr_defs.vh"

module ptr_ord_keys #(
    parameter BUCKETS   = 4096,
    parameter SESSION_W = 10,
    parameter SLOT_W    = 15,
    // Derived, never overridden
    parameter BUCKET_W  = $clog2(BUCKETS),
    parameter ROW_BITS  = 4 * 4 * 2 * `PTR_WORD_W,
    parameter ROW_WORDS = 4 * 4 * 2,
    parameter ROW_CODE_BITS = ROW_WORDS * `PTR_CODE_W
) (
    input wire clk,
    input wire rst_n,
    // Init sweep
    input wire init_write,
    input wire [BUCKET_W-1:0] init_index,
    // Lookup of one bucket in every bank
    input wire read_en,
    input wire read_scrub,
    input wire [4*BUCKET_W-1:0] read_bucket,
    // Bucket of an auxiliary lookup, whenever one is granted
    input wire [4*BUCKET_W-1:0] scrub_bucket,
    // Key searched in the read data, the cycle after read_en
    input wire [SESSION_W-1:0] search_session,
    input wire [`PTR_CLORD_W-1:0] search_clord,
    // Code word writes, one bucket per bank
    input wire [ROW_WORDS-1:0] write_en,
    input wire [4*BUCKET_W-1:0] write_bucket,
    input wire [ROW_CODE_BITS-1:0] write_code,
    // Decoded read data and its search, the cycle after read_en
    output wire [ROW_BITS-1:0] read_data,
    output wire [ROW_WORDS-1:0] read_single,
    output wire [ROW_WORDS-1:0] read_double,
    output wire [15:0] read_match,
    output wire [15:0] read_used,
    output wire [15:0] read_maybe,
    output wire [SLOT_W-1:0] read_slot
);

  localparam BANKS = 4;
  localparam WORD_W = `PTR_WORD_W;
  localparam CODE_W = `PTR_CODE_W;
  localparam CHECK_W = CODE_W - WORD_W;
  localparam BANK_WORDS = ROW_WORDS / BANKS;
  localparam BANK_CODE_BITS = BANK_WORDS * CODE_W;
  localparam ROW_WAYS = ROW_WORDS / 2;
  localparam WAY_BITS = 2 * WORD_W;

  // Second word of a way
  localparam WAY_SLOT_LSB = 0;
  localparam WAY_SESSION_LSB = 16;
  localparam WAY_VALID_BIT = 31;

  reg scrub_reg;
  reg [4*BUCKET_W-1:0] scrub_bucket_reg;

  reg [ROW_WAYS-1:0] match_value;
  reg [ROW_WAYS-1:0] used_value;
  reg [ROW_WAYS-1:0] maybe_value;
  reg [SLOT_W-1:0] slot_value;
  reg [WORD_W-1:0] word0;
  reg [WORD_W-1:0] word1;
  reg poison0;
  reg poison1;
  reg session_equal;
  integer search_way;

  // Hold a scrubbing lookup for its write-back in the next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_reg <= 1'b0;
    end else begin
      scrub_reg <= read_en && read_scrub;
    end
  end

  always @(posedge clk) begin
    scrub_bucket_reg <= scrub_bucket;
  end

  genvar bank;
  genvar word;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [BANK_CODE_BITS-1:0] read_code;
      wire [BANK_CODE_BITS-1:0] fixed_code;
      wire [BANK_WORDS-1:0] bank_write;
      wire [BANK_WORDS-1:0] scrub_write;
      wire ram_en;
      wire [BANK_WORDS-1:0] ram_we;
      wire [BUCKET_W-1:0] ram_addr;
      wire [BANK_CODE_BITS-1:0] ram_wdata;

      // Decode every word of the bucket
      for (word = 0; word < BANK_WORDS; word = word + 1) begin : g_word
        localparam ROW_WORD = bank * BANK_WORDS + word;

        wire [WORD_W-1:0] stored_data;
        wire [CHECK_W-1:0] stored_check;
        // Only the check bits of the recoded word are used.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [CODE_W-1:0] recoded;
        /* verilator lint_on UNUSEDSIGNAL */

        assign stored_data  = read_code[word*CODE_W+:WORD_W];
        assign stored_check = read_code[word*CODE_W+WORD_W+:CHECK_W];

        ptr_secded_dec u_dec (
            .code(read_code[word*CODE_W+:CODE_W]),
            .data(read_data[ROW_WORD*WORD_W+:WORD_W]),
            .single_error(read_single[ROW_WORD]),
            .double_error(read_double[ROW_WORD])
        );

        // Correct the check bits for a write-back. A word whose data bit
        // flipped keeps its stored check bits, and any other correctable word
        // takes those of its data. Synthesis merges this encoder with the
        // identical one inside the decoder.
        ptr_secded_enc u_recode (
            .data(stored_data),
            .code(recoded)
        );

        assign fixed_code[word*CODE_W+:CODE_W] = {
          (read_data[ROW_WORD*WORD_W+:WORD_W] != stored_data) ? stored_check : recoded[WORD_W+:CHECK_W],
          read_data[ROW_WORD*WORD_W+:WORD_W]
        };
      end

      // Sweep, write, scrub or read the bank
      // Each code word is one macro column with its own write enable, so a
      // write touches only the words it names. A scrubbing lookup is never
      // granted in a cycle whose commit writes in the next one, so its
      // corrected words go straight back from the decoders.
      assign bank_write = write_en[bank*BANK_WORDS+:BANK_WORDS];
      assign scrub_write = {BANK_WORDS{scrub_reg}} & read_single[bank*BANK_WORDS+:BANK_WORDS];
      assign ram_en = init_write || |bank_write || |scrub_write || read_en;
      assign ram_we = init_write ? {BANK_WORDS{1'b1}} : bank_write | scrub_write;
      assign ram_addr = init_write ? init_index :
          |bank_write ? write_bucket[bank*BUCKET_W+:BUCKET_W] :
          scrub_reg ? scrub_bucket_reg[bank*BUCKET_W+:BUCKET_W] : read_bucket[bank*BUCKET_W+:BUCKET_W];
      assign ram_wdata = init_write ? {BANK_CODE_BITS{1'b0}} :
          |bank_write ? write_code[bank*BANK_CODE_BITS+:BANK_CODE_BITS] : fixed_code;

      ptr_ram #(
          .DEPTH(BUCKETS),
          .WIDTH(BANK_CODE_BITS),
          .WRITE_PARTS(BANK_WORDS)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(read_code)
      );
    end
  endgenerate

  // Search every way for the key and mark the used ways
  always @(*) begin
    slot_value = {SLOT_W{1'b0}};
    for (search_way = ROW_WAYS - 1; search_way >= 0; search_way = search_way - 1) begin
      word0 = read_data[search_way*WAY_BITS+:WORD_W];
      word1 = read_data[search_way*WAY_BITS+WORD_W+:WORD_W];
      poison0 = read_double[2*search_way];
      poison1 = read_double[2*search_way+1];
      session_equal = word1[WAY_VALID_BIT] && (word1[WAY_SESSION_LSB+:SESSION_W] == search_session);

      match_value[search_way] = !poison0 && !poison1 && session_equal && (word0 == search_clord);
      used_value[search_way] = poison1 || word1[WAY_VALID_BIT];

      // A poisoned way could hold the key
      maybe_value[search_way] = poison1 || (poison0 && session_equal);

      if (match_value[search_way]) begin
        slot_value = word1[WAY_SLOT_LSB+:SLOT_W];
      end
    end
  end

  assign read_match = match_value;
  assign read_used = used_value;
  assign read_maybe = maybe_value;
  assign read_slot = slot_value;

endmodule
