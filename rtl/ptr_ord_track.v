// Order slot trackers

`include "ptr_defs.vh"

module ptr_ord_track #(
    parameter SESSION_W = 10,
    parameter BUCKET_W  = 12
) (
    input wire clk,
    input wire rst_n,
    // Slot start, c1, and held message fields
    input wire slot_start,
    input wire [SESSION_W-1:0] fld_session,
    input wire [`PTR_CLORD_W-1:0] fld_clord,
    // Order op, c12, and granted key lookups
    input wire op_valid,
    input wire [1:0] order_lookup,
    // Tracker state
    output wire [1:0] track_want_lookup,
    output wire [1:0] track_issue_cycle,
    output wire [2*SESSION_W-1:0] track_session,
    output wire [2*`PTR_CLORD_W-1:0] track_clord,
    output wire [2*4*BUCKET_W-1:0] track_bucket
);

  localparam BANKS = 4;

  // Order slot cycles, numbered from c0
  localparam TRACK_W = 5;
  localparam [TRACK_W-1:0] C_SLOT = `PTR_C_SLOT;
  localparam [TRACK_W-1:0] C_KEY = 5'd2;
  localparam [TRACK_W-1:0] C_HASH = 5'd3;
  localparam [TRACK_W-1:0] C_LOOKUP = 5'd4;
  localparam [TRACK_W-1:0] C_LOOKUP_LATE = 5'd6;
  localparam [TRACK_W-1:0] C_ISSUE = `PTR_C_OP;
  localparam [TRACK_W-1:0] C_COMMIT = `PTR_C_X2;

  // One tracker per message in the c1 to c16 window
  reg [1:0] track_active_reg;
  reg [TRACK_W-1:0] track_age_reg[0:1];
  reg [1:0] track_looked_reg;
  reg [SESSION_W-1:0] track_session_reg[0:1];
  reg [`PTR_CLORD_W-1:0] track_clord_reg[0:1];
  reg [BANKS*BUCKET_W-1:0] track_bucket_reg[0:1];
  reg track_next_reg;
  wire [BANKS*BUCKET_W-1:0] track_hash[0:1];

  // Hash the sampled keys of both trackers
  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < 2; slot_index = slot_index + 1) begin : g_track
      ptr_ord_hash #(
          .SESSION_W(SESSION_W),
          .BUCKET_W (BUCKET_W)
      ) u_hash (
          .session(track_session_reg[slot_index]),
          .clord  (track_clord_reg[slot_index]),
          .bucket (track_hash[slot_index])
      );

      assign track_want_lookup[slot_index] = track_active_reg[slot_index] && !track_looked_reg[slot_index] &&
          ((track_age_reg[slot_index] == C_LOOKUP) || (track_age_reg[slot_index] == C_LOOKUP_LATE));
      assign track_issue_cycle[slot_index] = track_active_reg[slot_index] && (track_age_reg[slot_index] == C_ISSUE);

      // Follow the slot from c1 to its commit
      always @(posedge clk) begin
        if (!rst_n) begin
          track_active_reg[slot_index] <= 1'b0;
          track_looked_reg[slot_index] <= 1'b0;
          track_age_reg[slot_index] <= {TRACK_W{1'b0}};
        end else if (slot_start && (track_next_reg == slot_index)) begin
          track_active_reg[slot_index] <= 1'b1;
          track_looked_reg[slot_index] <= 1'b0;
          track_age_reg[slot_index] <= C_SLOT + 1'b1;
        end else if (track_active_reg[slot_index]) begin
          track_age_reg[slot_index] <= track_age_reg[slot_index] + 1'b1;
          if (order_lookup[slot_index]) begin
            track_looked_reg[slot_index] <= 1'b1;
          end
          if ((track_issue_cycle[slot_index] && !op_valid) || (track_age_reg[slot_index] == C_COMMIT)) begin
            track_active_reg[slot_index] <= 1'b0;
          end
        end
      end

      // Sample the key in c2 and its buckets in c3
      always @(posedge clk) begin
        if (track_active_reg[slot_index] && (track_age_reg[slot_index] == C_KEY)) begin
          track_session_reg[slot_index] <= fld_session;
          track_clord_reg[slot_index]   <= fld_clord;
        end
        if (track_active_reg[slot_index] && (track_age_reg[slot_index] == C_HASH)) begin
          track_bucket_reg[slot_index] <= track_hash[slot_index];
        end
      end

      assign track_session[slot_index*SESSION_W+:SESSION_W] = track_session_reg[slot_index];
      assign track_clord[slot_index*`PTR_CLORD_W+:`PTR_CLORD_W] = track_clord_reg[slot_index];
      assign track_bucket[slot_index*BANKS*BUCKET_W+:BANKS*BUCKET_W] = track_bucket_reg[slot_index];
    end
  endgenerate

  // Hand each new order slot to the next tracker
  always @(posedge clk) begin
    if (!rst_n) begin
      track_next_reg <= 1'b0;
    end else if (slot_start) begin
      track_next_reg <= !track_next_reg;
    end
  end

endmodule
