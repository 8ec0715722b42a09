// Order host commands as ptr_ctl and ptr_ord drive them

`include "ptr_defs.vh"

module ptr_ord_host_eqy #(
    parameter NUM_ORDERS = 16,
    parameter SESSION_W = 1,
    parameter INSTR_W = 1,
    parameter SLOT_W = $clog2(NUM_ORDERS),
    parameter BUCKET_W = $clog2(NUM_ORDERS / 8),
    parameter ENTRY_BITS = 8 * `PTR_WORD_W
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,
    input wire host_req_valid,
    input wire [`PTR_TBL_W-1:0] host_req_table,
    input wire [`PTR_HOP_W-1:0] host_req_op,
    input wire [`PTR_HOST_INDEX_W-1:0] host_req_index,
    input wire [`PTR_HOST_KEY_W-1:0] host_req_key,
    output wire want_lookup,
    input wire host_lookup,
    output wire want_slot,
    input wire host_issue,
    output wire issue_keyed,
    output wire issue_read,
    output wire issue_clear,
    output wire [3:0] clear_way,
    output wire [SLOT_W-1:0] issue_slot,
    output wire [SESSION_W-1:0] issue_session,
    output wire [`PTR_CLORD_W-1:0] issue_clord,
    output wire [4*BUCKET_W-1:0] lookup_bucket,
    input wire host_done,
    input wire host_deleted,
    input wire host_poison,
    input wire host_poison_key,
    input wire host_way_poison,
    input wire [ENTRY_BITS-1:0] host_entry,
    output wire host_rsp_valid,
    output wire [`PTR_HST_W-1:0] host_rsp_status,
    output wire [`PTR_HOST_DATA_W-1:0] host_rsp_data
);

  reg request_open_reg;
  wire request_valid;
  wire grant_lookup;
  wire grant_issue;
  wire grant;

  wire unit_want_lookup;
  wire unit_want_slot;
  wire unit_issue_keyed;
  wire unit_issue_read;
  wire unit_issue_clear;
  wire [3:0] unit_clear_way;
  wire [SLOT_W-1:0] unit_issue_slot;
  wire [SESSION_W-1:0] unit_issue_session;
  wire [`PTR_CLORD_W-1:0] unit_issue_clord;
  wire [4*BUCKET_W-1:0] unit_lookup_bucket;
  wire unit_rsp_valid;
  wire [`PTR_HST_W-1:0] unit_rsp_status;
  wire [`PTR_HOST_DATA_W-1:0] unit_rsp_data;

  reg want_lookup_reg;
  reg want_slot_reg;
  reg issue_keyed_reg;
  reg issue_read_reg;
  reg issue_clear_reg;
  reg [3:0] clear_way_reg;
  reg [SLOT_W-1:0] issue_slot_reg;
  reg [SESSION_W-1:0] issue_session_reg;
  reg [`PTR_CLORD_W-1:0] issue_clord_reg;
  reg [4*BUCKET_W-1:0] lookup_bucket_reg;
  reg host_rsp_valid_reg;
  reg [`PTR_HST_W-1:0] host_rsp_status_reg;
  reg [`PTR_HOST_DATA_W-1:0] host_rsp_data_reg;

  // Hold back requests while an order or order-key request is open.
  // ptr_ctl turns busy with every request and refuses table commands until
  // the owning unit answers, so ptr_ord never gets a request while it works
  // on one. The gate clears on the copy's own response, which the proof
  // compares.
  assign request_valid = host_req_valid && !request_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      request_open_reg <= 1'b0;
    end else if (request_valid && ((host_req_table == `PTR_TBL_ORDER) || (host_req_table == `PTR_TBL_ORDER_KEY))) begin
      request_open_reg <= 1'b1;
    end else if (unit_rsp_valid) begin
      request_open_reg <= 1'b0;
    end
  end

  // Grant the key port and the data slot only when asked, as ptr_ord does
  assign grant_lookup = host_lookup && unit_want_lookup;
  assign grant_issue = host_issue && unit_want_slot;
  assign grant = grant_lookup || grant_issue;

  ptr_ord_host #(
      .NUM_ORDERS(NUM_ORDERS),
      .SESSION_W (SESSION_W),
      .INSTR_W   (INSTR_W)
  ) u_host (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .host_req_valid(request_valid),
      .host_req_table(host_req_table),
      .host_req_op(host_req_op),
      .host_req_index(host_req_index),
      .host_req_key(host_req_key),
      .want_lookup(unit_want_lookup),
      .host_lookup(grant_lookup),
      .want_slot(unit_want_slot),
      .host_issue(grant_issue),
      .issue_keyed(unit_issue_keyed),
      .issue_read(unit_issue_read),
      .issue_clear(unit_issue_clear),
      .clear_way(unit_clear_way),
      .issue_slot(unit_issue_slot),
      .issue_session(unit_issue_session),
      .issue_clord(unit_issue_clord),
      .lookup_bucket(unit_lookup_bucket),
      .host_done(host_done),
      .host_deleted(host_deleted),
      .host_poison(host_poison),
      .host_poison_key(host_poison_key),
      .host_way_poison(host_way_poison),
      .host_entry(host_entry),
      .host_rsp_valid(unit_rsp_valid),
      .host_rsp_status(unit_rsp_status),
      .host_rsp_data(unit_rsp_data)
  );

  // Register every output, so that no port is another name of a register
  // the proof leaves unmatched
  always @(posedge clk) begin
    want_lookup_reg <= unit_want_lookup;
    want_slot_reg <= unit_want_slot;
    issue_keyed_reg <= unit_issue_keyed;
    issue_session_reg <= unit_issue_session;
    issue_clord_reg <= unit_issue_clord;
    host_rsp_valid_reg <= unit_rsp_valid;
    host_rsp_status_reg <= unit_rsp_status;
    host_rsp_data_reg <= unit_rsp_data;
  end

  // Compare the request fields only where ptr_ord reads them. It takes the
  // op, slot, way and buckets only with a grant. It also writes issue_slot
  // into the expected-slot field of every op in its pipe, but only ops
  // issued on a grant act on that field, as the ptr_host_slot proof shows.
  always @(posedge clk) begin
    if (grant) begin
      issue_read_reg <= unit_issue_read;
      issue_clear_reg <= unit_issue_clear;
      clear_way_reg <= unit_clear_way;
      issue_slot_reg <= unit_issue_slot;
      lookup_bucket_reg <= unit_lookup_bucket;
    end
  end

  assign want_lookup = want_lookup_reg;
  assign want_slot = want_slot_reg;
  assign issue_keyed = issue_keyed_reg;
  assign issue_read = issue_read_reg;
  assign issue_clear = issue_clear_reg;
  assign clear_way = clear_way_reg;
  assign issue_slot = issue_slot_reg;
  assign issue_session = issue_session_reg;
  assign issue_clord = issue_clord_reg;
  assign lookup_bucket = lookup_bucket_reg;
  assign host_rsp_valid = host_rsp_valid_reg;
  assign host_rsp_status = host_rsp_status_reg;
  assign host_rsp_data = host_rsp_data_reg;

endmodule
