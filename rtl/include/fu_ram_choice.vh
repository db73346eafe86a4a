// =============================================================================
// fu_ram_choice.vh
// Macro selection shared by the RAM wrappers
// =============================================================================
// Included inside a wrapper after its macro_depth, macro_width and
// macro_footprint functions and its MACRO_ADVANTAGE and MACRO_COUNT values.
// Areas are in units of 0.01 um2 and macro sizes in units of 10 nm. A macro
// footprint is its LEF size plus the 2 um placement halo of the layout flow on
// every side. The flop figure is the area per bit of a 64x10 array as
// syn/synth.sh maps it to ASAP7 cells.

localparam FLOP_BIT_AREA = 76;
localparam FLOP_MAXIMUM_BITS = 4096;
localparam MACRO_HALO = 200;
localparam LARGEST_COST = 32'h7fff_ffff;

function integer ceiling_log2;
  input integer value;
  integer remainder;
  begin
    ceiling_log2 = 0;
    for (remainder = value - 1; remainder > 0; remainder = remainder / 2) begin
      ceiling_log2 = ceiling_log2 + 1;
    end
  end
endfunction

// Arrays over the synthesis limit always take the cheapest tiling. Below it a
// tiling must beat the flop area divided by MACRO_ADVANTAGE.
function integer macro_choice;
  input integer depth;
  input integer width;
  integer index;
  integer tiles;
  integer cost;
  integer best_cost;
  begin
    macro_choice = 0;
    if (depth * width > FLOP_MAXIMUM_BITS) best_cost = LARGEST_COST;
    else best_cost = depth * width * FLOP_BIT_AREA / MACRO_ADVANTAGE + 1;
    for (index = 1; index <= MACRO_COUNT; index = index + 1) begin
      tiles = ((depth + macro_depth(index) - 1) / macro_depth(index)) *
          ((width + macro_width(index) - 1) / macro_width(index));
      cost = tiles * macro_footprint(index) + width * FLOP_BIT_AREA;
      if (cost < best_cost) begin
        best_cost    = cost;
        macro_choice = index;
      end
    end
  end
endfunction
