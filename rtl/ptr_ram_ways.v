// RAM split into ways

module ptr_ram_ways #(
    parameter DEPTH = 2048,
    parameter WAYS = 4,
    parameter WAY_WIDTH = 273,
    // Derived from DEPTH and never overridden
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input wire clk,
    input wire [WAYS-1:0] en,
    input wire [WAYS-1:0] we,
    input wire [ADDR_WIDTH-1:0] addr,
    input wire [WAYS*WAY_WIDTH-1:0] wdata,
    output wire [WAYS*WAY_WIDTH-1:0] rdata
);

  // Give every way its own array and write enable
  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      ptr_ram #(
          .DEPTH(DEPTH),
          .WIDTH(WAY_WIDTH)
      ) u_ram (
          .clk(clk),
          .en(en[way]),
          .we(we[way]),
          .addr(addr),
          .wdata(wdata[way*WAY_WIDTH+:WAY_WIDTH]),
          .rdata(rdata[way*WAY_WIDTH+:WAY_WIDTH])
      );
    end
  endgenerate

endmodule
