// =============================================================================
// fu_ram_1p_asap7.v
// Single-port RAM tiled from ASAP7 SRAM macros
// =============================================================================

module fu_ram_1p_asap7 #(
    parameter DEPTH         = 256,
    parameter WIDTH         = 32,
    parameter ADDRESS_WIDTH = 8,
    parameter MACRO_DEPTH   = 256,
    parameter MACRO_WIDTH   = 32
) (
    input  wire                     clk,
    input  wire                     enable,
    input  wire                     write_enable,
    input  wire [ADDRESS_WIDTH-1:0] address,
    input  wire [        WIDTH-1:0] write_data,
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
  wire [EXTENDED_WIDTH-1:0] ram_address_extended;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     ROW_WIDTH-1:0] ram_row;
  wire [    TILE_WIDTH-1:0] ram_tile;
  wire [  PADDED_WIDTH-1:0] ram_write_data_padded;

  assign ram_address_extended[ADDRESS_WIDTH-1:0] = address;
  assign ram_write_data_padded[WIDTH-1:0]        = write_data;

  generate
    if (EXTENDED_WIDTH > ADDRESS_WIDTH) begin : g_address_pad
      assign ram_address_extended[EXTENDED_WIDTH-1:ADDRESS_WIDTH] = {(EXTENDED_WIDTH - ADDRESS_WIDTH) {1'b0}};
    end

    if (PADDED_WIDTH > WIDTH) begin : g_data_pad
      assign ram_write_data_padded[PADDED_WIDTH-1:WIDTH] = {(PADDED_WIDTH - WIDTH) {1'b0}};
    end

    if (DEPTH_TILES > 1) begin : g_tile_select
      assign ram_tile = ram_address_extended[ROW_WIDTH+:TILE_WIDTH];
    end else begin : g_single_tile
      assign ram_tile = 1'b0;
    end
  endgenerate

  assign ram_row = ram_address_extended[ROW_WIDTH-1:0];

  // ---------------------------------------------------------------------------
  // Macro tiles
  // ---------------------------------------------------------------------------
  wire [PADDED_WIDTH-1:0] ram_tile_read_data[0:DEPTH_TILES-1];

  genvar depth_tile;
  genvar width_tile;
  generate
    for (depth_tile = 0; depth_tile < DEPTH_TILES; depth_tile = depth_tile + 1) begin : g_depth
      localparam [TILE_WIDTH-1:0] TILE_INDEX = depth_tile;

      wire ram_tile_enable = enable & (ram_tile == TILE_INDEX);

      for (width_tile = 0; width_tile < WIDTH_TILES; width_tile = width_tile + 1) begin : g_width
        if (MACRO_DEPTH == 32 && MACRO_WIDTH == 46) begin : g_fakeram_32x46
          fakeram_32x46 u_macro (
              .clk    (clk),
              .ce_in  (ram_tile_enable),
              .we_in  (write_enable),
              .addr_in(ram_row),
              .wd_in  (ram_write_data_padded[width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (ram_tile_read_data[depth_tile][width_tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 20) begin : g_fakeram_64x20
          fakeram_64x20 u_macro (
              .clk    (clk),
              .ce_in  (ram_tile_enable),
              .we_in  (write_enable),
              .addr_in(ram_row),
              .wd_in  (ram_write_data_padded[width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (ram_tile_read_data[depth_tile][width_tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 22) begin : g_fakeram_64x22
          fakeram_64x22 u_macro (
              .clk    (clk),
              .ce_in  (ram_tile_enable),
              .we_in  (write_enable),
              .addr_in(ram_row),
              .wd_in  (ram_write_data_padded[width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (ram_tile_read_data[depth_tile][width_tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 21) begin : g_fakeram7_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (ram_tile_enable),
              .we_in  (write_enable),
              .addr_in(ram_row),
              .wd_in  (ram_write_data_padded[width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (ram_tile_read_data[depth_tile][width_tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 25) begin : g_fakeram7_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (ram_tile_enable),
              .we_in  (write_enable),
              .addr_in(ram_row),
              .wd_in  (ram_write_data_padded[width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (ram_tile_read_data[depth_tile][width_tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 28) begin : g_fakeram7_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (ram_tile_enable),
              .we_in  (write_enable),
              .addr_in(ram_row),
              .wd_in  (ram_write_data_padded[width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (ram_tile_read_data[depth_tile][width_tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 256) begin : g_fakeram7_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (ram_tile_enable),
              .we_in  (write_enable),
              .addr_in(ram_row),
              .wd_in  (ram_write_data_padded[width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (ram_tile_read_data[depth_tile][width_tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 128 && MACRO_WIDTH == 64) begin : g_fakeram7_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (ram_tile_enable),
              .we_in  (write_enable),
              .addr_in(ram_row),
              .wd_in  (ram_write_data_padded[width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (ram_tile_read_data[depth_tile][width_tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 64) begin : g_fakeram_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (ram_tile_enable),
              .we_in  (write_enable),
              .addr_in(ram_row),
              .wd_in  (ram_write_data_padded[width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (ram_tile_read_data[depth_tile][width_tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_fakeram7_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (ram_tile_enable),
              .we_in  (write_enable),
              .addr_in(ram_row),
              .wd_in  (ram_write_data_padded[width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (ram_tile_read_data[depth_tile][width_tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 34) begin : g_fakeram7_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (ram_tile_enable),
              .we_in  (write_enable),
              .addr_in(ram_row),
              .wd_in  (ram_write_data_padded[width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (ram_tile_read_data[depth_tile][width_tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 128) begin : g_fakeram_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (ram_tile_enable),
              .we_in  (write_enable),
              .addr_in(ram_row),
              .wd_in  (ram_write_data_padded[width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (ram_tile_read_data[depth_tile][width_tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 256) begin : g_fakeram7_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (ram_tile_enable),
              .we_in  (write_enable),
              .addr_in(ram_row),
              .wd_in  (ram_write_data_padded[width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (ram_tile_read_data[depth_tile][width_tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 8) begin : g_fakeram_512x8
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (ram_tile_enable),
              .we_in  (write_enable),
              .addr_in(ram_row),
              .wd_in  (ram_write_data_padded[width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (ram_tile_read_data[depth_tile][width_tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_fakeram7_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (ram_tile_enable),
              .we_in  (write_enable),
              .addr_in(ram_row),
              .wd_in  (ram_write_data_padded[width_tile*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (ram_tile_read_data[depth_tile][width_tile*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read data hold
  // ---------------------------------------------------------------------------
  // The macro output is only defined in the cycle after a read, so the wrapper
  // keeps its own copy. These flops have no reset because the wrapper has no
  // reset port and its read data is undefined until the first read.
  reg                     ram_read_valid_q;
  reg  [  TILE_WIDTH-1:0] ram_read_tile_q;
  reg  [       WIDTH-1:0] ram_read_hold_q;
  wire                    ram_read;
  // Padding columns of the last width tile are never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PADDED_WIDTH-1:0] ram_read_selected;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ram_read          = enable & ~write_enable;
  assign ram_read_selected = ram_tile_read_data[ram_read_tile_q];

  always @(posedge clk) begin
    ram_read_valid_q <= ram_read;
    if (ram_read) begin
      ram_read_tile_q <= ram_tile;
    end
    if (ram_read_valid_q) begin
      ram_read_hold_q <= ram_read_selected[WIDTH-1:0];
    end
  end

  assign read_data = ram_read_valid_q ? ram_read_selected[WIDTH-1:0] : ram_read_hold_q;

endmodule
