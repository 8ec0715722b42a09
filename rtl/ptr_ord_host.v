// Order table host commands

`include "ptr_defs.vh"

module ptr_ord_host #(
    parameter NUM_ORDERS = 32768,
    parameter SESSION_W = 10,
    parameter INSTR_W = 14,
    // Derived, never overridden
    parameter SLOT_W = $clog2(NUM_ORDERS),
    parameter BUCKET_W = $clog2(NUM_ORDERS / 8),
    parameter ENTRY_BITS = 8 * `PTR_WORD_W
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,
    // Request from ptr_ctl
    input wire host_req_valid,
    input wire [`PTR_TBL_W-1:0] host_req_table,
    input wire [`PTR_HOP_W-1:0] host_req_op,
    input wire [`PTR_HOST_INDEX_W-1:0] host_req_index,
    input wire [`PTR_HOST_KEY_W-1:0] host_req_key,
    // Grants of the key port and the data slot
    output wire want_lookup,
    input wire host_lookup,
    output wire want_slot,
    input wire host_issue,
    // Op to issue
    output wire issue_keyed,
    output wire issue_read,
    output wire issue_clear,
    output wire [3:0] clear_way,
    output wire [SLOT_W-1:0] issue_slot,
    output wire [SESSION_W-1:0] issue_session,
    output wire [`PTR_CLORD_W-1:0] issue_clord,
    output wire [4*BUCKET_W-1:0] lookup_bucket,
    // Op result at X2
    input wire host_done,
    input wire host_deleted,
    input wire host_poison,
    input wire host_poison_key,
    input wire host_way_poison,
    input wire [ENTRY_BITS-1:0] host_entry,
    // Response to ptr_ctl
    output wire host_rsp_valid,
    output wire [`PTR_HST_W-1:0] host_rsp_status,
    output wire [`PTR_HOST_DATA_W-1:0] host_rsp_data
);

  localparam WORD_W = `PTR_WORD_W;
  localparam BANKS = 4;
  localparam [31:0] ORDERS_VALUE = NUM_ORDERS;
  localparam [31:0] KEY_BUCKETS_VALUE = NUM_ORDERS / 2;

  // Host command states
  localparam [2:0] H_IDLE = 3'd0;
  localparam [2:0] H_HOLD = 3'd1;
  localparam [2:0] H_READ = 3'd2;
  localparam [2:0] H_LOOKUP = 3'd3;
  localparam [2:0] H_ISSUE = 3'd4;
  localparam [2:0] H_DELETE = 3'd5;

  // Host read masks of the internal fields
  localparam STATE_VALID_BIT = 16;
  localparam [WORD_W-1:0] STATE_MASK = 32'h001f_ffff;
  localparam [WORD_W-1:0] INSTRUMENT_MASK = (32'd1 << INSTR_W) - 32'd1;

  reg [2:0] host_state_reg;
  reg [`PTR_HOP_W-1:0] host_op_reg;
  reg host_key_table_reg;
  reg host_index_ok_reg;
  reg [3:0] host_way_reg;
  reg [SLOT_W-1:0] host_slot_reg;
  reg [SESSION_W-1:0] host_session_reg;
  reg [`PTR_CLORD_W-1:0] host_clord_reg;
  reg host_rsp_valid_reg;
  reg [`PTR_HST_W-1:0] host_rsp_status_reg;
  reg [`PTR_HOST_DATA_W-1:0] host_rsp_data_reg;
  wire host_op_known;
  wire host_command_ok;
  wire host_start;
  wire host_clear;
  wire [4*BUCKET_W-1:0] key_hash;
  wire [ENTRY_BITS-1:0] host_read_data;

  // Check the command once it is held
  assign host_clear = host_key_table_reg && (host_op_reg == `PTR_HOP_CLEAR_WAY);
  assign host_op_known = host_key_table_reg ? host_clear :
      ((host_op_reg == `PTR_HOP_READ) || (host_op_reg == `PTR_HOP_INVALIDATE));
  assign host_command_ok = host_op_known && host_index_ok_reg;
  assign host_start = (host_state_reg == H_HOLD) && init_done && host_command_ok && !host_clear;
  assign want_slot = host_start || (host_state_reg == H_ISSUE);
  assign want_lookup = (host_state_reg == H_LOOKUP);

  // Rebuild the deleted key's buckets
  ptr_ord_hash #(
      .SESSION_W(SESSION_W),
      .BUCKET_W (BUCKET_W)
  ) u_host_hash (
      .session(host_session_reg),
      .clord  (host_clord_reg),
      .bucket (key_hash)
  );

  // A clear way reads the named bucket in every bank
  assign lookup_bucket = host_clear ? {BANKS{host_slot_reg[BUCKET_W-1:0]}} : key_hash;

  assign host_read_data = {
    host_entry[ENTRY_BITS-1:3*WORD_W],
    host_entry[2*WORD_W+:WORD_W] & INSTRUMENT_MASK,
    host_entry[WORD_W+:WORD_W],
    host_entry[0+:WORD_W] & STATE_MASK
  };

  // Step through read, lookup and delete, or lookup and clear
  always @(posedge clk) begin
    if (!rst_n) begin
      host_state_reg <= H_IDLE;
      host_rsp_valid_reg <= 1'b0;
      host_rsp_status_reg <= `PTR_HST_OK;
    end else begin
      host_rsp_valid_reg <= 1'b0;
      case (host_state_reg)
        H_IDLE: begin
          if (host_req_valid && ((host_req_table == `PTR_TBL_ORDER) || (host_req_table == `PTR_TBL_ORDER_KEY))) begin
            host_state_reg <= H_HOLD;
          end
        end
        H_HOLD: begin
          if (init_done && !host_command_ok) begin
            host_rsp_valid_reg <= 1'b1;
            host_rsp_status_reg <= host_index_ok_reg ? `PTR_HST_BAD_COMMAND : `PTR_HST_BAD_INDEX;
            host_state_reg <= H_IDLE;
          end else if (init_done && host_clear) begin
            host_state_reg <= H_LOOKUP;
          end else if (host_issue) begin
            host_state_reg <= H_READ;
          end
        end
        H_READ: begin
          if (host_done) begin
            if (host_op_reg == `PTR_HOP_READ) begin
              host_rsp_valid_reg <= 1'b1;
              host_rsp_status_reg <= host_poison ? `PTR_HST_ECC : `PTR_HST_OK;
              host_state_reg <= H_IDLE;
            end else if (host_poison_key) begin
              host_rsp_valid_reg <= 1'b1;
              host_rsp_status_reg <= `PTR_HST_ECC;
              host_state_reg <= H_IDLE;
            end else if (!host_entry[STATE_VALID_BIT]) begin
              host_rsp_valid_reg <= 1'b1;
              host_rsp_status_reg <= `PTR_HST_NOT_FOUND;
              host_state_reg <= H_IDLE;
            end else begin
              host_state_reg <= H_LOOKUP;
            end
          end
        end
        H_LOOKUP: begin
          if (host_lookup) begin
            host_state_reg <= H_ISSUE;
          end
        end
        H_ISSUE: begin
          if (host_issue) begin
            host_state_reg <= H_DELETE;
          end
        end
        H_DELETE: begin
          if (host_done) begin
            host_rsp_valid_reg <= 1'b1;
            if (host_clear) begin
              host_rsp_status_reg <= host_way_poison ? `PTR_HST_ECC : `PTR_HST_OK;
            end else begin
              host_rsp_status_reg <= host_deleted ? `PTR_HST_OK : `PTR_HST_NOT_FOUND;
            end
            host_state_reg <= H_IDLE;
          end
        end
        default: begin
          host_state_reg <= H_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if ((host_state_reg == H_IDLE) && host_req_valid) begin
      host_op_reg <= host_req_op;
      host_key_table_reg <= (host_req_table == `PTR_TBL_ORDER_KEY);
      if (host_req_table == `PTR_TBL_ORDER_KEY) begin
        host_index_ok_reg <= (host_req_index < KEY_BUCKETS_VALUE[`PTR_HOST_INDEX_W-1:0]) &&
            (host_req_key[`PTR_HOST_KEY_W-1:2] == {(`PTR_HOST_KEY_W - 2) {1'b0}});
      end else begin
        host_index_ok_reg <= (host_req_index < ORDERS_VALUE[`PTR_HOST_INDEX_W-1:0]);
      end
      host_slot_reg <= host_req_index[SLOT_W-1:0];
      host_way_reg  <= {host_req_index[BUCKET_W+:2], host_req_key[1:0]};
    end
    if ((host_state_reg == H_READ) && host_done) begin
      host_rsp_data_reg <= host_read_data;
      host_session_reg <= host_entry[SESSION_W-1:0];
      host_clord_reg <= host_entry[WORD_W+:WORD_W];
    end else if ((host_state_reg == H_HOLD) || (host_state_reg == H_DELETE)) begin
      host_rsp_data_reg <= {`PTR_HOST_DATA_W{1'b0}};
    end
  end

  assign issue_keyed = (host_state_reg == H_ISSUE);
  assign issue_read = (host_op_reg == `PTR_HOP_READ);
  assign issue_clear = host_clear;
  assign clear_way = host_way_reg;
  assign issue_slot = host_slot_reg;
  assign issue_session = host_session_reg;
  assign issue_clord = host_clord_reg;
  assign host_rsp_valid = host_rsp_valid_reg;
  assign host_rsp_status = host_rsp_status_reg;
  assign host_rsp_data = host_rsp_data_reg;

endmodule
