// =============================================================================
// fu_sort_block.v
// Folded bitonic sorter for one block of sixteen keys
// =============================================================================

module fu_sort_block #(
    parameter KEY_WIDTH = 23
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

  localparam BLOCK_SIZE = 16;
  localparam BLOCK_LOG = 4;
  localparam PAIRS = BLOCK_SIZE / 2;
  localparam STAGE_WIDTH = 4;
  localparam BLOCK_BUS_WIDTH = BLOCK_SIZE * KEY_WIDTH;

  // ---------------------------------------------------------------------------
  // Stage decode
  // ---------------------------------------------------------------------------
  // Stage s merges runs of 2^merge_log keys at partner distance 2^distance_log,
  // in the order (1,0) (2,1) (2,0) (3,2) (3,1) (3,0) (4,3) (4,2) (4,1) (4,0).
  reg [2:0] merge_log;
  reg [1:0] distance_log;

  always @(*) begin
    case (block_stage)
      4'd0: begin
        merge_log    = 3'd1;
        distance_log = 2'd0;
      end
      4'd1: begin
        merge_log    = 3'd2;
        distance_log = 2'd1;
      end
      4'd2: begin
        merge_log    = 3'd2;
        distance_log = 2'd0;
      end
      4'd3: begin
        merge_log    = 3'd3;
        distance_log = 2'd2;
      end
      4'd4: begin
        merge_log    = 3'd3;
        distance_log = 2'd1;
      end
      4'd5: begin
        merge_log    = 3'd3;
        distance_log = 2'd0;
      end
      4'd6: begin
        merge_log    = 3'd4;
        distance_log = 2'd3;
      end
      4'd7: begin
        merge_log    = 3'd4;
        distance_log = 2'd2;
      end
      4'd8: begin
        merge_log    = 3'd4;
        distance_log = 2'd1;
      end
      default: begin
        merge_log    = 3'd4;
        distance_log = 2'd0;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Key registers
  // ---------------------------------------------------------------------------
  reg  [KEY_WIDTH-1:0] key_q        [0:BLOCK_SIZE-1];
  wire [KEY_WIDTH-1:0] sorted_key   [0:BLOCK_SIZE-1];

  // ---------------------------------------------------------------------------
  // Compare-exchange column
  // ---------------------------------------------------------------------------
  // Eight comparators serve every stage. Pair p at distance 2^d joins the key
  // whose index is p with a zero inserted at bit d and its partner with a one.
  wire [KEY_WIDTH-1:0] pair_low_key [     0:PAIRS-1];
  wire [KEY_WIDTH-1:0] pair_high_key[     0:PAIRS-1];

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam LOW0 = ((pair >> 0) << 1) | (pair & 0);
      localparam LOW1 = ((pair >> 1) << 2) | (pair & 1);
      localparam LOW2 = ((pair >> 2) << 3) | (pair & 3);
      localparam LOW3 = ((pair >> 3) << 4) | (pair & 7);

      reg [KEY_WIDTH-1:0] first_key;
      reg [KEY_WIDTH-1:0] second_key;
      reg [BLOCK_LOG-1:0] low_index;

      always @(*) begin
        case (distance_log)
          2'd0: begin
            first_key  = key_q[LOW0];
            second_key = key_q[LOW0+1];
            low_index  = LOW0[BLOCK_LOG-1:0];
          end
          2'd1: begin
            first_key  = key_q[LOW1];
            second_key = key_q[LOW1+2];
            low_index  = LOW1[BLOCK_LOG-1:0];
          end
          2'd2: begin
            first_key  = key_q[LOW2];
            second_key = key_q[LOW2+4];
            low_index  = LOW2[BLOCK_LOG-1:0];
          end
          default: begin
            first_key  = key_q[LOW3];
            second_key = key_q[LOW3+8];
            low_index  = LOW3[BLOCK_LOG-1:0];
          end
        endcase
      end

      // Runs with a one at bit merge_log of their index are built ascending,
      // so that each pair of runs forms a bitonic sequence.
      wire first_greater = first_key > second_key;
      wire descending = (merge_log == 3'd4) | ~low_index[merge_log[1:0]];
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
      localparam PAIR0 = ((position >> 1) << 0) | (position & 0);
      localparam PAIR1 = ((position >> 2) << 1) | (position & 1);
      localparam PAIR2 = ((position >> 3) << 2) | (position & 3);
      localparam PAIR3 = (position & 7);
      localparam [0:0] HIGH0 = ((position >> 0) & 1) != 0;
      localparam [0:0] HIGH1 = ((position >> 1) & 1) != 0;
      localparam [0:0] HIGH2 = ((position >> 2) & 1) != 0;
      localparam [0:0] HIGH3 = ((position >> 3) & 1) != 0;

      reg [KEY_WIDTH-1:0] stage_key;

      always @(*) begin
        case (distance_log)
          2'd0:    stage_key = HIGH0 ? pair_high_key[PAIR0] : pair_low_key[PAIR0];
          2'd1:    stage_key = HIGH1 ? pair_high_key[PAIR1] : pair_low_key[PAIR1];
          2'd2:    stage_key = HIGH2 ? pair_high_key[PAIR2] : pair_low_key[PAIR2];
          default: stage_key = HIGH3 ? pair_high_key[PAIR3] : pair_low_key[PAIR3];
        endcase
      end

      assign sorted_key[position] = stage_key;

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
