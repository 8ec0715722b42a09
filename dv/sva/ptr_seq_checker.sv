// Sequence table engine checker

module ptr_seq_checker (
    input logic clk,
    input logic rst_n,
    input logic message_read,
    input logic message_write,
    input logic background_start,
    input logic host_mine,
    input logic host_rsp_valid
);

  logic read_open_reg;
  logic host_open_reg;

  // Track the open message read and the open host request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open_reg <= 1'b0;
      host_open_reg <= 1'b0;
    end else begin
      if (message_read) begin
        read_open_reg <= 1'b1;
      end else if (message_write) begin
        read_open_reg <= 1'b0;
      end
      if (host_mine) begin
        host_open_reg <= 1'b1;
      end else if (host_rsp_valid) begin
        host_open_reg <= 1'b0;
      end
    end
  end

  read_and_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(message_read && message_write));

  write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) message_write |-> read_open_reg);

  background_on_free_port :
  assert property (@(posedge clk) disable iff (!rst_n) background_start |-> !message_read && !message_write);

  one_host_request :
  assert property (@(posedge clk) disable iff (!rst_n) host_mine |-> !host_open_reg);

  response_to_request :
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp_valid |-> host_open_reg);

endmodule
