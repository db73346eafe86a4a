// =============================================================================
// fu_ram_1r1w_checker.sv
// Access rules of the one-read one-write RAM wrapper
// =============================================================================

module fu_ram_1r1w_checker #(
    parameter DEPTH         = 32,
    parameter WIDTH         = 32,
    parameter ADDRESS_WIDTH = 5
) (
    input wire                     clk,
    input wire                     write_enable,
    input wire [ADDRESS_WIDTH-1:0] write_address,
    input wire                     read_enable,
    input wire [ADDRESS_WIDTH-1:0] read_address
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  initial begin
    assert (DEPTH > 0 && WIDTH > 0)
    else $error("fu_ram_1r1w %m: DEPTH %0d and WIDTH %0d must be positive", DEPTH, WIDTH);
    assert (DEPTH <= (1 << ADDRESS_WIDTH))
    else $error("fu_ram_1r1w %m: DEPTH %0d needs more than %0d address bits", DEPTH, ADDRESS_WIDTH);
  end

  // ---------------------------------------------------------------------------
  // Access rules
  // ---------------------------------------------------------------------------
  property no_read_write_collision;
    @(posedge clk) !(write_enable && read_enable && write_address == read_address);
  endproperty

  property write_in_range;
    @(posedge clk) write_enable |-> int'(write_address) < DEPTH;
  endproperty

  property read_in_range;
    @(posedge clk) read_enable |-> int'(read_address) < DEPTH;
  endproperty

  assert_no_read_write_collision :
  assert property (no_read_write_collision)
  else $error("fu_ram_1r1w %m: read and write of address %0d in one cycle", read_address);

  assert_write_in_range :
  assert property (write_in_range)
  else $error("fu_ram_1r1w %m: write address %0d beyond DEPTH %0d", write_address, DEPTH);

  assert_read_in_range :
  assert property (read_in_range)
  else $error("fu_ram_1r1w %m: read address %0d beyond DEPTH %0d", read_address, DEPTH);

endmodule
