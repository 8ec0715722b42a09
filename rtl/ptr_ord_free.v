// Order data free-slot list

`include "ptr_defs.vh"

module ptr_ord_free #(
    parameter NUM_ORDERS = 32768,
    // Derived, never overridden
    parameter SLOT_W = $clog2(NUM_ORDERS)
) (
    input wire clk,
    input wire rst_n,
    // Init sweep
    input wire init_write,
    input wire [SLOT_W-1:0] init_index,
    // Slot supply, taken by the commit of a new order
    output wire supply_valid,
    output wire [SLOT_W-1:0] supply_slot,
    input wire alloc,
    // Freed slots
    input wire free_valid,
    input wire [SLOT_W-1:0] free_slot,
    // Free slots held and fault events
    output wire [SLOT_W:0] free_count,
    output wire free_refused,
    output wire [`PTR_FAULT_W-1:0] fault
);

  localparam WORD_W = `PTR_WORD_W;
  localparam CODE_W = `PTR_CODE_W;
  localparam RECYCLE_DEPTH = 4;
  localparam RECYCLE_LEVEL_W = $clog2(RECYCLE_DEPTH + 1);
  localparam [RECYCLE_LEVEL_W-1:0] DRAIN_LEVEL = 2;
  localparam [31:0] LAST_INDEX = NUM_ORDERS - 1;
  localparam [31:0] ORDERS_VALUE = NUM_ORDERS;
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_INDEX[SLOT_W-1:0];
  localparam [SLOT_W:0] ALL_SLOTS = ORDERS_VALUE[SLOT_W:0];
  // Every bit of this word is set, so it can never name a slot.
  localparam [WORD_W-1:0] LOST_WORD = {WORD_W{1'b1}};

  reg [SLOT_W-1:0] head_reg;
  reg [SLOT_W-1:0] tail_reg;
  reg [SLOT_W:0] ram_count_reg;
  reg [SLOT_W:0] free_count_reg;
  reg [1:0] prefetch_valid_reg;
  reg [SLOT_W-1:0] prefetch_slot_reg[0:1];
  reg inflight_reg;
  reg [SLOT_W-1:0] inflight_index_reg;
  reg [`PTR_FAULT_W-1:0] fault_reg;

  wire recycle_ready;
  wire recycle_valid;
  wire [SLOT_W-1:0] recycle_slot;
  wire [RECYCLE_LEVEL_W-1:0] recycle_level;
  wire recycle_pop;
  wire take_recycle;
  wire take_prefetch;
  wire [1:0] prefetch_count;
  wire ram_read;
  wire ram_drain;
  wire ram_en;
  wire ram_we;
  wire [SLOT_W-1:0] ram_addr;
  wire [WORD_W-1:0] ram_wdata;
  wire [CODE_W-1:0] ram_wcode;
  wire [CODE_W-1:0] ram_rcode;
  wire [WORD_W-1:0] read_word;
  wire read_single;
  wire read_double;
  wire arrive;
  wire lost;
  wire skip;
  wire ram_idle;
  wire scrub_read;
  wire scrub_write;
  wire [SLOT_W-1:0] scrub_index;
  wire [WORD_W-1:0] scrub_word;
  wire scrub_corrected;
  wire scrub_lost;
  wire head_lost;
  wire [WORD_W-1:0] write_word;

  // Hold freshly freed slots
  ptr_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(RECYCLE_DEPTH)
  ) u_recycle (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(free_valid),
      .s_ready(recycle_ready),
      .s_data(free_slot),
      .m_valid(recycle_valid),
      .m_ready(recycle_pop),
      .m_data(recycle_slot),
      .level(recycle_level)
  );

  // Serve recycled slots first, then prefetched ones
  assign take_recycle = alloc && recycle_valid;
  assign take_prefetch = alloc && !recycle_valid && prefetch_valid_reg[0];
  assign supply_valid = recycle_valid || prefetch_valid_reg[0];
  assign supply_slot = recycle_valid ? recycle_slot : prefetch_slot_reg[0];
  assign prefetch_count = {1'b0, prefetch_valid_reg[0]} + {1'b0, prefetch_valid_reg[1]};

  // Schedule one RAM access per cycle
  assign ram_read = !init_write && (ram_count_reg != {(SLOT_W + 1) {1'b0}}) &&
      ({1'b0, prefetch_count} + {2'b00, inflight_reg} < 3'd2);
  assign ram_drain = !init_write && !ram_read && !take_recycle && recycle_valid && (recycle_level >= DRAIN_LEVEL);
  assign recycle_pop = take_recycle || ram_drain;

  assign ram_idle = !init_write && !ram_read && !ram_drain;

  // Sweep, pop, push or scrub the list RAM
  assign ram_en = init_write || ram_read || ram_drain || scrub_read || scrub_write;
  assign ram_we = init_write || ram_drain || scrub_write;
  assign ram_addr = init_write ? init_index : ram_drain ? tail_reg : ram_read ? head_reg : scrub_index;
  assign write_word = {{(WORD_W - SLOT_W) {1'b0}}, init_write ? init_index : recycle_slot};
  assign ram_wdata = scrub_write ? scrub_word : write_word;

  ptr_secded_enc u_enc (
      .data(ram_wdata),
      .code(ram_wcode)
  );

  ptr_ram #(
      .DEPTH(NUM_ORDERS),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wcode),
      .rdata(ram_rcode)
  );

  // Decode the slot read last cycle
  ptr_secded_dec u_dec (
      .code(ram_rcode),
      .data(read_word),
      .single_error(read_single),
      .double_error(read_double)
  );

  // Scrub in cycles the list leaves idle
  ptr_ord_scrub #(
      .ADDR_W(SLOT_W)
  ) u_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .init_write(init_write),
      .ram_idle(ram_idle),
      .read_access(ram_read),
      .read_addr(head_reg),
      .write_access(ram_drain),
      .write_addr(tail_reg),
      .head(head_reg),
      .live_count(ram_count_reg),
      .read_word(read_word),
      .read_single(read_single),
      .read_double(read_double),
      .scrub_read(scrub_read),
      .scrub_write(scrub_write),
      .scrub_index(scrub_index),
      .scrub_word(scrub_word),
      .scrub_corrected(scrub_corrected),
      .scrub_lost(scrub_lost),
      .head_lost(head_lost)
  );

  // Skip a word the scrubber has already counted lost
  assign skip   = inflight_reg && (head_lost || (!read_double && (read_word == LOST_WORD)));

  // A word whose spare bits are set cannot name a slot, so it is dropped too.
  assign lost   = inflight_reg && !skip && (read_double || (read_word[WORD_W-1:SLOT_W] != {(WORD_W - SLOT_W) {1'b0}}));
  assign arrive = inflight_reg && !skip && !lost;

  // Move the pointers and counts
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {SLOT_W{1'b0}};
      tail_reg <= {SLOT_W{1'b0}};
      ram_count_reg <= {(SLOT_W + 1) {1'b0}};
      free_count_reg <= {(SLOT_W + 1) {1'b0}};
      inflight_reg <= 1'b0;
    end else begin
      inflight_reg <= ram_read;
      if (init_write) begin
        if (init_index == LAST_SLOT) begin
          ram_count_reg  <= ALL_SLOTS;
          free_count_reg <= ALL_SLOTS;
        end
      end else begin
        if (ram_read) begin
          head_reg <= head_reg + 1'b1;
        end
        if (ram_drain) begin
          tail_reg <= tail_reg + 1'b1;
        end
        ram_count_reg <= ram_count_reg + {{SLOT_W{1'b0}}, ram_drain} - {{SLOT_W{1'b0}}, ram_read};
        free_count_reg <= free_count_reg + {{SLOT_W{1'b0}}, free_valid} - {{SLOT_W{1'b0}}, alloc} -
            {{SLOT_W{1'b0}}, lost || scrub_lost};
      end
    end
  end

  always @(posedge clk) begin
    if (ram_read) begin
      inflight_index_reg <= head_reg;
    end
  end

  // Keep up to two slots ready
  always @(posedge clk) begin
    if (!rst_n) begin
      prefetch_valid_reg <= 2'b00;
    end else begin
      case ({
        arrive, take_prefetch
      })
        2'b10: begin
          if (!prefetch_valid_reg[0]) begin
            prefetch_valid_reg[0] <= 1'b1;
            prefetch_slot_reg[0]  <= read_word[SLOT_W-1:0];
          end else begin
            prefetch_valid_reg[1] <= 1'b1;
            prefetch_slot_reg[1]  <= read_word[SLOT_W-1:0];
          end
        end
        2'b01: begin
          prefetch_valid_reg   <= {1'b0, prefetch_valid_reg[1]};
          prefetch_slot_reg[0] <= prefetch_slot_reg[1];
        end
        2'b11: begin
          if (prefetch_valid_reg[1]) begin
            prefetch_slot_reg[0] <= prefetch_slot_reg[1];
            prefetch_slot_reg[1] <= read_word[SLOT_W-1:0];
          end else begin
            prefetch_slot_reg[0] <= read_word[SLOT_W-1:0];
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Report a lost or corrected slot word
  always @(posedge clk) begin
    if (!rst_n) begin
      fault_reg <= {`PTR_FAULT_W{1'b0}};
    end else begin
      fault_reg <= {`PTR_FAULT_W{1'b0}};
      if (lost) begin
        fault_reg[`PTR_FAULT_VALID] <= 1'b1;
        fault_reg[`PTR_FAULT_CAUSE] <= `PTR_CAUSE_SLOT_LOST;
        fault_reg[`PTR_FAULT_TABLE] <= `PTR_TBL_FREE_LIST;
        fault_reg[`PTR_FAULT_ENTRY] <= {{(`PTR_FAULT_ENTRY_W - SLOT_W) {1'b0}}, inflight_index_reg};
      end else if (inflight_reg && read_single) begin
        fault_reg[`PTR_FAULT_VALID] <= 1'b1;
        fault_reg[`PTR_FAULT_WORDS] <= `PTR_FAULT_ONE_WORD;
        fault_reg[`PTR_FAULT_CAUSE] <= `PTR_CAUSE_ECC_SINGLE;
        fault_reg[`PTR_FAULT_TABLE] <= `PTR_TBL_FREE_LIST;
        fault_reg[`PTR_FAULT_ENTRY] <= {{(`PTR_FAULT_ENTRY_W - SLOT_W) {1'b0}}, inflight_index_reg};
      end else if (scrub_lost || scrub_corrected) begin
        fault_reg[`PTR_FAULT_VALID] <= 1'b1;
        fault_reg[`PTR_FAULT_WORDS] <= `PTR_FAULT_ONE_WORD;
        fault_reg[`PTR_FAULT_CAUSE] <= scrub_lost ? `PTR_CAUSE_SLOT_LOST : `PTR_CAUSE_ECC_SINGLE;
        fault_reg[`PTR_FAULT_TABLE] <= `PTR_TBL_FREE_LIST;
        fault_reg[`PTR_FAULT_ENTRY] <= {{(`PTR_FAULT_ENTRY_W - SLOT_W) {1'b0}}, scrub_index};
      end
    end
  end

  assign free_count = free_count_reg;
  assign free_refused = free_valid && !recycle_ready;
  assign fault = fault_reg;

endmodule
