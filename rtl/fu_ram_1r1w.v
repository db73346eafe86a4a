// =============================================================================
// fu_ram_1r1w.v
// One-read one-write RAM wrapper
// =============================================================================

module fu_ram_1r1w #(
    parameter DEPTH         = 32,
    parameter WIDTH         = 32,
    parameter ADDRESS_WIDTH = 5,
    // Only the macro build has a hold to leave out, flop read data always holds
    /* verilator lint_off UNUSEDPARAM */
    parameter READ_HOLD     = 1
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire                     clk,
    input  wire                     write_enable,
    input  wire [ADDRESS_WIDTH-1:0] write_address,
    input  wire [        WIDTH-1:0] write_data,
    input  wire                     read_enable,
    input  wire [ADDRESS_WIDTH-1:0] read_address,
    output wire [        WIDTH-1:0] read_data
);

  // ---------------------------------------------------------------------------
  // Macro selection
  // ---------------------------------------------------------------------------
  // A register-file macro is taken when its footprint with halo is smaller
  // than the flops it replaces.
  localparam MACRO_ADVANTAGE = 1;
  localparam MACRO_COUNT = 3;

  `include "fu_ram_choice.vh"

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        1:       macro_depth = 32;
        2:       macro_depth = 64;
        3:       macro_depth = 128;
        default: macro_depth = 0;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        1:       macro_width = 46;
        2:       macro_width = 64;
        3:       macro_width = 64;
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
          size_y = 1680;
        end
        2: begin
          size_x = 836;
          size_y = 2800;
        end
        default: begin
          size_x = 836;
          size_y = 3360;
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
      fu_ram_1r1w_asap7 #(
          .DEPTH        (DEPTH),
          .WIDTH        (WIDTH),
          .ADDRESS_WIDTH(ADDRESS_WIDTH),
          .MACRO_DEPTH  (MACRO_DEPTH),
          .MACRO_WIDTH  (MACRO_WIDTH),
          .READ_HOLD    (READ_HOLD)
      ) u_asap7 (
          .clk          (clk),
          .write_enable (write_enable),
          .write_address(write_address),
          .write_data   (write_data),
          .read_enable  (read_enable),
          .read_address (read_address),
          .read_data    (read_data)
      );
    end else begin : g_flops
      reg  [      WIDTH-1:0] ram_array       [0:DEPTH-1];
      reg  [      WIDTH-1:0] ram_read_data_q;
      wire [INDEX_WIDTH-1:0] ram_write_index;
      wire [INDEX_WIDTH-1:0] ram_read_index;

      if (ADDRESS_WIDTH > INDEX_WIDTH) begin : g_index_truncate
        // Address bits above the array size are zero for every legal address.
        /* verilator lint_off UNUSEDSIGNAL */
        wire ram_index_unused = |{
          write_address[ADDRESS_WIDTH-1:INDEX_WIDTH], read_address[ADDRESS_WIDTH-1:INDEX_WIDTH]
        };
        /* verilator lint_on UNUSEDSIGNAL */

        assign ram_write_index = write_address[INDEX_WIDTH-1:0];
        assign ram_read_index  = read_address[INDEX_WIDTH-1:0];
      end else begin : g_index_direct
        assign ram_write_index = write_address;
        assign ram_read_index  = read_address;
      end

      always @(posedge clk) begin
        if (write_enable) begin
          ram_array[ram_write_index] <= write_data;
        end
      end

      always @(posedge clk) begin
        if (read_enable) begin
          ram_read_data_q <= ram_array[ram_read_index];
        end
      end

      assign read_data = ram_read_data_q;
    end
  endgenerate

endmodule
