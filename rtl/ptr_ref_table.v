// Two-bank reference table

`include "ptr_defs.vh"

module ptr_ref_table #(
    parameter TABLE   = 0,
    parameter DEPTH   = 1024,
    parameter WORDS   = 2,
    // Derived from DEPTH and never overridden
    parameter INDEX_W = $clog2(DEPTH)
) (
    input wire clk,
    input wire rst_n,
    input wire run,
    output wire init_done,
    // Lookup, answered two cycles later
    input wire lookup_valid,
    input wire lookup_bank,
    input wire [INDEX_W-1:0] lookup_index,
    output wire [WORDS*`PTR_WORD_W-1:0] lookup_data,
    output wire lookup_error,
    // Host read and write
    input wire host_valid,
    output wire host_ready,
    input wire host_write,
    input wire host_bank,
    input wire [INDEX_W-1:0] host_index,
    input wire [WORDS*`PTR_WORD_W-1:0] host_data,
    output wire host_done,
    output wire host_error,
    output wire [WORDS*`PTR_WORD_W-1:0] host_rdata,
    // Bank copy
    input wire copy_start,
    input wire copy_bank,
    output wire copy_busy,
    output wire copy_done,
    // Fault events
    output wire lookup_fault_valid,
    input wire lookup_fault_ready,
    output wire [`PTR_FAULT_W-2:0] lookup_fault_data,
    output wire check_fault_valid,
    input wire check_fault_ready,
    output wire [`PTR_FAULT_W-2:0] check_fault_data,
    // Write port, scrub progress and lost faults, for checkers and tests
    output wire write_valid,
    output wire write_bank,
    output wire [INDEX_W-1:0] write_index,
    output wire [1:0] write_kind,
    output wire scrub_wrap,
    output wire fault_lost
);

  localparam WORD_W = `PTR_WORD_W;
  localparam CODE_W = `PTR_CODE_W;
  localparam CHECK_W = CODE_W - WORD_W;
  localparam DATA_W = WORDS * WORD_W;
  localparam ENTRY_W = WORDS * CODE_W;
  localparam FAULT_DATA_W = `PTR_FAULT_W - 1;
  localparam MACRO_DEPTH = 2048;
  localparam ROW_DEPTH = (DEPTH < MACRO_DEPTH) ? DEPTH : MACRO_DEPTH;
  localparam ROWS = DEPTH / ROW_DEPTH;
  localparam ROW_ADDR_W = $clog2(ROW_DEPTH);
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_COUNT_W = 3;
  localparam FAULT_DEPTH = 4;
  localparam FAULT_LEVEL_W = 3;
  localparam COPY_COUNT_W = 4;
  localparam [31:0] LAST_INDEX_VALUE = DEPTH - 1;
  localparam [31:0] LAST_ROW_ADDR_VALUE = ROW_DEPTH - 1;
  localparam [INDEX_W-1:0] LAST_INDEX = LAST_INDEX_VALUE[INDEX_W-1:0];
  localparam [ROW_ADDR_W-1:0] LAST_ROW_ADDR = LAST_ROW_ADDR_VALUE[ROW_ADDR_W-1:0];
  localparam IS_SESSION = (TABLE == `PTR_TBL_SESSION);
  localparam IS_INSTRUMENT = (TABLE == `PTR_TBL_INSTRUMENT);
  localparam IS_ACCOUNT = (TABLE == `PTR_TBL_ACCOUNT);
  localparam [`PTR_TBL_W-1:0] TABLE_CODE = TABLE;

  // An uncorrectable word that has been reported is rewritten as the marker,
  // the encoded MARKER_DATA with two check bits flipped. Every read decodes it
  // as a double-bit error, and maintenance reads do not report it again. The
  // data is an unlikely table value, so a new double-bit error almost never
  // turns a stored word into the marker.
  localparam [CHECK_W-1:0] POISON = 7'b0000011;
  localparam [WORD_W-1:0] MARKER_DATA = 32'h6C3A_95E1;

  // Maintenance operations
  localparam [2:0] OP_SCRUB = 3'd0;
  localparam [2:0] OP_REPAIR = 3'd1;
  localparam [2:0] OP_HOST_READ = 3'd2;
  localparam [2:0] OP_HOST_WRITE = 3'd3;
  localparam [2:0] OP_COPY = 3'd4;
  localparam [2:0] OP_COPY_REPAIR = 3'd5;

  // Write kinds
  localparam [1:0] KIND_SCRUB = 2'd0;
  localparam [1:0] KIND_COPY = 2'd1;
  localparam [1:0] KIND_HOST = 2'd2;

  // Scrub pacing, one read every four cycles per table
  localparam SCRUB_TIMER_W = 2;
  localparam [1:0] SCRUB_CREDIT_MAX = 2'd2;

  // Lookup repairs
  localparam REPAIR_DEPTH = 4;
  localparam REPAIR_LEVEL_W = 3;

  // Copy repairs, one slot held for every copy read in flight
  localparam COPY_REPAIR_DEPTH = 4;
  localparam COPY_REPAIR_LEVEL_W = 3;

  // Counted entries waiting for their rewrite. Each one has a lookup repair
  // waiting (at most three), a copy repair waiting (at most four), an op in
  // the read or check stage or a queued write (at most four together), a
  // host write that dropped its write-back, or a write that landed in the
  // last cycle.
  localparam RECORDS = (REPAIR_DEPTH - 1) + COPY_REPAIR_DEPTH + QUEUE_DEPTH + 2;

  // Candidates in priority order
  localparam CANDIDATES = 5;
  localparam C_REPAIR = 0;
  localparam C_COPY_REPAIR = 1;
  localparam C_HOST = 2;
  localparam C_SCRUB = 3;
  localparam C_COPY = 4;

  // Init sweep
  reg init_done_reg;
  reg [ROW_ADDR_W-1:0] init_addr_reg;

  // Lookup pipeline
  reg lookup_read_valid_reg;
  reg lookup_read_bank_reg;
  reg [INDEX_W-1:0] lookup_read_index_reg;
  reg lookup_check_valid_reg;
  reg lookup_check_bank_reg;
  reg [INDEX_W-1:0] lookup_check_index_reg;
  reg [DATA_W-1:0] lookup_check_data_reg;
  reg [WORDS-1:0] lookup_word_single_reg;
  reg [WORDS-1:0] lookup_word_double_reg;

  // Scrub walk
  reg [SCRUB_TIMER_W-1:0] scrub_timer_reg;
  reg [1:0] scrub_credit_reg;
  reg [1:0] scrub_credit_next;
  reg scrub_bank_reg;
  reg [INDEX_W-1:0] scrub_index_reg;

  // Bank copy
  reg copy_active_reg;
  reg copy_source_reg;
  reg [INDEX_W-1:0] copy_index_reg;
  reg copy_issued_reg;
  reg [COPY_COUNT_W-1:0] copy_outstanding_reg;
  reg copy_done_reg;

  // Host write tracking
  reg host_write_busy_reg;

  // Maintenance read stage
  reg read_valid_reg;
  reg [2:0] read_op_reg;
  reg read_bank_reg;
  reg read_write_bank_reg;
  reg [INDEX_W-1:0] read_index_reg;

  // Maintenance check stage
  reg check_valid_reg;
  reg [2:0] check_op_reg;
  reg check_read_bank_reg;
  reg check_write_bank_reg;
  reg [INDEX_W-1:0] check_index_reg;
  reg [DATA_W-1:0] check_data_reg;
  reg [WORDS-1:0] check_word_single_reg;
  reg [WORDS-1:0] check_word_double_reg;
  reg [WORDS-1:0] check_word_marker_reg;

  // Write queue, oldest first
  reg [QUEUE_COUNT_W-1:0] queue_count_reg;
  reg [ENTRY_W-1:0] queue_code_reg[0:QUEUE_DEPTH-1];
  reg queue_bank_reg[0:QUEUE_DEPTH-1];
  reg [INDEX_W-1:0] queue_index_reg[0:QUEUE_DEPTH-1];
  reg [1:0] queue_kind_reg[0:QUEUE_DEPTH-1];

  // Bank ports
  wire [1:0] lookup_on;
  wire [1:0] drain_on;
  wire [1:0] write_on;
  wire [1:0] read_on;
  wire [1:0] read_free;
  wire [1:0] ram_en;
  wire [1:0] ram_we;
  wire [INDEX_W-1:0] ram_addr[0:1];
  wire [ENTRY_W-1:0] bank_rdata[0:1];

  wire init_active;
  wire lookup_go;

  // Decoded words
  wire [ENTRY_W-1:0] lookup_code;
  wire [DATA_W-1:0] lookup_decoded;
  wire [WORDS-1:0] lookup_word_single;
  wire [WORDS-1:0] lookup_word_double;
  wire [ENTRY_W-1:0] check_code;
  wire [DATA_W-1:0] check_decoded;
  wire [WORDS-1:0] check_word_single;
  wire [WORDS-1:0] check_word_double;
  wire [WORDS-1:0] check_word_marker;
  wire [CODE_W-1:0] marker_clean;
  wire [CODE_W-1:0] marker_code;

  // Issue
  reg [CANDIDATES-1:0] candidate_valid;
  reg [CANDIDATES-1:0] candidate_reads;
  reg [CANDIDATES-1:0] candidate_bank;
  reg [INDEX_W*CANDIDATES-1:0] candidate_index;
  reg [CANDIDATES-1:0] candidate_hazard;
  reg [CANDIDATES-1:0] candidate_ready;
  reg [CANDIDATES-1:0] issue;
  reg issue_read;
  reg issue_read_bank;
  reg [INDEX_W-1:0] issue_index;
  reg [2:0] issue_op;
  reg issue_write_bank;
  wire queue_room;
  wire fault_room;
  wire repair_backlog;
  wire [3:0] queue_claim;
  wire [3:0] fault_claim;
  wire [FAULT_LEVEL_W-1:0] check_fault_level;
  wire issue_any;

  // Check stage results
  wire check_reads;
  wire check_zero;
  wire [WORDS-1:0] check_fresh_words;
  wire check_fresh;
  wire check_rewrite;
  wire check_write_op;
  wire push;
  wire [1:0] push_kind;
  wire [DATA_W-1:0] push_source;
  wire [ENTRY_W-1:0] push_code;
  wire check_fault;
  wire check_fault_push_ready;

  // Drain
  wire queue_nonempty;
  wire head_bank;
  wire [INDEX_W-1:0] head_index;
  wire [1:0] head_kind;
  wire [ENTRY_W-1:0] head_code;
  wire drain_go;
  wire drain_drop;
  wire host_write_live;
  wire [QUEUE_COUNT_W-1:0] push_slot;

  // Scrub walk control
  wire scrub_due;
  wire scrub_skip;
  wire scrub_step;

  // Entry errors, merged from the word flags after the decode stage
  wire lookup_check_single;
  wire lookup_check_double;
  wire check_single;
  wire check_double;

  // Lookup fault and repair
  wire lookup_fault_push;
  wire lookup_fault_push_ready;
  // Lookup faults take no credit. At most four lookups of all tables come in
  // eight cycles and the merge serves them first, so this FIFO never fills.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FAULT_LEVEL_W-1:0] lookup_fault_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire repair_request;
  wire repair_push_ready;
  wire repair_valid;
  wire repair_bank;
  wire [INDEX_W-1:0] repair_index;
  wire [REPAIR_LEVEL_W-1:0] repair_level;

  // Copy repairs
  wire copy_repair;
  wire copy_repair_push_ready;
  wire copy_repair_valid;
  wire copy_repair_bank;
  wire [INDEX_W-1:0] copy_repair_index;
  wire [COPY_REPAIR_LEVEL_W-1:0] copy_repair_level;
  wire [COPY_REPAIR_LEVEL_W-1:0] copy_repair_claim;
  wire copy_repair_room;

  // Counted words
  reg [RECORDS-1:0] record_valid_reg;
  reg [RECORDS-1:0] record_bank_reg;
  reg [RECORDS*INDEX_W-1:0] record_index_reg;
  reg [RECORDS*WORDS-1:0] record_words_reg;
  reg written_valid_reg;
  reg written_bank_reg;
  reg [INDEX_W-1:0] written_index_reg;
  reg [RECORDS-1:0] lookup_match;
  reg [RECORDS-1:0] check_match;
  reg [RECORDS-1:0] written_match;
  reg [WORDS-1:0] lookup_counted;
  reg [WORDS-1:0] check_counted;
  reg [RECORDS-1:0] lookup_alloc;
  reg [RECORDS-1:0] check_alloc;
  wire [WORDS-1:0] lookup_new_words;
  wire [WORDS-1:0] check_new_words;
  wire lookup_found;
  wire check_found;
  wire lookup_written;
  wire check_written;
  wire lookup_count;
  wire check_count;
  wire lookup_record;
  wire check_record;
  wire lookup_record_new;
  wire check_record_new;
  wire check_release;

  // Sweep every row of both banks in parallel
  assign init_active = !init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
      init_addr_reg <= {ROW_ADDR_W{1'b0}};
    end else if (init_active) begin
      init_addr_reg <= init_addr_reg + 1'b1;
      if (init_addr_reg == LAST_ROW_ADDR) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  // Arbitrate the bank ports
  assign lookup_go = init_done_reg && lookup_valid;
  assign queue_nonempty = (queue_count_reg != {QUEUE_COUNT_W{1'b0}});
  assign head_bank = queue_bank_reg[0];
  assign head_index = queue_index_reg[0];
  assign head_kind = queue_kind_reg[0];
  assign head_code = queue_code_reg[0];
  assign drain_go = queue_nonempty && !lookup_on[head_bank];

  // A queued scrub write-back loses to a host write of the same entry that is
  // in flight, so a corrected old value never lands on the host's new one.
  assign host_write_live = (host_valid || host_write_busy_reg) && host_write;
  assign drain_drop = (head_kind == KIND_SCRUB) && host_write_live && (host_bank == head_bank) &&
      (host_index == head_index);

  genvar bank;
  genvar row;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire [ENTRY_W*ROWS-1:0] row_rdata;
      wire [ROW_W-1:0] row_select;

      assign lookup_on[bank] = lookup_go && (lookup_bank == bank);
      assign drain_on[bank] = drain_go && (head_bank == bank);
      assign write_on[bank] = drain_on[bank] && !drain_drop;
      assign read_free[bank] = !lookup_on[bank] && !drain_on[bank];
      assign read_on[bank] = issue_read && (issue_read_bank == bank);
      assign ram_en[bank] = init_active || lookup_on[bank] || write_on[bank] || read_on[bank];
      assign ram_we[bank] = init_active || write_on[bank];
      assign ram_addr[bank] = lookup_on[bank] ? lookup_index : write_on[bank] ? head_index : issue_index;

      if (ROWS > 1) begin : g_rows
        assign row_select = ram_addr[bank][INDEX_W-1:ROW_ADDR_W];
      end else begin : g_one_row
        assign row_select = 1'b0;
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_INDEX = row;

        wire row_en;
        wire [ROW_ADDR_W-1:0] row_addr;
        wire [ENTRY_W-1:0] row_wdata;

        assign row_en = init_active || (ram_en[bank] && (row_select == ROW_INDEX));
        assign row_addr = init_active ? init_addr_reg : ram_addr[bank][ROW_ADDR_W-1:0];
        assign row_wdata = init_active ? {ENTRY_W{1'b0}} : head_code;

        ptr_ram #(
            .DEPTH(ROW_DEPTH),
            .WIDTH(ENTRY_W)
        ) u_ram (
            .clk(clk),
            .en(row_en),
            .we(ram_we[bank]),
            .addr(row_addr),
            .wdata(row_wdata),
            .rdata(row_rdata[row*ENTRY_W+:ENTRY_W])
        );
      end

      // Select the row of the last read
      if (ROWS > 1) begin : g_row_mux
        reg [ROW_W-1:0] read_row_reg;

        always @(posedge clk) begin
          if (ram_en[bank] && !ram_we[bank]) begin
            read_row_reg <= row_select;
          end
        end

        assign bank_rdata[bank] = row_rdata[read_row_reg*ENTRY_W+:ENTRY_W];
      end else begin : g_row_direct
        assign bank_rdata[bank] = row_rdata;
      end
    end
  endgenerate

  // Register the lookup read
  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_read_valid_reg  <= 1'b0;
      lookup_check_valid_reg <= 1'b0;
    end else begin
      lookup_read_valid_reg  <= lookup_go;
      lookup_check_valid_reg <= lookup_read_valid_reg;
    end
  end

  always @(posedge clk) begin
    lookup_read_bank_reg   <= lookup_bank;
    lookup_read_index_reg  <= lookup_index;
    lookup_check_bank_reg  <= lookup_read_bank_reg;
    lookup_check_index_reg <= lookup_read_index_reg;
    lookup_check_data_reg  <= lookup_decoded;
    lookup_word_single_reg <= lookup_word_single;
    lookup_word_double_reg <= lookup_word_double;
  end

  // Build the marker
  ptr_secded_enc u_marker_enc (
      .data(MARKER_DATA),
      .code(marker_clean)
  );

  assign marker_code = {marker_clean[CODE_W-1:WORD_W] ^ POISON, marker_clean[WORD_W-1:0]};

  // Decode both read paths, one word per decoder
  assign lookup_code = bank_rdata[lookup_read_bank_reg];
  assign check_code  = bank_rdata[read_bank_reg];

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      ptr_secded_dec u_lookup_dec (
          .code(lookup_code[word*CODE_W+:CODE_W]),
          .data(lookup_decoded[word*WORD_W+:WORD_W]),
          .single_error(lookup_word_single[word]),
          .double_error(lookup_word_double[word])
      );

      ptr_secded_dec u_check_dec (
          .code(check_code[word*CODE_W+:CODE_W]),
          .data(check_decoded[word*WORD_W+:WORD_W]),
          .single_error(check_word_single[word]),
          .double_error(check_word_double[word])
      );

      assign check_word_marker[word] = (check_code[word*CODE_W+:CODE_W] == marker_code);

      wire [WORD_W-1:0] encode_data;
      wire [CODE_W-1:0] encoded;
      wire poison;

      assign poison = check_reads && check_word_double_reg[word] && !check_zero;
      assign encode_data = poison ? MARKER_DATA : check_zero ? {WORD_W{1'b0}} : push_source[word*WORD_W+:WORD_W];

      ptr_secded_enc u_enc (
          .data(encode_data),
          .code(encoded)
      );

      assign push_code[word*CODE_W+:CODE_W] = {
        encoded[CODE_W-1:WORD_W] ^ (poison ? POISON : {CHECK_W{1'b0}}), encoded[WORD_W-1:0]
      };
    end
  endgenerate

  assign lookup_data = lookup_check_data_reg;
  assign lookup_check_single = |lookup_word_single_reg;
  assign lookup_check_double = |lookup_word_double_reg;
  assign lookup_error = lookup_check_double;

  // Report lookup errors, with only the corrected words not yet counted
  assign lookup_fault_push = lookup_check_valid_reg && (lookup_check_double || (|lookup_new_words));

  // The lookup has already reported the error, so its repair writes silently.
  assign repair_request = lookup_check_valid_reg &&
      (lookup_check_single || (IS_INSTRUMENT && lookup_check_double));

  ptr_fifo #(
      .WIDTH(FAULT_DATA_W),
      .DEPTH(FAULT_DEPTH)
  ) u_lookup_faults (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(lookup_fault_push),
      .s_ready(lookup_fault_push_ready),
      .s_data(fault_event(lookup_check_double, lookup_check_double ? lookup_word_double_reg : lookup_new_words,
                          lookup_check_index_reg)),
      .m_valid(lookup_fault_valid),
      .m_ready(lookup_fault_ready),
      .m_data(lookup_fault_data),
      .level(lookup_fault_level)
  );

  // Queue the lookup repairs. At most three wait at once (see the issue
  // hold), so the queue never refuses one.
  ptr_fifo #(
      .WIDTH(INDEX_W + 1),
      .DEPTH(REPAIR_DEPTH)
  ) u_repairs (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(repair_request),
      .s_ready(repair_push_ready),
      .s_data({lookup_check_bank_reg, lookup_check_index_reg}),
      .m_valid(repair_valid),
      .m_ready(issue[C_REPAIR]),
      .m_data({repair_bank, repair_index}),
      .level(repair_level)
  );

  // Queue the repairs of copy source entries. The copy has reported their
  // errors, so a repair must never be dropped, or the scrubber would report
  // an uncorrectable word a second time.
  assign copy_repair = check_valid_reg && (check_op_reg == OP_COPY) && (check_single || check_fresh || check_zero);

  ptr_fifo #(
      .WIDTH(INDEX_W + 1),
      .DEPTH(COPY_REPAIR_DEPTH)
  ) u_copy_repairs (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(copy_repair),
      .s_ready(copy_repair_push_ready),
      .s_data({!check_write_bank_reg, check_index_reg}),
      .m_valid(copy_repair_valid),
      .m_ready(issue[C_COPY_REPAIR]),
      .m_data({copy_repair_bank, copy_repair_index}),
      .level(copy_repair_level)
  );

  assign copy_repair_claim = copy_repair_level + {2'd0, read_valid_reg && (read_op_reg == OP_COPY)} +
      {2'd0, check_valid_reg && (check_op_reg == OP_COPY)};
  assign copy_repair_room = (copy_repair_claim < COPY_REPAIR_DEPTH);

  // Skip every entry while a copy runs. The copy reads each active entry and
  // rewrites each shadow one, and a scrub read of an active entry whose copy
  // repair is still queued would report its error again.
  assign scrub_due = (scrub_credit_reg != 2'd0);
  assign scrub_skip = scrub_due && copy_active_reg;
  assign scrub_step = issue[C_SCRUB] || (run && scrub_skip);

  // Pace the scrubber
  always @(*) begin
    scrub_credit_next = scrub_credit_reg;
    if (scrub_step) begin
      scrub_credit_next = scrub_credit_next - 1'b1;
    end
    if ((scrub_timer_reg == {SCRUB_TIMER_W{1'b1}}) && (scrub_credit_reg != SCRUB_CREDIT_MAX)) begin
      scrub_credit_next = scrub_credit_next + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_timer_reg  <= {SCRUB_TIMER_W{1'b0}};
      scrub_credit_reg <= 2'd0;
      scrub_bank_reg   <= 1'b0;
      scrub_index_reg  <= {INDEX_W{1'b0}};
    end else if (run) begin
      scrub_timer_reg  <= scrub_timer_reg + 1'b1;
      scrub_credit_reg <= scrub_credit_next;
      if (scrub_step) begin
        scrub_bank_reg <= !scrub_bank_reg;
        if (scrub_bank_reg) begin
          scrub_index_reg <= scrub_index_reg + 1'b1;
        end
      end
    end
  end

  assign scrub_wrap = scrub_step && scrub_bank_reg && (scrub_index_reg == LAST_INDEX);

  // Gather the candidates
  always @(*) begin
    candidate_valid = {CANDIDATES{1'b0}};
    candidate_reads = {CANDIDATES{1'b1}};
    candidate_valid[C_REPAIR] = repair_valid;
    candidate_bank[C_REPAIR] = repair_bank;
    candidate_index[C_REPAIR*INDEX_W+:INDEX_W] = repair_index;
    candidate_valid[C_COPY_REPAIR] = copy_repair_valid;
    candidate_bank[C_COPY_REPAIR] = copy_repair_bank;
    candidate_index[C_COPY_REPAIR*INDEX_W+:INDEX_W] = copy_repair_index;
    candidate_valid[C_HOST] = host_valid;
    candidate_reads[C_HOST] = !host_write;
    candidate_bank[C_HOST] = host_bank;
    candidate_index[C_HOST*INDEX_W+:INDEX_W] = host_index;
    candidate_valid[C_SCRUB] = scrub_due && !scrub_skip;
    candidate_bank[C_SCRUB] = scrub_bank_reg;
    candidate_index[C_SCRUB*INDEX_W+:INDEX_W] = scrub_index_reg;
    candidate_valid[C_COPY] = copy_active_reg && !copy_issued_reg && copy_repair_room;
    candidate_bank[C_COPY] = copy_source_reg;
    candidate_index[C_COPY*INDEX_W+:INDEX_W] = copy_index_reg;
  end

  // Hold back a read of an entry with an older write still pending, so it
  // never returns the value that write replaces
  always @(*) begin : b_hazard
    integer candidate;
    integer slot;

    for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin
      candidate_hazard[candidate] = (read_valid_reg && (read_write_bank_reg == candidate_bank[candidate]) &&
          (read_index_reg == candidate_index[candidate*INDEX_W+:INDEX_W])) ||
          (check_valid_reg && (check_write_bank_reg == candidate_bank[candidate]) &&
          (check_index_reg == candidate_index[candidate*INDEX_W+:INDEX_W]));
      for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
        if ((slot < queue_count_reg) && (queue_bank_reg[slot] == candidate_bank[candidate]) &&
            (queue_index_reg[slot] == candidate_index[candidate*INDEX_W+:INDEX_W])) begin
          candidate_hazard[candidate] = 1'b1;
        end
      end
    end
  end

  // Reserve queue and fault space for every operation in flight
  assign queue_claim = {1'b0, queue_count_reg} + {3'd0, read_valid_reg} + {3'd0, check_valid_reg};
  assign fault_claim = {1'b0, check_fault_level} + {3'd0, read_valid_reg} + {3'd0, check_valid_reg};
  assign queue_room = (queue_claim < QUEUE_DEPTH);
  assign fault_room = (fault_claim < FAULT_DEPTH);

  // Hold every other op while two or more lookup repairs wait, and let the
  // repairs go without fault room, since a repair raises no check fault.
  // Nothing then adds a write ahead of them, which keeps the repair queue
  // within its depth. A lone repair waits like any other op.
  assign repair_backlog = (repair_level > 3'd1);

  // Pick the first ready candidate
  always @(*) begin : b_issue
    integer candidate;

    for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin
      candidate_ready[candidate] = run && queue_room && (repair_backlog ? (candidate == C_REPAIR) : fault_room) &&
          candidate_valid[candidate] &&
          (!candidate_reads[candidate] ||
           (read_free[candidate_bank[candidate]] && !candidate_hazard[candidate]));
    end

    issue = {CANDIDATES{1'b0}};
    if (candidate_ready[C_REPAIR]) begin
      issue[C_REPAIR] = 1'b1;
    end else if (candidate_ready[C_COPY_REPAIR]) begin
      issue[C_COPY_REPAIR] = 1'b1;
    end else if (candidate_ready[C_HOST]) begin
      issue[C_HOST] = 1'b1;
    end else if (candidate_ready[C_SCRUB]) begin
      issue[C_SCRUB] = 1'b1;
    end else if (candidate_ready[C_COPY]) begin
      issue[C_COPY] = 1'b1;
    end

    issue_op = OP_SCRUB;
    issue_read = 1'b0;
    issue_read_bank = 1'b0;
    issue_write_bank = 1'b0;
    issue_index = {INDEX_W{1'b0}};
    for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin
      if (issue[candidate]) begin
        issue_read = candidate_reads[candidate];
        issue_read_bank = candidate_bank[candidate];
        issue_write_bank = candidate_bank[candidate];
        issue_index = candidate_index[candidate*INDEX_W+:INDEX_W];
      end
    end

    if (issue[C_REPAIR]) begin
      issue_op = OP_REPAIR;
    end else if (issue[C_COPY_REPAIR]) begin
      issue_op = OP_COPY_REPAIR;
    end else if (issue[C_HOST]) begin
      issue_op = host_write ? OP_HOST_WRITE : OP_HOST_READ;
    end else if (issue[C_COPY]) begin
      issue_op = OP_COPY;
      issue_write_bank = !copy_source_reg;
    end
  end

  assign issue_any  = |issue;
  assign host_ready = issue[C_HOST];

  // Read stage
  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg  <= 1'b0;
      check_valid_reg <= 1'b0;
    end else begin
      read_valid_reg  <= issue_any;
      check_valid_reg <= read_valid_reg;
    end
  end

  always @(posedge clk) begin
    read_op_reg <= issue_op;
    read_bank_reg <= issue_read_bank;
    read_write_bank_reg <= issue_write_bank;
    read_index_reg <= issue_index;
  end

  // Check stage
  always @(posedge clk) begin
    check_op_reg <= read_op_reg;
    check_read_bank_reg <= read_bank_reg;
    check_write_bank_reg <= read_write_bank_reg;
    check_index_reg <= read_index_reg;
    check_data_reg <= check_decoded;
    check_word_single_reg <= check_word_single;
    check_word_double_reg <= check_word_double;
    check_word_marker_reg <= check_word_marker;
  end

  // Decide the write-back. A double-bit error in an instrument entry rewrites
  // it as disabled, and one in a session or account entry as the marker.
  assign check_single = |check_word_single_reg;
  assign check_double = |check_word_double_reg;
  assign check_fresh_words = check_word_double_reg & ~check_word_marker_reg;
  assign check_fresh = |check_fresh_words;
  assign check_reads = (check_op_reg != OP_HOST_WRITE);
  assign check_zero = IS_INSTRUMENT && check_reads && check_double;
  assign check_rewrite = check_zero || check_single || check_fresh;
  assign check_write_op = (check_op_reg == OP_HOST_WRITE) || (check_op_reg == OP_COPY);

  // A lookup repair leaves a new uncorrectable word alone, so that the
  // scrubber finds and reports it.
  assign push = check_valid_reg && (check_write_op ||
      ((check_op_reg == OP_REPAIR) ? (check_zero || (check_single && !check_fresh)) : check_rewrite));
  assign push_kind = (check_op_reg == OP_HOST_WRITE) ? KIND_HOST :
      (check_op_reg == OP_COPY) ? KIND_COPY : KIND_SCRUB;
  assign push_source = (check_op_reg == OP_HOST_WRITE) ? host_data : check_data_reg;

  // Report check errors, except on repairs, on words already marked and on
  // corrected words already counted
  assign check_fault = check_valid_reg && check_reads && (check_op_reg != OP_REPAIR) &&
      (check_op_reg != OP_COPY_REPAIR) && ((|check_new_words) || check_fresh);

  ptr_fifo #(
      .WIDTH(FAULT_DATA_W),
      .DEPTH(FAULT_DEPTH)
  ) u_check_faults (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(check_fault),
      .s_ready(check_fault_push_ready),
      .s_data(fault_event(check_fresh, check_fresh ? check_fresh_words : check_new_words, check_index_reg)),
      .m_valid(check_fault_valid),
      .m_ready(check_fault_ready),
      .m_data(check_fault_data),
      .level(check_fault_level)
  );

  // Find the corrected words already counted
  // A read that counts a corrected word leaves a record of its entry until a
  // write of the entry lands. Until then every read finds the same corrupted
  // copy, so it counts only the words the record lacks. Records are matched
  // in the check stage, and a landed write clears them one cycle later, so a
  // read issued just before the write still finds its record.
  always @(*) begin : b_record_match
    integer record;

    lookup_counted = {WORDS{1'b0}};
    check_counted = {WORDS{1'b0}};
    for (record = 0; record < RECORDS; record = record + 1) begin
      lookup_match[record] = record_valid_reg[record] && (record_bank_reg[record] == lookup_check_bank_reg) &&
          (record_index_reg[record*INDEX_W+:INDEX_W] == lookup_check_index_reg);
      check_match[record] = record_valid_reg[record] && (record_bank_reg[record] == check_read_bank_reg) &&
          (record_index_reg[record*INDEX_W+:INDEX_W] == check_index_reg);
      written_match[record] = record_valid_reg[record] && written_valid_reg &&
          (record_bank_reg[record] == written_bank_reg) &&
          (record_index_reg[record*INDEX_W+:INDEX_W] == written_index_reg);
      if (lookup_match[record]) begin
        lookup_counted = lookup_counted | record_words_reg[record*WORDS+:WORDS];
      end
      if (check_match[record]) begin
        check_counted = check_counted | record_words_reg[record*WORDS+:WORDS];
      end
    end
  end

  assign lookup_new_words = lookup_word_single_reg & ~lookup_counted;
  assign check_new_words = check_word_single_reg & ~check_counted;
  assign lookup_found = |lookup_match;
  assign check_found = |check_match;

  // Record the counted words, unless a write of the entry landed after the read
  assign lookup_written = written_valid_reg && (written_bank_reg == lookup_check_bank_reg) &&
      (written_index_reg == lookup_check_index_reg);
  assign check_written = written_valid_reg && (written_bank_reg == check_read_bank_reg) &&
      (written_index_reg == check_index_reg);
  assign lookup_count = lookup_check_valid_reg && !lookup_check_double && (|lookup_new_words);
  assign check_count = check_fault && !check_fresh;
  assign lookup_record = lookup_count && !lookup_written;
  assign check_record = check_count && !check_written;
  assign lookup_record_new = lookup_record && !lookup_found;
  assign check_record_new = check_record && !check_found;

  // Drop the record when a repair finds nothing to write. The entry is then
  // clean, or holds an uncorrectable word that keeps any read from counting
  // its corrected words.
  assign check_release = check_valid_reg && ((check_op_reg == OP_REPAIR) || (check_op_reg == OP_COPY_REPAIR)) &&
      !push;

  // Give a new lookup record the lowest free slot and a new check record the
  // highest. The two never name the same entry, because both reads used the
  // same cycle and so different banks.
  always @(*) begin : b_record_alloc
    integer record;
    reg lookup_taken;
    reg check_taken;

    lookup_alloc = {RECORDS{1'b0}};
    check_alloc = {RECORDS{1'b0}};
    lookup_taken = 1'b0;
    check_taken = 1'b0;
    for (record = 0; record < RECORDS; record = record + 1) begin
      if (!record_valid_reg[record] && !lookup_taken) begin
        lookup_alloc[record] = 1'b1;
        lookup_taken = 1'b1;
      end
      if (!record_valid_reg[RECORDS-1-record] && !check_taken) begin
        check_alloc[RECORDS-1-record] = 1'b1;
        check_taken = 1'b1;
      end
    end
  end

  always @(posedge clk) begin : b_record_valid
    integer record;

    if (!rst_n) begin
      record_valid_reg  <= {RECORDS{1'b0}};
      written_valid_reg <= 1'b0;
    end else begin
      written_valid_reg <= write_valid;
      for (record = 0; record < RECORDS; record = record + 1) begin
        if (written_match[record] || (check_release && check_match[record])) begin
          record_valid_reg[record] <= 1'b0;
        end else if ((lookup_record_new && lookup_alloc[record]) || (check_record_new && check_alloc[record])) begin
          record_valid_reg[record] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : b_record_fill
    integer record;

    written_bank_reg  <= write_bank;
    written_index_reg <= write_index;
    for (record = 0; record < RECORDS; record = record + 1) begin
      if (lookup_record && lookup_match[record]) begin
        record_words_reg[record*WORDS+:WORDS] <= record_words_reg[record*WORDS+:WORDS] | lookup_new_words;
      end else if (lookup_record_new && lookup_alloc[record]) begin
        record_bank_reg[record] <= lookup_check_bank_reg;
        record_index_reg[record*INDEX_W+:INDEX_W] <= lookup_check_index_reg;
        record_words_reg[record*WORDS+:WORDS] <= lookup_new_words;
      end else if (check_record && check_match[record]) begin
        record_words_reg[record*WORDS+:WORDS] <= record_words_reg[record*WORDS+:WORDS] | check_new_words;
      end else if (check_record_new && check_alloc[record]) begin
        record_bank_reg[record] <= check_read_bank_reg;
        record_index_reg[record*INDEX_W+:INDEX_W] <= check_index_reg;
        record_words_reg[record*WORDS+:WORDS] <= check_new_words;
      end
    end
  end

  // Queue writes in issue order
  assign push_slot = queue_count_reg - {2'd0, drain_go};

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_count_reg <= {QUEUE_COUNT_W{1'b0}};
    end else begin
      queue_count_reg <= queue_count_reg + {2'd0, push} - {2'd0, drain_go};
    end
  end

  always @(posedge clk) begin : b_queue
    integer slot;

    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      if (push && (push_slot == slot[QUEUE_COUNT_W-1:0])) begin
        queue_code_reg[slot]  <= push_code;
        queue_bank_reg[slot]  <= check_write_bank_reg;
        queue_index_reg[slot] <= check_index_reg;
        queue_kind_reg[slot]  <= push_kind;
      end else if (drain_go && (slot < QUEUE_DEPTH - 1)) begin
        queue_code_reg[slot]  <= queue_code_reg[slot+1];
        queue_bank_reg[slot]  <= queue_bank_reg[slot+1];
        queue_index_reg[slot] <= queue_index_reg[slot+1];
        queue_kind_reg[slot]  <= queue_kind_reg[slot+1];
      end
    end
  end

  // Track the host write until it lands
  always @(posedge clk) begin
    if (!rst_n) begin
      host_write_busy_reg <= 1'b0;
    end else if (issue[C_HOST] && host_write) begin
      host_write_busy_reg <= 1'b1;
    end else if (drain_go && (head_kind == KIND_HOST)) begin
      host_write_busy_reg <= 1'b0;
    end
  end

  assign host_done = (check_valid_reg && (check_op_reg == OP_HOST_READ)) ||
      (drain_go && (head_kind == KIND_HOST));
  assign host_error = check_valid_reg && (check_op_reg == OP_HOST_READ) && check_double;
  assign host_rdata = check_data_reg;

  // Walk the copy
  always @(posedge clk) begin
    if (!rst_n) begin
      copy_active_reg <= 1'b0;
      copy_issued_reg <= 1'b0;
      copy_outstanding_reg <= {COPY_COUNT_W{1'b0}};
      copy_index_reg <= {INDEX_W{1'b0}};
      copy_done_reg <= 1'b0;
    end else begin
      copy_done_reg <= 1'b0;
      copy_outstanding_reg <= copy_outstanding_reg + {{(COPY_COUNT_W - 1) {1'b0}}, issue[C_COPY]} -
          {{(COPY_COUNT_W - 1) {1'b0}}, drain_go && (head_kind == KIND_COPY)};
      if (copy_start) begin
        copy_active_reg <= 1'b1;
        copy_issued_reg <= 1'b0;
        copy_index_reg  <= {INDEX_W{1'b0}};
      end else if (copy_active_reg) begin
        if (issue[C_COPY]) begin
          copy_index_reg <= copy_index_reg + 1'b1;
          if (copy_index_reg == LAST_INDEX) begin
            copy_issued_reg <= 1'b1;
          end
        end
        if (copy_issued_reg && (copy_outstanding_reg == {COPY_COUNT_W{1'b0}}) && !copy_repair_valid) begin
          copy_active_reg <= 1'b0;
          copy_done_reg   <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (copy_start) begin
      copy_source_reg <= copy_bank;
    end
  end

  assign copy_busy = copy_active_reg;
  assign copy_done = copy_done_reg;

  // Expose the write port
  assign write_valid = drain_go && !drain_drop;
  assign write_bank = head_bank;
  assign write_index = head_index;
  assign write_kind = head_kind;
  // A refused copy or lookup repair counts as a lost fault. The scrubber
  // would report the copy's error again, and the lookup's corrected word
  // would wait for the scrubber.
  assign fault_lost = (copy_repair && !copy_repair_push_ready) || (repair_request && !repair_push_ready) ||
      (lookup_fault_push && !lookup_fault_push_ready) ||
      (check_fault && !check_fault_push_ready);
  assign init_done = init_done_reg;

  // Build a fault event. A session error has no owner and goes global, an
  // account error names its account and an instrument error names neither.
  function [FAULT_DATA_W-1:0] fault_event;
    input double_error;
    input [WORDS-1:0] error_words;
    input [INDEX_W-1:0] index;
    reg [`PTR_FAULT_WORDS_W-1:0] words;
    reg [`PTR_ACCOUNT_W-1:0] account;
    reg [`PTR_FAULT_ENTRY_W-1:0] entry;
    integer count_word;
    begin
      words = {`PTR_FAULT_WORDS_W{1'b0}};
      for (count_word = 0; count_word < WORDS; count_word = count_word + 1) begin
        words = words + {{(`PTR_FAULT_WORDS_W - 1) {1'b0}}, error_words[count_word]};
      end
      account = {`PTR_ACCOUNT_W{1'b0}};
      if (IS_ACCOUNT) begin
        account[INDEX_W-1:0] = index;
      end
      entry = {`PTR_FAULT_ENTRY_W{1'b0}};
      entry[INDEX_W-1:0] = index;
      fault_event = {
        IS_SESSION && double_error,
        words,
        double_error ? `PTR_CAUSE_ECC_DOUBLE : `PTR_CAUSE_ECC_SINGLE,
        TABLE_CODE,
        account,
        entry
      };
    end
  endfunction

endmodule
