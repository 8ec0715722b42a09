// Mass-cancel commands and status

`include "ptr_defs.vh"

module ptr_ctl_mc #(
    parameter NUM_SESSIONS = 1024,
    parameter SESSION_W = $clog2(NUM_SESSIONS)
) (
    input wire clk,
    input wire rst_n,
    // MC_CMD write
    input wire write,
    input wire [`PTR_MC_SCOPE_W-1:0] write_scope,
    input wire [15:0] write_index,
    output wire malformed,
    output wire start,
    output wire [`PTR_MC_SCOPE_W-1:0] start_scope,
    output wire [SESSION_W-1:0] start_index,
    // Requests to the walker and its scope state
    output wire mc_valid,
    output wire [`PTR_MC_SCOPE_W-1:0] mc_scope,
    output wire [SESSION_W-1:0] mc_index,
    input wire mc_busy,
    input wire [`PTR_MC_KINDS_W-1:0] mc_kinds,
    input wire mc_done,
    input wire [NUM_SESSIONS-1:0] mc_session_pending,
    input wire [NUM_SESSIONS-1:0] mc_account_pending,
    // Register reads
    input wire [4:0] read_word,
    output wire [31:0] session_pending_word,
    output wire [31:0] account_pending_word,
    output wire [3:0] status,
    output wire busy,
    output wire finish
);

  localparam MAX_BITS = 1024;
  localparam [NUM_SESSIONS-1:0] ONE = {{(NUM_SESSIONS - 1) {1'b0}}, 1'b1};

  reg mc_valid_reg;
  reg [`PTR_MC_SCOPE_W-1:0] mc_scope_reg;
  reg [SESSION_W-1:0] mc_index_reg;
  reg [`PTR_MC_KINDS_W-1:0] kinds_now;

  wire well_formed;
  wire [NUM_SESSIONS-1:0] flight_select;
  wire [NUM_SESSIONS-1:0] session_flight;
  wire [NUM_SESSIONS-1:0] account_flight;
  wire [MAX_BITS-1:0] session_pending_all;
  wire [MAX_BITS-1:0] account_pending_all;

  // Judge the command
  assign well_formed = write_scope != {`PTR_MC_SCOPE_W{1'b0}} &&
      (write_scope == `PTR_MC_GLOBAL || ~|write_index[15:SESSION_W]);
  assign malformed = write && !well_formed;
  assign start = write && well_formed;
  assign start_scope = write_scope;
  assign start_index = write_index[SESSION_W-1:0];

  // Pass the request to the walker
  always @(posedge clk) begin
    if (!rst_n) begin
      mc_valid_reg <= 1'b0;
      mc_scope_reg <= {`PTR_MC_SCOPE_W{1'b0}};
      mc_index_reg <= {SESSION_W{1'b0}};
    end else begin
      mc_valid_reg <= start;
      if (start) begin
        mc_scope_reg <= write_scope;
        mc_index_reg <= write_index[SESSION_W-1:0];
      end
    end
  end

  // Show the request in flight until the walker holds it
  // The walker sets its request bit one cycle after mc_valid, so the scope in
  // flight is added to every status view for that cycle.
  assign flight_select = ONE << mc_index_reg;
  assign session_flight = (mc_valid_reg && mc_scope_reg == `PTR_MC_SESSION) ? flight_select : {NUM_SESSIONS{1'b0}};
  assign account_flight = (mc_valid_reg && mc_scope_reg == `PTR_MC_ACCOUNT) ? flight_select : {NUM_SESSIONS{1'b0}};

  always @(*) begin
    kinds_now = mc_kinds;
    if (mc_valid_reg) begin
      case (mc_scope_reg)
        `PTR_MC_SESSION: kinds_now[`PTR_MC_KIND_SESSION] = 1'b1;
        `PTR_MC_ACCOUNT: kinds_now[`PTR_MC_KIND_ACCOUNT] = 1'b1;
        default: kinds_now[`PTR_MC_KIND_GLOBAL] = 1'b1;
      endcase
    end
  end

  // Pad the pending arrays to 32 words for reads
  generate
    if (NUM_SESSIONS < MAX_BITS) begin : g_pad
      assign session_pending_all = {{(MAX_BITS - NUM_SESSIONS) {1'b0}}, mc_session_pending | session_flight};
      assign account_pending_all = {{(MAX_BITS - NUM_SESSIONS) {1'b0}}, mc_account_pending | account_flight};
    end else begin : g_full
      assign session_pending_all = mc_session_pending | session_flight;
      assign account_pending_all = mc_account_pending | account_flight;
    end
  endgenerate

  assign session_pending_word = session_pending_all[{read_word, 5'd0}+:32];
  assign account_pending_word = account_pending_all[{read_word, 5'd0}+:32];
  assign busy = mc_valid_reg || mc_busy;
  assign status = {kinds_now, busy};
  assign finish = mc_done;
  assign mc_valid = mc_valid_reg;
  assign mc_scope = mc_scope_reg;
  assign mc_index = mc_index_reg;

endmodule
