// APB4 slave protocol checker

module ptr_apb_checker #(
    parameter int ADDR_WIDTH = 32,
    parameter int DATA_WIDTH = 32,
    parameter int STRB_WIDTH = DATA_WIDTH / 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [ADDR_WIDTH-1:0] paddr,
    input logic [DATA_WIDTH-1:0] pwdata,
    input logic [STRB_WIDTH-1:0] pstrb,
    input logic [           2:0] pprot,
    input logic                  pready,
    input logic [DATA_WIDTH-1:0] prdata,
    input logic                  pslverr
);

  logic setup;
  logic access;
  logic waiting;
  logic read_done;
  logic [ADDR_WIDTH+DATA_WIDTH+STRB_WIDTH+3:0] request;

  assign setup = psel && !penable;
  assign access = psel && penable;
  assign waiting = access && !pready;
  assign read_done = access && pready && !pwrite && !pslverr;
  assign request = {paddr, pwrite, pwdata, pprot, pstrb};

  // Check the master side
  no_x_select :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({psel, penable}));

  enable_only_when_selected :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access);

  access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $past(setup || waiting));

  enable_drops_after_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) access && pready |=> !penable);

  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) setup || waiting |=> $stable(request));

  // Check the slave side
  no_x_response :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> !$isunknown({pready, pslverr}));

  no_x_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) read_done |-> !$isunknown(prdata));

  // Hold every transfer off in reset, the first cycle of reset included, so
  // this one is not disabled by reset
  pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

endmodule
