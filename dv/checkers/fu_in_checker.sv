// =============================================================================
// fu_in_checker.sv
// Bound assertions for the input unit
// =============================================================================
`include "fu_defaults.vh"

module fu_in_checker #(
    parameter TRACKS   = `FU_TRACKS,
    parameter HADRONIC = `FU_HADRONIC,
    parameter EM       = `FU_EM,
    parameter MUONS    = `FU_MUONS
) (
    clk,
    rst_n,
    csr_enable,
    csr_active_bank,
    in_bank_latch,
    in_close,
    in_discard,
    in_descriptor,
    in_status_set,
    link_track_read_enable,
    link_track_read_address,
    link_track_read_bank,
    esum_hadronic_read_enable,
    esum_hadronic_read_address,
    esum_hadronic_read_bank,
    esum_em_read_enable,
    esum_em_read_address,
    esum_em_read_bank,
    track_write_enable,
    track_write_address,
    hadronic_write_enable,
    hadronic_write_address,
    em_write_enable,
    em_write_address,
    muon_write_s3,
    slot4,
    slot3
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TRACK_INDEX_BITS = (TRACKS > 2) ? $clog2(TRACKS) : 1;
  localparam HADRONIC_INDEX_BITS = (HADRONIC > 2) ? $clog2(HADRONIC) : 1;
  localparam EM_INDEX_BITS = (EM > 2) ? $clog2(EM) : 1;
  localparam TRACK_STORE_ADDRESS_WIDTH = 1 + TRACK_INDEX_BITS;
  localparam HADRONIC_STORE_ADDRESS_WIDTH = SLOT_WIDTH + HADRONIC_INDEX_BITS;
  localparam EM_STORE_ADDRESS_WIDTH = SLOT_WIDTH + EM_INDEX_BITS;

  input logic clk;
  input logic rst_n;
  input logic csr_enable;
  input logic csr_active_bank;
  input logic in_bank_latch;
  input logic in_close;
  input logic in_discard;
  input logic [DESC_WIDTH-1:0] in_descriptor;
  input logic [STATUS_WIDTH-1:0] in_status_set;
  input logic link_track_read_enable;
  input logic [TRACK_INDEX_WIDTH-1:0] link_track_read_address;
  input logic link_track_read_bank;
  input logic esum_hadronic_read_enable;
  input logic [CLUSTER_INDEX_WIDTH-1:0] esum_hadronic_read_address;
  input logic [SLOT_WIDTH-1:0] esum_hadronic_read_bank;
  input logic esum_em_read_enable;
  input logic [CLUSTER_INDEX_WIDTH-1:0] esum_em_read_address;
  input logic [SLOT_WIDTH-1:0] esum_em_read_bank;
  input logic track_write_enable;
  input logic [TRACK_STORE_ADDRESS_WIDTH-1:0] track_write_address;
  input logic hadronic_write_enable;
  input logic [HADRONIC_STORE_ADDRESS_WIDTH-1:0] hadronic_write_address;
  input logic em_write_enable;
  input logic [EM_STORE_ADDRESS_WIDTH-1:0] em_write_address;
  input logic muon_write_s3;
  input logic [SLOT_WIDTH-1:0] slot4;
  input logic [SLOT_WIDTH-1:0] slot3;

  // ---------------------------------------------------------------------------
  // Descriptor fields
  // ---------------------------------------------------------------------------
  wire [MODE_WIDTH-1:0] close_mode = in_descriptor[DESC_MODE_LSB+:MODE_WIDTH];
  wire [SLOT_WIDTH-1:0] close_slot4 = in_descriptor[DESC_SLOT4_LSB+:SLOT_WIDTH];
  wire [SLOT_WIDTH-1:0] close_slot3 = in_descriptor[DESC_SLOT3_LSB+:SLOT_WIDTH];
  wire [FLAG_WIDTH-1:0] close_flags = in_descriptor[DESC_FLAGS_LSB+:FLAG_WIDTH];
  wire [TRACK_COUNT_WIDTH-1:0] close_tracks = in_descriptor[DESC_TRACK_COUNT_LSB+:TRACK_COUNT_WIDTH];
  wire [HADRONIC_COUNT_WIDTH-1:0] close_hadronic =
      in_descriptor[DESC_HADRONIC_COUNT_LSB+:HADRONIC_COUNT_WIDTH];
  wire [EM_COUNT_WIDTH-1:0] close_em = in_descriptor[DESC_EM_COUNT_LSB+:EM_COUNT_WIDTH];
  wire [MUON_COUNT_WIDTH-1:0] close_muons = in_descriptor[DESC_MUON_COUNT_LSB+:MUON_COUNT_WIDTH];

  // ---------------------------------------------------------------------------
  // Close history
  // ---------------------------------------------------------------------------
  integer close_age;
  integer prior_age;
  logic close_seen;
  logic prior_seen;
  logic [SLOT_WIDTH-1:0] last_slot4;
  logic [SLOT_WIDTH-1:0] last_slot3;
  logic [SLOT_WIDTH-1:0] prior_slot3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_age   <= 0;
      prior_age   <= 0;
      close_seen  <= 1'b0;
      prior_seen  <= 1'b0;
      last_slot4  <= '0;
      last_slot3  <= '0;
      prior_slot3 <= '0;
    end else if (in_close) begin
      close_age   <= 1;
      prior_age   <= close_age + 1;
      close_seen  <= 1'b1;
      prior_seen  <= close_seen;
      last_slot4  <= close_slot4;
      last_slot3  <= close_slot3;
      prior_slot3 <= last_slot3;
    end else begin
      close_age <= close_age + 1;
      prior_age <= prior_age + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Strobes
  // ---------------------------------------------------------------------------
  a_close_after_latch :
  assert property (@(posedge clk) disable iff (!rst_n) in_bank_latch |=> in_close);

  a_close_has_latch :
  assert property (@(posedge clk) disable iff (!rst_n) in_close |-> $past(in_bank_latch));

  a_latch_or_discard :
  assert property (@(posedge clk) disable iff (!rst_n) !(in_bank_latch && in_discard));

  a_close_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_close && close_seen |-> close_age >= EVENT_INTERVAL);

  // The block is enabled when the last word is on the ports, three cycles
  // before the latch.
  a_latch_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) in_bank_latch |-> $past(csr_enable, 3));

  a_discard_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) in_discard |-> $past(csr_enable, 3));

  a_discard_status :
  assert property (@(posedge clk) disable iff (!rst_n) in_status_set[FLAG_DISCARD] == in_discard);

  a_status_own_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_status_set[STATUS_WIDTH-1:FLAG_NO_VERTEX] == '0);

  // ---------------------------------------------------------------------------
  // Descriptor
  // ---------------------------------------------------------------------------
  a_counts_in_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_close |-> close_tracks <= TRACKS && close_hadronic <= HADRONIC
                   && close_em <= EM && close_muons <= MUONS);

  a_reserved_mode_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_close && close_mode == MODE_RESERVED
      |-> close_tracks == '0 && close_hadronic == '0 && close_em == '0 && close_muons == '0
          && close_flags[FLAG_MODE]);

  a_mode_masks_links :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_close |-> (close_mode == MODE_BARREL || close_mode == MODE_ENDCAP || close_tracks == '0)
                   && (close_mode == MODE_BARREL || close_mode == MODE_FORWARD || close_em == '0)
                   && (close_mode == MODE_BARREL || close_muons == '0));

  a_descriptor_later_flags_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_close |-> close_flags[FLAG_WIDTH-1:FLAG_NO_VERTEX] == '0);

  a_slot4_advances :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_close && close_seen |-> close_slot4 == last_slot4 + 2'd1);

  a_slot3_advances :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_close && close_seen |-> close_slot3 == ((last_slot3 == 2'd2) ? 2'd0 : last_slot3 + 2'd1));

  a_slot3_range :
  assert property (@(posedge clk) disable iff (!rst_n) slot3 != 2'd3);

  a_slots_move_at_latch :
  assert property (@(posedge clk) disable iff (!rst_n) in_close |-> slot4 == close_slot4 + 2'd1);

  // ---------------------------------------------------------------------------
  // Store ownership
  // ---------------------------------------------------------------------------
  // fu_link reads the track bank of an event until 59 cycles after its close.
  a_track_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_write_enable && close_seen && close_age <= EVENT_INTERVAL
      |-> track_write_address[TRACK_STORE_ADDRESS_WIDTH-1] != last_slot4[0]);

  // fu_esum scans the cluster banks of an event until its done strobe.
  a_hadronic_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      hadronic_write_enable
      |-> !(close_seen && close_age <= ESUM_DONE_OFFSET
            && hadronic_write_address[HADRONIC_STORE_ADDRESS_WIDTH-1-:SLOT_WIDTH] == last_slot3)
          && !(prior_seen && prior_age <= ESUM_DONE_OFFSET
            && hadronic_write_address[HADRONIC_STORE_ADDRESS_WIDTH-1-:SLOT_WIDTH] == prior_slot3));

  a_em_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      em_write_enable
      |-> !(close_seen && close_age <= ESUM_DONE_OFFSET
            && em_write_address[EM_STORE_ADDRESS_WIDTH-1-:SLOT_WIDTH] == last_slot3)
          && !(prior_seen && prior_age <= ESUM_DONE_OFFSET
            && em_write_address[EM_STORE_ADDRESS_WIDTH-1-:SLOT_WIDTH] == prior_slot3));

  a_track_ports_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_write_enable && link_track_read_enable
      |-> track_write_address[TRACK_STORE_ADDRESS_WIDTH-1] != link_track_read_bank);

  a_hadronic_ports_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
      hadronic_write_enable && esum_hadronic_read_enable
      |-> hadronic_write_address[HADRONIC_STORE_ADDRESS_WIDTH-1-:SLOT_WIDTH]
          != esum_hadronic_read_bank);

  a_em_ports_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
      em_write_enable && esum_em_read_enable
      |-> em_write_address[EM_STORE_ADDRESS_WIDTH-1-:SLOT_WIDTH] != esum_em_read_bank);

  a_read_addresses_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!link_track_read_enable || link_track_read_address < TRACKS)
      && (!esum_hadronic_read_enable || esum_hadronic_read_address < HADRONIC)
      && (!esum_em_read_enable || esum_em_read_address < EM));

  // Conversion reads the bank one cycle ahead of the store write, so a stored
  // object never sees the active bank change in between. A swap while the
  // block is disabled takes effect at once, and the frames then arriving are
  // discarded by the enable write that comes before any close.
  a_conversion_bank_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      (track_write_enable || hadronic_write_enable || em_write_enable || muon_write_s3)
      && $past(
      csr_enable
  ) |-> csr_active_bank == $past(
      csr_active_bank
  ));

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_discard :
  cover property (@(posedge clk) disable iff (!rst_n) in_discard);

  c_framing_flag :
  cover property (@(posedge clk) disable iff (!rst_n) in_close && close_flags[FLAG_FRAMING]);

  c_discard_flag :
  cover property (@(posedge clk) disable iff (!rst_n) in_close && close_flags[FLAG_DISCARD]);

  c_capacity_flag :
  cover property (@(posedge clk) disable iff (!rst_n) in_close && close_flags[FLAG_CAPACITY]);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_close && close_seen && close_age == EVENT_INTERVAL);

endmodule

bind fu_in fu_in_checker #(
    .TRACKS  (TRACKS),
    .HADRONIC(HADRONIC),
    .EM      (EM),
    .MUONS   (MUONS)
) u_checker (.*);
