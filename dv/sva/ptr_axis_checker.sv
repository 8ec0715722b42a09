// AXI4-Stream handshake checker

module ptr_axis_checker #(
    parameter int DATA_WIDTH = 64,
    parameter int KEEP_WIDTH = DATA_WIDTH / 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  tvalid,
    input logic                  tready,
    input logic [DATA_WIDTH-1:0] tdata,
    input logic [KEEP_WIDTH-1:0] tkeep,
    input logic                  tlast
);

  logic [DATA_WIDTH+KEEP_WIDTH:0] payload;

  assign payload = {tdata, tkeep, tlast};

  // Check handshake signals are known
  no_x_tvalid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid));

  no_x_tready :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tready));

  no_x_sideband :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown({tkeep, tlast}));

  // Hold a beat until it is taken
  tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid);

  payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(payload));

endmodule
