// Order table walker and mass cancel

`include "ptr_defs.vh"

module ptr_ord_walk #(
    parameter NUM_ORDERS = 32768,
    // Derived, never overridden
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
    // Mass cancel request
    input wire mc_valid,
    input wire [`PTR_MC_SCOPE_W-1:0] mc_scope,
    input wire [15:0] mc_index,
    output wire mc_done,
    // Scope held for the walker ops
    output wire mc_active,
    output wire mc_epoch,
    output wire [`PTR_MC_SCOPE_W-1:0] mc_scope_held,
    output wire [15:0] mc_index_held,
    // Walker op results at X2
    input wire walk_done,
    input wire walk_epoch,
    input wire walk_leftover,
    // Generated-cancel queue room
    input wire gc_push_valid,
    input wire [3:0] gc_room,
    output wire mark_room
);

  localparam [31:0] ORDERS_VALUE = NUM_ORDERS;
  localparam [SLOT_W:0] ALL_SLOTS = ORDERS_VALUE[SLOT_W:0];

  reg [SLOT_W-1:0] walk_slot_reg;
  reg [BUCKET_W-1:0] walk_bucket_reg;
  reg mc_active_reg;
  reg [`PTR_MC_SCOPE_W-1:0] mc_scope_reg;
  reg [15:0] mc_index_reg;
  reg mc_epoch_reg;
  reg [SLOT_W:0] mc_visits_reg;
  reg mc_leftover_reg;
  reg mc_done_reg;
  reg [2:0] gc_recent_reg;
  wire [1:0] gc_recent;

  // Walk every data slot and key bucket
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_slot_reg   <= {SLOT_W{1'b0}};
      walk_bucket_reg <= {BUCKET_W{1'b0}};
    end else begin
      if (walk_issue) begin
        walk_slot_reg <= walk_slot_reg + 1'b1;
      end
      if (walk_key) begin
        walk_bucket_reg <= walk_bucket_reg + 1'b1;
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

  // Count full walker passes of the mass cancel
  always @(posedge clk) begin
    if (!rst_n) begin
      mc_active_reg <= 1'b0;
      mc_epoch_reg <= 1'b0;
      mc_visits_reg <= {(SLOT_W + 1) {1'b0}};
      mc_leftover_reg <= 1'b0;
      mc_done_reg <= 1'b0;
    end else begin
      mc_done_reg <= 1'b0;
      if (mc_valid) begin
        mc_active_reg <= 1'b1;
        mc_epoch_reg <= !mc_epoch_reg;
        mc_visits_reg <= {(SLOT_W + 1) {1'b0}};
        mc_leftover_reg <= 1'b0;
      end else if (mc_active_reg && walk_done && (walk_epoch == mc_epoch_reg)) begin
        if (mc_visits_reg == ALL_SLOTS - 1'b1) begin
          mc_visits_reg   <= {(SLOT_W + 1) {1'b0}};
          mc_leftover_reg <= 1'b0;
          if (!mc_leftover_reg && !walk_leftover) begin
            mc_active_reg <= 1'b0;
            mc_done_reg   <= 1'b1;
          end
        end else begin
          mc_visits_reg   <= mc_visits_reg + 1'b1;
          mc_leftover_reg <= mc_leftover_reg || walk_leftover;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (mc_valid) begin
      mc_scope_reg <= mc_scope;
      mc_index_reg <= mc_index;
    end
  end

  assign walk_slot = walk_slot_reg;
  assign walk_bucket = walk_bucket_reg;
  assign mc_done = mc_done_reg;
  assign mc_active = mc_active_reg;
  assign mc_epoch = mc_epoch_reg;
  assign mc_scope_held = mc_scope_reg;
  assign mc_index_held = mc_index_reg;

endmodule
