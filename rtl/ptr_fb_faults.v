// Feedback fault event queue

`include "ptr_defs.vh"

module ptr_fb_faults #(
    parameter SOURCES = 4,
    // A power of two, so the pointers wrap by themselves
    parameter DEPTH = 8,
    // Derived from the parameters above and never overridden
    parameter POINTER_W = $clog2(DEPTH),
    parameter LEVEL_W = $clog2(DEPTH + 1),
    parameter COUNT_W = $clog2(SOURCES + 1)
) (
    input wire clk,
    input wire rst_n,
    input wire [SOURCES*`PTR_FAULT_W-1:0] events,
    output wire [`PTR_FAULT_W-1:0] fault,
    output wire overflow
);

  localparam [LEVEL_W:0] DEPTH_VALUE = DEPTH;

  reg [`PTR_FAULT_W-1:0] queue[0:DEPTH-1];
  reg [POINTER_W-1:0] write_pointer_reg;
  reg [POINTER_W-1:0] read_pointer_reg;
  reg [LEVEL_W-1:0] level_reg;
  reg [`PTR_FAULT_W-1:0] fault_reg;
  reg overflow_reg;

  reg [SOURCES-1:0] push_enable;
  reg [SOURCES*POINTER_W-1:0] push_slot;
  reg [COUNT_W-1:0] push_count;
  reg [POINTER_W-1:0] slot;

  wire pop;
  wire [LEVEL_W:0] level_sum;

  // Give every valid event the next free slot, lowest source first
  integer source;
  always @(*) begin
    push_count = {COUNT_W{1'b0}};
    push_enable = {SOURCES{1'b0}};
    push_slot = {SOURCES * POINTER_W{1'b0}};
    slot = write_pointer_reg;
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (events[source*`PTR_FAULT_W+`PTR_FAULT_VALID]) begin
        push_enable[source] = 1'b1;
        push_slot[source*POINTER_W+:POINTER_W] = slot;
        slot = slot + 1'b1;
        push_count = push_count + 1'b1;
      end
    end
  end

  // Drain one event per cycle
  assign pop = (level_reg != {LEVEL_W{1'b0}});
  assign level_sum = {1'b0, level_reg} + {{(LEVEL_W + 1 - COUNT_W) {1'b0}}, push_count};

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_reg <= {POINTER_W{1'b0}};
      read_pointer_reg <= {POINTER_W{1'b0}};
      level_reg <= {LEVEL_W{1'b0}};
      fault_reg <= {`PTR_FAULT_W{1'b0}};
      overflow_reg <= 1'b0;
    end else begin
      write_pointer_reg <= slot;
      if (pop) begin
        read_pointer_reg <= read_pointer_reg + 1'b1;
        fault_reg <= queue[read_pointer_reg];
      end else begin
        fault_reg <= {`PTR_FAULT_W{1'b0}};
      end
      level_reg <= level_sum[LEVEL_W-1:0] - {{(LEVEL_W - 1) {1'b0}}, pop};

      // Flag a burst the queue cannot hold. The event rates of the feedback
      // path keep this from happening, and a checker asserts it never does.
      overflow_reg <= (level_sum > DEPTH_VALUE + {{LEVEL_W{1'b0}}, pop});
    end
  end

  // Store the pushed events
  integer entry;
  always @(posedge clk) begin
    for (entry = 0; entry < SOURCES; entry = entry + 1) begin
      if (push_enable[entry]) begin
        queue[push_slot[entry*POINTER_W+:POINTER_W]] <= events[entry*`PTR_FAULT_W+:`PTR_FAULT_W];
      end
    end
  end

  assign fault = fault_reg;
  assign overflow = overflow_reg;

endmodule
