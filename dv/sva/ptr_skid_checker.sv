// ptr_skid protocol and order checker

module ptr_skid_checker #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  localparam int DEPTH = 2;

  logic [WIDTH-1:0] expected[DEPTH];
  logic head;
  logic tail;
  int unsigned count;
  logic push;
  logic pop;
  logic [3:0] handshake;

  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;
  assign handshake = {s_valid, s_ready, m_valid, m_ready};

  // Model the occupancy and contents
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= 1'b0;
      tail  <= 1'b0;
      count <= 0;
    end else begin
      if (push && count < DEPTH) begin
        expected[tail] <= s_data;
        tail <= !tail;
      end
      if (pop && count > 0) begin
        head <= !head;
      end
      count <= count + (push ? 1 : 0) - (pop ? 1 : 0);
    end
  end

  // Check handshakes against the model
  no_x_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(handshake));

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < DEPTH);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> count > 0);

  valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count > 0 |-> m_valid);

  // s_ready is a register cleared by reset, so it rises one cycle later.
  ready_when_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && count < DEPTH |-> s_ready);

  data_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && count > 0 |-> m_data == expected[head]);

endmodule
