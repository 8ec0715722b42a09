// Order key table banks

`include "ptr_defs.vh"

module ptr_ord_keys #(
    parameter BUCKETS   = 4096,
    // Derived, never overridden
    parameter BUCKET_W  = $clog2(BUCKETS),
    parameter ROW_BITS  = 4 * 4 * 2 * `PTR_WORD_W,
    parameter ROW_WORDS = 4 * 4 * 2
) (
    input wire clk,
    // Init sweep
    input wire init_write,
    input wire [BUCKET_W-1:0] init_index,
    // Lookup of one bucket in every bank
    input wire read_en,
    input wire [4*BUCKET_W-1:0] read_bucket,
    // Bucket writes, one bank each
    input wire [3:0] write_en,
    input wire [4*BUCKET_W-1:0] write_bucket,
    input wire [ROW_BITS-1:0] write_data,
    input wire [ROW_WORDS-1:0] write_poison,
    // Decoded read data, the cycle after read_en
    output wire [ROW_BITS-1:0] read_data,
    output wire [ROW_WORDS-1:0] read_single,
    output wire [ROW_WORDS-1:0] read_double
);

  localparam BANKS = 4;
  localparam WORD_W = `PTR_WORD_W;
  localparam CODE_W = `PTR_CODE_W;
  localparam BANK_WORDS = ROW_WORDS / BANKS;
  localparam BANK_CODE_BITS = BANK_WORDS * CODE_W;

  // A poisoned word is written with two check bits inverted, so it reads
  // back as a double-bit error and stays poisoned.
  localparam [CODE_W-1:0] POISON_FLIP = {{(CODE_W - WORD_W - 2) {1'b0}}, 2'b11, {WORD_W{1'b0}}};

  genvar bank;
  genvar word;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [BANK_CODE_BITS-1:0] write_code;
      wire [BANK_CODE_BITS-1:0] read_code;
      wire ram_en;
      wire ram_we;
      wire [BUCKET_W-1:0] ram_addr;
      wire [BANK_CODE_BITS-1:0] ram_wdata;

      // Encode and decode every word of the bucket
      for (word = 0; word < BANK_WORDS; word = word + 1) begin : g_word
        localparam ROW_WORD = bank * BANK_WORDS + word;

        wire [CODE_W-1:0] code;

        ptr_secded_enc u_enc (
            .data(write_data[ROW_WORD*WORD_W+:WORD_W]),
            .code(code)
        );

        assign write_code[word*CODE_W+:CODE_W] = write_poison[ROW_WORD] ? (code ^ POISON_FLIP) : code;

        ptr_secded_dec u_dec (
            .code(read_code[word*CODE_W+:CODE_W]),
            .data(read_data[ROW_WORD*WORD_W+:WORD_W]),
            .single_error(read_single[ROW_WORD]),
            .double_error(read_double[ROW_WORD])
        );
      end

      // Sweep, write or read the bank
      assign ram_en = init_write || write_en[bank] || read_en;
      assign ram_we = init_write || write_en[bank];
      assign ram_addr = init_write ? init_index :
          write_en[bank] ? write_bucket[bank*BUCKET_W+:BUCKET_W] : read_bucket[bank*BUCKET_W+:BUCKET_W];
      assign ram_wdata = init_write ? {BANK_CODE_BITS{1'b0}} : write_code;

      ptr_ram #(
          .DEPTH(BUCKETS),
          .WIDTH(BANK_CODE_BITS)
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

endmodule
