// Session throttle table

`include "ptr_defs.vh"

module ptr_chk_throttle #(
    parameter NUM_SESSIONS = 1024,
    parameter SESSION_W = $clog2(NUM_SESSIONS)
) (
    input wire clk,
    input wire rst_n,
    input wire phase,
    input wire [`PTR_TIME_W-1:0] now,
    // Slot start, c1
    input wire slot_valid,
    input wire slot_gen,
    input wire [`PTR_RAW_SESSION_W-1:0] fld_session,
    // Session entry, c4
    input wire [SESSION_W-1:0] ses_account,
    input wire ses_owner_known,
    input wire [31:0] ses_interval,
    input wire [7:0] ses_burst,
    // Accepted new or replace, c16
    input wire order_accept,
    // Check result, held from c11 to c18
    output wire throttle_pass,
    output wire throttle_error,
    // Host table access
    input wire host_req_valid,
    input wire [`PTR_TBL_W-1:0] host_req_table,
    input wire [`PTR_HOP_W-1:0] host_req_op,
    input wire [`PTR_HOST_INDEX_W-1:0] host_req_index,
    input wire [`PTR_TIME_W-1:0] host_req_tat,
    output wire host_rsp_valid,
    output wire [`PTR_HST_W-1:0] host_rsp_status,
    output wire [`PTR_HOST_DATA_W-1:0] host_rsp_data,
    // Faults and init
    output wire [`PTR_FAULT_W-1:0] fault,
    output wire init_done
);

  localparam TAT_W = `PTR_TIME_W;
  localparam WORD_W = `PTR_WORD_W;
  localparam CODE_W = `PTR_CODE_W;
  localparam RAM_W = 2 * CODE_W;
  localparam INTERVAL_W = 32;
  localparam BURST_W = 8;
  localparam SPAN_W = INTERVAL_W + BURST_W;
  localparam HALF_W = INTERVAL_W / 2;
  localparam PARTIAL_W = HALF_W + BURST_W;
  localparam LAST_STAGE = 16;
  localparam SCRUB_TIMER_W = 6;
  localparam MAINT_COUNT_W = 4;
  localparam [MAINT_COUNT_W-1:0] MAINT_DECODE = 1;
  localparam [MAINT_COUNT_W-1:0] MAINT_WRITE_BACK = 3;
  localparam [MAINT_COUNT_W-1:0] MAINT_WRITE_RETRY = 5;
  localparam [MAINT_COUNT_W-1:0] MAINT_DONE = 8;
  localparam [31:0] SESSION_COUNT = NUM_SESSIONS;
  localparam [`PTR_RAW_SESSION_W-1:0] SESSION_LIMIT = SESSION_COUNT[`PTR_RAW_SESSION_W-1:0];
  localparam [`PTR_HOST_INDEX_W-1:0] INDEX_LIMIT = SESSION_COUNT[`PTR_HOST_INDEX_W-1:0];
  localparam [31:0] LAST_SESSION_VALUE = SESSION_COUNT - 1;
  localparam [SESSION_W-1:0] LAST_SESSION = LAST_SESSION_VALUE[SESSION_W-1:0];
  localparam [TAT_W-1:0] ONE_CYCLE = 1;
  localparam [TAT_W-1:0] TAT_MAX = {TAT_W{1'b1}};
  localparam [`PTR_FAULT_ENTRY_W-SESSION_W-1:0] ENTRY_PAD = 0;
  localparam [`PTR_ACCOUNT_W-SESSION_W-1:0] ACCOUNT_PAD = 0;
  localparam REPAIRS = 3;

  // Message pipeline, one bit per cycle of the order timeline
  reg [LAST_STAGE:2] stage_reg;
  wire track;

  // Message fields and throttle arithmetic
  reg [SESSION_W-1:0] session_reg;
  reg [SESSION_W-1:0] session_late_reg;
  reg [TAT_W-1:0] time_reg;
  reg [TAT_W-1:0] time_late_reg;
  reg [SESSION_W-1:0] account_reg;
  reg owner_known_reg;
  reg [INTERVAL_W-1:0] interval_reg;
  reg [BURST_W-1:0] burst_factor_reg;
  reg [PARTIAL_W-1:0] partial_low_reg;
  reg [PARTIAL_W-1:0] partial_high_reg;
  reg [SPAN_W-1:0] span_reg;
  reg [TAT_W:0] limit_reg;
  reg [TAT_W-1:0] time_plus_reg;
  wire [TAT_W:0] time_plus_sum;

  // Merged TAT of the message in its snoop window
  reg [TAT_W-1:0] snoop_tat_reg;
  reg snoop_poison_reg;
  reg snoop_single_reg;

  // Check and next TAT
  reg pass_reg;
  reg error_reg;
  reg later_reg;
  reg [TAT_W-1:0] tat_plus_reg;
  reg [TAT_W-1:0] merged_reg;
  reg write_back_reg;
  reg [TAT_W-1:0] new_tat_reg;
  reg killed_early_reg;
  reg killed_reg;
  reg forward_killed_reg;
  wire host_hit_early;
  wire host_hit_late;
  wire [TAT_W:0] tat_plus_sum;

  // Message write in c17
  reg message_write_reg;
  reg message_forward_reg;
  wire message_update;
  reg [TAT_W-1:0] message_value_reg;
  reg [SESSION_W-1:0] message_addr_reg;

  // Host request held until done
  reg host_pending_reg;
  reg [`PTR_HOP_W-1:0] host_op_reg;
  reg host_index_ok_reg;
  reg [SESSION_W-1:0] host_index_reg;
  reg [TAT_W-1:0] host_data_reg;
  reg host_rsp_valid_reg;
  reg [`PTR_HST_W-1:0] host_rsp_status_reg;
  reg [TAT_W-1:0] host_rsp_tat_reg;
  wire host_is_read;
  wire host_is_write;
  wire host_refuse;
  wire host_done;

  // Maintenance read for scrub and host reads
  reg maint_busy_reg;
  reg maint_host_reg;
  reg [MAINT_COUNT_W-1:0] maint_count_reg;
  reg [SESSION_W-1:0] maint_addr_reg;
  reg [TAT_W-1:0] maint_tat_reg;
  reg maint_poison_reg;
  reg maint_write_back_reg;
  reg [SCRUB_TIMER_W-1:0] scrub_timer_reg;
  reg [SESSION_W-1:0] scrub_index_reg;
  wire scrub_due;
  wire maint_start;
  wire maint_decode;

  // Init sweep
  reg init_done_reg;
  reg [SESSION_W-1:0] sweep_index_reg;

  // RAM port
  wire message_read;
  wire maint_write;
  wire host_write;
  wire table_write;
  wire ram_en;
  wire ram_we;
  reg [SESSION_W-1:0] ram_addr;
  reg [TAT_W-1:0] write_value;
  wire [RAM_W-1:0] ram_wdata;
  wire [RAM_W-1:0] ram_rdata;
  wire [TAT_W-1:0] read_value;
  wire [1:0] read_single_word;
  wire [1:0] read_double_word;
  wire read_single;
  wire read_double;
  wire message_hit;
  wire maint_hit;

  // Counted words waiting for their rewrite
  reg [REPAIRS-1:0] repair_valid_reg;
  reg [REPAIRS*SESSION_W-1:0] repair_addr_reg;
  reg [REPAIRS*2-1:0] repair_words_reg;
  wire decode_valid;
  wire [SESSION_W-1:0] decode_addr;
  reg [REPAIRS-1:0] repair_match;
  reg [REPAIRS-1:0] repair_free;
  reg [1:0] counted_words;
  reg repair_found;
  reg repair_room;
  reg [REPAIRS-1:0] repair_alloc;
  wire [1:0] new_single_word;
  wire count_single;
  wire record_repair;

  // Faults
  reg fault_valid_reg;
  reg fault_global_reg;
  reg [`PTR_CAUSE_W-1:0] fault_cause_reg;
  reg [1:0] fault_words_reg;
  reg [SESSION_W-1:0] fault_account_reg;
  reg [SESSION_W-1:0] fault_entry_reg;

  // Track in-range message slots
  assign track = slot_valid && !slot_gen && (fld_session < SESSION_LIMIT);

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= {(LAST_STAGE - 1) {1'b0}};
    end else begin
      stage_reg <= {stage_reg[LAST_STAGE-1:2], track};
    end
  end

  // Capture the session and the arrival cycle, c1, and step the time back, c2
  // The decrement is made on the register in c2 rather than on now in c1,
  // because the 64-bit borrow chain after the port delay misses setup. Slots
  // are at least eight cycles apart, so c2 never meets the next slot's c1.
  always @(posedge clk) begin
    if (track) begin
      session_reg <= fld_session[SESSION_W-1:0];
      time_reg <= now;
    end else if (stage_reg[2]) begin
      time_reg <= time_reg - ONE_CYCLE;
    end
  end

  // Capture the session entry, c4
  always @(posedge clk) begin
    if (stage_reg[4]) begin
      account_reg <= ses_account;
      owner_known_reg <= ses_owner_known;
      interval_reg <= ses_interval;
      burst_factor_reg <= (ses_burst == {BURST_W{1'b0}}) ? {BURST_W{1'b0}} : ses_burst - 1'b1;
    end
  end

  // Multiply the burst allowance in two halves, c5 and c6
  always @(posedge clk) begin
    if (stage_reg[5]) begin
      partial_low_reg  <= burst_factor_reg * interval_reg[HALF_W-1:0];
      partial_high_reg <= burst_factor_reg * interval_reg[INTERVAL_W-1:HALF_W];
    end
  end

  // Add the partial products
  always @(posedge clk) begin
    if (stage_reg[6]) begin
      span_reg <= {partial_high_reg, {HALF_W{1'b0}}} + {{HALF_W{1'b0}}, partial_low_reg};
    end
  end

  // Form the pass limit and the idle-bucket TAT, c7
  assign time_plus_sum = {1'b0, time_reg} + {{(TAT_W - INTERVAL_W + 1) {1'b0}}, interval_reg};

  always @(posedge clk) begin
    if (stage_reg[7]) begin
      limit_reg <= {1'b0, time_reg} + {{(TAT_W - SPAN_W + 1) {1'b0}}, span_reg};
      time_plus_reg <= time_plus_sum[TAT_W] ? TAT_MAX : time_plus_sum[TAT_W-1:0];
    end
  end

  // Move the session and time past the next slot's c1, c8
  always @(posedge clk) begin
    if (stage_reg[8]) begin
      session_late_reg <= session_reg;
      time_late_reg <= time_reg;
    end
  end

  // Read the entry in c4 and merge the writes of earlier slots up to c9
  // The slot 8 to 12 cycles ahead writes in c5 to c9, so taking its write
  // here replaces a forwarding path. Host writes and write-backs are not
  // merged. A host write is ordered after every slot that has already read the
  // entry, and a write-back does not change the value.
  assign message_hit = (message_write_reg || message_forward_reg) && (message_addr_reg == session_reg);

  always @(posedge clk) begin
    if (stage_reg[5]) begin
      snoop_tat_reg <= message_hit ? message_value_reg : read_value;
      snoop_poison_reg <= !message_hit && read_double;
      snoop_single_reg <= !message_hit && read_single;
    end else if (message_hit && (|stage_reg[9:6])) begin
      snoop_tat_reg <= message_value_reg;
      snoop_poison_reg <= 1'b0;
      snoop_single_reg <= 1'b0;
    end
  end

  // Check the bucket and form both TAT candidates, c10
  assign tat_plus_sum = {1'b0, snoop_tat_reg} + {{(TAT_W - INTERVAL_W + 1) {1'b0}}, interval_reg};

  always @(posedge clk) begin
    if (stage_reg[10]) begin
      pass_reg <= (interval_reg == {INTERVAL_W{1'b0}}) || ({1'b0, snoop_tat_reg} <= limit_reg);
      error_reg <= snoop_poison_reg;
      later_reg <= snoop_tat_reg > time_late_reg;
      tat_plus_reg <= tat_plus_sum[TAT_W] ? TAT_MAX : tat_plus_sum[TAT_W-1:0];
      merged_reg <= snoop_tat_reg;
      write_back_reg <= snoop_single_reg;
    end
  end

  // Pick max(TAT, t) + I, c11
  always @(posedge clk) begin
    if (stage_reg[11]) begin
      new_tat_reg <= later_reg ? tat_plus_reg : time_plus_reg;
    end
  end

  // Drop the write of a slot overtaken by a host write
  // A host write between the slot's read in c4 and its write in c17 must
  // stand, so the slot's own write is dropped. When the same host write also
  // overtakes the next slot of the session, which has read the entry already,
  // the dropped value is still passed to that slot, because both slots are
  // ordered before the host write.
  assign host_hit_early = host_write && (host_index_reg == session_reg) && (|stage_reg[9:5]);
  assign host_hit_late  = host_write && (host_index_reg == session_late_reg) && (|stage_reg[16:11]);

  always @(posedge clk) begin
    if (!rst_n) begin
      killed_early_reg <= 1'b0;
      killed_reg <= 1'b0;
      forward_killed_reg <= 1'b0;
    end else begin
      if (stage_reg[4]) begin
        killed_early_reg <= 1'b0;
      end else if (host_hit_early) begin
        killed_early_reg <= 1'b1;
      end
      if (stage_reg[10]) begin
        killed_reg <= killed_early_reg;
        forward_killed_reg <= 1'b0;
      end else if (host_hit_late) begin
        killed_reg <= 1'b1;
        forward_killed_reg <= !killed_reg && host_hit_early;
      end
    end
  end

  // Decide the table write with the commit, c16
  assign message_update = stage_reg[16] && !error_reg && (order_accept || write_back_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      message_write_reg   <= 1'b0;
      message_forward_reg <= 1'b0;
    end else begin
      message_write_reg   <= message_update && !killed_reg;
      message_forward_reg <= message_update && killed_reg && forward_killed_reg;
    end
  end

  // Latch the value and entry to write
  always @(posedge clk) begin
    if (stage_reg[16]) begin
      message_value_reg <= order_accept ? new_tat_reg : merged_reg;
      message_addr_reg  <= session_late_reg;
    end
  end

  // Hold one host request for this table
  assign host_is_read = (host_op_reg == `PTR_HOP_READ) && host_index_ok_reg;
  assign host_is_write = (host_op_reg == `PTR_HOP_WRITE) && host_index_ok_reg;
  assign host_refuse = host_pending_reg && init_done_reg && !host_is_read && !host_is_write;
  assign host_done = host_refuse || host_write || (maint_busy_reg && maint_host_reg && (maint_count_reg == MAINT_DONE));

  always @(posedge clk) begin
    if (!rst_n) begin
      host_pending_reg <= 1'b0;
    end else if (host_req_valid && (host_req_table == `PTR_TBL_THROTTLE)) begin
      host_pending_reg <= 1'b1;
    end else if (host_done) begin
      host_pending_reg <= 1'b0;
    end
  end

  // Latch the request fields
  always @(posedge clk) begin
    if (host_req_valid && (host_req_table == `PTR_TBL_THROTTLE)) begin
      host_op_reg <= host_req_op;
      host_index_ok_reg <= host_req_index < INDEX_LIMIT;
      host_index_reg <= host_req_index[SESSION_W-1:0];
      host_data_reg <= host_req_tat;
    end
  end

  // Answer the host
  always @(posedge clk) begin
    if (!rst_n) begin
      host_rsp_valid_reg <= 1'b0;
    end else begin
      host_rsp_valid_reg <= host_done;
    end
  end

  // Pick the status and read data
  always @(posedge clk) begin
    if (host_refuse) begin
      host_rsp_status_reg <= ((host_op_reg == `PTR_HOP_READ) || (host_op_reg == `PTR_HOP_WRITE)) ?
          `PTR_HST_BAD_INDEX : `PTR_HST_BAD_COMMAND;
      host_rsp_tat_reg <= {TAT_W{1'b0}};
    end else if (host_write) begin
      host_rsp_status_reg <= `PTR_HST_OK;
      host_rsp_tat_reg <= {TAT_W{1'b0}};
    end else if (host_done) begin
      host_rsp_status_reg <= maint_poison_reg ? `PTR_HST_ECC : `PTR_HST_OK;
      host_rsp_tat_reg <= maint_tat_reg;
    end
  end

  // Pace the scrubber, one entry every 64 cycles
  assign scrub_due = init_done_reg && (scrub_timer_reg == {SCRUB_TIMER_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_timer_reg <= {SCRUB_TIMER_W{1'b1}};
      scrub_index_reg <= {SESSION_W{1'b0}};
    end else if (maint_start && scrub_due) begin
      scrub_timer_reg <= {SCRUB_TIMER_W{1'b1}};
      scrub_index_reg <= (scrub_index_reg == LAST_SESSION) ? {SESSION_W{1'b0}} : scrub_index_reg + 1'b1;
    end else if (init_done_reg && !scrub_due) begin
      scrub_timer_reg <= scrub_timer_reg - 1'b1;
    end
  end

  // Start a scrub or host read in a free read cycle
  // The scrubber goes ahead of a waiting host read, which is the lowest
  // priority on the table.
  assign message_read = stage_reg[4];
  assign maint_start = init_done_reg && !phase && !message_read && !maint_busy_reg &&
      (scrub_due || (host_pending_reg && host_is_read));
  assign maint_decode = maint_busy_reg && (maint_count_reg == MAINT_DECODE);
  assign maint_hit = maint_busy_reg && table_write && (ram_addr == maint_addr_reg);

  // Count the cycles of the maintenance read
  always @(posedge clk) begin
    if (!rst_n) begin
      maint_busy_reg  <= 1'b0;
      maint_count_reg <= {MAINT_COUNT_W{1'b0}};
    end else if (maint_start) begin
      maint_busy_reg  <= 1'b1;
      maint_count_reg <= MAINT_DECODE;
    end else if (maint_busy_reg) begin
      maint_busy_reg  <= maint_count_reg != MAINT_DONE;
      maint_count_reg <= maint_count_reg + 1'b1;
    end
  end

  // Latch the entry being read
  always @(posedge clk) begin
    if (maint_start) begin
      maint_host_reg <= !scrub_due;
      maint_addr_reg <= scrub_due ? scrub_index_reg : host_index_reg;
    end
  end

  // Merge writes into the maintenance read until its answer
  always @(posedge clk) begin
    if (maint_decode) begin
      maint_tat_reg <= maint_hit ? write_value : read_value;
      maint_poison_reg <= !maint_hit && read_double;
      maint_write_back_reg <= !maint_hit && read_single;
    end else if (maint_hit) begin
      maint_tat_reg <= write_value;
      maint_poison_reg <= 1'b0;
      maint_write_back_reg <= 1'b0;
    end
  end

  // Sweep every entry to encoded zero after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg   <= 1'b0;
      sweep_index_reg <= {SESSION_W{1'b0}};
    end else if (!init_done_reg) begin
      init_done_reg   <= sweep_index_reg == LAST_SESSION;
      sweep_index_reg <= sweep_index_reg + 1'b1;
    end
  end

  // Arbitrate the RAM port
  // Reads use even cycles and writes odd ones. The slot write in c17 comes
  // first, then a corrected write-back, then a host write. A write-back that
  // loses its cycle to a slot write goes two cycles later, which no slot write
  // can take, because slots are eight cycles apart. Its own write clears
  // maint_write_back_reg through maint_hit, so it never writes twice.
  assign maint_write = maint_busy_reg &&
      ((maint_count_reg == MAINT_WRITE_BACK) || (maint_count_reg == MAINT_WRITE_RETRY)) && maint_write_back_reg &&
      !message_write_reg;
  assign host_write = init_done_reg && phase && host_pending_reg && host_is_write && !message_write_reg &&
      !maint_write;
  assign table_write = message_write_reg || maint_write || host_write;
  assign ram_en = !init_done_reg || message_read || maint_start || table_write;
  assign ram_we = !init_done_reg || table_write;

  // Select the address
  always @(*) begin
    if (!init_done_reg) begin
      ram_addr = sweep_index_reg;
    end else if (message_read) begin
      ram_addr = session_reg;
    end else if (maint_start) begin
      ram_addr = scrub_due ? scrub_index_reg : host_index_reg;
    end else if (message_write_reg) begin
      ram_addr = message_addr_reg;
    end else if (maint_write) begin
      ram_addr = maint_addr_reg;
    end else begin
      ram_addr = host_index_reg;
    end
  end

  // Select the value to write
  always @(*) begin
    if (!init_done_reg) begin
      write_value = {TAT_W{1'b0}};
    end else if (message_write_reg) begin
      write_value = message_value_reg;
    end else if (maint_write) begin
      write_value = maint_tat_reg;
    end else begin
      write_value = host_data_reg;
    end
  end

  // Encode and store both words of the entry
  ptr_secded_enc u_encode_low (
      .data(write_value[WORD_W-1:0]),
      .code(ram_wdata[CODE_W-1:0])
  );

  ptr_secded_enc u_encode_high (
      .data(write_value[TAT_W-1:WORD_W]),
      .code(ram_wdata[RAM_W-1:CODE_W])
  );

  ptr_ram #(
      .DEPTH(NUM_SESSIONS),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Decode both words in the cycle after the read
  ptr_secded_dec u_decode_low (
      .code(ram_rdata[CODE_W-1:0]),
      .data(read_value[WORD_W-1:0]),
      .single_error(read_single_word[0]),
      .double_error(read_double_word[0])
  );

  ptr_secded_dec u_decode_high (
      .code(ram_rdata[RAM_W-1:CODE_W]),
      .data(read_value[TAT_W-1:WORD_W]),
      .single_error(read_single_word[1]),
      .double_error(read_double_word[1])
  );

  assign read_double = |read_double_word;
  assign read_single = (|read_single_word) && !read_double;

  // Find the corrected words of the entry already counted
  // Every read that corrects a word is followed by a write of its entry: the
  // slot's write in c17, which a later slot of the session takes in place of
  // its read, or the maintenance write-back. A read between the counted read
  // and that write sees the same corrupted copy, so its words are not counted
  // again. Two slots and one maintenance read can wait at once.
  assign decode_valid = stage_reg[5] || maint_decode;
  assign decode_addr = stage_reg[5] ? session_reg : maint_addr_reg;

  always @(*) begin : find_repair
    integer repair;
    counted_words = 2'b00;
    repair_found = 1'b0;
    repair_room = 1'b0;
    repair_alloc = {REPAIRS{1'b0}};
    for (repair = 0; repair < REPAIRS; repair = repair + 1) begin
      repair_match[repair] = repair_valid_reg[repair] &&
          (repair_addr_reg[repair*SESSION_W+:SESSION_W] == decode_addr);
      repair_free[repair] = !repair_valid_reg[repair];
      if (repair_match[repair]) begin
        counted_words = counted_words | repair_words_reg[repair*2+:2];
        repair_found = 1'b1;
      end
      if (repair_free[repair] && !repair_room) begin
        repair_alloc[repair] = 1'b1;
        repair_room = 1'b1;
      end
    end
  end

  assign new_single_word = read_double ? 2'b00 : (read_single_word & ~counted_words);
  assign count_single = decode_valid && (|new_single_word);

  // Record a counted entry unless its write lands in this cycle
  assign record_repair = count_single && !(table_write && (ram_addr == decode_addr));

  always @(posedge clk) begin : hold_repair
    integer repair;
    if (!rst_n) begin
      repair_valid_reg <= {REPAIRS{1'b0}};
    end else begin
      for (repair = 0; repair < REPAIRS; repair = repair + 1) begin
        if (repair_valid_reg[repair] && table_write &&
            (repair_addr_reg[repair*SESSION_W+:SESSION_W] == ram_addr)) begin
          repair_valid_reg[repair] <= 1'b0;
        end else if (record_repair && !repair_found && repair_alloc[repair]) begin
          repair_valid_reg[repair] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : fill_repair
    integer repair;
    for (repair = 0; repair < REPAIRS; repair = repair + 1) begin
      if (record_repair && repair_found && repair_match[repair]) begin
        repair_words_reg[repair*2+:2] <= repair_words_reg[repair*2+:2] | new_single_word;
      end else if (record_repair && !repair_found && repair_alloc[repair]) begin
        repair_addr_reg[repair*SESSION_W+:SESSION_W] <= decode_addr;
        repair_words_reg[repair*2+:2] <= new_single_word;
      end
    end
  end

  // Report ECC events of slot and scrub reads
  // A slot names the account of its session. A scrub read has no owner, so an
  // uncorrectable scrub error is raised with the global bit. A host read
  // reports an uncorrectable entry in its status only.
  always @(posedge clk) begin
    if (!rst_n) begin
      fault_valid_reg <= 1'b0;
    end else begin
      fault_valid_reg <= (stage_reg[5] && (count_single || read_double)) ||
          (maint_decode && (count_single || (read_double && !maint_host_reg)));
    end
  end

  // Name the owner and the entry
  always @(posedge clk) begin
    if (stage_reg[5]) begin
      fault_global_reg  <= !owner_known_reg;
      fault_account_reg <= owner_known_reg ? account_reg : {SESSION_W{1'b0}};
      fault_entry_reg   <= session_reg;
    end else begin
      fault_global_reg  <= 1'b1;
      fault_account_reg <= {SESSION_W{1'b0}};
      fault_entry_reg   <= maint_addr_reg;
    end
    fault_cause_reg <= read_double ? `PTR_CAUSE_ECC_DOUBLE : `PTR_CAUSE_ECC_SINGLE;
    fault_words_reg <= read_double ? {1'b0, read_single_word[0]} + {1'b0, read_single_word[1]} :
        {1'b0, new_single_word[0]} + {1'b0, new_single_word[1]};
  end

  // Drive the outputs
  assign throttle_pass = pass_reg;
  assign throttle_error = error_reg;
  assign host_rsp_valid = host_rsp_valid_reg;
  assign host_rsp_status = host_rsp_status_reg;
  assign host_rsp_data = {{(`PTR_HOST_DATA_W - TAT_W) {1'b0}}, host_rsp_tat_reg};
  assign init_done = init_done_reg;

  assign fault[`PTR_FAULT_VALID] = fault_valid_reg;
  assign fault[`PTR_FAULT_GLOBAL] = fault_global_reg;
  assign fault[`PTR_FAULT_WORDS] = {{(`PTR_FAULT_WORDS_W - 2) {1'b0}}, fault_words_reg};
  assign fault[`PTR_FAULT_CAUSE] = fault_cause_reg;
  assign fault[`PTR_FAULT_TABLE] = `PTR_TBL_THROTTLE;
  assign fault[`PTR_FAULT_ACCOUNT] = {ACCOUNT_PAD, fault_account_reg};
  assign fault[`PTR_FAULT_ENTRY] = {ENTRY_PAD, fault_entry_reg};

endmodule
