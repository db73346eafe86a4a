// =============================================================================
// fu_sort_block.v
// Folded bitonic sorter for one block of keys
// =============================================================================

module fu_sort_block #(
    parameter KEY_WIDTH  = 23,
    parameter BLOCK_SIZE = 16
) (
    input wire clk,

    input wire                       block_shift,
    input wire [      KEY_WIDTH-1:0] block_shift_key,
    input wire                       block_load,
    input wire [BLOCK_BUS_WIDTH-1:0] block_load_keys,
    input wire                       block_sort,
    input wire [    STAGE_WIDTH-1:0] block_stage,

    output wire [BLOCK_BUS_WIDTH-1:0] block_keys
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Bits that hold every value up to and including the argument, at least one
  function integer value_width;
    input integer value;
    begin
      value_width = 1;
      while ((1 << value_width) <= value) begin
        value_width = value_width + 1;
      end
    end
  endfunction

  function integer size_log;
    input integer size;
    begin
      size_log = 0;
      while ((1 << size_log) < size) begin
        size_log = size_log + 1;
      end
    end
  endfunction

  localparam BLOCK_LOG = size_log(BLOCK_SIZE);
  localparam PAIRS = BLOCK_SIZE / 2;
  localparam SORT_STAGES = BLOCK_LOG * (BLOCK_LOG + 1) / 2;
  localparam STAGE_WIDTH = value_width(SORT_STAGES - 1);
  localparam STAGE_CODES = 1 << STAGE_WIDTH;
  localparam MERGE_WIDTH = value_width(BLOCK_LOG);
  localparam DISTANCE_WIDTH = value_width(BLOCK_LOG - 1);
  localparam BLOCK_BUS_WIDTH = BLOCK_SIZE * KEY_WIDTH;

  // ---------------------------------------------------------------------------
  // Stage decode
  // ---------------------------------------------------------------------------
  // Stage s merges runs of 2^merge_log keys at partner distance 2^distance_log,
  // in the order (1,0) (2,1) (2,0) (3,2) (3,1) (3,0) and so on up to
  // (BLOCK_LOG,0). Codes past the last stage repeat it.
  function [STAGE_CODES*(MERGE_WIDTH+DISTANCE_WIDTH)-1:0] stage_table;
    /* verilator lint_off UNUSEDSIGNAL */
    input integer unused;
    integer code;
    integer stage;
    integer merge;
    integer first;
    integer distance;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      stage_table = {STAGE_CODES * (MERGE_WIDTH + DISTANCE_WIDTH) {1'b0}};
      for (code = 0; code < STAGE_CODES; code = code + 1) begin
        stage = (code < SORT_STAGES) ? code : SORT_STAGES - 1;
        merge = 1;
        first = 0;
        while (first + merge <= stage) begin
          first = first + merge;
          merge = merge + 1;
        end
        distance = merge - 1 - (stage - first);
        stage_table[code*(MERGE_WIDTH+DISTANCE_WIDTH)+:MERGE_WIDTH+DISTANCE_WIDTH] = {
          merge[MERGE_WIDTH-1:0], distance[DISTANCE_WIDTH-1:0]
        };
      end
    end
  endfunction

  localparam [STAGE_CODES*(MERGE_WIDTH+DISTANCE_WIDTH)-1:0] STAGE_TABLE = stage_table(0);

  wire [MERGE_WIDTH+DISTANCE_WIDTH-1:0] stage_entry = STAGE_TABLE[
      block_stage*(MERGE_WIDTH+DISTANCE_WIDTH)+:MERGE_WIDTH+DISTANCE_WIDTH];
  wire [MERGE_WIDTH-1:0] merge_log = stage_entry[DISTANCE_WIDTH+:MERGE_WIDTH];
  wire [DISTANCE_WIDTH-1:0] distance_log = stage_entry[DISTANCE_WIDTH-1:0];

  // ---------------------------------------------------------------------------
  // Key registers
  // ---------------------------------------------------------------------------
  reg [KEY_WIDTH-1:0] key_q[0:BLOCK_SIZE-1];
  wire [KEY_WIDTH-1:0] sorted_key[0:BLOCK_SIZE-1];

  // ---------------------------------------------------------------------------
  // Compare-exchange column
  // ---------------------------------------------------------------------------
  // BLOCK_SIZE / 2 comparators serve every stage. Pair p at distance 2^d joins
  // the key whose index is p with a zero inserted at bit d and its partner
  // with a one.
  wire [KEY_WIDTH-1:0] pair_low_key[0:PAIRS-1];
  wire [KEY_WIDTH-1:0] pair_high_key[0:PAIRS-1];

  genvar pair;
  genvar distance;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      wire [KEY_WIDTH-1:0] first_option [0:BLOCK_LOG-1];
      wire [KEY_WIDTH-1:0] second_option[0:BLOCK_LOG-1];
      wire [  BLOCK_LOG:0] low_option   [0:BLOCK_LOG-1];

      for (distance = 0; distance < BLOCK_LOG; distance = distance + 1) begin : g_distance
        localparam LOW = ((pair >> distance) << (distance + 1)) | (pair & ((1 << distance) - 1));
        localparam [BLOCK_LOG:0] LOW_INDEX = LOW;

        assign first_option[distance]  = key_q[LOW];
        assign second_option[distance] = key_q[LOW+(1<<distance)];
        assign low_option[distance]    = LOW_INDEX;
      end

      wire [KEY_WIDTH-1:0] first_key = first_option[distance_log];
      wire [KEY_WIDTH-1:0] second_key = second_option[distance_log];
      wire [BLOCK_LOG:0] low_index = low_option[distance_log];

      // Runs with a one at bit merge_log of their index are built ascending,
      // so that each pair of runs forms a bitonic sequence. The top bit of
      // low_index is zero, so the last merge is descending throughout.
      wire first_greater = first_key > second_key;
      wire descending = ~low_index[merge_log];
      wire first_high = first_greater ~^ descending;

      assign pair_low_key[pair]  = first_high ? first_key : second_key;
      assign pair_high_key[pair] = first_high ? second_key : first_key;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Return path
  // ---------------------------------------------------------------------------
  genvar position;
  generate
    for (position = 0; position < BLOCK_SIZE; position = position + 1) begin : g_position
      wire [KEY_WIDTH-1:0] stage_option[0:BLOCK_LOG-1];

      for (distance = 0; distance < BLOCK_LOG; distance = distance + 1) begin : g_distance
        localparam PAIR = ((position >> (distance + 1)) << distance)
                        | (position & ((1 << distance) - 1));

        if (((position >> distance) & 1) != 0) begin : g_high
          assign stage_option[distance] = pair_high_key[PAIR];
        end else begin : g_low
          assign stage_option[distance] = pair_low_key[PAIR];
        end
      end

      assign sorted_key[position] = stage_option[distance_log];

      wire [KEY_WIDTH-1:0] shifted_key;
      if (position == BLOCK_SIZE - 1) begin : g_tail
        assign shifted_key = block_shift_key;
      end else begin : g_body
        assign shifted_key = key_q[position+1];
      end

      always @(posedge clk) begin
        if (block_load) begin
          key_q[position] <= block_load_keys[position*KEY_WIDTH+:KEY_WIDTH];
        end else if (block_sort) begin
          key_q[position] <= sorted_key[position];
        end else if (block_shift) begin
          key_q[position] <= shifted_key;
        end
      end

      assign block_keys[position*KEY_WIDTH+:KEY_WIDTH] = key_q[position];
    end
  endgenerate

endmodule
