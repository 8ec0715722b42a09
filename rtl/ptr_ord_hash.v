// Order key hash

module ptr_ord_hash #(
    parameter SESSION_W = 10,
    parameter BUCKET_W  = 12
) (
    input  wire [ SESSION_W-1:0] session,
    input  wire [          31:0] clord,
    output wire [4*BUCKET_W-1:0] bucket
);

  localparam BANKS = 4;
  localparam KEY_W = 48;
  localparam MASKS_PER_BANK = 16;

  // Each bucket bit is the parity of the key under one mask. The masks come
  // from a fixed xorshift64 sequence, so the testbench can rebuild them.
  function [KEY_W-1:0] hash_mask;
    input integer index;
    reg [63:0] state;
    integer step;
    begin
      state = 64'h9e37_79b9_7f4a_7c15;
      for (step = 0; step <= index; step = step + 1) begin
        state = state ^ (state << 13);
        state = state ^ (state >> 7);
        state = state ^ (state << 17);
      end
      hash_mask = state[KEY_W-1:0];
    end
  endfunction

  wire [KEY_W-1:0] key;

  assign key = {{(KEY_W - 32 - SESSION_W) {1'b0}}, session, clord};

  // Fold the key into one bucket per bank
  genvar bank;
  genvar bit_index;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      for (bit_index = 0; bit_index < BUCKET_W; bit_index = bit_index + 1) begin : g_bit
        localparam [KEY_W-1:0] MASK = hash_mask(bank * MASKS_PER_BANK + bit_index);

        assign bucket[bank*BUCKET_W+bit_index] = ^(key & MASK);
      end
    end
  endgenerate

endmodule
