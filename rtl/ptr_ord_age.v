// Order request age queue

`include "ptr_defs.vh"

module ptr_ord_age #(
    parameter NUM_ORDERS = 32768,
    parameter SESSION_W  = 10,
    // Derived, never overridden
    parameter AGE_PTR_W  = $clog2(NUM_ORDERS),
    parameter SLOT_W     = $clog2(NUM_ORDERS)
) (
    input wire clk,
    input wire rst_n,
    // Init sweep
    input wire init_write,
    input wire [AGE_PTR_W-2:0] init_index,
    // Timebase
    input wire read_cycle,
    // Stamps keep only the low bits of the cycle count.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`PTR_TIME_W-1:0] now,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [31:0] age_timeout,
    // Request push at X2
    input wire push_valid,
    input wire [SESSION_W-1:0] push_account,
    input wire [SLOT_W-1:0] push_slot,
    output wire push_ok,
    output wire [AGE_PTR_W-1:0] push_index,
    // Answer mark at X2
    input wire mark_valid,
    input wire [AGE_PTR_W-1:0] mark_index,
    input wire [SLOT_W-1:0] mark_slot,
    // Requests dropped unanswered
    output wire expire_valid,
    output wire [SLOT_W-1:0] expire_slot,
    output wire [AGE_PTR_W-1:0] expire_index,
    // Queue state and fault events
    output wire [AGE_PTR_W-1:0] count,
    output wire [`PTR_FAULT_W-1:0] fault_head,
    output wire [`PTR_FAULT_W-1:0] fault_read,
    output wire [`PTR_FAULT_W-1:0] fault_push
);

  localparam DEPTH = NUM_ORDERS / 2;
  localparam ADDR_W = AGE_PTR_W - 1;
  localparam WORD_W = `PTR_WORD_W;
  localparam CODE_W = `PTR_CODE_W;
  localparam STAMP_W = 21;
  localparam ACCOUNT_LSB = 21;
  localparam ANSWERED_BIT = 31;
  localparam [31:0] DEPTH_VALUE = DEPTH;
  localparam [AGE_PTR_W-1:0] FULL_COUNT = DEPTH_VALUE[AGE_PTR_W-1:0];
  // Ages are measured on 21-bit stamps, so a longer timeout is cut to 2^20.
  localparam [STAMP_W-1:0] LONGEST_TIMEOUT = 21'h10_0000;
  // A mark word holds only the answered bit, so an all-ones word is never a request.
  localparam [WORD_W-1:0] LOST_WORD = {WORD_W{1'b1}};
  localparam [WORD_W-1:0] ANSWERED_WORD = {{(WORD_W - 1) {1'b0}}, 1'b1} << ANSWERED_BIT;

  reg [AGE_PTR_W-1:0] tail_reg;
  reg [AGE_PTR_W-1:0] read_reg;
  reg [AGE_PTR_W-1:0] count_reg;
  reg write_pending_reg;
  reg [ADDR_W-1:0] write_addr_reg;
  reg [WORD_W-1:0] write_word_reg;
  reg [SLOT_W-1:0] write_slot_reg;
  reg inflight_reg;
  reg [AGE_PTR_W-1:0] inflight_index_reg;
  reg inflight_answered_reg;
  reg [SLOT_W-1:0] mark_slot_reg;
  reg check_inflight_reg;
  reg [ADDR_W-1:0] check_addr_reg;
  reg answer_pending_reg;
  reg [ADDR_W-1:0] answer_addr_reg;
  reg [STAMP_W-1:0] now_reg;
  reg [1:0] head_valid_reg;
  reg [AGE_PTR_W-1:0] head_index_reg[0:1];
  reg [STAMP_W-1:0] head_stamp_reg[0:1];
  reg [SESSION_W-1:0] head_account_reg[0:1];
  reg [SLOT_W-1:0] head_slot_reg[0:1];
  reg [1:0] head_answered_reg;
  reg [`PTR_FAULT_W-1:0] fault_head_reg;
  reg [`PTR_FAULT_W-1:0] fault_read_reg;
  reg [`PTR_FAULT_W-1:0] fault_push_reg;
  reg held_valid_reg;
  reg [SLOT_W-1:0] held_slot_reg;
  reg [AGE_PTR_W-1:0] held_index_reg;

  wire enabled;
  wire push;
  wire push_lost;
  wire mark_in_ram;
  wire [1:0] mark_head;
  wire [1:0] head_marked;
  wire mark_read;
  wire read_wanted;
  wire ram_read;
  wire check_read;
  wire answer_ok;
  wire answer_write;
  wire inflight_marked;
  wire owner_write;
  wire [ADDR_W-1:0] owner_write_addr;
  wire ram_en;
  wire [1:0] ram_we;
  wire [ADDR_W-1:0] ram_addr;
  wire [CODE_W-1:0] ram_wcode;
  wire [CODE_W-1:0] ram_rcode;
  wire [CODE_W-1:0] slot_wcode;
  wire [CODE_W-1:0] slot_rcode;
  wire [WORD_W-1:0] read_word;
  wire read_single;
  wire read_double;
  wire [WORD_W-1:0] slot_word;
  // A slot fills only the low bits of its word
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_W-1:0] read_slot_word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire read_slot_single;
  wire read_slot_double;
  wire [SLOT_W-1:0] read_slot;
  wire drop_notice;
  wire [1:0] read_corrected;
  wire arrive;
  wire read_lost;
  wire read_skip;
  wire ram_idle;
  wire [AGE_PTR_W-1:0] live_span;
  wire scrub_read;
  wire scrub_write;
  wire [ADDR_W-1:0] scrub_index;
  wire [WORD_W-1:0] scrub_word;
  wire scrub_corrected;
  wire scrub_lost;
  wire head_lost;
  wire [WORD_W-1:0] write_word;
  wire [STAMP_W-1:0] limit;
  wire [STAMP_W-1:0] head_age;
  wire head_answered;
  wire head_expired;
  wire pop;
  wire [1:0] head_count;

  assign enabled = (age_timeout != 32'd0);

  // Accept a push while there is room
  // The queue is held empty while the check is off, so a push is refused.
  assign push_ok = enabled && (count_reg != FULL_COUNT);
  assign push_index = tail_reg;
  assign push = push_valid && push_ok;
  assign push_lost = push_valid && enabled && !push_ok;

  // Locate a marked request
  assign mark_in_ram = mark_valid && ((mark_index - read_reg) < (tail_reg - read_reg));
  assign mark_head[0] = mark_valid && head_valid_reg[0] && (head_index_reg[0] == mark_index);
  assign mark_head[1] = mark_valid && head_valid_reg[1] && (head_index_reg[1] == mark_index);
  assign mark_read = mark_valid && ram_read && (read_reg == mark_index);

  // Take a mark only for the request of the answering slot
  // An index in the order entry outlives a request dropped by a write of 0 to
  // the timeout, and the queue later hands it to a newer request. The slot
  // tells the two apart.
  assign head_marked[0] = mark_head[0] && (head_slot_reg[0] == mark_slot);
  assign head_marked[1] = mark_head[1] && (head_slot_reg[1] == mark_slot);

  // Read ahead in read cycles the marks leave free
  // A mark of a word still in the RAM reads its slot in the mark's own read
  // cycle, and the answered word goes in the next read cycle, or in the write
  // cycle after it when another mark takes that read cycle. So no read ahead
  // passes a word between its slot read and its write.
  assign head_count = {1'b0, head_valid_reg[0]} + {1'b0, head_valid_reg[1]};
  assign read_wanted = !init_write && read_cycle && (read_reg != tail_reg) && (head_count < 2'd2);
  assign ram_read = read_wanted && !answer_pending_reg && (!mark_in_ram || (mark_index == read_reg));
  assign check_read = enabled && mark_in_ram && !mark_read;
  assign answer_write = enabled && answer_pending_reg && !check_read && !write_pending_reg && !init_write;

  assign ram_idle = !init_write && !ram_read && !write_pending_reg && !check_read && !answer_write;
  assign live_span = tail_reg - read_reg;

  // Sweep, read ahead, push, mark or scrub the queue RAM
  // The slot column is written only by the sweep and by pushes, because a
  // mark or a scrub write-back rewrites the request word alone.
  assign ram_en = init_write || ram_read || write_pending_reg || check_read || answer_write || scrub_read ||
      scrub_write;
  assign ram_we[0] = init_write || write_pending_reg || answer_write || scrub_write;
  assign ram_we[1] = init_write || write_pending_reg;
  assign ram_addr = init_write ? init_index : write_pending_reg ? write_addr_reg :
      check_read ? mark_index[ADDR_W-1:0] : answer_write ? answer_addr_reg : ram_read ? read_reg[ADDR_W-1:0] :
      scrub_index;
  assign write_word = init_write ? {WORD_W{1'b0}} : write_pending_reg ? write_word_reg :
      answer_write ? ANSWERED_WORD : scrub_word;
  assign slot_word = init_write ? {WORD_W{1'b0}} : {{(WORD_W - SLOT_W) {1'b0}}, write_slot_reg};

  ptr_secded_enc u_enc (
      .data(write_word),
      .code(ram_wcode)
  );

  ptr_secded_enc u_slot_enc (
      .data(slot_word),
      .code(slot_wcode)
  );

  ptr_ram #(
      .DEPTH(DEPTH),
      .WIDTH(2 * CODE_W),
      .WRITE_PARTS(2)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata({slot_wcode, ram_wcode}),
      .rdata({slot_rcode, ram_rcode})
  );

  ptr_secded_dec u_dec (
      .code(ram_rcode),
      .data(read_word),
      .single_error(read_single),
      .double_error(read_double)
  );

  ptr_secded_dec u_slot_dec (
      .code(slot_rcode),
      .data(read_slot_word),
      .single_error(read_slot_single),
      .double_error(read_slot_double)
  );

  assign read_slot = read_slot_word[SLOT_W-1:0];

  // Tell the scrubber of every owner write
  assign owner_write = write_pending_reg || answer_write;
  assign owner_write_addr = write_pending_reg ? write_addr_reg : answer_addr_reg;

  // Scrub in cycles the queue leaves idle
  ptr_ord_scrub #(
      .ADDR_W(ADDR_W)
  ) u_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .init_write(init_write),
      .ram_idle(ram_idle),
      .read_access(ram_read),
      .read_addr(read_reg[ADDR_W-1:0]),
      .write_access(owner_write),
      .write_addr(owner_write_addr),
      .head(read_reg[ADDR_W-1:0]),
      .live_count(live_span),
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

  // Skip a word the scrubber has already reported lost
  // A request whose slot can't be read is lost too, because its expiry could
  // not be passed on to its order.
  assign read_skip = inflight_reg && (head_lost || (!read_double && (read_word == LOST_WORD)));
  assign arrive = inflight_reg && !read_double && !read_slot_double && !read_skip;
  assign read_lost = inflight_reg && (read_double || read_slot_double) && !read_skip;
  assign drop_notice = inflight_reg && (read_double || read_skip) && !read_slot_double;
  assign read_corrected = {inflight_reg && read_slot_single, inflight_reg && read_single};

  // Match the slot read by a mark's read cycle against the mark
  assign inflight_marked = inflight_answered_reg && (read_slot == mark_slot_reg);
  assign answer_ok = check_inflight_reg && !read_slot_double && (read_slot == mark_slot_reg);

  // Register the stamp bits of now
  // The now port arrives late, so the age is taken from the registered copy.
  // Resetting it to all ones keeps it exactly one count behind now after reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= {STAMP_W{1'b1}};
    end else begin
      now_reg <= now[STAMP_W-1:0];
    end
  end

  // Check the oldest request against the timeout
  // head_age is one short of the true age, so >= stands for >. An all-ones
  // head_age is a true age that wraps to zero, which never expires.
  assign limit = (age_timeout[31:STAMP_W-1] != {(32 - STAMP_W + 1) {1'b0}}) ? LONGEST_TIMEOUT :
      age_timeout[STAMP_W-1:0];
  assign head_age = now_reg - head_stamp_reg[0];
  assign head_answered = head_answered_reg[0] || head_marked[0];
  assign head_expired = (head_age >= limit) && !(&head_age);

  // Pop an answered head at once, and an expired one unless a dropped word
  // takes the expiry output this cycle
  assign pop = enabled && head_valid_reg[0] && (head_answered || (head_expired && !held_valid_reg));

  // Pass the slot of every request dropped unanswered to the order table
  assign expire_valid = held_valid_reg || (pop && !head_answered);
  assign expire_slot = held_valid_reg ? held_slot_reg : head_slot_reg[0];
  assign expire_index = held_valid_reg ? held_index_reg : head_index_reg[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid_reg <= 1'b0;
    end else begin
      held_valid_reg <= drop_notice;
    end
  end

  always @(posedge clk) begin
    if (drop_notice) begin
      held_slot_reg  <= read_slot;
      held_index_reg <= inflight_index_reg;
    end
  end

  // Move pointers, count and the pending write
  always @(posedge clk) begin
    if (!rst_n) begin
      tail_reg <= {AGE_PTR_W{1'b0}};
      read_reg <= {AGE_PTR_W{1'b0}};
      count_reg <= {AGE_PTR_W{1'b0}};
      write_pending_reg <= 1'b0;
      inflight_reg <= 1'b0;
      inflight_answered_reg <= 1'b0;
    end else begin
      write_pending_reg <= push;
      inflight_answered_reg <= mark_read;
      if (push) begin
        tail_reg <= tail_reg + 1'b1;
      end

      // Drop every queued request while the check is off
      if (!enabled) begin
        inflight_reg <= 1'b0;
        read_reg <= tail_reg;
        count_reg <= {AGE_PTR_W{1'b0}};
      end else begin
        inflight_reg <= ram_read;
        if (ram_read) begin
          read_reg <= read_reg + 1'b1;
        end
        count_reg <= count_reg + {{(AGE_PTR_W - 1) {1'b0}}, push} - {{(AGE_PTR_W - 1) {1'b0}}, pop} -
            {{(AGE_PTR_W - 1) {1'b0}}, read_lost || read_skip};
      end
    end
  end

  always @(posedge clk) begin
    if (ram_read) begin
      inflight_index_reg <= read_reg;
    end
    if (push) begin
      write_addr_reg <= tail_reg[ADDR_W-1:0];
      write_word_reg <= {WORD_W{1'b0}};
      write_word_reg[STAMP_W-1:0] <= now[STAMP_W-1:0];
      write_word_reg[ACCOUNT_LSB+:SESSION_W] <= push_account;
      write_slot_reg <= push_slot;
    end
  end

  // Hold a checked mark until its write
  always @(posedge clk) begin
    if (!rst_n) begin
      check_inflight_reg <= 1'b0;
      answer_pending_reg <= 1'b0;
    end else if (!enabled) begin
      check_inflight_reg <= 1'b0;
      answer_pending_reg <= 1'b0;
    end else begin
      check_inflight_reg <= check_read;
      if (answer_ok) begin
        answer_pending_reg <= 1'b1;
      end else if (answer_write) begin
        answer_pending_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (mark_valid) begin
      mark_slot_reg <= mark_slot;
    end
    if (check_read) begin
      check_addr_reg <= mark_index[ADDR_W-1:0];
    end
    if (answer_ok) begin
      answer_addr_reg <= check_addr_reg;
    end
  end

  // Shift the two oldest requests
  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 2'b00;
      head_answered_reg <= 2'b00;
    end else if (!enabled) begin
      head_valid_reg <= 2'b00;
      head_answered_reg <= 2'b00;
    end else begin
      head_answered_reg <= head_answered_reg | head_marked;
      if (pop) begin
        head_valid_reg[0] <= head_valid_reg[1];
        head_index_reg[0] <= head_index_reg[1];
        head_stamp_reg[0] <= head_stamp_reg[1];
        head_account_reg[0] <= head_account_reg[1];
        head_slot_reg[0] <= head_slot_reg[1];
        head_answered_reg[0] <= head_answered_reg[1] || head_marked[1];
        head_valid_reg[1] <= 1'b0;
      end
      if (arrive) begin
        if (pop ? !head_valid_reg[1] : !head_valid_reg[0]) begin
          head_valid_reg[0] <= 1'b1;
          head_index_reg[0] <= inflight_index_reg;
          head_stamp_reg[0] <= read_word[STAMP_W-1:0];
          head_account_reg[0] <= read_word[ACCOUNT_LSB+:SESSION_W];
          head_slot_reg[0] <= read_slot;
          head_answered_reg[0] <= read_word[ANSWERED_BIT] || inflight_marked;
        end else begin
          head_valid_reg[1] <= 1'b1;
          head_index_reg[1] <= inflight_index_reg;
          head_stamp_reg[1] <= read_word[STAMP_W-1:0];
          head_account_reg[1] <= read_word[ACCOUNT_LSB+:SESSION_W];
          head_slot_reg[1] <= read_slot;
          head_answered_reg[1] <= read_word[ANSWERED_BIT] || inflight_marked;
        end
      end
    end
  end

  // Raise expiry, lost-entry and corrected-word events
  always @(posedge clk) begin
    if (!rst_n) begin
      fault_head_reg <= {`PTR_FAULT_W{1'b0}};
      fault_read_reg <= {`PTR_FAULT_W{1'b0}};
      fault_push_reg <= {`PTR_FAULT_W{1'b0}};
    end else begin
      fault_head_reg <= {`PTR_FAULT_W{1'b0}};
      fault_read_reg <= {`PTR_FAULT_W{1'b0}};
      fault_push_reg <= {`PTR_FAULT_W{1'b0}};

      if (pop && !head_answered) begin
        fault_head_reg[`PTR_FAULT_VALID]   <= 1'b1;
        fault_head_reg[`PTR_FAULT_CAUSE]   <= `PTR_CAUSE_AGE_EXPIRED;
        fault_head_reg[`PTR_FAULT_TABLE]   <= `PTR_TBL_AGE;
        fault_head_reg[`PTR_FAULT_ACCOUNT] <= {{(`PTR_ACCOUNT_W - SESSION_W) {1'b0}}, head_account_reg[0]};
        fault_head_reg[`PTR_FAULT_ENTRY]   <= {{(`PTR_FAULT_ENTRY_W - AGE_PTR_W) {1'b0}}, head_index_reg[0]};
      end

      if (read_lost || (read_corrected != 2'b00)) begin
        fault_read_reg[`PTR_FAULT_VALID]  <= 1'b1;
        fault_read_reg[`PTR_FAULT_GLOBAL] <= read_lost;
        fault_read_reg[`PTR_FAULT_WORDS]  <= {{(`PTR_FAULT_WORDS_W - 2) {1'b0}}, read_corrected == 2'b11, read_corrected != 2'b11};
        fault_read_reg[`PTR_FAULT_CAUSE]  <= read_lost ? `PTR_CAUSE_AGE_LOST : `PTR_CAUSE_ECC_SINGLE;
        fault_read_reg[`PTR_FAULT_TABLE]  <= `PTR_TBL_AGE;
        fault_read_reg[`PTR_FAULT_ENTRY]  <= {{(`PTR_FAULT_ENTRY_W - AGE_PTR_W) {1'b0}}, inflight_index_reg};
      end else if (scrub_lost || scrub_corrected) begin
        fault_read_reg[`PTR_FAULT_VALID]  <= 1'b1;
        fault_read_reg[`PTR_FAULT_GLOBAL] <= scrub_lost;
        fault_read_reg[`PTR_FAULT_WORDS]  <= `PTR_FAULT_ONE_WORD;
        fault_read_reg[`PTR_FAULT_CAUSE]  <= scrub_lost ? `PTR_CAUSE_AGE_LOST : `PTR_CAUSE_ECC_SINGLE;
        fault_read_reg[`PTR_FAULT_TABLE]  <= `PTR_TBL_AGE;
        fault_read_reg[`PTR_FAULT_ENTRY]  <= {{(`PTR_FAULT_ENTRY_W - ADDR_W) {1'b0}}, scrub_index};
      end

      if (push_lost) begin
        fault_push_reg[`PTR_FAULT_VALID]  <= 1'b1;
        fault_push_reg[`PTR_FAULT_GLOBAL] <= 1'b1;
        fault_push_reg[`PTR_FAULT_CAUSE]  <= `PTR_CAUSE_AGE_LOST;
        fault_push_reg[`PTR_FAULT_TABLE]  <= `PTR_TBL_AGE;
        fault_push_reg[`PTR_FAULT_ENTRY]  <= {{(`PTR_FAULT_ENTRY_W - AGE_PTR_W) {1'b0}}, tail_reg};
      end
    end
  end

  assign count = count_reg;
  assign fault_head = fault_head_reg;
  assign fault_read = fault_read_reg;
  assign fault_push = fault_push_reg;

endmodule
