// =============================================================================
// fu_asap7_regfile_model.v
// Simulation model of an ASAP7 fakeregfile macro
// =============================================================================
// Behavioural model for simulation only. The platform ships no functional view
// of these macros, and synthesis reads their Liberty views instead.

module fu_asap7_regfile_model #(
    parameter DEPTH         = 32,
    parameter WIDTH         = 46,
    parameter ADDRESS_WIDTH = 5
) (
    input  wire                     rclk,
    input  wire                     ren_in,
    input  wire [ADDRESS_WIDTH-1:0] raddr_in,
    output reg  [        WIDTH-1:0] rdata_out,
    input  wire                     wclk,
    input  wire                     wen_in,
    input  wire [ADDRESS_WIDTH-1:0] waddr_in,
    input  wire [        WIDTH-1:0] wdata_in,
    input  wire [        WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] model_array[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      model_array[waddr_in] <= (wdata_in & wmask_in) | (model_array[waddr_in] & ~wmask_in);
    end
  end

  // Output is unknown after a cycle without a read, and after a read of the
  // address written in the same cycle. The collision test assumes that rclk
  // and wclk are one clock, as the RAM wrapper connects them.
  always @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= model_array[raddr_in];
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
