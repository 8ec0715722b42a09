// Exposure table pipeline

`include "ptr_defs.vh"

module ptr_exp_exposure #(
    parameter NUM_SESSIONS = 1024,
    parameter SESSION_W = $clog2(NUM_SESSIONS)
) (
    input wire clk,
    input wire rst_n,
    // Op issue, read cycles only
    input wire issue_valid,
    input wire issue_order,
    input wire [`PTR_OPK_W-1:0] issue_order_kind,
    input wire issue_increase,
    input wire issue_release,
    input wire issue_host,
    input wire [`PTR_HOP_W-1:0] issue_host_op,
    input wire issue_scrub,
    input wire [SESSION_W-1:0] issue_account,
    input wire issue_side,
    input wire [`PTR_NOTIONAL_W-1:0] issue_amount,
    input wire [`PTR_NOTIONAL_W-1:0] issue_credit_thr,
    // Host data, held from the request until the response
    input wire [`PTR_HOST_DATA_W-1:0] issue_host_data,
    // Order commit at X2
    input wire commit_valid,
    input wire commit_accept,
    // Checks at X1
    output wire check_credit_ok,
    output wire check_error,
    // Host response
    output wire host_rsp_valid,
    output wire [`PTR_HST_W-1:0] host_rsp_status,
    output wire [`PTR_HOST_DATA_W-1:0] host_rsp_data,
    // Snapshot tracker
    input wire tracker_cancel,
    output wire snapshot_start,
    // ECC fault event
    output wire [`PTR_FAULT_W-1:0] fault_ecc,
    output wire init_done
);

  localparam FIELDS = 4;
  localparam FIELD_W = 64;
  localparam WORDS = 8;
  localparam ENTRY_W = FIELDS * FIELD_W;
  localparam RAM_W = WORDS * `PTR_CODE_W;
  localparam CHECK_W = `PTR_CODE_W - `PTR_WORD_W;
  localparam ACC_W = 67;
  localparam SUM_W = 68;
  localparam FIELD_SEL_W = 2;
  localparam [31:0] LAST_ENTRY_VALUE = NUM_SESSIONS - 1;
  localparam [SESSION_W-1:0] LAST_ENTRY = LAST_ENTRY_VALUE[SESSION_W-1:0];

  // Stored poison: word 0 of the entry is written with every check bit
  // inverted. That syndrome has weight seven, which no one- or two-bit error
  // can produce, so a stored poison is told apart from a new error exactly.
  localparam [CHECK_W-1:0] POISON_SYNDROME = {CHECK_W{1'b1}};

  // Saturate a signed sum to an unsigned 64-bit field
  function [FIELD_W-1:0] clamp_unsigned;
    input [SUM_W-1:0] value;
    begin
      if (value[SUM_W-1]) begin
        clamp_unsigned = {FIELD_W{1'b0}};
      end else if (|value[SUM_W-2:FIELD_W]) begin
        clamp_unsigned = {FIELD_W{1'b1}};
      end else begin
        clamp_unsigned = value[FIELD_W-1:0];
      end
    end
  endfunction

  // Saturate a signed sum to the tracker width
  function [ACC_W-1:0] clamp_tracker;
    input [SUM_W-1:0] value;
    begin
      if (value[SUM_W-1] != value[ACC_W-1]) begin
        clamp_tracker = {value[SUM_W-1], {(ACC_W - 1) {!value[SUM_W-1]}}};
      end else begin
        clamp_tracker = value[ACC_W-1:0];
      end
    end
  endfunction

  // Pipeline stage valids, one per cycle after issue
  reg s1_valid_reg;
  reg s2_valid_reg;
  reg s3_valid_reg;
  reg s4_valid_reg;
  reg s5_valid_reg;

  // Op fields from issue to merge
  reg re_order_reg;
  reg [`PTR_OPK_W-1:0] re_kind_reg;
  reg re_increase_reg;
  reg re_release_reg;
  reg re_host_reg;
  reg [`PTR_HOP_W-1:0] re_host_op_reg;
  reg [SESSION_W-1:0] re_account_reg;
  reg re_side_reg;
  reg [FIELD_W-1:0] re_amount_reg;
  reg [FIELD_W-1:0] re_thr_reg;

  // Decoded SRAM entry
  reg [ENTRY_W-1:0] d_value_reg;
  reg d_poison_reg;
  reg d_single_reg;
  reg [WORDS-1:0] d_single_words_reg;
  reg [`PTR_FAULT_WORDS_W-1:0] corrected_words;
  reg d_double_reg;
  reg forward_x2_reg;
  reg forward_write_reg;

  // Merged entry and op fields at X1 and X2
  reg x_reserve_reg;
  reg x_increase_reg;
  reg x_release_reg;
  reg x_host_reg;
  reg [`PTR_HOP_W-1:0] x_host_op_reg;
  reg [SESSION_W-1:0] x_account_reg;
  reg x_side_reg;
  reg [ACC_W-1:0] x_delta_reg;
  reg [FIELD_W-1:0] x_thr_reg;
  reg [ENTRY_W-1:0] x_value_reg;
  reg x_poison_reg;

  // Speculative results from X1
  reg [ENTRY_W-1:0] n_value_reg;
  reg [ACC_W-1:0] n_tracker_sum_reg;
  reg n_restore_ok_reg;

  // Write-back entry
  reg [ENTRY_W-1:0] w_value_reg;
  reg w_poison_reg;
  reg [SESSION_W-1:0] w_account_reg;

  // Snapshot tracker
  reg tracker_active_reg;
  reg [SESSION_W-1:0] tracker_account_reg;
  reg [FIELDS*ACC_W-1:0] tracker_acc_reg;

  // Init sweep, scrub walk, host response and fault
  reg init_done_reg;
  reg [SESSION_W-1:0] init_index_reg;
  reg [SESSION_W-1:0] scrub_index_reg;
  reg host_rsp_valid_reg;
  reg [`PTR_HST_W-1:0] host_rsp_status_reg;
  reg [`PTR_FAULT_W-1:0] fault_ecc_reg;

  wire [SESSION_W-1:0] issue_entry;
  wire ram_en;
  wire ram_we;
  wire [SESSION_W-1:0] ram_addr;
  wire [RAM_W-1:0] ram_wdata;
  wire [ENTRY_W-1:0] write_value;
  wire write_poison;
  wire [RAM_W-1:0] ram_rdata;

  wire [ENTRY_W-1:0] read_value;
  wire [WORDS-1:0] read_single;
  wire [WORDS-1:0] read_double;
  wire read_marked;
  wire read_new_double;

  wire [ENTRY_W-1:0] merged_value;
  wire merged_poison;
  wire merged_from_sram;
  wire write_match;
  wire merged_reserve;
  wire [ACC_W-1:0] merged_delta;

  wire x_host_write;
  wire x_host_restore;
  wire x_host_snapshot;
  wire x_replace;
  wire x_changes;
  wire [FIELD_SEL_W-1:0] x_field;
  wire credit_ok;
  wire [ENTRY_W-1:0] new_value;
  wire [ACC_W-1:0] tracker_field;
  wire [ACC_W-1:0] tracker_sum;
  wire restore_ok;

  wire apply;
  wire [ENTRY_W-1:0] result_value;
  wire result_poison;
  wire tracker_hit;

  // Address the table
  assign issue_entry = issue_scrub ? scrub_index_reg : issue_account;
  assign ram_en = !init_done_reg || issue_valid || s5_valid_reg;
  assign ram_we = !init_done_reg || s5_valid_reg;
  assign ram_addr = !init_done_reg ? init_index_reg : (s5_valid_reg ? w_account_reg : issue_entry);

  ptr_ram #(
      .DEPTH(NUM_SESSIONS),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk(clk),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Clear the write data during the sweep
  // Zero data encodes as the zero code word, so the gate sits before the
  // encoders, where the words are narrower.
  assign write_value = init_done_reg ? w_value_reg : {ENTRY_W{1'b0}};
  assign write_poison = init_done_reg && w_poison_reg;

  // Encode the write-back entry
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_encode
      wire [`PTR_CODE_W-1:0] code;
      wire [CHECK_W-1:0] mark;

      ptr_secded_enc u_enc (
          .data(write_value[word*`PTR_WORD_W+:`PTR_WORD_W]),
          .code(code)
      );

      if (word == 0) begin : g_mark
        assign mark = write_poison ? POISON_SYNDROME : {CHECK_W{1'b0}};
      end else begin : g_plain
        assign mark = {CHECK_W{1'b0}};
      end

      assign ram_wdata[word*`PTR_CODE_W+:`PTR_CODE_W] =
          {code[`PTR_CODE_W-1:`PTR_WORD_W] ^ mark, code[`PTR_WORD_W-1:0]};
    end
  endgenerate

  // Decode the read entry
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_decode
      ptr_secded_dec u_dec (
          .code(ram_rdata[word*`PTR_CODE_W+:`PTR_CODE_W]),
          .data(read_value[word*`PTR_WORD_W+:`PTR_WORD_W]),
          .single_error(read_single[word]),
          .double_error(read_double[word])
      );
    end
  endgenerate

  // Recognize the poison mark in word 0
  // Only the check bits of the recoded word are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`PTR_CODE_W-1:0] mark_recode;
  /* verilator lint_on UNUSEDSIGNAL */

  ptr_secded_enc u_mark_recode (
      .data(ram_rdata[`PTR_WORD_W-1:0]),
      .code(mark_recode)
  );

  assign read_marked = (mark_recode[`PTR_CODE_W-1:`PTR_WORD_W] ^ ram_rdata[`PTR_CODE_W-1:`PTR_WORD_W]) ==
      POISON_SYNDROME;
  assign read_new_double = (read_double[0] && !read_marked) || (|read_double[WORDS-1:1]);

  // Advance stage valids
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
      s5_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue_valid;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
      s5_valid_reg <= s4_valid_reg;
    end
  end

  // Capture the issued op
  always @(posedge clk) begin
    if (issue_valid) begin
      re_order_reg <= issue_order;
      re_kind_reg <= issue_order_kind;
      re_increase_reg <= issue_increase;
      re_release_reg <= issue_release;
      re_host_reg <= issue_host;
      re_host_op_reg <= issue_host_op;
      re_account_reg <= issue_entry;
      re_side_reg <= issue_side;
      re_amount_reg <= issue_amount;
      re_thr_reg <= issue_credit_thr;
    end
  end

  // Register the decoded entry in every cycle
  // Only an op in its merge cycle reads it. The op four slots older writes
  // its entry in the read-data cycle, so a match takes that entry here, and
  // the write-back register is read in no later cycle.
  assign write_match = s5_valid_reg && (w_account_reg == re_account_reg);

  always @(posedge clk) begin
    d_value_reg <= write_match ? w_value_reg : read_value;
    d_poison_reg <= write_match ? w_poison_reg : (read_marked || read_new_double);
    d_single_reg <= |read_single;
    d_single_words_reg <= read_single;
    d_double_reg <= read_new_double;
  end

  // Register the forwarding matches
  always @(posedge clk) begin
    if (s1_valid_reg) begin
      forward_x2_reg <= s3_valid_reg && (x_account_reg == re_account_reg);
      forward_write_reg <= write_match;
    end
  end

  // Merge the result of the op at X2 over the registered entry
  assign merged_value = forward_x2_reg ? result_value : d_value_reg;
  assign merged_poison = forward_x2_reg ? result_poison : d_poison_reg;
  assign merged_from_sram = !forward_x2_reg && !forward_write_reg;
  assign merged_reserve = re_order_reg && ((re_kind_reg == `PTR_OPK_NEW) || (re_kind_reg == `PTR_OPK_REPLACE));
  assign merged_delta = re_release_reg ? -{3'b000, re_amount_reg} : {3'b000, re_amount_reg};

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      x_reserve_reg <= merged_reserve;
      x_increase_reg <= re_increase_reg;
      x_release_reg <= re_release_reg;
      x_host_reg <= re_host_reg;
      x_host_op_reg <= re_host_op_reg;
      x_account_reg <= re_account_reg;
      x_side_reg <= re_side_reg;
      x_delta_reg <= merged_delta;
      x_thr_reg <= re_thr_reg;
      x_value_reg <= merged_value;
      x_poison_reg <= merged_poison;
    end
  end

  // Count the corrected words of the entry
  always @(*) begin : count_words
    integer count_word;
    corrected_words = {`PTR_FAULT_WORDS_W{1'b0}};
    for (count_word = 0; count_word < WORDS; count_word = count_word + 1) begin
      corrected_words = corrected_words + {{(`PTR_FAULT_WORDS_W - 1) {1'b0}}, d_single_words_reg[count_word]};
    end
  end

  // Report an ECC error only when the SRAM entry is the one used
  always @(posedge clk) begin
    if (!rst_n) begin
      fault_ecc_reg <= {`PTR_FAULT_W{1'b0}};
    end else begin
      fault_ecc_reg <= {`PTR_FAULT_W{1'b0}};
      if (s2_valid_reg && merged_from_sram && (d_double_reg || d_single_reg)) begin
        fault_ecc_reg[`PTR_FAULT_VALID] <= 1'b1;
        fault_ecc_reg[`PTR_FAULT_WORDS] <= corrected_words;
        fault_ecc_reg[`PTR_FAULT_CAUSE] <= d_double_reg ? `PTR_CAUSE_ECC_DOUBLE : `PTR_CAUSE_ECC_SINGLE;
        fault_ecc_reg[`PTR_FAULT_TABLE] <= `PTR_TBL_EXPOSURE;
        fault_ecc_reg[`PTR_FAULT_ACCOUNT] <= {
          {(`PTR_ACCOUNT_W - SESSION_W) {1'b0}}, re_account_reg
        };
        fault_ecc_reg[`PTR_FAULT_ENTRY] <= {
          {(`PTR_FAULT_ENTRY_W - SESSION_W) {1'b0}}, re_account_reg
        };
      end
    end
  end

  // Classify the op at X1
  assign x_host_write = x_host_reg && (x_host_op_reg == `PTR_HOP_WRITE);
  assign x_host_restore = x_host_reg && (x_host_op_reg == `PTR_HOP_RESTORE);
  assign x_host_snapshot = x_host_reg && (x_host_op_reg == `PTR_HOP_SNAPSHOT);
  assign x_replace = x_host_write || x_host_restore;
  assign x_changes = x_reserve_reg || x_increase_reg || x_release_reg;
  assign x_field = {x_increase_reg, x_side_reg};

  // Check credit with a carry-save compare
  // Open plus executed is at most the threshold when threshold minus both is
  // not negative, computed as thr + ~open + ~executed + 2 in 66 bits.
  wire [FIELD_W+1:0] credit_a;
  wire [FIELD_W+1:0] credit_b;
  wire [FIELD_W+1:0] credit_c;
  wire [FIELD_W+1:0] credit_sum;
  wire [FIELD_W+1:0] credit_carry;
  wire [FIELD_W+1:0] credit_total;

  assign credit_a = {2'b00, x_thr_reg};
  assign credit_b = ~{2'b00, x_side_reg ? x_value_reg[1*FIELD_W+:FIELD_W] : x_value_reg[0*FIELD_W+:FIELD_W]};
  assign credit_c = ~{2'b00, x_side_reg ? x_value_reg[3*FIELD_W+:FIELD_W] : x_value_reg[2*FIELD_W+:FIELD_W]};
  assign credit_sum = credit_a ^ credit_b ^ credit_c;
  assign credit_carry = {
    (credit_a[FIELD_W:0] & credit_b[FIELD_W:0]) | (credit_a[FIELD_W:0] & credit_c[FIELD_W:0]) |
                         (credit_b[FIELD_W:0] & credit_c[FIELD_W:0]),
    1'b1
  };
  assign credit_total = credit_sum + credit_carry + {{(FIELD_W + 1) {1'b0}}, 1'b1};
  assign credit_ok = !credit_total[FIELD_W+1];

  assign check_credit_ok = !x_reserve_reg || credit_ok;
  assign check_error = x_reserve_reg && x_poison_reg;

  // Add the delta to every field
  // Each field has its own saturating adder so that a write or a restore
  // can replace all four in the same slot. A write or restore takes its data
  // straight from the held request. Only one host op is outstanding at a
  // time, so the data cannot change before the response, and the pipeline
  // keeps no copy of it.
  genvar field;
  generate
    for (field = 0; field < FIELDS; field = field + 1) begin : g_field
      wire [FIELD_W-1:0] base;
      wire [  ACC_W-1:0] addend;
      wire [  SUM_W-1:0] sum;

      assign base = x_replace ? issue_host_data[field*FIELD_W+:FIELD_W] : x_value_reg[field*FIELD_W+:FIELD_W];
      localparam [FIELD_SEL_W-1:0] FIELD_INDEX = field;

      assign addend = x_host_restore ? tracker_acc_reg[field*ACC_W+:ACC_W] :
          ((x_changes && (x_field == FIELD_INDEX)) ? x_delta_reg : {ACC_W{1'b0}});
      assign sum = {{(SUM_W - FIELD_W) {1'b0}}, base} + {addend[ACC_W-1], addend};
      assign new_value[field*FIELD_W+:FIELD_W] = clamp_unsigned(sum);
    end
  endgenerate

  // Add the delta to the tracked field
  assign tracker_field = tracker_acc_reg[x_field*ACC_W+:ACC_W];
  assign tracker_sum = clamp_tracker(
      {tracker_field[ACC_W-1], tracker_field} + {x_delta_reg[ACC_W-1], x_delta_reg}
  );
  assign restore_ok = tracker_active_reg && (tracker_account_reg == x_account_reg);

  // Register the X1 results in every cycle
  // Only the op at X2 reads them, so they need no enable.
  always @(posedge clk) begin
    n_value_reg <= new_value;
    n_tracker_sum_reg <= tracker_sum;
    n_restore_ok_reg <= restore_ok;
  end

  // Commit at X2
  assign apply = (x_reserve_reg && commit_valid && commit_accept) || x_increase_reg || x_release_reg ||
      x_host_write || (x_host_restore && n_restore_ok_reg);
  assign result_value = apply ? n_value_reg : x_value_reg;
  assign result_poison = x_poison_reg && !(apply && x_replace);
  assign tracker_hit = tracker_active_reg && (tracker_account_reg == x_account_reg);

  // Load the write-back entry in every cycle
  // Only the write cycle and the host response read it, so only the index
  // needs an enable.
  always @(posedge clk) begin
    w_value_reg  <= result_value;
    w_poison_reg <= result_poison;
    if (s4_valid_reg) begin
      w_account_reg <= x_account_reg;
    end
  end

  // Start, update and stop the tracker
  always @(posedge clk) begin
    if (!rst_n) begin
      tracker_active_reg <= 1'b0;
    end else if (s4_valid_reg && x_host_snapshot) begin
      tracker_active_reg <= 1'b1;
    end else if (tracker_cancel || (s4_valid_reg && x_host_restore && n_restore_ok_reg)) begin
      tracker_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s4_valid_reg && x_host_snapshot) begin
      tracker_account_reg <= x_account_reg;
      tracker_acc_reg <= {(FIELDS * ACC_W) {1'b0}};
    end else if (s4_valid_reg && apply && x_changes && tracker_hit) begin
      tracker_acc_reg[x_field*ACC_W+:ACC_W] <= n_tracker_sum_reg;
    end
  end

  assign snapshot_start = s4_valid_reg && x_host_snapshot;

  // Answer host ops
  always @(posedge clk) begin
    if (!rst_n) begin
      host_rsp_valid_reg <= 1'b0;
    end else begin
      host_rsp_valid_reg <= s4_valid_reg && x_host_reg;
    end
  end

  // Load the status in every cycle
  // The outputs are forced to zero outside the cycle after a host op's X2.
  always @(posedge clk) begin
    if (x_host_restore && !n_restore_ok_reg) begin
      host_rsp_status_reg <= `PTR_HST_REFUSED;
    end else if (x_poison_reg && !x_replace) begin
      host_rsp_status_reg <= `PTR_HST_ECC;
    end else begin
      host_rsp_status_reg <= `PTR_HST_OK;
    end
  end

  // Return the entry from the write-back register
  // A read or snapshot never applies, so the result written back is the
  // entry as read, and for a write or restore it is the entry written.
  assign host_rsp_valid  = host_rsp_valid_reg;
  assign host_rsp_status = host_rsp_valid_reg ? host_rsp_status_reg : {`PTR_HST_W{1'b0}};
  assign host_rsp_data   = host_rsp_valid_reg ? w_value_reg : {ENTRY_W{1'b0}};

  // Sweep every entry after reset, then walk them for scrub
  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg   <= 1'b0;
      init_index_reg  <= {SESSION_W{1'b0}};
      scrub_index_reg <= {SESSION_W{1'b0}};
    end else begin
      if (!init_done_reg) begin
        init_index_reg <= init_index_reg + 1'b1;
        init_done_reg  <= (init_index_reg == LAST_ENTRY);
      end
      if (issue_valid && issue_scrub) begin
        scrub_index_reg <= (scrub_index_reg == LAST_ENTRY) ? {SESSION_W{1'b0}} : scrub_index_reg + 1'b1;
      end
    end
  end

  assign fault_ecc = fault_ecc_reg;
  assign init_done = init_done_reg;

endmodule
