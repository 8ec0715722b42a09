// Synchronous first-word fall-through FIFO

module ptr_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    // Derived from DEPTH and never overridden
    parameter LEVEL_WIDTH = $clog2(DEPTH + 1)
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [      WIDTH-1:0] s_data,
    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [      WIDTH-1:0] m_data,
    output wire [LEVEL_WIDTH-1:0] level
);

  localparam POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [31:0] LAST_INDEX = DEPTH - 1;
  localparam [31:0] DEPTH_VALUE = DEPTH;
  localparam [POINTER_WIDTH-1:0] LAST_POINTER = LAST_INDEX[POINTER_WIDTH-1:0];
  localparam [LEVEL_WIDTH-1:0] FULL_LEVEL = DEPTH_VALUE[LEVEL_WIDTH-1:0];

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [POINTER_WIDTH-1:0] write_pointer_reg;
  reg [POINTER_WIDTH-1:0] write_pointer_next;
  reg [POINTER_WIDTH-1:0] read_pointer_reg;
  reg [POINTER_WIDTH-1:0] read_pointer_next;
  reg [LEVEL_WIDTH-1:0] level_reg;
  reg [LEVEL_WIDTH-1:0] level_next;
  reg ready_reg;
  reg valid_reg;

  wire push;
  wire pop;

  // A full FIFO refuses a push even in a cycle with a pop, which keeps
  // s_ready free of any path from m_ready. s_ready is a register cleared by
  // reset, so it rises one cycle after reset ends.
  assign push = s_valid && ready_reg;
  assign pop  = valid_reg && m_ready;

  // Advance pointers and level
  always @(*) begin
    write_pointer_next = write_pointer_reg;
    read_pointer_next = read_pointer_reg;
    level_next = level_reg;

    if (push) begin
      write_pointer_next = (write_pointer_reg == LAST_POINTER) ? {POINTER_WIDTH{1'b0}} : write_pointer_reg + 1'b1;
    end

    if (pop) begin
      read_pointer_next = (read_pointer_reg == LAST_POINTER) ? {POINTER_WIDTH{1'b0}} : read_pointer_reg + 1'b1;
    end

    if (push && !pop) begin
      level_next = level_reg + 1'b1;
    end else if (pop && !push) begin
      level_next = level_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {POINTER_WIDTH{1'b0}};
      read_pointer_reg <= {POINTER_WIDTH{1'b0}};
      level_reg <= {LEVEL_WIDTH{1'b0}};
      ready_reg <= 1'b0;
      valid_reg <= 1'b0;
    end else begin
      write_pointer_reg <= write_pointer_next;
      read_pointer_reg <= read_pointer_next;
      level_reg <= level_next;
      ready_reg <= (level_next != FULL_LEVEL);
      valid_reg <= (level_next != {LEVEL_WIDTH{1'b0}});
    end
  end

  // Store the pushed word
  always @(posedge clk) begin
    if (push) begin
      mem[write_pointer_reg] <= s_data;
    end
  end

  assign s_ready = ready_reg;
  assign m_valid = valid_reg;
  assign m_data  = mem[read_pointer_reg];
  assign level   = level_reg;

endmodule
