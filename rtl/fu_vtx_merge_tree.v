// =============================================================================
// fu_vtx_merge_tree.v
// Carry-save adder tree over the partial bins
// =============================================================================

module fu_vtx_merge_tree #(
    parameter INPUTS       = 18,
    parameter INPUT_WIDTH  = 12,
    parameter OUTPUT_WIDTH = 17,
    parameter LATENCY      = 4
) (
    clk,
    tree_addends,
    tree_sum
);

  // Every vector is ROOT_WIDTH bits wide and the carries out of its top bit
  // are dropped. The sum of all inputs fits ROOT_WIDTH bits, so the result
  // modulo 2^ROOT_WIDTH is exact.
  localparam ROOT_WIDTH = INPUT_WIDTH + $clog2(INPUTS);

  // Vectors left after the given number of compressor levels
  function integer vector_count;
    input integer levels;
    integer level;
    begin
      vector_count = INPUTS;
      for (level = 0; level < levels; level = level + 1) begin
        if (vector_count > 2) begin
          vector_count = 2 * (vector_count / 3) + vector_count % 3;
        end
      end
    end
  endfunction

  // Compressor levels that bring the given number of vectors down to two
  function integer level_count;
    input integer vectors;
    integer count;
    integer level;
    begin
      count = vectors;
      level_count = 0;
      for (level = 0; level < vectors; level = level + 1) begin
        if (count > 2) begin
          count = 2 * (count / 3) + count % 3;
          level_count = level_count + 1;
        end
      end
    end
  endfunction

  localparam LEVELS = level_count(INPUTS);
  localparam ROOT_VECTORS = vector_count(LEVELS);

  input wire clk;
  input wire [INPUTS*INPUT_WIDTH-1:0] tree_addends;
  output wire [OUTPUT_WIDTH-1:0] tree_sum;

  // ---------------------------------------------------------------------------
  // Compressor levels
  // ---------------------------------------------------------------------------
  // A level takes the vectors in threes through 3:2 compressors and passes
  // the one or two vectors left over to the next level.
  genvar level;
  genvar vector;
  genvar pad;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam VECTORS = vector_count(level);
      wire [VECTORS*ROOT_WIDTH-1:0] level_vectors;

      if (level == 0) begin : g_inputs
        for (vector = 0; vector < INPUTS; vector = vector + 1) begin : g_extend
          if (ROOT_WIDTH > INPUT_WIDTH) begin : g_wide
            assign level_vectors[vector*ROOT_WIDTH+:ROOT_WIDTH] = {
              {(ROOT_WIDTH - INPUT_WIDTH) {1'b0}}, tree_addends[vector*INPUT_WIDTH+:INPUT_WIDTH]
            };
          end else begin : g_same
            assign level_vectors[vector*ROOT_WIDTH+:ROOT_WIDTH] =
                tree_addends[vector*INPUT_WIDTH+:INPUT_WIDTH];
          end
        end
      end else begin : g_compress
        localparam PREVIOUS = vector_count(level - 1);
        localparam COMPRESSORS = PREVIOUS / 3;
        localparam PASSED = PREVIOUS % 3;

        for (vector = 0; vector < COMPRESSORS; vector = vector + 1) begin : g_compressor
          localparam FIRST = 3 * vector;
          wire [ROOT_WIDTH-1:0] first = g_level[level-1].level_vectors[FIRST*ROOT_WIDTH+:ROOT_WIDTH];
          wire [ROOT_WIDTH-1:0] second = g_level[level-1].level_vectors[(FIRST+1)*ROOT_WIDTH+:ROOT_WIDTH];
          wire [ROOT_WIDTH-1:0] third = g_level[level-1].level_vectors[(FIRST+2)*ROOT_WIDTH+:ROOT_WIDTH];
          wire [ROOT_WIDTH-2:0] carry = (first[ROOT_WIDTH-2:0] & second[ROOT_WIDTH-2:0])
                                      | (first[ROOT_WIDTH-2:0] & third[ROOT_WIDTH-2:0])
                                      | (second[ROOT_WIDTH-2:0] & third[ROOT_WIDTH-2:0]);

          assign level_vectors[(2*vector)*ROOT_WIDTH+:ROOT_WIDTH]   = first ^ second ^ third;
          assign level_vectors[(2*vector+1)*ROOT_WIDTH+:ROOT_WIDTH] = {carry, 1'b0};
        end

        for (vector = 0; vector < PASSED; vector = vector + 1) begin : g_pass
          assign level_vectors[(2*COMPRESSORS+vector)*ROOT_WIDTH+:ROOT_WIDTH] =
              g_level[level-1].level_vectors[(3*COMPRESSORS+vector)*ROOT_WIDTH+:ROOT_WIDTH];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Carry-propagate adder
  // ---------------------------------------------------------------------------
  wire [ROOT_WIDTH-1:0] root_sum;

  generate
    if (ROOT_VECTORS == 2) begin : g_add
      wire [ROOT_WIDTH-1:0] augend = g_level[LEVELS].level_vectors[ROOT_WIDTH-1:0];
      wire [ROOT_WIDTH-1:0] addend = g_level[LEVELS].level_vectors[2*ROOT_WIDTH-1:ROOT_WIDTH];
      wire [ROOT_WIDTH-1:0] carry;

      assign carry[0] = 1'b0;
      for (vector = 1; vector < ROOT_WIDTH; vector = vector + 1) begin : g_carry
        assign carry[vector] = (augend[vector-1] & addend[vector-1])
                             | (augend[vector-1] & carry[vector-1])
                             | (addend[vector-1] & carry[vector-1]);
      end
      assign root_sum = augend ^ addend ^ carry;
    end else begin : g_single
      assign root_sum = g_level[LEVELS].level_vectors;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------
  // The whole tree settles in the cycle of the read data, and LATENCY
  // registers on the root sum give the group cycle.
  generate
    for (pad = 0; pad <= LATENCY; pad = pad + 1) begin : g_pad
      wire [ROOT_WIDTH-1:0] pad_sum;

      if (pad == 0) begin : g_root
        assign pad_sum = root_sum;
      end else begin : g_delay
        reg [ROOT_WIDTH-1:0] pad_sum_q;

        always @(posedge clk) begin
          pad_sum_q <= g_pad[pad-1].pad_sum;
        end

        assign pad_sum = pad_sum_q;
      end
    end

    if (OUTPUT_WIDTH > ROOT_WIDTH) begin : g_extend
      assign tree_sum = {{(OUTPUT_WIDTH - ROOT_WIDTH) {1'b0}}, g_pad[LATENCY].pad_sum};
    end else begin : g_exact
      assign tree_sum = g_pad[LATENCY].pad_sum;
    end
  endgenerate

endmodule
