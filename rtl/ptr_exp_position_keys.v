// Position key words

`include "ptr_defs.vh"

module ptr_exp_position_keys #(
    parameter ALL_WAYS = 8,
    parameter WAY_WORDS = 7,
    parameter KEY_MATCH_W = 30,
    parameter STEP_W = 3,
    // Derived from the way shape and never overridden
    parameter WAY_CODE_W = WAY_WORDS * `PTR_CODE_W,
    parameter DATA_CODE_W = (WAY_WORDS - 1) * `PTR_CODE_W
) (
    input wire clk,
    // Both sets as read, in the read-data cycle
    input wire [ALL_WAYS*WAY_CODE_W-1:0] ram_rdata,
    input wire keyed,
    input wire [KEY_MATCH_W-1:0] lookup_key,
    input wire [STEP_W-1:0] step,
    // Key results and the data way, in the cycle after
    output reg [ALL_WAYS-1:0] key_match,
    output reg [ALL_WAYS-1:0] key_occupied,
    output reg [ALL_WAYS-1:0] key_unknown,
    output reg [ALL_WAYS-1:0] key_bad,
    output reg [ALL_WAYS-1:0] key_single,
    output reg [ALL_WAYS-1:0] data_select,
    output reg data_marked,
    output reg [`PTR_WORD_W-1:0] data_key,
    output reg [DATA_CODE_W-1:0] data_code
);

  localparam KEY_W = `PTR_WORD_W;
  localparam CHECK_W = `PTR_CODE_W - `PTR_WORD_W;
  localparam KEY_VALID_BIT = 31;
  localparam KEY_UNKNOWN_BIT = 30;
  localparam [CHECK_W-1:0] POISON_SYNDROME = {CHECK_W{1'b1}};

  wire [ALL_WAYS*KEY_W-1:0] read_keys;
  wire [ALL_WAYS-1:0] read_match;
  wire [ALL_WAYS-1:0] read_occupied;
  wire [ALL_WAYS-1:0] read_unknown;
  wire [ALL_WAYS-1:0] read_bad;
  wire [ALL_WAYS-1:0] read_marked;
  wire [ALL_WAYS-1:0] read_single;
  wire [ALL_WAYS-1:0] read_select;

  genvar way;

  // Decode, sort and match every key word
  // Stored poison has every check bit inverted. A marker also holds the
  // unknown bit, so it never matches, and an uncorrectable key word may be
  // any key.
  generate
    for (way = 0; way < ALL_WAYS; way = way + 1) begin : g_way
      localparam BASE = way * WAY_CODE_W;
      localparam [STEP_W-1:0] STEP = way;

      wire [KEY_W-1:0] key;
      wire double_error;

      // Only the check bits of the recoded key word are used.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`PTR_CODE_W-1:0] recode;
      /* verilator lint_on UNUSEDSIGNAL */

      ptr_secded_dec u_dec (
          .code(ram_rdata[BASE+:`PTR_CODE_W]),
          .data(key),
          .single_error(read_single[way]),
          .double_error(double_error)
      );

      ptr_secded_enc u_recode (
          .data(ram_rdata[BASE+:KEY_W]),
          .code(recode)
      );

      assign read_keys[way*KEY_W+:KEY_W] = key;
      assign read_marked[way] = (recode[`PTR_CODE_W-1:KEY_W] ^ ram_rdata[BASE+KEY_W+:CHECK_W]) == POISON_SYNDROME;
      assign read_bad[way] = double_error && !read_marked[way];
      assign read_unknown[way] = read_bad[way] || (read_marked[way] && key[KEY_UNKNOWN_BIT]);
      assign read_occupied[way] = key[KEY_VALID_BIT] || read_marked[way] || read_bad[way];
      assign read_match[way] = keyed && !read_unknown[way] && key[KEY_VALID_BIT] &&
          (key[KEY_MATCH_W-1:0] == lookup_key);
      assign read_select[way] = keyed ? read_match[way] : (step == STEP);
    end
  endgenerate

  // Select the data way as read
  reg [DATA_CODE_W-1:0] select_code;
  reg [KEY_W-1:0] select_key;
  reg select_marked;
  integer select_index;

  always @(*) begin
    select_code = {DATA_CODE_W{1'b0}};
    select_key = {KEY_W{1'b0}};
    select_marked = 1'b0;
    for (select_index = 0; select_index < ALL_WAYS; select_index = select_index + 1) begin
      if (read_select[select_index]) begin
        select_code = select_code | ram_rdata[select_index*WAY_CODE_W+`PTR_CODE_W+:DATA_CODE_W];
        select_key = select_key | read_keys[select_index*KEY_W+:KEY_W];
        select_marked = select_marked | read_marked[select_index];
      end
    end
  end

  // Register the results in every cycle
  // Only the merge reads them.
  always @(posedge clk) begin
    key_match <= read_match;
    key_occupied <= read_occupied;
    key_unknown <= read_unknown;
    key_bad <= read_bad;
    key_single <= read_single;
    data_select <= read_select;
    data_marked <= select_marked;
    data_key <= select_key;
    data_code <= select_code;
  end

endmodule
