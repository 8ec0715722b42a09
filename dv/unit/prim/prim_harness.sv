// Shared primitive test harness

module prim_harness (
    input logic clk,
    input logic rst_n,

    input  logic        ram16_en,
    input  logic        ram16_we,
    input  logic [ 3:0] ram16_addr,
    input  logic [38:0] ram16_wdata,
    output logic [38:0] ram16_rdata,

    input  logic        ram64_en,
    input  logic        ram64_we,
    input  logic [ 5:0] ram64_addr,
    input  logic [63:0] ram64_wdata,
    output logic [63:0] ram64_rdata,

    input  logic        ram1024_en,
    input  logic        ram1024_we,
    input  logic [ 9:0] ram1024_addr,
    input  logic [38:0] ram1024_wdata,
    output logic [38:0] ram1024_rdata,

    input  logic        ram2560_en,
    input  logic        ram2560_we,
    input  logic [11:0] ram2560_addr,
    input  logic [40:0] ram2560_wdata,
    output logic [40:0] ram2560_rdata,

    input  logic        ram4096_en,
    input  logic        ram4096_we,
    input  logic [11:0] ram4096_addr,
    input  logic [77:0] ram4096_wdata,
    output logic [77:0] ram4096_rdata,

    input  logic        regfile64_we,
    input  logic [ 5:0] regfile64_waddr,
    input  logic [63:0] regfile64_wdata,
    input  logic        regfile64_re,
    input  logic [ 5:0] regfile64_raddr,
    output logic [63:0] regfile64_rdata,

    input  logic        regfile16_we,
    input  logic [ 3:0] regfile16_waddr,
    input  logic [23:0] regfile16_wdata,
    input  logic        regfile16_re,
    input  logic [ 3:0] regfile16_raddr,
    output logic [23:0] regfile16_rdata,

    input  logic        ram32_en,
    input  logic        ram32_we,
    input  logic [ 4:0] ram32_addr,
    input  logic [77:0] ram32_wdata,
    output logic [77:0] ram32_rdata,

    input  logic        ram64x39_en,
    input  logic        ram64x39_we,
    input  logic [ 5:0] ram64x39_addr,
    input  logic [38:0] ram64x39_wdata,
    output logic [38:0] ram64x39_rdata,

    input  logic        ram128_en,
    input  logic        ram128_we,
    input  logic [ 6:0] ram128_addr,
    input  logic [35:0] ram128_wdata,
    output logic [35:0] ram128_rdata,

    input  logic        ram256_en,
    input  logic        ram256_we,
    input  logic [ 7:0] ram256_addr,
    input  logic [79:0] ram256_wdata,
    output logic [79:0] ram256_rdata,

    input  logic        ram512_en,
    input  logic        ram512_we,
    input  logic [ 8:0] ram512_addr,
    input  logic [ 7:0] ram512_wdata,
    output logic [ 7:0] ram512_rdata,

    input  logic [31:0] enc_data,
    output logic [38:0] enc_code,
    input  logic [38:0] dec_code,
    output logic [31:0] dec_data,
    output logic        dec_single_error,
    output logic        dec_double_error,

    input  logic       fifo4_s_valid,
    output logic       fifo4_s_ready,
    input  logic [7:0] fifo4_s_data,
    output logic       fifo4_m_valid,
    input  logic       fifo4_m_ready,
    output logic [7:0] fifo4_m_data,
    output logic [2:0] fifo4_level,

    input  logic        fifo5_s_valid,
    output logic        fifo5_s_ready,
    input  logic [15:0] fifo5_s_data,
    output logic        fifo5_m_valid,
    input  logic        fifo5_m_ready,
    output logic [15:0] fifo5_m_data,
    output logic [ 2:0] fifo5_level,

    input  logic       fifo1_s_valid,
    output logic       fifo1_s_ready,
    input  logic [3:0] fifo1_s_data,
    output logic       fifo1_m_valid,
    input  logic       fifo1_m_ready,
    output logic [3:0] fifo1_m_data,
    output logic [0:0] fifo1_level,

    input  logic        skid_s_valid,
    output logic        skid_s_ready,
    input  logic [11:0] skid_s_data,
    output logic        skid_m_valid,
    input  logic        skid_m_ready,
    output logic [11:0] skid_m_data,

    input  logic        mul_in_valid,
    input  logic [31:0] mul_a,
    input  logic [31:0] mul_b,
    output logic        mul_out_valid,
    output logic [63:0] mul_product,

    input logic        axis_tvalid,
    input logic        axis_tready,
    input logic [63:0] axis_tdata,
    input logic [ 7:0] axis_tkeep,
    input logic        axis_tlast,

    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic [ 2:0] apb_pprot,
    input logic        apb_pready,
    input logic [31:0] apb_prdata,
    input logic        apb_pslverr
);

  // Flop RAMs
  ptr_ram #(
      .DEPTH(512),
      .WIDTH(8)
  ) u_ram512 (
      .clk  (clk),
      .en   (ram512_en),
      .we   (ram512_we),
      .addr (ram512_addr),
      .wdata(ram512_wdata),
      .rdata(ram512_rdata)
  );

  ptr_ram #(
      .DEPTH(16),
      .WIDTH(39)
  ) u_ram16 (
      .clk  (clk),
      .en   (ram16_en),
      .we   (ram16_we),
      .addr (ram16_addr),
      .wdata(ram16_wdata),
      .rdata(ram16_rdata)
  );

  // Small macro RAMs
  ptr_ram #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_ram64 (
      .clk  (clk),
      .en   (ram64_en),
      .we   (ram64_we),
      .addr (ram64_addr),
      .wdata(ram64_wdata),
      .rdata(ram64_rdata)
  );

  ptr_ram #(
      .DEPTH(32),
      .WIDTH(78)
  ) u_ram32 (
      .clk  (clk),
      .en   (ram32_en),
      .we   (ram32_we),
      .addr (ram32_addr),
      .wdata(ram32_wdata),
      .rdata(ram32_rdata)
  );

  ptr_ram #(
      .DEPTH(64),
      .WIDTH(39)
  ) u_ram64x39 (
      .clk  (clk),
      .en   (ram64x39_en),
      .we   (ram64x39_we),
      .addr (ram64x39_addr),
      .wdata(ram64x39_wdata),
      .rdata(ram64x39_rdata)
  );

  ptr_ram #(
      .DEPTH(128),
      .WIDTH(36)
  ) u_ram128 (
      .clk  (clk),
      .en   (ram128_en),
      .we   (ram128_we),
      .addr (ram128_addr),
      .wdata(ram128_wdata),
      .rdata(ram128_rdata)
  );

  ptr_ram #(
      .DEPTH(256),
      .WIDTH(80)
  ) u_ram256 (
      .clk  (clk),
      .en   (ram256_en),
      .we   (ram256_we),
      .addr (ram256_addr),
      .wdata(ram256_wdata),
      .rdata(ram256_rdata)
  );

  // Large macro RAMs
  ptr_ram #(
      .DEPTH(1024),
      .WIDTH(39)
  ) u_ram1024 (
      .clk  (clk),
      .en   (ram1024_en),
      .we   (ram1024_we),
      .addr (ram1024_addr),
      .wdata(ram1024_wdata),
      .rdata(ram1024_rdata)
  );

  ptr_ram #(
      .DEPTH(2560),
      .WIDTH(41)
  ) u_ram2560 (
      .clk  (clk),
      .en   (ram2560_en),
      .we   (ram2560_we),
      .addr (ram2560_addr),
      .wdata(ram2560_wdata),
      .rdata(ram2560_rdata)
  );

  ptr_ram #(
      .DEPTH(4096),
      .WIDTH(78)
  ) u_ram4096 (
      .clk  (clk),
      .en   (ram4096_en),
      .we   (ram4096_we),
      .addr (ram4096_addr),
      .wdata(ram4096_wdata),
      .rdata(ram4096_rdata)
  );

  // Register files, one macro and one of flops
  ptr_regfile #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_regfile64 (
      .clk  (clk),
      .we   (regfile64_we),
      .waddr(regfile64_waddr),
      .wdata(regfile64_wdata),
      .re   (regfile64_re),
      .raddr(regfile64_raddr),
      .rdata(regfile64_rdata)
  );

  ptr_regfile #(
      .DEPTH(16),
      .WIDTH(24)
  ) u_regfile16 (
      .clk  (clk),
      .we   (regfile16_we),
      .waddr(regfile16_waddr),
      .wdata(regfile16_wdata),
      .re   (regfile16_re),
      .raddr(regfile16_raddr),
      .rdata(regfile16_rdata)
  );

  // SECDED pair
  ptr_secded_enc u_enc (
      .data(enc_data),
      .code(enc_code)
  );

  ptr_secded_dec u_dec (
      .code        (dec_code),
      .data        (dec_data),
      .single_error(dec_single_error),
      .double_error(dec_double_error)
  );

  // FIFOs and skid buffer
  ptr_fifo #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_fifo4 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo4_s_valid),
      .s_ready(fifo4_s_ready),
      .s_data (fifo4_s_data),
      .m_valid(fifo4_m_valid),
      .m_ready(fifo4_m_ready),
      .m_data (fifo4_m_data),
      .level  (fifo4_level)
  );

  ptr_fifo #(
      .WIDTH(16),
      .DEPTH(5)
  ) u_fifo5 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo5_s_valid),
      .s_ready(fifo5_s_ready),
      .s_data (fifo5_s_data),
      .m_valid(fifo5_m_valid),
      .m_ready(fifo5_m_ready),
      .m_data (fifo5_m_data),
      .level  (fifo5_level)
  );

  ptr_fifo #(
      .WIDTH(4),
      .DEPTH(1)
  ) u_fifo1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo1_s_valid),
      .s_ready(fifo1_s_ready),
      .s_data (fifo1_s_data),
      .m_valid(fifo1_m_valid),
      .m_ready(fifo1_m_ready),
      .m_data (fifo1_m_data),
      .level  (fifo1_level)
  );

  ptr_skid #(
      .WIDTH(12)
  ) u_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(skid_s_valid),
      .s_ready(skid_s_ready),
      .s_data (skid_s_data),
      .m_valid(skid_m_valid),
      .m_ready(skid_m_ready),
      .m_data (skid_m_data)
  );

  // Multiplier
  ptr_mul32 u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_in_valid),
      .a        (mul_a),
      .b        (mul_b),
      .out_valid(mul_out_valid),
      .product  (mul_product)
  );

  // Bus checkers on driven traffic
  ptr_axis_checker #(
      .DATA_WIDTH(64)
  ) u_axis_checker (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(axis_tvalid),
      .tready(axis_tready),
      .tdata (axis_tdata),
      .tkeep (axis_tkeep),
      .tlast (axis_tlast)
  );

  ptr_apb_checker #(
      .ADDR_WIDTH(16),
      .DATA_WIDTH(32)
  ) u_apb_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (apb_psel),
      .penable(apb_penable),
      .pwrite (apb_pwrite),
      .paddr  (apb_paddr),
      .pwdata (apb_pwdata),
      .pstrb  (apb_pstrb),
      .pprot  (apb_pprot),
      .pready (apb_pready),
      .prdata (apb_prdata),
      .pslverr(apb_pslverr)
  );

endmodule
