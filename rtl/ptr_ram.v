// Single-port RAM wrapper

module ptr_ram #(
    parameter DEPTH = 2048,
    parameter WIDTH = 39,
    // Equal slices of the word, each with its own write enable
    parameter WRITE_PARTS = 1,
    // Derived from DEPTH and never overridden
    parameter ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input wire clk,
    input wire en,
    input wire [WRITE_PARTS-1:0] we,
    input wire [ADDR_WIDTH-1:0] addr,
    input wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  // Pick the storage by array size
  // Arrays of up to 256 words and more than 1,024 bits go into the smallest
  // macro that holds their depth, because even one such macro is far smaller
  // than 1,024 flops and their read multiplexer. Deeper arrays keep the
  // 4,096-bit flop limit.
  localparam SMALL_LIMIT = 1024;
  localparam FLOP_LIMIT = 4096;

  // Macro geometry
  // The 64-word arrays use fakeram7_64x21, which pads widths 39, 78 and 312
  // by at most 6 bits and takes the least area per bit of the 64-word macros.
  // The 256-word arrays use fakeram7_256x32, which pads every width in the
  // design less than fakeram7_256x34 does and is the smaller macro.
  localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 : 2048;
  localparam MACRO_WIDTH = (DEPTH <= 64) ? 21 : (DEPTH <= 256) ? 32 : 39;
  localparam MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam PART_WIDTH = WIDTH / WRITE_PARTS;

  // Slices that do not fill whole macro columns keep the array in flops,
  // because the macros have no write mask
  localparam USE_FLOPS = (DEPTH * WIDTH <= SMALL_LIMIT) || (DEPTH > 256 && DEPTH * WIDTH <= FLOP_LIMIT) ||
      (WRITE_PARTS > 1 && PART_WIDTH % MACRO_WIDTH != 0);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PART_COLUMNS = (PART_WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

  wire write;

  assign write = |we;

  generate
    if (USE_FLOPS) begin : g_flop
      // Keep the storage visible to testbench backdoor access
      reg [WIDTH-1:0] mem[0:DEPTH-1]  /*verilator public_flat_rw*/;
      reg [WIDTH-1:0] rdata_reg;
      integer part;

      // Write the enabled slices of one word, or read it
      always @(posedge clk) begin
        if (en) begin
          if (write) begin
            for (part = 0; part < WRITE_PARTS; part = part + 1) begin
              if (we[part]) begin
                mem[addr][part*PART_WIDTH+:PART_WIDTH] <= wdata[part*PART_WIDTH+:PART_WIDTH];
              end
            end
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macro
      wire [MACRO_ADDR_WIDTH-1:0] macro_addr;
      wire [ROW_WIDTH-1:0] row_select;
      wire [PADDED_WIDTH-1:0] padded_wdata;
      wire [ROWS*PADDED_WIDTH-1:0] row_rdata;
      reg [ROW_WIDTH-1:0] row_reg;

      // Split the address into row and word
      if (ROWS > 1) begin : g_split
        assign macro_addr = addr[MACRO_ADDR_WIDTH-1:0];
        assign row_select = addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      end else if (ADDR_WIDTH < MACRO_ADDR_WIDTH) begin : g_short
        assign macro_addr = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, addr};
        assign row_select = {ROW_WIDTH{1'b0}};
      end else begin : g_single
        assign macro_addr = addr;
        assign row_select = {ROW_WIDTH{1'b0}};
      end

      // Tile rows and columns
      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_WIDTH-1:0] ROW_INDEX = row;

        wire row_enable;

        assign row_enable = en && (row_select == ROW_INDEX);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] column_rdata;
          wire column_write;
          wire column_enable;

          // Leave a column idle while others of its row are written, so
          // that its output keeps the last read
          assign column_write  = we[column/PART_COLUMNS];
          assign column_enable = row_enable && (column_write || !write);

          assign row_rdata[row*PADDED_WIDTH+column*MACRO_WIDTH+:MACRO_WIDTH] = column_rdata;

          // Place the macro of this geometry
          // Every branch has the same label, so that the storage is at
          // g_macro.g_row[R].g_col[C].g_cell.u_macro.mem in every build.
          if (MACRO_DEPTH == 64) begin : g_cell
            fakeram7_64x21 u_macro (
                .rd_out (column_rdata),
                .addr_in(macro_addr),
                .we_in  (column_write),
                .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .clk    (clk),
                .ce_in  (column_enable)
            );
          end else if (MACRO_DEPTH == 256) begin : g_cell
            fakeram7_256x32 u_macro (
                .rd_out (column_rdata),
                .addr_in(macro_addr),
                .we_in  (column_write),
                .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .clk    (clk),
                .ce_in  (column_enable)
            );
          end else begin : g_cell
            fakeram7_2048x39 u_macro (
                .rd_out (column_rdata),
                .addr_in(macro_addr),
                .we_in  (column_write),
                .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .clk    (clk),
                .ce_in  (column_enable)
            );
          end
        end
      end

      // Track the row of the last read
      always @(posedge clk) begin
        if (en && !write) begin
          row_reg <= row_select;
        end
      end

      // Pad the last column and select the row read
      if (PADDED_WIDTH > WIDTH) begin : g_pad
        // The pad bits of the last column are written as zero and never read.
        /* verilator lint_off UNUSEDSIGNAL */
        wire [PADDED_WIDTH-1:0] selected_rdata;
        /* verilator lint_on UNUSEDSIGNAL */

        assign padded_wdata = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wdata};
        assign selected_rdata = row_rdata[row_reg*PADDED_WIDTH+:PADDED_WIDTH];
        assign rdata = selected_rdata[WIDTH-1:0];
      end else begin : g_no_pad
        assign padded_wdata = wdata;
        assign rdata = row_rdata[row_reg*PADDED_WIDTH+:PADDED_WIDTH];
      end

    end
  endgenerate

endmodule
