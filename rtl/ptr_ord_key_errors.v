// Order key table error report

`include "ptr_defs.vh"

module ptr_ord_key_errors #(
    parameter BUCKET_W = 12,
    // Derived, never overridden
    parameter RECORDS = 5,
    parameter BANKS = 4
) (
    input wire clk,
    input wire rst_n,
    // Lookups started last cycle and the banks they loaded
    input wire [RECORDS-1:0] rec_alloc,
    input wire [RECORDS*BANKS-1:0] rec_load_single,
    input wire [RECORDS*BANKS-1:0] rec_load_double,
    input wire [RECORDS*BANKS*BUCKET_W-1:0] rec_bucket,
    // Fault event
    output wire [`PTR_FAULT_W-1:0] fault
);

  // Key records
  localparam [2:0] REC_ORDER0 = 3'd0;
  localparam [2:0] REC_ORDER1 = 3'd1;
  localparam [2:0] REC_MATCH0 = 3'd2;
  localparam [2:0] REC_MATCH1 = 3'd3;
  localparam [2:0] REC_AUX = 3'd4;
  localparam [2:0] REC_NONE = 3'd7;

  reg [2:0] last_alloc_reg;
  reg [`PTR_FAULT_W-1:0] key_fault_reg;
  reg [BANKS-1:0] load_single;
  reg [BANKS-1:0] load_double;
  reg [BANKS*BUCKET_W-1:0] load_bucket;
  reg load_found;
  wire load_has_double;
  reg [1:0] load_bank;
  integer bank_index;

  // Follow the record loaded this cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      last_alloc_reg <= REC_NONE;
    end else begin
      last_alloc_reg <= rec_alloc[REC_ORDER0] ? REC_ORDER0 :
          rec_alloc[REC_ORDER1] ? REC_ORDER1 :
          rec_alloc[REC_MATCH0] ? REC_MATCH0 :
          rec_alloc[REC_MATCH1] ? REC_MATCH1 :
          rec_alloc[REC_AUX] ? REC_AUX : REC_NONE;
    end
  end

  // Pick the bank to report, a double-bit error first
  always @(*) begin
    load_single = {BANKS{1'b0}};
    load_double = {BANKS{1'b0}};
    load_bucket = {(BANKS * BUCKET_W) {1'b0}};
    if (last_alloc_reg <= REC_AUX) begin
      load_single = rec_load_single[last_alloc_reg*BANKS+:BANKS];
      load_double = rec_load_double[last_alloc_reg*BANKS+:BANKS];
      load_bucket = rec_bucket[last_alloc_reg*BANKS*BUCKET_W+:BANKS*BUCKET_W];
    end
    load_found = 1'b0;
    load_bank  = 2'd0;
    for (bank_index = BANKS - 1; bank_index >= 0; bank_index = bank_index - 1) begin
      if ((load_double != {BANKS{1'b0}}) ? load_double[bank_index] : load_single[bank_index]) begin
        load_found = 1'b1;
        load_bank  = bank_index[1:0];
      end
    end
  end

  assign load_has_double = (load_double != {BANKS{1'b0}});

  // Raise one event per lookup
  always @(posedge clk) begin
    if (!rst_n) begin
      key_fault_reg <= {`PTR_FAULT_W{1'b0}};
    end else begin
      key_fault_reg <= {`PTR_FAULT_W{1'b0}};
      if (load_found) begin
        key_fault_reg[`PTR_FAULT_VALID] <= 1'b1;
        key_fault_reg[`PTR_FAULT_GLOBAL] <= load_has_double;
        key_fault_reg[`PTR_FAULT_CAUSE] <= load_has_double ? `PTR_CAUSE_ECC_DOUBLE : `PTR_CAUSE_ECC_SINGLE;
        key_fault_reg[`PTR_FAULT_TABLE] <= `PTR_TBL_ORDER_KEY;
        key_fault_reg[`PTR_FAULT_ENTRY] <= {
          {(`PTR_FAULT_ENTRY_W - BUCKET_W - 2) {1'b0}}, load_bank, load_bucket[load_bank*BUCKET_W+:BUCKET_W]
        };
      end
    end
  end

  assign fault = key_fault_reg;

endmodule
