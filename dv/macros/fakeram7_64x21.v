// ASAP7 fakeram7_64x21 simulation model

// The platform's own model ORs a write into the old word, so simulation uses
// this one. Synthesis and layout read the platform LEF and Liberty instead.
module fakeram7_64x21 (
    output reg [20:0] rd_out,
    input wire [5:0] addr_in,
    input wire we_in,
    input wire [20:0] wd_in,
    input wire clk,
    input wire ce_in
);

  // Address A of a macro-built ptr_ram is word A % D of
  // <ram>.g_macro.g_row[A / D].g_col[C].g_cell.u_macro.mem, where D and W
  // are the depth and width of the macro, column C holds data bits W*C+W-1
  // down to W*C and the pad bits of the last column are zero. A ptr_ram of up
  // to 64 words uses fakeram7_64x21, one of up to 256 words fakeram7_256x32
  // and a deeper one fakeram7_2048x39. A flop-built ptr_ram holds word A in
  // <ram>.g_flop.mem[A].
  reg [20:0] mem[0:63]  /*verilator public_flat_rw*/;

  // Fill with garbage on request
  // Icarus starts every word at X, where the real macro powers up with
  // arbitrary bits. A gate-level run passes +ram_random to load random words
  // instead, so that X-pessimism on reads of unwritten words stays out of it.
  integer fill_index;
  // Only 21 of the 64 random bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] fill_word;
  /* verilator lint_on UNUSEDSIGNAL */
  initial begin
    if ($test$plusargs("ram_random")) begin
      for (fill_index = 0; fill_index < 64; fill_index = fill_index + 1) begin
        fill_word = {$random, $random};
        mem[fill_index] = fill_word[20:0];
      end
    end
  end

  // Write or read one word
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        // Read data is not specified on a write cycle, so drive X to expose
        // any caller that uses it.
        rd_out <= 21'bx;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
