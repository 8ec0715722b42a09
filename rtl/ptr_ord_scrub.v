// Queue RAM scrubber

`include "ptr_defs.vh"

module ptr_ord_scrub #(
    parameter ADDR_W = 15
) (
    input wire clk,
    input wire rst_n,
    input wire init_write,
    // RAM use by the owner this cycle
    input wire ram_idle,
    input wire read_access,
    input wire [ADDR_W-1:0] read_addr,
    input wire write_access,
    input wire [ADDR_W-1:0] write_addr,
    // Live words start at head, live_count of them
    input wire [ADDR_W-1:0] head,
    input wire [ADDR_W:0] live_count,
    // Decoded word read last cycle
    input wire [`PTR_WORD_W-1:0] read_word,
    input wire read_single,
    input wire read_double,
    // Scrub access and its result
    output wire scrub_read,
    output wire scrub_write,
    output wire [ADDR_W-1:0] scrub_index,
    output wire [`PTR_WORD_W-1:0] scrub_word,
    output wire scrub_corrected,
    output wire scrub_lost,
    output wire head_lost
);

  localparam WORD_W = `PTR_WORD_W;
  // Scrub one word every 16 cycles
  localparam SCRUB_TIMER_W = 4;
  localparam [SCRUB_TIMER_W-1:0] SCRUB_LAST_TICK = {SCRUB_TIMER_W{1'b1}};
  // Every bit of this word is set, so it can never name a slot or a request.
  localparam [WORD_W-1:0] LOST_WORD = {WORD_W{1'b1}};

  reg [SCRUB_TIMER_W-1:0] scrub_timer_reg;
  reg scrub_due_reg;
  reg [ADDR_W-1:0] scrub_index_reg;
  reg scrub_inflight_reg;
  reg scrub_live_reg;
  reg write_back_reg;
  reg write_back_lost_reg;
  reg [WORD_W-1:0] write_back_word_reg;
  reg inflight_skip_reg;

  wire [ADDR_W-1:0] scrub_offset;
  wire scrub_head_hit;
  wire scrub_hit;
  wire scrub_fix;
  wire lost;
  wire scrub_done;

  // Scrub one word in an idle cycle, then write it back in a later one
  assign scrub_read = scrub_due_reg && ram_idle && !scrub_inflight_reg && !write_back_reg;
  assign scrub_write = write_back_reg && ram_idle;

  // Drop the scrub of a word that a read or write reaches first
  assign scrub_head_hit = read_access && (read_addr == scrub_index_reg);
  assign scrub_hit = scrub_head_hit || (write_access && (write_addr == scrub_index_reg));

  // Correct a single-bit error, and mark a live word lost on a double-bit one
  assign scrub_fix = scrub_inflight_reg && read_single && !scrub_hit;
  assign lost = scrub_inflight_reg && read_double && scrub_live_reg && !scrub_hit;
  assign scrub_done = (scrub_inflight_reg && !scrub_fix && !lost) || (write_back_reg && (scrub_write || scrub_hit));
  assign scrub_offset = scrub_index_reg - head;

  // Pace the scrub and step through every word
  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_timer_reg <= {SCRUB_TIMER_W{1'b0}};
      scrub_due_reg <= 1'b0;
      scrub_index_reg <= {ADDR_W{1'b0}};
      scrub_inflight_reg <= 1'b0;
      write_back_reg <= 1'b0;
      write_back_lost_reg <= 1'b0;
      inflight_skip_reg <= 1'b0;
    end else begin
      if (!init_write) begin
        scrub_timer_reg <= scrub_timer_reg + 1'b1;
      end
      scrub_due_reg <= (!init_write && (scrub_timer_reg == SCRUB_LAST_TICK)) || (scrub_due_reg && !scrub_read);
      scrub_inflight_reg <= scrub_read;
      if (scrub_done) begin
        scrub_index_reg <= scrub_index_reg + 1'b1;
      end
      if (scrub_fix || lost) begin
        write_back_reg <= 1'b1;
        write_back_lost_reg <= lost;
      end else if (scrub_write || scrub_hit) begin
        write_back_reg <= 1'b0;
      end
      inflight_skip_reg <= scrub_head_hit && write_back_reg && write_back_lost_reg;
    end
  end

  // Judge liveness at the read, when no live word can appear or leave unseen
  always @(posedge clk) begin
    if (scrub_read) begin
      scrub_live_reg <= ({1'b0, scrub_offset} < live_count);
    end
    if (scrub_fix || lost) begin
      write_back_word_reg <= lost ? LOST_WORD : read_word;
    end
  end

  assign scrub_index = scrub_index_reg;
  assign scrub_word = write_back_word_reg;
  assign scrub_corrected = scrub_inflight_reg && read_single;
  assign scrub_lost = lost;
  assign head_lost = inflight_skip_reg;

endmodule
