// Gate-level reset check of ptr_top

`timescale 1ns / 1ps

module ptr_gls_reset_tb;

  parameter NUM_ORDERS = 4096;
  parameter RESET_CYCLES = 8;
  parameter SETTLE_CYCLES = 256;

  // The init sweep takes about NUM_ORDERS + 100 cycles
  localparam SWEEP_LIMIT = NUM_ORDERS + 1000;
  localparam CONTROL_W = 7;

  reg clk;
  reg rst_n;

  wire s_ord_tready;
  wire s_fb_tready;
  wire [63:0] m_exch_tdata;
  wire [7:0] m_exch_tkeep;
  wire m_exch_tlast;
  wire m_exch_tvalid;
  wire [63:0] m_client_tdata;
  wire [7:0] m_client_tkeep;
  wire m_client_tlast;
  wire m_client_tvalid;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq;

  ptr_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_ord_tdata(64'd0),
      .s_ord_tkeep(8'd0),
      .s_ord_tlast(1'b0),
      .s_ord_tvalid(1'b0),
      .s_ord_tready(s_ord_tready),
      .s_fb_tdata(64'd0),
      .s_fb_tkeep(8'd0),
      .s_fb_tlast(1'b0),
      .s_fb_tvalid(1'b0),
      .s_fb_tready(s_fb_tready),
      .m_exch_tdata(m_exch_tdata),
      .m_exch_tkeep(m_exch_tkeep),
      .m_exch_tlast(m_exch_tlast),
      .m_exch_tvalid(m_exch_tvalid),
      .m_exch_tready(1'b1),
      .m_client_tdata(m_client_tdata),
      .m_client_tkeep(m_client_tkeep),
      .m_client_tlast(m_client_tlast),
      .m_client_tvalid(m_client_tvalid),
      .m_client_tready(1'b1),
      .s_apb_psel(1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite(1'b0),
      .s_apb_paddr(16'd0),
      .s_apb_pwdata(32'd0),
      .s_apb_pstrb(4'd0),
      .s_apb_pprot(3'd0),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq)
  );

  wire [CONTROL_W-1:0] control = {
    s_ord_tready, s_fb_tready, m_exch_tvalid, m_client_tvalid, s_apb_pready, s_apb_pslverr, irq
  };

  // Clock at 390.625 MHz
  initial clk = 1'b0;
  always #1.28 clk = ~clk;

  integer cycle;
  integer errors;
  integer first_ready;
  integer bit_index;
  reg checking;

  // Name one control output
  function [8*15-1:0] control_name;
    input integer index;
    begin
      case (index)
        6: control_name = "s_ord_tready";
        5: control_name = "s_fb_tready";
        4: control_name = "m_exch_tvalid";
        3: control_name = "m_client_tvalid";
        2: control_name = "s_apb_pready";
        1: control_name = "s_apb_pslverr";
        default: control_name = "irq";
      endcase
    end
  endfunction

  // Check every control output between rising edges
  always @(negedge clk) begin
    if (checking) begin
      for (bit_index = 0; bit_index < CONTROL_W; bit_index = bit_index + 1) begin
        if (control[bit_index] !== 1'b0 && control[bit_index] !== 1'b1) begin
          errors = errors + 1;
          if (errors <= 20) begin
            $display("gls reset: %0s is %b in cycle %0d (rst_n %b)", control_name(bit_index),
                     control[bit_index], cycle, rst_n);
          end
        end
      end
      if (!rst_n && (s_ord_tready || s_fb_tready || m_exch_tvalid || m_client_tvalid)) begin
        errors = errors + 1;
        $display("gls reset: stream handshake active in reset, cycle %0d", cycle);
      end
    end
  end

  // Count cycles from the release of reset
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    errors = 0;
    checking = 1'b0;
    first_ready = -1;
    rst_n = 1'b0;
    cycle = -RESET_CYCLES;

    // Hold reset, checking from the second edge on
    $display("gls reset: rst_n low for %0d cycles", RESET_CYCLES);
    repeat (2) @(posedge clk);
    checking = 1'b1;
    repeat (RESET_CYCLES - 2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("gls reset: reset released, outputs known so far: %0s", errors == 0 ? "yes" : "no");
    $fflush;

    // Wait for the init sweep to open s_ord
    while (first_ready < 0 && cycle < SWEEP_LIMIT) begin
      @(posedge clk);
      #0.1;
      if (s_ord_tready === 1'b1) first_ready = cycle;
      if (cycle % 512 == 0) begin
        $display("gls reset: cycle %0d, %0d errors", cycle, errors);
        $fflush;
      end
    end
    if (first_ready < 0) begin
      errors = errors + 1;
      $display("gls reset: s_ord_tready still low after %0d cycles", SWEEP_LIMIT);
    end else begin
      $display("gls reset: init sweep done, s_ord_tready high in cycle %0d", first_ready);
    end

    // Stay idle a little longer
    repeat (SETTLE_CYCLES) @(posedge clk);
    if (m_exch_tvalid !== 1'b0 || m_client_tvalid !== 1'b0) begin
      errors = errors + 1;
      $display("gls reset: output stream valid with no input");
    end

    if (errors == 0) begin
      $display("gls reset: PASS, every control output known from reset cycle 2 to cycle %0d", cycle);
    end else begin
      $display("gls reset: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
