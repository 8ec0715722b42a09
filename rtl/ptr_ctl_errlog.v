// Fault counters and error log

`include "ptr_defs.vh"

module ptr_ctl_errlog (
    input wire clk,
    input wire rst_n,
    input wire [`PTR_TIME_W-1:0] now,
    input wire [`PTR_UNITS*`PTR_FAULT_W-1:0] fault_units,
    input wire pop,
    // Oldest entry, zero while the log is empty
    output wire [4:0] level,
    output wire [`PTR_FAULT_W-2:0] head_event,
    output wire [`PTR_TIME_W-1:0] head_time,
    // Interrupt sources
    output wire logged,
    output wire overflowed,
    // Counters
    output wire [31:0] ecc_single_count,
    output wire [31:0] ecc_double_count,
    output wire [31:0] fault_count,
    output wire [31:0] overflow_count
);

  localparam UNITS = `PTR_UNITS;
  localparam DEPTH = `PTR_ERRLOG_DEPTH;
  localparam POINTER_W = 4;
  localparam LEVEL_W = 5;
  localparam RANK_W = 3;
  // Corrected words of one cycle, up to 63 from each unit
  localparam WORDS_W = 9;
  localparam EVENT_W = `PTR_FAULT_W - 1;
  localparam TIME_W = `PTR_TIME_W;
  localparam [LEVEL_W-1:0] FULL_LEVEL = DEPTH;
  localparam [DEPTH-1:0] ENTRY_ONE = {{(DEPTH - 1) {1'b0}}, 1'b1};

  reg [UNITS-1:0] stage_valid_reg;
  reg [RANK_W-1:0] stage_count_reg;
  reg [WORDS_W-1:0] stage_singles_reg;
  reg [RANK_W-1:0] stage_doubles_reg;
  reg [UNITS*RANK_W-1:0] stage_ranks_reg;
  reg [UNITS*EVENT_W-1:0] stage_event_reg;
  reg [TIME_W-1:0] stage_time_reg;

  reg [DEPTH*EVENT_W-1:0] log_event_reg;
  reg [DEPTH*TIME_W-1:0] log_time_reg;
  reg [POINTER_W-1:0] head_reg;
  reg [POINTER_W-1:0] tail_reg;
  reg [LEVEL_W-1:0] level_reg;
  reg [LEVEL_W-1:0] level_next;

  reg [31:0] ecc_single_count_reg;
  reg [31:0] ecc_double_count_reg;
  reg [31:0] fault_count_reg;
  reg [31:0] overflow_count_reg;

  reg [`PTR_FAULT_W-1:0] fault_event;
  reg [UNITS-1:0] incoming_logged;
  reg [UNITS*RANK_W-1:0] incoming_ranks;
  reg [UNITS*EVENT_W-1:0] incoming_events;
  reg [RANK_W-1:0] incoming_count;
  reg [WORDS_W-1:0] incoming_singles;
  reg [RANK_W-1:0] incoming_doubles;
  reg [RANK_W-1:0] rank;
  reg [POINTER_W-1:0] position;
  reg [UNITS*DEPTH-1:0] entry_select;
  reg [DEPTH-1:0] entry_write;

  wire [LEVEL_W-1:0] room;
  wire [LEVEL_W-1:0] count;
  wire [LEVEL_W-1:0] taken;
  wire [LEVEL_W-1:0] dropped;
  wire pop_taken;
  wire [EVENT_W-1:0] head_event_raw;
  wire [TIME_W-1:0] head_time_raw;
  wire empty;

  // Classify incoming events, rank them in unit order and add up corrected words
  always @(*) begin : classify
    integer unit;
    fault_event = {`PTR_FAULT_W{1'b0}};
    incoming_logged = {UNITS{1'b0}};
    incoming_ranks = {(UNITS * RANK_W) {1'b0}};
    incoming_events = {(UNITS * EVENT_W) {1'b0}};
    incoming_count = {RANK_W{1'b0}};
    incoming_singles = {WORDS_W{1'b0}};
    incoming_doubles = {RANK_W{1'b0}};
    for (unit = 0; unit < UNITS; unit = unit + 1) begin
      fault_event = fault_units[unit*`PTR_FAULT_W+:`PTR_FAULT_W];
      incoming_events[unit*EVENT_W+:EVENT_W] = fault_event[EVENT_W-1:0];
      incoming_ranks[unit*RANK_W+:RANK_W] = incoming_count;
      if (fault_event[`PTR_FAULT_VALID]) begin
        if (fault_event[`PTR_FAULT_CAUSE] == `PTR_CAUSE_ECC_SINGLE) begin
          incoming_singles = incoming_singles +
              {{(WORDS_W - `PTR_FAULT_WORDS_W) {1'b0}}, fault_event[`PTR_FAULT_WORDS]};
        end else begin
          incoming_logged[unit] = 1'b1;
          incoming_count = incoming_count + 1'b1;
        end
        if (fault_event[`PTR_FAULT_CAUSE] == `PTR_CAUSE_ECC_DOUBLE) begin
          incoming_doubles = incoming_doubles + 1'b1;
        end
      end
    end
  end

  // Stage the fault buses
  // Events of one cycle are logged together in the next, in unit order, so
  // the stage keeps every unit's event, its rank and the shared cycle count.
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg   <= {UNITS{1'b0}};
      stage_count_reg   <= {RANK_W{1'b0}};
      stage_singles_reg <= {WORDS_W{1'b0}};
      stage_doubles_reg <= {RANK_W{1'b0}};
    end else begin
      stage_valid_reg   <= incoming_logged;
      stage_count_reg   <= incoming_count;
      stage_singles_reg <= incoming_singles;
      stage_doubles_reg <= incoming_doubles;
    end
  end

  always @(posedge clk) begin
    stage_ranks_reg <= incoming_ranks;
    stage_event_reg <= incoming_events;
    stage_time_reg  <= now;
  end

  // Place staged events in free entries
  assign room = FULL_LEVEL - level_reg;
  assign count = {{(LEVEL_W - RANK_W) {1'b0}}, stage_count_reg};
  assign taken = (count < room) ? count : room;
  assign dropped = count - taken;
  assign pop_taken = pop && !empty;

  always @(*) begin : place
    integer unit;
    entry_select = {(UNITS * DEPTH) {1'b0}};
    entry_write = {DEPTH{1'b0}};
    rank = {RANK_W{1'b0}};
    position = {POINTER_W{1'b0}};
    for (unit = 0; unit < UNITS; unit = unit + 1) begin
      rank = stage_ranks_reg[unit*RANK_W+:RANK_W];
      position = tail_reg + {{(POINTER_W - RANK_W) {1'b0}}, rank};
      if (stage_valid_reg[unit] && {{(LEVEL_W - RANK_W) {1'b0}}, rank} < room) begin
        entry_select[unit*DEPTH+:DEPTH] = ENTRY_ONE << position;
      end
      entry_write = entry_write | entry_select[unit*DEPTH+:DEPTH];
    end
  end

  // Write log entries
  always @(posedge clk) begin : write_entries
    integer entry;
    integer unit;
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      for (unit = 0; unit < UNITS; unit = unit + 1) begin
        if (entry_select[unit*DEPTH+entry]) begin
          log_event_reg[entry*EVENT_W+:EVENT_W] <= stage_event_reg[unit*EVENT_W+:EVENT_W];
        end
      end
      if (entry_write[entry]) begin
        log_time_reg[entry*TIME_W+:TIME_W] <= stage_time_reg;
      end
    end
  end

  // Move pointers
  always @(*) begin
    level_next = level_reg + taken - {{(LEVEL_W - 1) {1'b0}}, pop_taken};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {POINTER_W{1'b0}};
      tail_reg  <= {POINTER_W{1'b0}};
      level_reg <= {LEVEL_W{1'b0}};
    end else begin
      head_reg  <= head_reg + {{(POINTER_W - 1) {1'b0}}, pop_taken};
      tail_reg  <= tail_reg + taken[POINTER_W-1:0];
      level_reg <= level_next;
    end
  end

  // Count events
  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_single_count_reg <= 32'd0;
      ecc_double_count_reg <= 32'd0;
      fault_count_reg <= 32'd0;
      overflow_count_reg <= 32'd0;
    end else begin
      ecc_single_count_reg <= ecc_single_count_reg + {{(32 - WORDS_W) {1'b0}}, stage_singles_reg};
      ecc_double_count_reg <= ecc_double_count_reg + {29'd0, stage_doubles_reg};
      fault_count_reg <= fault_count_reg + {29'd0, stage_count_reg};
      overflow_count_reg <= overflow_count_reg + {27'd0, dropped};
    end
  end

  // Read the oldest entry
  assign empty = level_reg == {LEVEL_W{1'b0}};
  assign head_event_raw = log_event_reg[head_reg*EVENT_W+:EVENT_W];
  assign head_time_raw = log_time_reg[head_reg*TIME_W+:TIME_W];

  assign level = level_reg;
  assign head_event = empty ? {EVENT_W{1'b0}} : head_event_raw;
  assign head_time = empty ? {TIME_W{1'b0}} : head_time_raw;
  assign logged = taken != {LEVEL_W{1'b0}};
  assign overflowed = dropped != {LEVEL_W{1'b0}};
  assign ecc_single_count = ecc_single_count_reg;
  assign ecc_double_count = ecc_double_count_reg;
  assign fault_count = fault_count_reg;
  assign overflow_count = overflow_count_reg;

endmodule
