// Order table walker and mass cancel

`include "ptr_defs.vh"

module ptr_ord_walk #(
    parameter NUM_ORDERS = 32768,
    parameter NUM_SESSIONS = 1024,
    // Derived, never overridden
    parameter SESSION_W = $clog2(NUM_SESSIONS),
    parameter SLOT_W = $clog2(NUM_ORDERS),
    parameter BUCKET_W = $clog2(NUM_ORDERS / 8)
) (
    input wire clk,
    input wire rst_n,
    // Walker grants
    input wire walk_issue,
    input wire walk_key,
    output wire [SLOT_W-1:0] walk_slot,
    output wire [BUCKET_W-1:0] walk_bucket,
    // Mass cancel requests and status
    input wire mc_valid,
    input wire [`PTR_MC_SCOPE_W-1:0] mc_scope,
    input wire [SESSION_W-1:0] mc_index,
    output wire mc_busy,
    output wire [`PTR_MC_KINDS_W-1:0] mc_kinds,
    output wire mc_done,
    output wire [NUM_SESSIONS-1:0] mc_session_pending,
    output wire [NUM_SESSIONS-1:0] mc_account_pending,
    // Walker op at X2
    input wire walk_done,
    input wire walk_open,
    input wire walk_poison,
    input wire [SESSION_W-1:0] walk_session,
    input wire [SESSION_W-1:0] walk_account,
    output wire scope_hit,
    output wire [`PTR_MC_SCOPE_W-1:0] scope_code,
    // Generated-cancel queue room
    input wire gc_push_valid,
    input wire [3:0] gc_room,
    output wire mark_room
);

  localparam [SLOT_W-1:0] LAST_SLOT = {SLOT_W{1'b1}};
  localparam [NUM_SESSIONS-1:0] ONE = {{(NUM_SESSIONS - 1) {1'b0}}, 1'b1};
  localparam [NUM_SESSIONS-1:0] NONE = {NUM_SESSIONS{1'b0}};

  reg [SLOT_W-1:0] walk_slot_reg;
  reg [BUCKET_W-1:0] walk_bucket_reg;
  reg [SLOT_W-1:0] done_slot_reg;
  reg [2:0] gc_recent_reg;
  wire [1:0] gc_recent;

  reg [NUM_SESSIONS-1:0] session_request_reg;
  reg [NUM_SESSIONS-1:0] account_request_reg;
  reg global_request_reg;
  reg [NUM_SESSIONS-1:0] session_clean_reg;
  reg [NUM_SESSIONS-1:0] account_clean_reg;
  reg global_clean_reg;
  reg busy_reg;
  reg [`PTR_MC_KINDS_W-1:0] kinds_reg;
  reg done_reg;

  wire [NUM_SESSIONS-1:0] mc_select;
  wire [NUM_SESSIONS-1:0] new_session;
  wire [NUM_SESSIONS-1:0] new_account;
  wire new_global;
  wire [NUM_SESSIONS-1:0] open_session;
  wire [NUM_SESSIONS-1:0] open_account;
  wire open_global;
  wire blind;
  wire pass_end;
  wire [NUM_SESSIONS-1:0] done_session;
  wire [NUM_SESSIONS-1:0] done_account;
  wire done_global;
  wire [NUM_SESSIONS-1:0] session_request_next;
  wire [NUM_SESSIONS-1:0] account_request_next;
  wire global_request_next;
  wire session_hit;
  wire account_hit;

  // Walk every data slot and key bucket
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_slot_reg   <= {SLOT_W{1'b0}};
      walk_bucket_reg <= {BUCKET_W{1'b0}};
      done_slot_reg   <= {SLOT_W{1'b0}};
    end else begin
      if (walk_issue) begin
        walk_slot_reg <= walk_slot_reg + 1'b1;
      end
      if (walk_key) begin
        walk_bucket_reg <= walk_bucket_reg + 1'b1;
      end
      if (walk_done) begin
        done_slot_reg <= done_slot_reg + 1'b1;
      end
    end
  end

  // Mark mass-cancel matches only while the egress queue has room.
  // Pushes of the last three cycles may not show in gc_room yet.
  assign gc_recent = {1'b0, gc_recent_reg[0]} + {1'b0, gc_recent_reg[1]} + {1'b0, gc_recent_reg[2]};
  assign mark_room = (gc_room > {2'b00, gc_recent});

  always @(posedge clk) begin
    if (!rst_n) begin
      gc_recent_reg <= 3'b000;
    end else begin
      gc_recent_reg <= {gc_recent_reg[1:0], gc_push_valid};
    end
  end

  // Decode new requests and open orders
  assign mc_select = ONE << mc_index;
  assign new_session = (mc_valid && mc_scope == `PTR_MC_SESSION) ? mc_select : NONE;
  assign new_account = (mc_valid && mc_scope == `PTR_MC_ACCOUNT) ? mc_select : NONE;
  assign new_global = mc_valid && mc_scope == `PTR_MC_GLOBAL;

  assign open_session = (walk_done && walk_open) ? (ONE << walk_session) : NONE;
  assign open_account = (walk_done && walk_open) ? (ONE << walk_account) : NONE;
  assign open_global = walk_done && walk_open;
  assign blind = walk_done && walk_poison;

  // Finish scopes that a whole pass found clean
  // The op on the last slot still belongs to the pass it ends, so its own
  // open order, or its poisoned entry, keeps its scopes from finishing.
  assign pass_end = walk_done && (done_slot_reg == LAST_SLOT);
  assign done_session = (pass_end && !blind) ?
      (session_request_reg & session_clean_reg & ~open_session & ~new_session) : NONE;
  assign done_account = (pass_end && !blind) ?
      (account_request_reg & account_clean_reg & ~open_account & ~new_account) : NONE;
  assign done_global = pass_end && !blind && global_request_reg && global_clean_reg && !open_global && !new_global;

  assign session_request_next = (session_request_reg & ~done_session) | new_session;
  assign account_request_next = (account_request_reg & ~done_account) | new_account;
  assign global_request_next = (global_request_reg && !done_global) || new_global;

  // Hold requests and arm them at each pass boundary
  // A scope requested in the boundary cycle is armed for the new pass and not
  // finished by the old one. Its request bit is set before the first op of
  // the new pass reaches X2, so that op still looks it up.
  always @(posedge clk) begin
    if (!rst_n) begin
      session_request_reg <= NONE;
      account_request_reg <= NONE;
      global_request_reg <= 1'b0;
      session_clean_reg <= NONE;
      account_clean_reg <= NONE;
      global_clean_reg <= 1'b0;
      busy_reg <= 1'b0;
      kinds_reg <= {`PTR_MC_KINDS_W{1'b0}};
      done_reg <= 1'b0;
    end else begin
      session_request_reg <= session_request_next;
      account_request_reg <= account_request_next;
      global_request_reg <= global_request_next;
      if (pass_end) begin
        session_clean_reg <= session_request_next;
        account_clean_reg <= account_request_next;
        global_clean_reg  <= global_request_next;
      end else if (blind) begin
        session_clean_reg <= NONE;
        account_clean_reg <= NONE;
        global_clean_reg  <= 1'b0;
      end else begin
        session_clean_reg <= session_clean_reg & ~open_session & ~new_session;
        account_clean_reg <= account_clean_reg & ~open_account & ~new_account;
        global_clean_reg  <= global_clean_reg && !open_global && !new_global;
      end
      busy_reg <= |session_request_next || |account_request_next || global_request_next;
      kinds_reg[`PTR_MC_KIND_SESSION] <= |session_request_next;
      kinds_reg[`PTR_MC_KIND_ACCOUNT] <= |account_request_next;
      kinds_reg[`PTR_MC_KIND_GLOBAL] <= global_request_next;
      done_reg <= (done_session != NONE) || (done_account != NONE) || done_global;
    end
  end

  // Look up the walked order in the requested scopes
  assign session_hit = session_request_reg[walk_session];
  assign account_hit = account_request_reg[walk_account];
  assign scope_hit = session_hit || account_hit || global_request_reg;
  assign scope_code = session_hit ? `PTR_MC_SESSION : account_hit ? `PTR_MC_ACCOUNT : `PTR_MC_GLOBAL;

  assign walk_slot = walk_slot_reg;
  assign walk_bucket = walk_bucket_reg;
  assign mc_busy = busy_reg;
  assign mc_kinds = kinds_reg;
  assign mc_done = done_reg;
  assign mc_session_pending = session_request_reg;
  assign mc_account_pending = account_request_reg;

endmodule
