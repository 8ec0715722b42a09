// Sequence table event checker

module ptr_seq_event_checker (
    input logic clk,
    input logic rst_n,
    input logic message_event,
    input logic background_event
);

  // The unit has one fault register for both sources
  events_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(message_event && background_event));

endmodule
