// =============================================================================
// fu_formal_sort_block.sv
// Formal harness for the bitonic block
// =============================================================================

module fu_formal_sort_block #(
    parameter KEY_WIDTH  = 1,
    parameter BLOCK_SIZE = 16
) (
    input wire                            clk,
    input wire                            fill_by_shift,
    input wire [           KEY_WIDTH-1:0] block_shift_key,
    input wire [BLOCK_SIZE*KEY_WIDTH-1:0] block_load_keys,
    input wire [           KEY_WIDTH-1:0] watched_key
);

  localparam BLOCK_LOG = $clog2(BLOCK_SIZE);
  localparam SORT_STAGES = BLOCK_LOG * (BLOCK_LOG + 1) / 2;
  localparam STAGE_WIDTH = (SORT_STAGES > 2) ? $clog2(SORT_STAGES) : 1;
  localparam COUNT_WIDTH = BLOCK_LOG + 1;
  localparam STEP_WIDTH = $clog2(BLOCK_SIZE + SORT_STAGES + 2) + 1;

  // ---------------------------------------------------------------------------
  // Program
  // ---------------------------------------------------------------------------
  // Step 0 loads or steps 0 to BLOCK_SIZE - 1 shift, then the stages run in
  // order, as fu_sort drives them, and the keys are checked in the step after.
  reg  [ STEP_WIDTH-1:0] step = {STEP_WIDTH{1'b0}};
  reg                    shift_fill;

  wire [ STEP_WIDTH-1:0] sort_first = shift_fill ? BLOCK_SIZE : 1;
  wire                   block_load = ~shift_fill & (step == 0);
  wire                   block_shift = shift_fill & (step < BLOCK_SIZE);
  wire                   block_sort = (step >= sort_first) & (step < sort_first + SORT_STAGES);
  wire [ STEP_WIDTH-1:0] stage_step = step - sort_first;
  wire [STAGE_WIDTH-1:0] block_stage = stage_step[STAGE_WIDTH-1:0];
  wire                   check_step = (step == sort_first + SORT_STAGES);

  always @(posedge clk) begin
    if (step != {STEP_WIDTH{1'b1}}) begin
      step <= step + 1'b1;
    end
  end

  always @(*) begin
    if (step == 0) begin
      assume (shift_fill == fill_by_shift);
    end
  end

  always @(posedge clk) begin
    if (step == 0) begin
      shift_fill <= fill_by_shift;
    end
  end

  wire [BLOCK_SIZE*KEY_WIDTH-1:0] block_keys;

  fu_sort_block #(
      .KEY_WIDTH (KEY_WIDTH),
      .BLOCK_SIZE(BLOCK_SIZE)
  ) u_block (
      .clk            (clk),
      .block_shift    (block_shift),
      .block_shift_key(block_shift_key),
      .block_load     (block_load),
      .block_load_keys(block_load_keys),
      .block_sort     (block_sort),
      .block_stage    (block_stage),
      .block_keys     (block_keys)
  );

  // ---------------------------------------------------------------------------
  // Count of the watched key in and out
  // ---------------------------------------------------------------------------
  // watched_key is held constant, so one proof covers every key value.
  reg [KEY_WIDTH-1:0] watched_q;

  always @(posedge clk) begin
    watched_q <= watched_key;
  end

  always @(*) begin
    if (step != 0) begin
      assume (watched_key == watched_q);
    end
  end

  integer                   key;
  reg     [COUNT_WIDTH-1:0] load_matches;
  reg     [COUNT_WIDTH-1:0] held_matches;
  reg                       held_ordered;

  always @(*) begin
    load_matches = {COUNT_WIDTH{1'b0}};
    held_matches = {COUNT_WIDTH{1'b0}};
    held_ordered = 1'b1;
    for (key = 0; key < BLOCK_SIZE; key = key + 1) begin
      load_matches = load_matches + (block_load_keys[key*KEY_WIDTH+:KEY_WIDTH] == watched_key);
      held_matches = held_matches + (block_keys[key*KEY_WIDTH+:KEY_WIDTH] == watched_key);
    end
    for (key = 0; key + 1 < BLOCK_SIZE; key = key + 1) begin
      if (block_keys[key*KEY_WIDTH+:KEY_WIDTH] < block_keys[(key+1)*KEY_WIDTH+:KEY_WIDTH]) begin
        held_ordered = 1'b0;
      end
    end
  end

  reg [COUNT_WIDTH-1:0] input_matches;

  always @(posedge clk) begin
    if (block_load) begin
      input_matches <= load_matches;
    end else if (block_shift) begin
      input_matches <= ((step == 0) ? {COUNT_WIDTH{1'b0}} : input_matches)
                     + (block_shift_key == watched_key);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (check_step) begin
      a_ordered : assert (held_ordered);
      a_permutation : assert (held_matches == input_matches);
    end
  end

endmodule
