// =============================================================================
// fu_formal_sort_threshold.sv
// Wide bitonic block against its one-bit image
// =============================================================================

module fu_formal_sort_threshold #(
    parameter KEY_WIDTH   = 4,
    parameter BLOCK_SIZE  = 16,
    parameter STAGE_WIDTH = 4
) (
    input wire                            clk,
    input wire                            block_shift,
    input wire [           KEY_WIDTH-1:0] block_shift_key,
    input wire                            block_load,
    input wire [BLOCK_SIZE*KEY_WIDTH-1:0] block_load_keys,
    input wire                            block_sort,
    input wire [         STAGE_WIDTH-1:0] block_stage,
    input wire [           KEY_WIDTH-1:0] threshold
);

  // ---------------------------------------------------------------------------
  // Threshold held for the whole trace
  // ---------------------------------------------------------------------------
  reg                 first_cycle = 1'b1;
  reg [KEY_WIDTH-1:0] threshold_q;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
    threshold_q <= threshold;
  end

  always @(*) begin
    if (!first_cycle) begin
      assume (threshold == threshold_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Wide block and one-bit block under the same controls
  // ---------------------------------------------------------------------------
  reg     [BLOCK_SIZE-1:0] load_bits;
  integer                  key;

  always @(*) begin
    for (key = 0; key < BLOCK_SIZE; key = key + 1) begin
      load_bits[key] = block_load_keys[key*KEY_WIDTH+:KEY_WIDTH] >= threshold;
    end
  end

  wire [BLOCK_SIZE*KEY_WIDTH-1:0] wide_keys;
  wire [          BLOCK_SIZE-1:0] bit_keys;

  fu_sort_block #(
      .KEY_WIDTH (KEY_WIDTH),
      .BLOCK_SIZE(BLOCK_SIZE)
  ) u_wide (
      .clk            (clk),
      .block_shift    (block_shift),
      .block_shift_key(block_shift_key),
      .block_load     (block_load),
      .block_load_keys(block_load_keys),
      .block_sort     (block_sort),
      .block_stage    (block_stage),
      .block_keys     (wide_keys)
  );

  fu_sort_block #(
      .KEY_WIDTH (1),
      .BLOCK_SIZE(BLOCK_SIZE)
  ) u_bit (
      .clk            (clk),
      .block_shift    (block_shift),
      .block_shift_key(block_shift_key >= threshold),
      .block_load     (block_load),
      .block_load_keys(load_bits),
      .block_sort     (block_sort),
      .block_stage    (block_stage),
      .block_keys     (bit_keys)
  );

  // ---------------------------------------------------------------------------
  // Start from equal images
  // ---------------------------------------------------------------------------
  reg [BLOCK_SIZE-1:0] wide_bits;

  always @(*) begin
    for (key = 0; key < BLOCK_SIZE; key = key + 1) begin
      wide_bits[key] = wide_keys[key*KEY_WIDTH+:KEY_WIDTH] >= threshold;
    end
  end

  always @(*) begin
    if (first_cycle) begin
      assume (wide_bits == bit_keys);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Every step commutes with every threshold, so each stage is a data-oblivious
  // compare-exchange and the one-bit proof carries over to any key width.
  always @(*) begin
    a_threshold_image : assert (wide_bits == bit_keys);
  end

endmodule
