// =============================================================================
// fu_ram_1r1w_asap7.v
// One-read one-write RAM tiled from ASAP7 register files
// =============================================================================

module fu_ram_1r1w_asap7 #(
    parameter DEPTH         = 64,
    parameter WIDTH         = 64,
    parameter ADDRESS_WIDTH = 6,
    parameter MACRO_DEPTH   = 64,
    parameter MACRO_WIDTH   = 64,
    parameter READ_HOLD     = 1
) (
    input  wire                     clk,
    input  wire                     write_enable,
    input  wire [ADDRESS_WIDTH-1:0] write_address,
    input  wire [        WIDTH-1:0] write_data,
    input  wire                     read_enable,
    input  wire [ADDRESS_WIDTH-1:0] read_address,
    output wire [        WIDTH-1:0] read_data
);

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

  localparam ROW_WIDTH = ceiling_log2(MACRO_DEPTH);
  localparam DEPTH_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam WIDTH_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam TILE_WIDTH = (DEPTH_TILES > 1) ? ceiling_log2(DEPTH_TILES) : 1;
  localparam PADDED_WIDTH = WIDTH_TILES * MACRO_WIDTH;
  localparam SPAN_WIDTH = ROW_WIDTH + TILE_WIDTH;
  localparam EXTENDED_WIDTH = (ADDRESS_WIDTH > SPAN_WIDTH) ? ADDRESS_WIDTH : SPAN_WIDTH;

  // ---------------------------------------------------------------------------
  // Address split
  // ---------------------------------------------------------------------------
  // Address bits above the span are zero for every address below DEPTH.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EXTENDED_WIDTH-1:0] ram_write_address_extended;
  wire [EXTENDED_WIDTH-1:0] ram_read_address_extended;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     ROW_WIDTH-1:0] ram_write_row;
  wire [     ROW_WIDTH-1:0] ram_read_row;
  wire [    TILE_WIDTH-1:0] ram_write_tile;
  wire [    TILE_WIDTH-1:0] ram_read_tile;
  wire [  PADDED_WIDTH-1:0] ram_write_data_padded;

  assign ram_write_address_extended[ADDRESS_WIDTH-1:0] = write_address;
  assign ram_read_address_extended[ADDRESS_WIDTH-1:0]  = read_address;
  assign ram_write_data_padded[WIDTH-1:0]              = write_data;

  generate
    if (EXTENDED_WIDTH > ADDRESS_WIDTH) begin : g_address_pad
      assign ram_write_address_extended[EXTENDED_WIDTH-1:ADDRESS_WIDTH] = {(EXTENDED_WIDTH - ADDRESS_WIDTH) {1'b0}};
      assign ram_read_address_extended[EXTENDED_WIDTH-1:ADDRESS_WIDTH]  = {(EXTENDED_WIDTH - ADDRESS_WIDTH) {1'b0}};
    end

    if (PADDED_WIDTH > WIDTH) begin : g_data_pad
      assign ram_write_data_padded[PADDED_WIDTH-1:WIDTH] = {(PADDED_WIDTH - WIDTH) {1'b0}};
    end

    if (DEPTH_TILES > 1) begin : g_tile_select
      assign ram_write_tile = ram_write_address_extended[ROW_WIDTH+:TILE_WIDTH];
      assign ram_read_tile  = ram_read_address_extended[ROW_WIDTH+:TILE_WIDTH];
    end else begin : g_single_tile
      assign ram_write_tile = 1'b0;
      assign ram_read_tile  = 1'b0;
    end
  endgenerate

  assign ram_write_row = ram_write_address_extended[ROW_WIDTH-1:0];
  assign ram_read_row  = ram_read_address_extended[ROW_WIDTH-1:0];

  // ---------------------------------------------------------------------------
  // Macro tiles
  // ---------------------------------------------------------------------------
  wire [PADDED_WIDTH-1:0] ram_tile_read_data[0:DEPTH_TILES-1];

  genvar depth_tile;
  genvar width_tile;
  generate
    for (depth_tile = 0; depth_tile < DEPTH_TILES; depth_tile = depth_tile + 1) begin : g_depth
      localparam [TILE_WIDTH-1:0] TILE_INDEX = depth_tile;

      wire ram_tile_write_enable = write_enable & (ram_write_tile == TILE_INDEX);
      wire ram_tile_read_enable = read_enable & (ram_read_tile == TILE_INDEX);

      for (width_tile = 0; width_tile < WIDTH_TILES; width_tile = width_tile + 1) begin : g_width
        if (MACRO_DEPTH == 32 && MACRO_WIDTH == 46) begin : g_regfile_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (ram_tile_read_enable),
              .raddr_in (ram_read_row),
              .rdata_out(ram_tile_read_data[depth_tile][width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (ram_tile_write_enable),
              .waddr_in (ram_write_row),
              .wdata_in (ram_write_data_padded[width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 64) begin : g_regfile_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (ram_tile_read_enable),
              .raddr_in (ram_read_row),
              .rdata_out(ram_tile_read_data[depth_tile][width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (ram_tile_write_enable),
              .waddr_in (ram_write_row),
              .wdata_in (ram_write_data_padded[width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_regfile_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (ram_tile_read_enable),
              .raddr_in (ram_read_row),
              .rdata_out(ram_tile_read_data[depth_tile][width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (ram_tile_write_enable),
              .waddr_in (ram_write_row),
              .wdata_in (ram_write_data_padded[width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read data hold
  // ---------------------------------------------------------------------------
  // The macro output is only defined in the cycle after a read. With READ_HOLD
  // the wrapper keeps its own copy. The hold flops have no reset because the
  // wrapper has no reset port and its read data is undefined until the first
  // read. A user that takes read data only in the cycle after each read sets
  // READ_HOLD to zero and saves the flops.
  reg  [  TILE_WIDTH-1:0] ram_read_tile_q;
  // Padding columns of the last width tile are never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PADDED_WIDTH-1:0] ram_read_selected;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ram_read_selected = ram_tile_read_data[ram_read_tile_q];

  always @(posedge clk) begin
    if (read_enable) begin
      ram_read_tile_q <= ram_read_tile;
    end
  end

  generate
    if (READ_HOLD != 0) begin : g_hold
      reg             ram_read_valid_q;
      reg [WIDTH-1:0] ram_read_hold_q;

      always @(posedge clk) begin
        ram_read_valid_q <= read_enable;
        if (ram_read_valid_q) begin
          ram_read_hold_q <= ram_read_selected[WIDTH-1:0];
        end
      end

      assign read_data = ram_read_valid_q ? ram_read_selected[WIDTH-1:0] : ram_read_hold_q;
    end else begin : g_direct
      assign read_data = ram_read_selected[WIDTH-1:0];
    end
  endgenerate

endmodule
