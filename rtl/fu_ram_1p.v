// =============================================================================
// fu_ram_1p.v
// Single-port RAM wrapper
// =============================================================================

module fu_ram_1p #(
    parameter DEPTH         = 32,
    parameter WIDTH         = 32,
    parameter ADDRESS_WIDTH = 5
) (
    input  wire                     clk,
    input  wire                     enable,
    input  wire                     write_enable,
    input  wire [ADDRESS_WIDTH-1:0] address,
    input  wire [        WIDTH-1:0] write_data,
    output wire [        WIDTH-1:0] read_data
);

  // ---------------------------------------------------------------------------
  // Macro selection
  // ---------------------------------------------------------------------------
  // A one-port macro must take at most half the flop area, since its
  // footprint leaves out power straps, channels and pin access.
  localparam MACRO_ADVANTAGE = 2;
  localparam MACRO_COUNT = 15;

  `include "fu_ram_choice.vh"

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        1:       macro_depth = 32;
        2:       macro_depth = 64;
        3:       macro_depth = 64;
        4:       macro_depth = 64;
        5:       macro_depth = 64;
        6:       macro_depth = 64;
        7:       macro_depth = 64;
        8:       macro_depth = 128;
        9:       macro_depth = 256;
        10:      macro_depth = 256;
        11:      macro_depth = 256;
        12:      macro_depth = 256;
        13:      macro_depth = 256;
        14:      macro_depth = 512;
        15:      macro_depth = 2048;
        default: macro_depth = 0;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        1:       macro_width = 46;
        2:       macro_width = 20;
        3:       macro_width = 22;
        4:       macro_width = 21;
        5:       macro_width = 25;
        6:       macro_width = 28;
        7:       macro_width = 256;
        8:       macro_width = 64;
        9:       macro_width = 64;
        10:      macro_width = 32;
        11:      macro_width = 34;
        12:      macro_width = 128;
        13:      macro_width = 256;
        14:      macro_width = 8;
        15:      macro_width = 39;
        default: macro_width = 0;
      endcase
    end
  endfunction

  function integer macro_footprint;
    input integer index;
    integer size_x;
    integer size_y;
    begin
      case (index)
        1: begin
          size_x = 608;
          size_y = 1120;
        end
        2: begin
          size_x = 532;
          size_y = 1120;
        end
        3: begin
          size_x = 589;
          size_y = 1120;
        end
        4: begin
          size_x = 551;
          size_y = 1120;
        end
        5: begin
          size_x = 1311;
          size_y = 600;
        end
        6: begin
          size_x = 1463;
          size_y = 600;
        end
        7: begin
          size_x = 3325;
          size_y = 4680;
        end
        8: begin
          size_x = 1672;
          size_y = 2160;
        end
        9: begin
          size_x = 1672;
          size_y = 4200;
        end
        10: begin
          size_x = 836;
          size_y = 4200;
        end
        11: begin
          size_x = 893;
          size_y = 4200;
        end
        12: begin
          size_x = 1672;
          size_y = 8400;
        end
        13: begin
          size_x = 3325;
          size_y = 8400;
        end
        14: begin
          size_x = 418;
          size_y = 4200;
        end
        default: begin
          size_x = 2033;
          size_y = 16660;
        end
      endcase
      macro_footprint = (size_x + 2 * MACRO_HALO) * (size_y + 2 * MACRO_HALO) / 100;
    end
  endfunction

`ifdef FU_ASAP7_MACROS
  localparam MACRO_INDEX = macro_choice(DEPTH, WIDTH);
`else
  localparam MACRO_INDEX = 0;
`endif

  // The macro build uses the macro shape and the flop build the index width.
  /* verilator lint_off UNUSEDPARAM */
  localparam MACRO_DEPTH = macro_depth(MACRO_INDEX);
  localparam MACRO_WIDTH = macro_width(MACRO_INDEX);
  localparam INDEX_WIDTH = (DEPTH > 1) ? ceiling_log2(DEPTH) : 1;
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  generate
    if (MACRO_INDEX != 0) begin : g_macro
      fu_ram_1p_asap7 #(
          .DEPTH        (DEPTH),
          .WIDTH        (WIDTH),
          .ADDRESS_WIDTH(ADDRESS_WIDTH),
          .MACRO_DEPTH  (MACRO_DEPTH),
          .MACRO_WIDTH  (MACRO_WIDTH)
      ) u_asap7 (
          .clk         (clk),
          .enable      (enable),
          .write_enable(write_enable),
          .address     (address),
          .write_data  (write_data),
          .read_data   (read_data)
      );
    end else begin : g_flops
      reg  [      WIDTH-1:0] ram_array       [0:DEPTH-1];
      reg  [      WIDTH-1:0] ram_read_data_q;
      wire [INDEX_WIDTH-1:0] ram_index;

      if (ADDRESS_WIDTH > INDEX_WIDTH) begin : g_index_truncate
        // Address bits above the array size are zero for every legal address.
        /* verilator lint_off UNUSEDSIGNAL */
        wire ram_index_unused = |address[ADDRESS_WIDTH-1:INDEX_WIDTH];
        /* verilator lint_on UNUSEDSIGNAL */

        assign ram_index = address[INDEX_WIDTH-1:0];
      end else begin : g_index_direct
        assign ram_index = address;
      end

      always @(posedge clk) begin
        if (enable) begin
          if (write_enable) begin
            ram_array[ram_index] <= write_data;
          end else begin
            ram_read_data_q <= ram_array[ram_index];
          end
        end
      end

      assign read_data = ram_read_data_q;
    end
  endgenerate

endmodule
