// Order tracker fault event queue

`include "ptr_defs.vh"

module ptr_ord_faults #(
    parameter SOURCES = 6,
    parameter DEPTH   = 4
) (
    input wire clk,
    input wire rst_n,
    // One event word per source, valid bit included
    input wire [SOURCES*`PTR_FAULT_W-1:0] source_fault,
    // Events dropped because a source queue was full
    output wire [SOURCES-1:0] dropped,
    // Fault bus to ptr_ctl
    output wire [`PTR_FAULT_W-1:0] fault
);

  localparam FAULT_W = `PTR_FAULT_W;
  localparam LEVEL_W = $clog2(DEPTH + 1);
  localparam SOURCE_W = $clog2(SOURCES);
  localparam [31:0] LAST_SOURCE_VALUE = SOURCES - 1;
  localparam [SOURCE_W-1:0] LAST_SOURCE = LAST_SOURCE_VALUE[SOURCE_W-1:0];

  wire [SOURCES-1:0] queue_ready;
  wire [SOURCES-1:0] queue_valid;
  wire [SOURCES*FAULT_W-1:0] queue_data;
  reg [SOURCES-1:0] queue_pop;
  reg [SOURCE_W-1:0] turn_reg;
  reg [SOURCE_W-1:0] turn_next;
  reg [FAULT_W-1:0] fault_reg;
  reg [FAULT_W-1:0] fault_next;
  reg [SOURCE_W-1:0] candidate;
  reg chosen;

  integer offset;
  integer pick;

  // Queue each source on its own
  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_source
      // Only the emptiness of each queue is used.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LEVEL_W-1:0] level;
      /* verilator lint_on UNUSEDSIGNAL */

      ptr_fifo #(
          .WIDTH(FAULT_W),
          .DEPTH(DEPTH)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(source_fault[source*FAULT_W+`PTR_FAULT_VALID]),
          .s_ready(queue_ready[source]),
          .s_data(source_fault[source*FAULT_W+:FAULT_W]),
          .m_valid(queue_valid[source]),
          .m_ready(queue_pop[source]),
          .m_data(queue_data[source*FAULT_W+:FAULT_W]),
          .level(level)
      );

      assign dropped[source] = source_fault[source*FAULT_W+`PTR_FAULT_VALID] && !queue_ready[source];
    end
  endgenerate

  // Grant the first waiting source at or after the turn
  always @(*) begin
    queue_pop = {SOURCES{1'b0}};
    chosen = 1'b0;
    candidate = turn_reg;
    for (offset = 0; offset < SOURCES; offset = offset + 1) begin
      if (!chosen && queue_valid[candidate]) begin
        chosen = 1'b1;
        queue_pop[candidate] = 1'b1;
      end
      candidate = (candidate == LAST_SOURCE) ? {SOURCE_W{1'b0}} : candidate + 1'b1;
    end
  end

  // Send the granted event and pass the turn to the source after it
  always @(*) begin
    fault_next = {FAULT_W{1'b0}};
    turn_next = turn_reg;
    for (pick = 0; pick < SOURCES; pick = pick + 1) begin
      if (queue_pop[pick]) begin
        fault_next = fault_next | queue_data[pick*FAULT_W+:FAULT_W];
        turn_next = (pick == SOURCES - 1) ? {SOURCE_W{1'b0}} : pick[SOURCE_W-1:0] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg  <= {SOURCE_W{1'b0}};
      fault_reg <= {FAULT_W{1'b0}};
    end else begin
      turn_reg  <= turn_next;
      fault_reg <= fault_next;
    end
  end

  assign fault = fault_reg;

endmodule
