// Two-port register file wrapper

module ptr_regfile #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    // Derived from DEPTH and never overridden
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input wire clk,
    input wire we,
    input wire [ADDR_WIDTH-1:0] waddr,
    input wire [WIDTH-1:0] wdata,
    input wire re,
    input wire [ADDR_WIDTH-1:0] raddr,
    output wire [WIDTH-1:0] rdata
);

  generate
    if ((DEPTH == 64) && (WIDTH == 64)) begin : g_macro
      // Neither the LEF nor the Liberty gives the write mask polarity. The
      // mask is tied high on the assumption that a set bit is written, which
      // is what the simulation model does.
      fakeregfile_64x64 u_macro (
          .rdata_out(rdata),
          .raddr_in(raddr),
          .ren_in(re),
          .rclk(clk),
          .waddr_in(waddr),
          .wdata_in(wdata),
          .wmask_in({WIDTH{1'b1}}),
          .wen_in(we),
          .wclk(clk)
      );

    end else begin : g_flop
      // Keep the storage visible to testbench backdoor access
      reg [WIDTH-1:0] mem[0:DEPTH-1]  /*verilator public_flat_rw*/;
      reg [WIDTH-1:0] rdata_reg;

      // Write one word
      always @(posedge clk) begin
        if (we) begin
          mem[waddr] <= wdata;
        end
      end

      // Read one word into the output register
      always @(posedge clk) begin
        if (re) begin
          rdata_reg <= mem[raddr];
        end
      end

      assign rdata = rdata_reg;

    end
  endgenerate

endmodule
