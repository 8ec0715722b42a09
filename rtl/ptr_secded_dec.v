// Hsiao SECDED (39,32) decoder

module ptr_secded_dec (
    input  wire [38:0] code,
    output wire [31:0] data,
    output wire        single_error,
    output wire        double_error
);

  localparam DATA_WIDTH = 32;
  localparam CHECK_WIDTH = 7;

  wire [CHECK_WIDTH-1:0] syndrome;
  wire [DATA_WIDTH-1:0] data_flip;
  wire [CHECK_WIDTH-1:0] check_flip;

  // Compute the syndrome
  // Only the check bits of the recoded word are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [38:0] recoded;
  /* verilator lint_on UNUSEDSIGNAL */

  ptr_secded_enc u_recode (
      .data(code[DATA_WIDTH-1:0]),
      .code(recoded)
  );

  assign syndrome = recoded[DATA_WIDTH+:CHECK_WIDTH] ^ code[DATA_WIDTH+:CHECK_WIDTH];

  // Match the syndrome against every column
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < DATA_WIDTH; bit_index = bit_index + 1) begin : g_data_bit
      localparam [DATA_WIDTH-1:0] ONE_HOT = 1 << bit_index;

      // Only the check bits of this column code are used.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [38:0] column;
      /* verilator lint_on UNUSEDSIGNAL */

      ptr_secded_enc u_column (
          .data(ONE_HOT),
          .code(column)
      );

      assign data_flip[bit_index] = (syndrome == column[DATA_WIDTH+:CHECK_WIDTH]);
    end

    for (bit_index = 0; bit_index < CHECK_WIDTH; bit_index = bit_index + 1) begin : g_check_bit
      localparam [CHECK_WIDTH-1:0] ONE_HOT = 1 << bit_index;

      assign check_flip[bit_index] = (syndrome == ONE_HOT);
    end
  endgenerate

  // Correct one bit and classify the rest
  assign data = code[DATA_WIDTH-1:0] ^ data_flip;
  assign single_error = |{data_flip, check_flip};
  assign double_error = (syndrome != {CHECK_WIDTH{1'b0}}) && !single_error;

endmodule
