// Hsiao SECDED (39,32) encoder

module ptr_secded_enc (
    input  wire [31:0] data,
    output wire [38:0] code
);

  localparam DATA_WIDTH = 32;
  localparam CHECK_WIDTH = 7;

  // Data bit j has the j-th column of the 35 weight-three patterns in
  // ascending order, less 7'h23, 7'h4c and 7'h70, which leaves 13 or 14 ones
  // in every row. Check bit k has column 1 << k.
  localparam [CHECK_WIDTH*DATA_WIDTH-1:0] CHECK_MASKS = {
    32'hfff80000,  // check 6
    32'hf007fc00,  // check 5
    32'h0f0783f0,  // check 4
    32'h88c4738e,  // check 3
    32'h44324e6d,  // check 2
    32'h22a9295b,  // check 1
    32'h115894b7  // check 0
  };

  // Copy the data bits
  assign code[DATA_WIDTH-1:0] = data;

  // Compute the check bits
  genvar check_index;
  generate
    for (check_index = 0; check_index < CHECK_WIDTH; check_index = check_index + 1) begin : g_check
      assign code[DATA_WIDTH+check_index] = ^(data & CHECK_MASKS[check_index*DATA_WIDTH+:DATA_WIDTH]);
    end
  endgenerate

endmodule
