// ptr_ref lookup, bank and write-order checker

module ptr_ref_checker #(
    parameter int NUM_SESSIONS = 1024,
    parameter int NUM_INSTRUMENTS = 16384,
    parameter int SESSION_W = $clog2(NUM_SESSIONS),
    parameter int INSTR_W = $clog2(NUM_INSTRUMENTS)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    // Order and feedback lookups at the ports
    input logic slot_valid,
    input logic slot_gen,
    input logic [15:0] fld_session,
    input logic ses_valid,
    input logic lim_valid,
    input logic fbs_req_valid,
    input logic [15:0] fbs_session,
    input logic fbs_rsp_valid,
    input logic active_bank,
    // Table reads inside the unit
    input logic order_lookup,
    input logic session_lookup,
    input logic feedback_lookup,
    input logic session_bank,
    input logic instrument_lookup,
    input logic instrument_bank,
    input logic account_lookup,
    input logic account_bank,
    // Host requests and responses
    input logic host_req_valid,
    input logic [3:0] host_req_table,
    input logic [3:0] host_req_op,
    input logic [19:0] host_req_index,
    input logic host_rsp_valid,
    // Table writes, copies and faults
    input logic [2:0] table_write_valid,
    input logic [2:0] table_write_bank,
    input logic [SESSION_W-1:0] session_write_index,
    input logic [INSTR_W-1:0] instrument_write_index,
    input logic [SESSION_W-1:0] account_write_index,
    input logic [5:0] table_write_kind,
    input logic [2:0] table_copy_busy,
    input logic [2:0] table_fault_lost,
    input logic [49:0] fault
);

  localparam logic [3:0] TBL_SESSION = 4'd0;
  localparam logic [3:0] TBL_INSTRUMENT = 4'd1;
  localparam logic [3:0] TBL_ACCOUNT = 4'd2;
  localparam logic [3:0] HOP_WRITE = 4'd2;
  localparam logic [3:0] HOP_SWAP = 4'd3;
  localparam logic [1:0] KIND_SCRUB = 2'd0;
  localparam logic [1:0] KIND_COPY = 2'd1;

  logic message;
  logic owned_request;
  logic swap_request;
  logic request_open;
  logic swap_open;
  logic host_write_open;
  logic [1:0] host_write_table;
  logic host_write_bank;
  logic [19:0] host_write_index;
  logic [31:0] copy_writes[3];
  logic [31:0] table_depth[3];
  logic [31:0] write_index[3];
  logic [3:0] settled;

  assign message = slot_valid && !slot_gen;
  assign owned_request = host_req_valid &&
      (host_req_table == TBL_SESSION || host_req_table == TBL_INSTRUMENT ||
       host_req_table == TBL_ACCOUNT);
  assign swap_request = owned_request && host_req_op == HOP_SWAP;
  assign table_depth[0] = NUM_SESSIONS;
  assign table_depth[1] = NUM_INSTRUMENTS;
  assign table_depth[2] = NUM_SESSIONS;
  assign write_index[0] = 32'(session_write_index);
  assign write_index[1] = 32'(instrument_write_index);
  assign write_index[2] = 32'(account_write_index);

  // Count cycles since reset, so $past never looks into it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else if (settled != 4'hf) begin
      settled <= settled + 1'b1;
    end
  end

  // Track the open host request, the open host write and copy progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_open <= 1'b0;
      swap_open <= 1'b0;
      host_write_open <= 1'b0;
      for (int table_index = 0; table_index < 3; table_index++) begin
        copy_writes[table_index] <= '0;
      end
    end else begin
      if (owned_request) begin
        request_open <= 1'b1;
        swap_open <= swap_request;
      end else if (host_rsp_valid) begin
        request_open <= 1'b0;
        swap_open <= 1'b0;
      end

      if (owned_request && host_req_op == HOP_WRITE) begin
        host_write_open  <= 1'b1;
        host_write_table <= host_req_table[1:0];
        host_write_bank  <= !active_bank;
        host_write_index <= host_req_index;
      end else if (host_rsp_valid) begin
        host_write_open <= 1'b0;
      end

      for (int table_index = 0; table_index < 3; table_index++) begin
        if (swap_request) begin
          copy_writes[table_index] <= '0;
        end else if (table_write_valid[table_index] &&
                     table_write_kind[2*table_index+:2] == KIND_COPY) begin
          copy_writes[table_index] <= copy_writes[table_index] + 1;
        end
      end
    end
  end

  // Answer every lookup at its fixed cycle
  session_at_c4 :
  assert property (@(posedge clk) disable iff (!rst_n) message |-> ##3 ses_valid);

  session_only_at_c4 :
  assert property (@(posedge clk) disable iff (!rst_n) settled > 4'd3 && ses_valid |-> $past(
      message, 3
  ));

  limits_at_c7 :
  assert property (@(posedge clk) disable iff (!rst_n) message |-> ##6 lim_valid);

  limits_only_at_c7 :
  assert property (@(posedge clk) disable iff (!rst_n) settled > 4'd6 && lim_valid |-> $past(
      message, 6
  ));

  feedback_after_three :
  assert property (@(posedge clk) disable iff (!rst_n) fbs_req_valid |-> ##3 fbs_rsp_valid);

  feedback_only_after_three :
  assert property (@(posedge clk) disable iff (!rst_n) settled > 4'd3 && fbs_rsp_valid |-> $past(
      fbs_req_valid, 3
  ));

  session_read_at_c1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      message && 32'(fld_session) < NUM_SESSIONS |-> order_lookup);

  instrument_read_at_c3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      instrument_lookup |-> settled > 4'd2 && $past(
      message, 2
  ));

  account_read_at_c4 :
  assert property (@(posedge clk) disable iff (!rst_n) account_lookup |-> settled > 4'd3 && $past(
      message, 3
  ));

  // Read every table of one message from the bank active at its c1
  session_from_active_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      session_lookup |-> session_bank == active_bank);

  session_reads_are_requests :
  assert property (@(posedge clk) disable iff (!rst_n)
      session_lookup == (order_lookup || feedback_lookup));

  instrument_from_c1_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      instrument_lookup |-> instrument_bank == $past(
      active_bank, 2
  ));

  account_from_c1_bank :
  assert property (@(posedge clk) disable iff (!rst_n) account_lookup |-> account_bank == $past(
      active_bank, 3
  ));

  // Flip the bank only at the end of an accepted swap request
  bank_flips_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap_request && init_done && !request_open |=> active_bank != $past(
      active_bank
  ));

  bank_flips_only_on_swap :
  assert property (@(posedge clk) disable iff (!rst_n) settled > 4'd1 && active_bank != $past(
      active_bank
  ) |-> $past(
      swap_open || swap_request
  ));

  // Copy only into the shadow bank, and only after the old bank is quiet
  copy_into_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (table_write_valid[0] && table_write_kind[1:0] == KIND_COPY |-> table_write_bank[0] != active_bank) and
      (table_write_valid[1] && table_write_kind[3:2] == KIND_COPY |-> table_write_bank[1] != active_bank) and
      (table_write_valid[2] && table_write_kind[5:4] == KIND_COPY |-> table_write_bank[2] != active_bank));

  no_old_bank_read_during_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      |table_copy_busy |-> !(instrument_lookup && instrument_bank != active_bank) &&
      !(account_lookup && account_bank != active_bank));

  // Complete a swap only after every entry of every table was copied
  swap_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_rsp_valid && swap_open |->
      copy_writes[0] == table_depth[0] && copy_writes[1] == table_depth[1] &&
      copy_writes[2] == table_depth[2] && table_copy_busy == 3'b000)
  else
    $error(
        "swap answered with copy writes %0d %0d %0d, busy %b",
        copy_writes[0],
        copy_writes[1],
        copy_writes[2],
        table_copy_busy
    );

  // Keep the scrubber off an entry while a host write to it is in flight
  for (genvar table_index = 0; table_index < 3; table_index++) begin : g_table
    scrub_never_beside_host_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(table_write_valid[table_index] &&
          table_write_kind[2*table_index+:2] == KIND_SCRUB && host_write_open &&
          host_write_table == table_index && host_write_bank == table_write_bank[table_index] &&
          32'(host_write_index) == write_index[table_index]));
  end

  // Raise only ECC faults of the three tables, and lose none
  fault_is_ecc :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault[49] |-> (fault[47:40] == 8'h01 || fault[47:40] == 8'h02) && fault[39:36] <= 4'd2);

  fault_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault[49] |-> fault[48] == (fault[47:40] == 8'h02 && fault[39:36] == TBL_SESSION) &&
      fault[35:20] == (fault[39:36] == TBL_ACCOUNT ? fault[15:0] : 16'd0));

  fault_entry_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault[49] && fault[39:36] <= 4'd2 |-> 32'(fault[19:0]) < table_depth[fault[37:36]]);

  no_fault_lost :
  assert property (@(posedge clk) disable iff (!rst_n) table_fault_lost == 3'b000);

  // Expect the neighbours to keep their side of the interface
  no_traffic_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !slot_valid && !fbs_req_valid);

  no_session_read_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(order_lookup && fbs_req_valid && 32'(fbs_session) < NUM_SESSIONS));

  one_request_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) owned_request |-> !request_open);

  response_only_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp_valid |-> request_open);

  // Follow bank swaps between the frames of a line-rate burst
  logic [3:0] since_message;
  logic swapped_since_message;
  logic bank_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_message <= 4'hF;
      swapped_since_message <= 1'b0;
      bank_seen <= 1'b0;
    end else begin
      bank_seen <= active_bank;
      if (slot_valid && !slot_gen) begin
        since_message <= 4'd1;
        swapped_since_message <= 1'b0;
      end else begin
        if (since_message != 4'hF) begin
          since_message <= since_message + 1'b1;
        end
        if (active_bank != bank_seen) begin
          swapped_since_message <= 1'b1;
        end
      end
    end
  end

  swap_inside_burst :
  cover property (@(posedge clk)
      rst_n && slot_valid && !slot_gen && since_message == 4'd8 &&
      (swapped_since_message || active_bank != bank_seen));

endmodule
