// Exposure and position tables

`include "ptr_defs.vh"

module ptr_exp #(
    parameter NUM_SESSIONS = 1024,
    parameter NUM_INSTRUMENTS = 16384,
    parameter SESSION_W = $clog2(NUM_SESSIONS),
    parameter INSTR_W = $clog2(NUM_INSTRUMENTS)
) (
    input wire clk,
    input wire rst_n,
    input wire phase,
    // Order op, c12
    input wire op_valid,
    input wire [`PTR_OPK_W-1:0] op_kind,
    input wire [SESSION_W-1:0] op_account,
    input wire [INSTR_W-1:0] op_instrument,
    input wire op_side,
    input wire [`PTR_QTY_W-1:0] op_quantity,
    input wire [`PTR_NOTIONAL_W-1:0] op_notional,
    input wire [`PTR_NOTIONAL_W-1:0] op_credit_thr,
    input wire [`PTR_BIG_W-1:0] op_position_thr,
    // Table checks, c15
    output wire exp_credit_ok,
    output wire exp_position_ok,
    output wire exp_full,
    output wire exp_error,
    // Commit, c16
    input wire commit_valid,
    input wire commit_accept,
    // Fill increase from feedback
    input wire inc_valid,
    output wire inc_ready,
    input wire [SESSION_W-1:0] inc_account,
    input wire [INSTR_W-1:0] inc_instrument,
    input wire inc_side,
    input wire [`PTR_NOTIONAL_W-1:0] inc_notional,
    input wire [`PTR_QTY_W-1:0] inc_quantity,
    // Release from feedback
    input wire rel_valid,
    output wire rel_ready,
    input wire [SESSION_W-1:0] rel_account,
    input wire [INSTR_W-1:0] rel_instrument,
    input wire rel_side,
    input wire [`PTR_NOTIONAL_W-1:0] rel_notional,
    input wire [`PTR_BIG_W-1:0] rel_quantity,
    // Host table access
    input wire host_req_valid,
    input wire [`PTR_TBL_W-1:0] host_req_table,
    input wire [`PTR_HOP_W-1:0] host_req_op,
    input wire [`PTR_HOST_INDEX_W-1:0] host_req_index,
    input wire [`PTR_HOST_KEY_W-1:0] host_req_key,
    input wire [`PTR_HOST_DATA_W-1:0] host_req_data,
    output wire host_rsp_valid,
    output wire [`PTR_HST_W-1:0] host_rsp_status,
    output wire [`PTR_HOST_DATA_W-1:0] host_rsp_data,
    // Faults and init
    output wire [`PTR_FAULT_W-1:0] fault,
    output wire init_done
);


  localparam SCRUB_TIMER_W = 4;
  // Position ECC events are served last, so their queue is the deepest
  localparam EVENT_DEPTH = 2;
  localparam ECC_EVENT_DEPTH = 4;
  localparam [31:0] SESSION_COUNT = NUM_SESSIONS;
  localparam [31:0] INSTRUMENT_COUNT = NUM_INSTRUMENTS;
  localparam [`PTR_HOST_INDEX_W-1:0] SESSION_LIMIT = SESSION_COUNT[`PTR_HOST_INDEX_W-1:0];
  localparam [`PTR_HOST_INDEX_W-1:0] INSTRUMENT_LIMIT = INSTRUMENT_COUNT[`PTR_HOST_INDEX_W-1:0];
  localparam [`PTR_HOST_KEY_W-1:0] ACCOUNT_LIMIT = SESSION_COUNT[`PTR_HOST_KEY_W-1:0];

  // Held host op
  reg host_pending_reg;
  reg host_position_reg;
  reg [`PTR_HOP_W-1:0] host_op_reg;
  reg [SESSION_W-1:0] host_account_reg;
  reg [INSTR_W-1:0] host_instrument_reg;
  reg [`PTR_HOST_DATA_W-1:0] host_data_reg;
  reg reject_rsp_valid_reg;
  reg [`PTR_HST_W-1:0] reject_rsp_status_reg;

  // Scrub pacing
  reg [SCRUB_TIMER_W-1:0] scrub_timer_reg;
  reg scrub_exposure_reg;
  reg scrub_position_reg;

  // Fault queues
  reg [`PTR_FAULT_W-1:0] fault_reg;

  wire tables_ready;
  wire read_slot;
  wire order_issue;
  wire increase_issue;
  wire release_issue;
  wire shared_issue;
  wire spare_slot;
  wire exposure_scrub;
  wire exposure_host;
  wire position_scrub;
  wire position_host;

  wire [SESSION_W-1:0] issue_account;
  wire [INSTR_W-1:0] issue_instrument;
  wire issue_side;
  wire [`PTR_NOTIONAL_W-1:0] issue_notional;
  wire [`PTR_BIG_W-1:0] issue_quantity;

  wire host_take;
  wire host_known_op;
  wire host_index_ok;

  wire exposure_init_done;
  wire exposure_credit_ok;
  wire exposure_error;
  wire exposure_rsp_valid;
  wire [`PTR_HST_W-1:0] exposure_rsp_status;
  wire [`PTR_HOST_DATA_W-1:0] exposure_rsp_data;
  wire exposure_snapshot;
  wire [`PTR_FAULT_W-1:0] exposure_fault;

  wire position_init_done;
  wire position_ok;
  wire position_full;
  wire position_error;
  wire position_rsp_valid;
  wire [`PTR_HST_W-1:0] position_rsp_status;
  wire [`PTR_HOST_DATA_W-1:0] position_rsp_data;
  wire position_snapshot;
  wire [`PTR_FAULT_W-1:0] position_fault_ecc;
  wire [`PTR_FAULT_W-1:0] position_fault_full;

  wire [`PTR_FAULT_W-1:0] pending_exposure;
  wire [`PTR_FAULT_W-1:0] pending_ecc;
  wire [`PTR_FAULT_W-1:0] pending_full;
  wire pending_exposure_valid;
  wire pending_ecc_valid;
  wire pending_full_valid;
  // Only the bound checker reads the queue status, because every queue has
  // room at the rated traffic.
  /* verilator lint_off UNUSEDSIGNAL */
  wire exposure_event_ready;
  wire ecc_event_ready;
  wire full_event_ready;
  wire [1:0] exposure_event_level;
  wire [2:0] ecc_event_level;
  wire [1:0] full_event_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire pick_full;
  wire pick_exposure;
  wire pick_ecc;

  // Arbitrate the read slot
  // The order op owns its c12 slot whatever its kind, so a cancel also
  // holds off feedback ops for that slot. Scrub and host ops fill the slots
  // left over, each table on its own.
  assign tables_ready = exposure_init_done && position_init_done;
  assign read_slot = tables_ready && !phase;
  assign order_issue = read_slot && op_valid;
  assign increase_issue = read_slot && !op_valid && inc_valid;
  assign release_issue = read_slot && !op_valid && !inc_valid && rel_valid;
  assign shared_issue = order_issue || increase_issue || release_issue;
  assign spare_slot = read_slot && !op_valid && !inc_valid && !rel_valid;
  assign exposure_scrub = spare_slot && scrub_exposure_reg;
  assign exposure_host = spare_slot && !scrub_exposure_reg && host_pending_reg && !host_position_reg;
  assign position_scrub = spare_slot && scrub_position_reg;
  assign position_host = spare_slot && !scrub_position_reg && host_pending_reg && host_position_reg;

  assign inc_ready = increase_issue;
  assign rel_ready = release_issue;

  // Select the fields of the issued op
  assign issue_account = op_valid ? op_account :
      (inc_valid ? inc_account : (rel_valid ? rel_account : host_account_reg));
  assign issue_instrument = op_valid ? op_instrument :
      (inc_valid ? inc_instrument : (rel_valid ? rel_instrument : host_instrument_reg));
  assign issue_side = op_valid ? op_side : (inc_valid ? inc_side : (rel_valid && rel_side));
  assign issue_notional = op_valid ? op_notional : (inc_valid ? inc_notional : rel_notional);
  assign issue_quantity = op_valid ? {{(`PTR_BIG_W - `PTR_QTY_W) {1'b0}}, op_quantity} :
      (inc_valid ? {{(`PTR_BIG_W - `PTR_QTY_W) {1'b0}}, inc_quantity} : rel_quantity);

  // Exposure table
  ptr_exp_exposure #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .SESSION_W(SESSION_W)
  ) u_exposure (
      .clk(clk),
      .rst_n(rst_n),
      .issue_valid(shared_issue || exposure_scrub || exposure_host),
      .issue_order(order_issue),
      .issue_order_kind(op_kind),
      .issue_increase(increase_issue),
      .issue_release(release_issue),
      .issue_host(exposure_host),
      .issue_host_op(host_op_reg),
      .issue_scrub(exposure_scrub),
      .issue_account(issue_account),
      .issue_side(issue_side),
      .issue_amount(issue_notional),
      .issue_credit_thr(op_credit_thr),
      .issue_host_data(host_data_reg),
      .commit_valid(commit_valid),
      .commit_accept(commit_accept),
      .check_credit_ok(exposure_credit_ok),
      .check_error(exposure_error),
      .host_rsp_valid(exposure_rsp_valid),
      .host_rsp_status(exposure_rsp_status),
      .host_rsp_data(exposure_rsp_data),
      .tracker_cancel(position_snapshot),
      .snapshot_start(exposure_snapshot),
      .fault_ecc(exposure_fault),
      .init_done(exposure_init_done)
  );

  // Position table
  ptr_exp_position #(
      .NUM_SESSIONS(NUM_SESSIONS),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .SESSION_W(SESSION_W),
      .INSTR_W(INSTR_W)
  ) u_position (
      .clk(clk),
      .rst_n(rst_n),
      .issue_valid(shared_issue || position_scrub || position_host),
      .issue_order(order_issue),
      .issue_order_kind(op_kind),
      .issue_increase(increase_issue),
      .issue_release(release_issue),
      .issue_host(position_host),
      .issue_host_op(host_op_reg),
      .issue_scrub(position_scrub),
      .issue_account(issue_account),
      .issue_instrument(issue_instrument),
      .issue_side(issue_side),
      .issue_amount(issue_quantity),
      .issue_position_thr(op_position_thr),
      .issue_host_data(host_data_reg[3*`PTR_BIG_W-1:0]),
      .commit_valid(commit_valid),
      .commit_accept(commit_accept),
      .check_position_ok(position_ok),
      .check_full(position_full),
      .check_error(position_error),
      .host_rsp_valid(position_rsp_valid),
      .host_rsp_status(position_rsp_status),
      .host_rsp_data(position_rsp_data),
      .tracker_cancel(exposure_snapshot),
      .snapshot_start(position_snapshot),
      .fault_ecc(position_fault_ecc),
      .fault_full(position_fault_full),
      .init_done(position_init_done)
  );

  // Combine the checks at X1
  assign exp_credit_ok = exposure_credit_ok;
  assign exp_position_ok = position_ok;
  assign exp_full = position_full;
  assign exp_error = exposure_error || position_error;

  // Take a host op for either table
  // A bad command or index is answered at once and never enters a table.
  assign host_take = host_req_valid &&
      ((host_req_table == `PTR_TBL_EXPOSURE) || (host_req_table == `PTR_TBL_POSITION));
  assign host_known_op = (host_req_op == `PTR_HOP_READ) || (host_req_op == `PTR_HOP_WRITE) ||
      (host_req_op == `PTR_HOP_SNAPSHOT) || (host_req_op == `PTR_HOP_RESTORE);
  assign host_index_ok = (host_req_table == `PTR_TBL_EXPOSURE) ? (host_req_index < SESSION_LIMIT) :
      ((host_req_index < INSTRUMENT_LIMIT) && (host_req_key < ACCOUNT_LIMIT));

  always @(posedge clk) begin
    if (!rst_n) begin
      host_pending_reg <= 1'b0;
      reject_rsp_valid_reg <= 1'b0;
    end else begin
      reject_rsp_valid_reg <= host_take && !(host_known_op && host_index_ok);
      if (host_take && host_known_op && host_index_ok) begin
        host_pending_reg <= 1'b1;
      end else if (exposure_host || position_host) begin
        host_pending_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (host_take) begin
      host_position_reg <= (host_req_table == `PTR_TBL_POSITION);
      host_op_reg <= host_req_op;
      host_data_reg <= host_req_data;
      reject_rsp_status_reg <= host_known_op ? `PTR_HST_BAD_INDEX : `PTR_HST_BAD_COMMAND;
      if (host_req_table == `PTR_TBL_POSITION) begin
        host_account_reg <= host_req_key[SESSION_W-1:0];
        host_instrument_reg <= host_req_index[INSTR_W-1:0];
      end else begin
        host_account_reg <= host_req_index[SESSION_W-1:0];
        host_instrument_reg <= {INSTR_W{1'b0}};
      end
    end
  end

  // Merge the host responses
  assign host_rsp_valid = reject_rsp_valid_reg || exposure_rsp_valid || position_rsp_valid;
  assign host_rsp_status = (reject_rsp_valid_reg ? reject_rsp_status_reg : {`PTR_HST_W{1'b0}}) |
      exposure_rsp_status | position_rsp_status;
  assign host_rsp_data = exposure_rsp_data | position_rsp_data;

  // Pace the scrub walks
  // One scrub op per table every 16 cycles covers the default exposure
  // table in 16,384 cycles and the position sets in 32,768, and leaves the
  // host at least every other spare slot.
  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_timer_reg <= {SCRUB_TIMER_W{1'b0}};
      scrub_exposure_reg <= 1'b0;
      scrub_position_reg <= 1'b0;
    end else if (tables_ready) begin
      scrub_timer_reg <= scrub_timer_reg + 1'b1;
      scrub_exposure_reg <= (scrub_exposure_reg && !exposure_scrub) || (&scrub_timer_reg);
      scrub_position_reg <= (scrub_position_reg && !position_scrub) || (&scrub_timer_reg);
    end
  end

  // Queue the fault events, one out per cycle
  // A position-full event is rarest and goes first. Each kind has a queue
  // of its own, because all three can arrive in one cycle and a held event
  // that is overwritten is a fault never logged or a count never made.
  ptr_fifo #(
      .WIDTH(`PTR_FAULT_W),
      .DEPTH(EVENT_DEPTH)
  ) u_exposure_events (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(exposure_fault[`PTR_FAULT_VALID]),
      .s_ready(exposure_event_ready),
      .s_data(exposure_fault),
      .m_valid(pending_exposure_valid),
      .m_ready(pick_exposure),
      .m_data(pending_exposure),
      .level(exposure_event_level)
  );

  ptr_fifo #(
      .WIDTH(`PTR_FAULT_W),
      .DEPTH(ECC_EVENT_DEPTH)
  ) u_ecc_events (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(position_fault_ecc[`PTR_FAULT_VALID]),
      .s_ready(ecc_event_ready),
      .s_data(position_fault_ecc),
      .m_valid(pending_ecc_valid),
      .m_ready(pick_ecc),
      .m_data(pending_ecc),
      .level(ecc_event_level)
  );

  ptr_fifo #(
      .WIDTH(`PTR_FAULT_W),
      .DEPTH(EVENT_DEPTH)
  ) u_full_events (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(position_fault_full[`PTR_FAULT_VALID]),
      .s_ready(full_event_ready),
      .s_data(position_fault_full),
      .m_valid(pending_full_valid),
      .m_ready(pick_full),
      .m_data(pending_full),
      .level(full_event_level)
  );

  assign pick_full = pending_full_valid;
  assign pick_exposure = !pick_full && pending_exposure_valid;
  assign pick_ecc = !pick_full && !pick_exposure && pending_ecc_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_reg <= {`PTR_FAULT_W{1'b0}};
    end else if (pick_full) begin
      fault_reg <= pending_full;
    end else if (pick_exposure) begin
      fault_reg <= pending_exposure;
    end else if (pick_ecc) begin
      fault_reg <= pending_ecc;
    end else begin
      fault_reg <= {`PTR_FAULT_W{1'b0}};
    end
  end

  assign fault = fault_reg;
  assign init_done = tables_ready;

endmodule
