// =============================================================================
// fu_formal_sort_block_sva.sv
// Bitonic block properties as concurrent assertions
// =============================================================================

module fu_formal_sort_block_sva #(
    parameter KEY_WIDTH   = 23,
    parameter BLOCK_SIZE  = 16,
    parameter STAGE_WIDTH = 4
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            block_load,
    input wire                            block_sort,
    input wire [         STAGE_WIDTH-1:0] block_stage,
    input wire [BLOCK_SIZE*KEY_WIDTH-1:0] block_keys
);

  function integer size_log(input integer size);
    begin
      size_log = 0;
      while ((1 << size_log) < size) begin
        size_log = size_log + 1;
      end
    end
  endfunction

  localparam BLOCK_LOG = size_log(BLOCK_SIZE);
  localparam LAST_STAGE = BLOCK_LOG * (BLOCK_LOG + 1) / 2 - 1;

  // ---------------------------------------------------------------------------
  // Reference compare-exchange stage
  // ---------------------------------------------------------------------------
  // Stage s merges runs of 2^m keys at distance 2^d, in the order (1,0) (2,1)
  // (2,0) (3,2) and so on. A pair sorts descending in the last merge or when
  // bit m of its lower index is clear.
  function automatic [BLOCK_SIZE*KEY_WIDTH-1:0] stage_reference(
      input [BLOCK_SIZE*KEY_WIDTH-1:0] keys, input [STAGE_WIDTH-1:0] stage);
    integer stage_number;
    integer first;
    integer merge_log;
    integer distance_log;
    integer low;
    integer high;
    reg [KEY_WIDTH-1:0] low_key;
    reg [KEY_WIDTH-1:0] high_key;
    reg descending;
    begin
      stage_number = (stage > LAST_STAGE) ? LAST_STAGE : stage;
      merge_log = 1;
      first = 0;
      while (first + merge_log <= stage_number) begin
        first = first + merge_log;
        merge_log = merge_log + 1;
      end
      distance_log = merge_log - 1 - (stage_number - first);
      stage_reference = keys;
      for (low = 0; low < BLOCK_SIZE; low = low + 1) begin
        if (((low >> distance_log) & 1) == 0) begin
          high       = low + (1 << distance_log);
          low_key    = keys[low*KEY_WIDTH+:KEY_WIDTH];
          high_key   = keys[high*KEY_WIDTH+:KEY_WIDTH];
          descending = (merge_log == BLOCK_LOG) || (((low >> merge_log) & 1) == 0);
          if ((low_key < high_key) == descending) begin
            stage_reference[low*KEY_WIDTH+:KEY_WIDTH]  = high_key;
            stage_reference[high*KEY_WIDTH+:KEY_WIDTH] = low_key;
          end
        end
      end
    end
  endfunction

  function automatic ordered(input [BLOCK_SIZE*KEY_WIDTH-1:0] keys);
    integer position;
    begin
      ordered = 1'b1;
      for (position = 0; position + 1 < BLOCK_SIZE; position = position + 1) begin
        if (keys[position*KEY_WIDTH+:KEY_WIDTH] < keys[(position+1)*KEY_WIDTH+:KEY_WIDTH]) begin
          ordered = 1'b0;
        end
      end
    end
  endfunction

  function automatic permutation(input [BLOCK_SIZE*KEY_WIDTH-1:0] first,
                                 input [BLOCK_SIZE*KEY_WIDTH-1:0] second);
    integer position;
    integer other;
    integer first_count;
    integer second_count;
    begin
      permutation = 1'b1;
      for (position = 0; position < BLOCK_SIZE; position = position + 1) begin
        first_count  = 0;
        second_count = 0;
        for (other = 0; other < BLOCK_SIZE; other = other + 1) begin
          if (first[other*KEY_WIDTH+:KEY_WIDTH] == first[position*KEY_WIDTH+:KEY_WIDTH]) begin
            first_count = first_count + 1;
          end
          if (second[other*KEY_WIDTH+:KEY_WIDTH] == first[position*KEY_WIDTH+:KEY_WIDTH]) begin
            second_count = second_count + 1;
          end
        end
        if (first_count != second_count) begin
          permutation = 1'b0;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage program and results
  // ---------------------------------------------------------------------------
  wire sorting = block_sort && !block_load;

  a_stages_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) sorting && block_stage != 0 |-> $past(
      sorting
  ) && $past(
      block_stage
  ) + 1'b1 == block_stage);

  a_stage_compare_exchange :
  assert property (@(posedge clk) disable iff (!rst_n) sorting |=> block_keys == stage_reference(
      $past(block_keys), $past(block_stage)
  ));

  a_stage_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) sorting |=> permutation(
      $past(block_keys), block_keys
  ));

  a_ordered_after_last_stage :
  assert property (@(posedge clk) disable iff (!rst_n) sorting && block_stage == LAST_STAGE |=> ordered(
      block_keys
  ));

endmodule

// The block has no reset, so the checkers sit in fu_sort, whose reset also
// clears the phase counters that drive the block.
bind fu_sort fu_formal_sort_block_sva #(
    .KEY_WIDTH  (KEY_WIDTH),
    .BLOCK_SIZE (BLOCK_SIZE),
    .STAGE_WIDTH(STAGE_WIDTH)
) u_charged_formal_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .block_load (charged_load),
    .block_sort (charged_sort0 | charged_sort1),
    .block_stage(charged_stage_phase[STAGE_WIDTH-1:0]),
    .block_keys (charged_work_keys)
);

bind fu_sort fu_formal_sort_block_sva #(
    .KEY_WIDTH  (KEY_WIDTH),
    .BLOCK_SIZE (BLOCK_SIZE),
    .STAGE_WIDTH(STAGE_WIDTH)
) u_neutral_formal_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .block_load (1'b0),
    .block_sort (neutral_sort0 | neutral_sort1),
    .block_stage(neutral_stage_phase[STAGE_WIDTH-1:0]),
    .block_keys (neutral_work_keys)
);
