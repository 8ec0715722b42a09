// ASAP7 fakeregfile_64x64 simulation model

// The platform's own model has the ports of a one-port RAM rather than the
// ones in the LEF and Liberty, so simulation uses this one. Synthesis and
// layout read the platform LEF and Liberty instead.
module fakeregfile_64x64 (
    output reg [63:0] rdata_out,
    input wire [5:0] raddr_in,
    input wire ren_in,
    input wire rclk,
    input wire [5:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in,
    input wire wen_in,
    input wire wclk
);

  // Word A of a macro-built ptr_regfile is <regfile>.g_macro.u_macro.mem[A].
  // A flop-built ptr_regfile holds it in <regfile>.g_flop.mem[A].
  reg [63:0] mem[0:63]  /*verilator public_flat_rw*/;

  // Fill with garbage on request
  // Icarus starts every word at X, where the real macro powers up with
  // arbitrary bits. A gate-level run passes +ram_random to load random words
  // instead, so that X-pessimism on reads of unwritten words stays out of it.
  // The formal front end has no plusargs, and leaves the words unconstrained.
`ifndef FORMAL
  integer fill_index;
  initial begin
    if ($test$plusargs("ram_random")) begin
      for (fill_index = 0; fill_index < 64; fill_index = fill_index + 1) begin
        mem[fill_index] = {$random, $random};
      end
    end
  end
`endif

  // Write the bits whose mask bit is set
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // Read one word into the output register
  // Neither the Liberty nor the LEF says what a read of the word being
  // written returns, so drive X to expose any caller that uses it. The check
  // assumes that wclk and rclk are the same clock.
  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= 64'bx;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule
