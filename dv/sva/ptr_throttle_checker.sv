// Throttle repair checker

module ptr_throttle_checker (
    input logic clk,
    input logic rst_n,
    input logic decode_valid,
    input logic read_single,
    input logic count_single,
    input logic record_repair,
    input logic repair_found,
    input logic repair_room,
    input logic maint_write,
    input logic message_write,
    input logic [2:0] repair_valid
);

  // Check a counted entry always finds a repair record
  throttle_repair_room :
  assert property (@(posedge clk) disable iff (!rst_n) record_repair |-> repair_found || repair_room);

  // Check a maintenance write-back never meets a slot write
  throttle_write_back_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(maint_write && message_write));

  // Check every record is cleared by its entry's write within 12 cycles
  for (genvar record = 0; record < 3; record++) begin : g_record
    throttle_repair_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
        $rose(repair_valid[record]) |-> ##[1:12] !repair_valid[record]);
  end

  // See a corrected read that is not counted again
  throttle_repeat_read :
  cover property (@(posedge clk) disable iff (!rst_n) decode_valid && read_single && !count_single);

endmodule
