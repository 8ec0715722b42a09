// Pipelined 32x32 unsigned multiplier

module ptr_mul32 (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        in_valid,
    input  wire [31:0] a,
    input  wire [31:0] b,
    output wire        out_valid,
    output wire [63:0] product
);

  localparam HALF_WIDTH = 16;

  reg [2*HALF_WIDTH-1:0] low_low_reg;
  reg [2*HALF_WIDTH-1:0] low_high_reg;
  reg [2*HALF_WIDTH-1:0] high_low_reg;
  reg [2*HALF_WIDTH-1:0] high_high_reg;
  reg [2*HALF_WIDTH:0] middle_sum_reg;
  reg [2*HALF_WIDTH-1:0] low_reg;
  reg [2*HALF_WIDTH-1:0] high_reg;
  reg [63:0] product_reg;
  reg [2:0] valid_reg;

  // Form the partial products
  always @(posedge clk) begin
    low_low_reg   <= a[HALF_WIDTH-1:0] * b[HALF_WIDTH-1:0];
    low_high_reg  <= a[HALF_WIDTH-1:0] * b[2*HALF_WIDTH-1:HALF_WIDTH];
    high_low_reg  <= a[2*HALF_WIDTH-1:HALF_WIDTH] * b[HALF_WIDTH-1:0];
    high_high_reg <= a[2*HALF_WIDTH-1:HALF_WIDTH] * b[2*HALF_WIDTH-1:HALF_WIDTH];
  end

  // Sum the cross terms
  always @(posedge clk) begin
    middle_sum_reg <= {1'b0, low_high_reg} + {1'b0, high_low_reg};
    low_reg <= low_low_reg;
    high_reg <= high_high_reg;
  end

  // Add the cross terms at bit 16, so the final adder is 48 bits wide
  always @(posedge clk) begin
    product_reg[HALF_WIDTH-1:0] <= low_reg[HALF_WIDTH-1:0];
    product_reg[63:HALF_WIDTH] <= {high_reg, low_reg[2*HALF_WIDTH-1:HALF_WIDTH]} + {15'd0, middle_sum_reg};
  end

  // Track valid operands
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 3'b000;
    end else begin
      valid_reg <= {valid_reg[1:0], in_valid};
    end
  end

  assign out_valid = valid_reg[2];
  assign product   = product_reg;

endmodule
