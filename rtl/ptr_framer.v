// AXI4-Stream message framer

`include "ptr_defs.vh"

module ptr_framer (
    input  wire                   clk,
    input  wire                   rst_n,
    // Phase 0 cycles and the caller's own start condition
    input  wire                   phase,
    input  wire                   start_allow,
    // Stream in
    input  wire [`PTR_DATA_W-1:0] s_tdata,
    input  wire [`PTR_KEEP_W-1:0] s_tkeep,
    input  wire                   s_tlast,
    input  wire                   s_tvalid,
    output wire                   s_tready,
    // No frame in progress, first beat taken
    output wire                   idle,
    output wire                   frame_start,
    // Beats 0 to 7 in their handshake cycle
    output wire                   beat_valid,
    output wire [`PTR_BEAT_W-1:0] beat_index,
    output wire [`PTR_DATA_W-1:0] beat_data,
    output wire                   beat_keep_ok,
    // Last of beats 0 to 7, with what was wrong with the frame
    output wire                   frame_end,
    output wire                   frame_short,
    output wire                   frame_long,
    output wire                   frame_bad_keep,
    output wire                   frame_late
);

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_BODY = 2'd1;
  localparam [1:0] STATE_DISCARD = 2'd2;
  localparam [`PTR_BEAT_W-1:0] LAST_BEAT = {`PTR_BEAT_W{1'b1}};
  localparam [2:0] START_GAP = 3'd7;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg [`PTR_BEAT_W-1:0] index_reg;
  reg [`PTR_BEAT_W-1:0] index_next;
  reg [2:0] gap_count_reg;
  reg bad_keep_reg;
  reg late_reg;

  wire ready;
  wire handshake;
  wire keep_ok;
  wire last_index;

  // Take a first beat only on phase 0, eight or more cycles after the last
  // one. A short frame therefore keeps tready low for the rest of its slot.
  // rst_n gates ready directly, because the frame state only resets at the
  // end of the first cycle with rst_n low and a beat taken then is lost.
  assign ready = rst_n && ((state_reg == STATE_IDLE) ? (!phase && (gap_count_reg == 3'd0) && start_allow) : 1'b1);
  assign handshake = s_tvalid && ready;
  assign keep_ok = (s_tkeep == {`PTR_KEEP_W{1'b1}});
  assign last_index = (index_reg == LAST_BEAT);

  // Report beats 0 to 7
  assign beat_valid = handshake && (state_reg != STATE_DISCARD);
  assign beat_index = (state_reg == STATE_IDLE) ? {`PTR_BEAT_W{1'b0}} : index_reg;
  assign beat_data = s_tdata;
  assign beat_keep_ok = keep_ok;

  // Flag the end of beats 0 to 7. Beats after beat 7 are dropped up to tlast.
  assign frame_start = handshake && (state_reg == STATE_IDLE);
  assign frame_end = beat_valid && (s_tlast || ((state_reg == STATE_BODY) && last_index));
  assign frame_short = s_tlast && !((state_reg == STATE_BODY) && last_index);
  assign frame_long = !s_tlast && (state_reg == STATE_BODY) && last_index;
  assign frame_bad_keep = !keep_ok || ((state_reg == STATE_BODY) && bad_keep_reg);
  assign frame_late = (state_reg == STATE_BODY) && late_reg;

  // Step through the frame
  always @(*) begin
    state_next = state_reg;
    index_next = index_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (handshake && !s_tlast) begin
          state_next = STATE_BODY;
          index_next = {{(`PTR_BEAT_W - 1) {1'b0}}, 1'b1};
        end
      end
      STATE_BODY: begin
        if (handshake) begin
          if (s_tlast) begin
            state_next = STATE_IDLE;
          end else if (last_index) begin
            state_next = STATE_DISCARD;
          end else begin
            index_next = index_reg + 1'b1;
          end
        end
      end
      default: begin
        if (handshake && s_tlast) begin
          state_next = STATE_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      index_reg <= {`PTR_BEAT_W{1'b0}};
      gap_count_reg <= 3'd0;
      bad_keep_reg <= 1'b0;
      late_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      index_reg <= index_next;

      // Count the cycles to the next allowed start
      if (frame_start) begin
        gap_count_reg <= START_GAP;
      end else if (gap_count_reg != 3'd0) begin
        gap_count_reg <= gap_count_reg - 1'b1;
      end

      // Collect the tkeep and gap flags of the frame
      if (frame_start) begin
        bad_keep_reg <= !keep_ok;
        late_reg <= 1'b0;
      end else if (state_reg == STATE_BODY) begin
        if (handshake && !keep_ok) begin
          bad_keep_reg <= 1'b1;
        end
        if (!s_tvalid) begin
          late_reg <= 1'b1;
        end
      end
    end
  end

  assign s_tready = ready;
  assign idle = (state_reg == STATE_IDLE);

endmodule
