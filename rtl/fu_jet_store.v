// =============================================================================
// fu_jet_store.v
// Kept candidates of one region in four banks
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_store #(
    parameter KEPT = `FU_JET_KEPT
) (
    clk,
    rst_n,
    in_store_write,
    in_store_clear,
    in_store_position,
    in_store_data,
    in_fill_bank,
    in_accept,
    seed_read_enable,
    seed_read_bank,
    seed_read_position,
    cluster_read_enable,
    cluster_read_bank,
    cluster_read_position,
    store_seed_data,
    store_cluster_data,
    store_count
);

  // The shared field file names the region count, which no store depends on
  localparam REGIONS = `FU_JET_REGIONS;

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COUNT_WIDTH = JET_BANKS * JET_KEPT_COUNT_WIDTH;
  localparam MAP_WIDTH = JET_BANKS * JET_BANK_WIDTH;
  localparam [JET_BANK_WIDTH-1:0] BANK_ONE = 1;
  localparam [JET_STORE_ADDRESS_WIDTH-1:0] BANK_STRIDE = KEPT[JET_STORE_ADDRESS_WIDTH-1:0];
  localparam [JET_KEPT_COUNT_WIDTH-1:0] COUNT_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire in_store_write;
  input wire in_store_clear;
  input wire [JET_POSITION_WIDTH-1:0] in_store_position;
  input wire [JET_STORE_WIDTH-1:0] in_store_data;
  input wire [JET_BANK_WIDTH-1:0] in_fill_bank;
  input wire in_accept;
  input wire seed_read_enable;
  input wire [JET_BANK_WIDTH-1:0] seed_read_bank;
  input wire [JET_POSITION_WIDTH-1:0] seed_read_position;
  input wire cluster_read_enable;
  input wire [JET_BANK_WIDTH-1:0] cluster_read_bank;
  input wire [JET_POSITION_WIDTH-1:0] cluster_read_position;
  output wire [JET_STORE_WIDTH-1:0] store_seed_data;
  output wire [JET_STORE_WIDTH-1:0] store_cluster_data;
  output reg [COUNT_WIDTH-1:0] store_count;

  // ---------------------------------------------------------------------------
  // Bank map
  // ---------------------------------------------------------------------------
  // Each logical bank, the one that in_fill_bank and the readers name, sits in
  // a physical bank of the RAM. A carry in the cycle after an accept swaps the
  // physical banks of the old and the new fill bank, so a frame of a disabled
  // region that spans the accept edge keeps its candidates in one place and
  // the old fill bank of this region gets the free physical bank.
  reg  [     MAP_WIDTH-1:0] store_map;
  wire [     MAP_WIDTH-1:0] store_map_next;
  reg                       store_carry_cycle;

  wire                      store_carry = store_carry_cycle & in_store_clear;
  wire [JET_BANK_WIDTH-1:0] previous_bank = in_fill_bank - BANK_ONE;
  wire [JET_BANK_WIDTH-1:0] new_bank = in_fill_bank + BANK_ONE;

  function [JET_BANK_WIDTH-1:0] physical;
    input [MAP_WIDTH-1:0] map;
    input [JET_BANK_WIDTH-1:0] bank;
    begin
      physical = map[bank*JET_BANK_WIDTH+:JET_BANK_WIDTH];
    end
  endfunction

  genvar bank;
  generate
    for (bank = 0; bank < JET_BANKS; bank = bank + 1) begin : g_map
      localparam [JET_BANK_WIDTH-1:0] BANK_INDEX = bank;

      assign store_map_next[bank*JET_BANK_WIDTH+:JET_BANK_WIDTH] =
          (store_carry && BANK_INDEX == in_fill_bank) ? physical(
          store_map, previous_bank
      ) : (store_carry && BANK_INDEX == previous_bank) ? physical(
          store_map, in_fill_bank
      ) : store_map[bank*JET_BANK_WIDTH+:JET_BANK_WIDTH];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          store_map[bank*JET_BANK_WIDTH+:JET_BANK_WIDTH] <= BANK_INDEX;
        end else begin
          store_map[bank*JET_BANK_WIDTH+:JET_BANK_WIDTH] <=
              store_map_next[bank*JET_BANK_WIDTH+:JET_BANK_WIDTH];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_carry_cycle <= 1'b0;
    end else begin
      store_carry_cycle <= in_accept;
    end
  end

  // ---------------------------------------------------------------------------
  // Kept counts
  // ---------------------------------------------------------------------------
  // The accept clears the new fill bank. A write at position p leaves the
  // count at p + 1, a header clears the fill bank, and a carry moves the count
  // of the old fill bank on.
  wire [JET_KEPT_COUNT_WIDTH-1:0] written_count =
      {{JET_KEPT_COUNT_WIDTH - JET_POSITION_WIDTH{1'b0}}, in_store_position} + COUNT_ONE;
  wire [JET_KEPT_COUNT_WIDTH-1:0] carried_count =
      store_count[previous_bank*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH];

  generate
    for (bank = 0; bank < JET_BANKS; bank = bank + 1) begin : g_count
      localparam [JET_BANK_WIDTH-1:0] BANK_INDEX = bank;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          store_count[bank*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH] <=
              {JET_KEPT_COUNT_WIDTH{1'b0}};
        end else if (in_accept && BANK_INDEX == new_bank) begin
          store_count[bank*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH] <=
              {JET_KEPT_COUNT_WIDTH{1'b0}};
        end else if (BANK_INDEX == in_fill_bank) begin
          if (in_store_write) begin
            store_count[bank*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH] <= written_count;
          end else if (store_carry) begin
            store_count[bank*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH] <= carried_count;
          end else if (in_store_clear) begin
            store_count[bank*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH] <=
                {JET_KEPT_COUNT_WIDTH{1'b0}};
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Copies
  // ---------------------------------------------------------------------------
  // A carried write still goes to the physical bank of the frame, which the
  // map gives the new fill bank only from the next cycle.
  wire [JET_BANK_WIDTH-1:0] write_physical = store_carry ? physical(
      store_map, previous_bank
  ) : physical(
      store_map, in_fill_bank
  );
  wire [JET_BANK_WIDTH-1:0] seed_physical = physical(store_map, seed_read_bank);
  wire [JET_BANK_WIDTH-1:0] cluster_physical = physical(store_map, cluster_read_bank);

  function [JET_STORE_ADDRESS_WIDTH-1:0] address;
    input [JET_BANK_WIDTH-1:0] bank_number;
    input [JET_POSITION_WIDTH-1:0] position;
    begin
      address = {{JET_STORE_ADDRESS_WIDTH - JET_BANK_WIDTH{1'b0}}, bank_number} * BANK_STRIDE
              + {{JET_STORE_ADDRESS_WIDTH - JET_POSITION_WIDTH{1'b0}}, position};
    end
  endfunction

  wire [JET_STORE_ADDRESS_WIDTH-1:0] write_address = address(write_physical, in_store_position);

  fu_ram_1r1w #(
      .DEPTH        (JET_STORE_DEPTH),
      .WIDTH        (JET_STORE_WIDTH),
      .ADDRESS_WIDTH(JET_STORE_ADDRESS_WIDTH)
  ) u_seed_copy (
      .clk          (clk),
      .write_enable (in_store_write),
      .write_address(write_address),
      .write_data   (in_store_data),
      .read_enable  (seed_read_enable),
      .read_address (address(seed_physical, seed_read_position)),
      .read_data    (store_seed_data)
  );

  // A seed leaf takes its candidate from the read data until the merge tree
  // pops it, so only the seed copy holds its read data. The clustering takes
  // each word in the cycle after its read.
  fu_ram_1r1w #(
      .DEPTH        (JET_STORE_DEPTH),
      .WIDTH        (JET_STORE_WIDTH),
      .ADDRESS_WIDTH(JET_STORE_ADDRESS_WIDTH),
      .READ_HOLD    (0)
  ) u_cluster_copy (
      .clk          (clk),
      .write_enable (in_store_write),
      .write_address(write_address),
      .write_data   (in_store_data),
      .read_enable  (cluster_read_enable),
      .read_address (address(cluster_physical, cluster_read_position)),
      .read_data    (store_cluster_data)
  );

endmodule
