// ptr_ord_free formal harness

`include "ptr_defs.vh"

module ptr_free_formal #(
    parameter int NUM_ORDERS = 4,
    parameter int SLOT_W = $clog2(NUM_ORDERS)
) (
    input logic              clk,
    input logic              alloc_request,
    input logic              free_request,
    input logic [SLOT_W-1:0] free_slot
);

  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(NUM_ORDERS - 1);

  logic started_reg = 1'b0;
  logic rst_n;
  logic init_done_reg;
  logic [SLOT_W-1:0] init_index_reg;
  logic phase_reg;
  logic [NUM_ORDERS-1:0] in_use_reg;
  logic [NUM_ORDERS-1:0] used_reg;
  logic init_write;
  logic supply_valid;
  logic [SLOT_W-1:0] supply_slot;
  logic alloc;
  logic free_valid;
  logic [SLOT_W:0] free_count;
  logic free_refused;
  logic [`PTR_FAULT_W-1:0] fault;

  // Hold reset in the first cycle only
  always_ff @(posedge clk) started_reg <= 1'b1;
  assign rst_n = started_reg;

  // Sweep every slot after reset, as ptr_ord does
  assign init_write = !init_done_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
      init_index_reg <= '0;
      phase_reg <= 1'b0;
      in_use_reg <= '0;
      used_reg <= '0;
    end else begin
      if (!init_done_reg) begin
        init_index_reg <= init_index_reg + 1'b1;
        init_done_reg  <= init_index_reg == LAST_SLOT;
      end
      phase_reg <= !phase_reg;
      if (alloc) begin
        in_use_reg[supply_slot] <= 1'b1;
        used_reg[supply_slot]   <= 1'b1;
      end
      if (free_valid) begin
        in_use_reg[free_slot] <= 1'b0;
      end
    end
  end

  // Take a slot at a commit and free one at a delete, each at most every
  // other cycle as the order pipeline does, and free only slots in use
  assign alloc = init_done_reg && phase_reg && alloc_request && supply_valid;
  assign free_valid = init_done_reg && !phase_reg && free_request;

  always_comb assume (!free_valid || in_use_reg[free_slot]);

  ptr_ord_free #(
      .NUM_ORDERS(NUM_ORDERS)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .init_write(init_write),
      .init_index(init_index_reg),
      .supply_valid(supply_valid),
      .supply_slot(supply_slot),
      .alloc(alloc),
      .free_valid(free_valid),
      .free_slot(free_slot),
      .free_count(free_count),
      .free_refused(free_refused),
      .fault(fault)
  );

  ptr_free_props #(
      .NUM_ORDERS(NUM_ORDERS)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .init_write(init_write),
      .init_index(init_index_reg),
      .supply_valid(supply_valid),
      .supply_slot(supply_slot),
      .alloc(alloc),
      .free_valid(free_valid),
      .free_slot(free_slot),
      .free_count(free_count),
      .free_refused(free_refused),
      .fault_valid(fault[`PTR_FAULT_VALID]),
      .fault_cause(fault[`PTR_FAULT_CAUSE])
  );

  // Show every slot in use, and a slot handed out again
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (&in_use_reg);
      cover (alloc && used_reg[supply_slot]);
      cover (alloc && (&used_reg) && used_reg[supply_slot]);
    end
  end

endmodule
