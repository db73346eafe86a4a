// =============================================================================
// fu_asap7_sram_model.v
// Simulation model of an ASAP7 single-port fakeram macro
// =============================================================================
// Behavioural model for simulation only. The platform ships no functional view
// of these macros, and synthesis reads their Liberty views instead.

module fu_asap7_sram_model #(
    parameter DEPTH         = 64,
    parameter WIDTH         = 20,
    parameter ADDRESS_WIDTH = 6
) (
    input  wire                     clk,
    input  wire                     ce_in,
    input  wire                     we_in,
    input  wire [ADDRESS_WIDTH-1:0] addr_in,
    input  wire [        WIDTH-1:0] wd_in,
    output reg  [        WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] model_array[0:DEPTH-1];

  // Output is unknown after any cycle that is not a read
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      model_array[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= model_array[addr_in];
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
