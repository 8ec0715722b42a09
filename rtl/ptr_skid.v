// Two-entry skid buffer

module ptr_skid #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg valid_reg;
  reg [WIDTH-1:0] data_reg;
  reg skid_valid_reg;
  reg skid_valid_next;
  reg [WIDTH-1:0] skid_data_reg;
  reg ready_reg;

  wire push;
  wire output_free;

  assign push = s_valid && ready_reg;
  assign output_free = !valid_reg || m_ready;

  // Park a word that arrives while the output stalls
  always @(*) begin
    if (output_free) begin
      skid_valid_next = 1'b0;
    end else if (push) begin
      skid_valid_next = 1'b1;
    end else begin
      skid_valid_next = skid_valid_reg;
    end
  end

  // Keep s_ready low through reset and for one cycle after it
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      ready_reg <= 1'b0;
    end else begin
      if (output_free) begin
        valid_reg <= skid_valid_reg || push;
      end
      skid_valid_reg <= skid_valid_next;
      ready_reg <= !skid_valid_next;
    end
  end

  // Move data
  always @(posedge clk) begin
    if (output_free) begin
      data_reg <= skid_valid_reg ? skid_data_reg : s_data;
    end
    if (push && !output_free) begin
      skid_data_reg <= s_data;
    end
  end

  assign s_ready = ready_reg;
  assign m_valid = valid_reg;
  assign m_data  = data_reg;

endmodule
