// =============================================================================
// fu_top.v
// Fusilier-PF correlator top level
// =============================================================================
`include "fu_defaults.vh"

module fu_top #(
    parameter TRACKS     = `FU_TRACKS,
    parameter HADRONIC   = `FU_HADRONIC,
    parameter EM         = `FU_EM,
    parameter MUONS      = `FU_MUONS,
    parameter PAIR_UNITS = `FU_PAIR_UNITS,
    parameter LINK_LANES = `FU_LINK_LANES,
    parameter CANDIDATES = `FU_CANDIDATES
) (
    input wire clk,
    input wire rst_n,

    input wire [63:0] track_tdata,
    input wire        track_tvalid,
    input wire        track_tlast,

    input wire [63:0] hadronic_tdata,
    input wire        hadronic_tvalid,
    input wire        hadronic_tlast,

    input wire [63:0] em_tdata,
    input wire        em_tvalid,
    input wire        em_tlast,

    input wire [63:0] muon_tdata,
    input wire        muon_tvalid,
    input wire        muon_tlast,

    input wire [63:0] vertex_tdata,
    input wire        vertex_tvalid,
    input wire        vertex_tlast,

    output wire [63:0] out_tdata,
    output wire        out_tvalid,
    input  wire        out_tready,
    output wire        out_tlast,

    input  wire [15:0] apb_paddr,
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    input  wire [ 2:0] apb_pprot,
    output wire [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,

    output wire irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANE_BUS_WIDTH = (HADRONIC + EM + MUONS) * LANE_RECORD_WIDTH;
  localparam NEUTRALS = HADRONIC + EM;

  // ---------------------------------------------------------------------------
  // Parameter ranges
  // ---------------------------------------------------------------------------
  // A set outside the datasheet's ranges instantiates a module that does not
  // exist, because Verilog-2005 has no elaboration error. The units refuse
  // the sets inside the ranges that they cannot serve.
  generate
    if ((TRACKS < 2) || (TRACKS > `FU_TRACKS)) begin : g_error_tracks
      fu_top_error_tracks_out_of_range u_error ();
    end
    if ((HADRONIC < 1) || (HADRONIC > `FU_HADRONIC)) begin : g_error_hadronic
      fu_top_error_hadronic_out_of_range u_error ();
    end
    if ((EM < 1) || (EM > `FU_EM)) begin : g_error_em
      fu_top_error_em_out_of_range u_error ();
    end
    if ((MUONS < 1) || (MUONS > `FU_MUONS)) begin : g_error_muons
      fu_top_error_muons_out_of_range u_error ();
    end
    if ((PAIR_UNITS < 2) || (PAIR_UNITS > `FU_PAIR_UNITS)) begin : g_error_pair_units
      fu_top_error_pair_units_out_of_range u_error ();
    end
    if ((LINK_LANES < 1) || (LINK_LANES > `FU_LINK_LANES)) begin : g_error_link_lanes
      fu_top_error_link_lanes_out_of_range u_error ();
    end
    if ((CANDIDATES < 1) || (CANDIDATES > `FU_CANDIDATES)) begin : g_error_candidates
      fu_top_error_candidates_out_of_range u_error ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  wire rst_n_sync;

  fu_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  wire                              csr_enable;
  wire                              csr_active_bank;
  wire [             CFG_WIDTH-1:0] csr_config_bank0;
  wire [             CFG_WIDTH-1:0] csr_config_bank1;
  wire [            GAIN_WIDTH-1:0] csr_gain_read_data;
  wire [          WEIGHT_WIDTH-1:0] csr_logistic_read_data;

  wire                              in_bank_latch;
  wire                              in_closing;
  wire                              in_close;
  wire                              in_discard;
  wire [            DESC_WIDTH-1:0] in_descriptor;
  wire [        LANE_BUS_WIDTH-1:0] in_lane_records;
  wire [    TRACK_RECORD_WIDTH-1:0] in_track_read_data;
  wire [  CLUSTER_RECORD_WIDTH-1:0] in_hadronic_read_data;
  wire [  CLUSTER_RECORD_WIDTH-1:0] in_em_read_data;
  wire [          STATUS_WIDTH-1:0] in_status_set;

  wire                              link_track_read_enable;
  wire [     TRACK_INDEX_WIDTH-1:0] link_track_read_address;
  wire                              link_track_read_bank;
  wire                              link_start;
  wire [            DESC_WIDTH-1:0] link_descriptor;
  wire                              link_result_valid;
  wire [     TRACK_INDEX_WIDTH-1:0] link_result_index;
  wire [    TRACK_RECORD_WIDTH-1:0] link_result_record;
  wire                              link_result_cluster_valid;
  wire [   CLUSTER_INDEX_WIDTH-1:0] link_result_cluster;
  wire                              link_result_em;
  wire                              link_result_muon;

  wire                              esum_hadronic_read_enable;
  wire [   CLUSTER_INDEX_WIDTH-1:0] esum_hadronic_read_address;
  wire [            SLOT_WIDTH-1:0] esum_hadronic_read_bank;
  wire                              esum_em_read_enable;
  wire [   CLUSTER_INDEX_WIDTH-1:0] esum_em_read_address;
  wire [            SLOT_WIDTH-1:0] esum_em_read_bank;
  wire                              esum_gain_read_enable;
  wire                              esum_gain_read_bank;
  wire [    GAIN_ADDRESS_WIDTH-1:0] esum_gain_read_address;
  wire                              esum_done;
  wire [            DESC_WIDTH-1:0] esum_descriptor;
  wire [   CLUSTER_INDEX_WIDTH-1:0] esum_neutral_count;
  wire [              NEUTRALS-1:0] esum_neutral_keep;
  wire [              NEUTRALS-1:0] esum_neutral_reference;
  wire [  NEUTRAL_RECORD_WIDTH-1:0] esum_neutral_read_data;
  wire [          STATUS_WIDTH-1:0] esum_status_set;

  wire                              pv_start;
  wire [            DESC_WIDTH-1:0] pv_descriptor;
  wire                              pv_key_valid;
  wire [              PT_WIDTH-1:0] pv_key_pt;
  wire [           INDEX_WIDTH-1:0] pv_key_index;
  wire                              pv_done;
  wire [   CLUSTER_INDEX_WIDTH-1:0] pv_reference_count;
  wire [REFERENCE_RECORD_WIDTH-1:0] pv_reference_read_data;
  wire [         PAYLOAD_WIDTH-1:0] pv_charged_read_data;
  wire [          STATUS_WIDTH-1:0] pv_status_set;

  wire                              puppi_neutral_read_enable;
  wire [   CLUSTER_INDEX_WIDTH-1:0] puppi_neutral_read_address;
  wire                              puppi_neutral_read_bank;
  wire                              puppi_forward_read_enable;
  wire [   CLUSTER_INDEX_WIDTH-1:0] puppi_forward_read_address;
  wire                              puppi_forward_read_bank;
  wire [  NEUTRAL_RECORD_WIDTH-1:0] esum_forward_read_data;
  wire                              puppi_reference_read_enable;
  wire [     TRACK_INDEX_WIDTH-1:0] puppi_reference_read_address;
  wire [            SLOT_WIDTH-1:0] puppi_reference_read_bank;
  wire                              puppi_logistic_read_enable;
  wire                              puppi_logistic_read_bank;
  wire [LOGISTIC_ADDRESS_WIDTH-1:0] puppi_logistic_read_address;
  wire                              puppi_start;
  wire                              puppi_key_strobe;
  wire                              puppi_key_valid;
  wire [              PT_WIDTH-1:0] puppi_key_pt;
  wire [           INDEX_WIDTH-1:0] puppi_key_index;
  wire                              puppi_done;
  wire [            DESC_WIDTH-1:0] puppi_descriptor;
  wire [         PAYLOAD_WIDTH-1:0] puppi_neutral_payload_read_data;
  wire [          STATUS_WIDTH-1:0] puppi_status_set;

  wire                              sort_start;
  wire [            DESC_WIDTH-1:0] sort_descriptor;
  wire [           INDEX_WIDTH-1:0] sort_count;
  wire                              sort_index_valid;
  wire [           INDEX_WIDTH-1:0] sort_index;
  wire [          STATUS_WIDTH-1:0] sort_status_set;

  wire                              out_charged_read_enable;
  wire [     TRACK_INDEX_WIDTH-1:0] out_charged_read_address;
  wire [            SLOT_WIDTH-1:0] out_charged_read_bank;
  wire                              out_neutral_read_enable;
  wire [     TRACK_INDEX_WIDTH-1:0] out_neutral_read_address;
  wire                              out_neutral_read_bank;
  wire                              out_retire;
  wire                              out_retire_bank;
  wire                              out_emitted;
  wire                              out_dropped;
  wire [          STATUS_WIDTH-1:0] out_status_set;

  wire [          STATUS_WIDTH-1:0] status_set;

  assign status_set = in_status_set | esum_status_set | pv_status_set | puppi_status_set
                    | sort_status_set | out_status_set;

  // ---------------------------------------------------------------------------
  // Input framing and storage
  // ---------------------------------------------------------------------------
  fu_in #(
      .TRACKS  (TRACKS),
      .HADRONIC(HADRONIC),
      .EM      (EM),
      .MUONS   (MUONS)
  ) u_in (
      .clk                       (clk),
      .rst_n                     (rst_n_sync),
      .track_tdata               (track_tdata),
      .track_tvalid              (track_tvalid),
      .track_tlast               (track_tlast),
      .hadronic_tdata            (hadronic_tdata),
      .hadronic_tvalid           (hadronic_tvalid),
      .hadronic_tlast            (hadronic_tlast),
      .em_tdata                  (em_tdata),
      .em_tvalid                 (em_tvalid),
      .em_tlast                  (em_tlast),
      .muon_tdata                (muon_tdata),
      .muon_tvalid               (muon_tvalid),
      .muon_tlast                (muon_tlast),
      .vertex_tdata              (vertex_tdata),
      .vertex_tvalid             (vertex_tvalid),
      .vertex_tlast              (vertex_tlast),
      .csr_enable                (csr_enable),
      .csr_active_bank           (csr_active_bank),
      .csr_config_bank0          (csr_config_bank0),
      .csr_config_bank1          (csr_config_bank1),
      .link_track_read_enable    (link_track_read_enable),
      .link_track_read_address   (link_track_read_address),
      .link_track_read_bank      (link_track_read_bank),
      .esum_hadronic_read_enable (esum_hadronic_read_enable),
      .esum_hadronic_read_address(esum_hadronic_read_address),
      .esum_hadronic_read_bank   (esum_hadronic_read_bank),
      .esum_em_read_enable       (esum_em_read_enable),
      .esum_em_read_address      (esum_em_read_address),
      .esum_em_read_bank         (esum_em_read_bank),
      .in_bank_latch             (in_bank_latch),
      .in_closing                (in_closing),
      .in_close                  (in_close),
      .in_discard                (in_discard),
      .in_descriptor             (in_descriptor),
      .in_lane_records           (in_lane_records),
      .in_track_read_data        (in_track_read_data),
      .in_hadronic_read_data     (in_hadronic_read_data),
      .in_em_read_data           (in_em_read_data),
      .in_status_set             (in_status_set)
  );

  // ---------------------------------------------------------------------------
  // Linker
  // ---------------------------------------------------------------------------
  fu_link #(
      .TRACKS    (TRACKS),
      .HADRONIC  (HADRONIC),
      .EM        (EM),
      .MUONS     (MUONS),
      .LINK_LANES(LINK_LANES)
  ) u_link (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .csr_config_bank0         (csr_config_bank0),
      .csr_config_bank1         (csr_config_bank1),
      .in_close                 (in_close),
      .in_descriptor            (in_descriptor),
      .in_lane_records          (in_lane_records),
      .in_track_read_data       (in_track_read_data),
      .link_track_read_enable   (link_track_read_enable),
      .link_track_read_address  (link_track_read_address),
      .link_track_read_bank     (link_track_read_bank),
      .link_start               (link_start),
      .link_descriptor          (link_descriptor),
      .link_result_valid        (link_result_valid),
      .link_result_index        (link_result_index),
      .link_result_record       (link_result_record),
      .link_result_cluster_valid(link_result_cluster_valid),
      .link_result_cluster      (link_result_cluster),
      .link_result_em           (link_result_em),
      .link_result_muon         (link_result_muon)
  );

  // ---------------------------------------------------------------------------
  // Cluster energy sums and neutral list
  // ---------------------------------------------------------------------------
  fu_esum #(
      .TRACKS    (TRACKS),
      .HADRONIC  (HADRONIC),
      .EM        (EM),
      .PAIR_UNITS(PAIR_UNITS)
  ) u_esum (
      .clk                       (clk),
      .rst_n                     (rst_n_sync),
      .csr_config_bank0          (csr_config_bank0),
      .csr_config_bank1          (csr_config_bank1),
      .csr_gain_read_data        (csr_gain_read_data),
      .link_start                (link_start),
      .link_descriptor           (link_descriptor),
      .link_result_valid         (link_result_valid),
      .link_result_index         (link_result_index),
      .link_result_record        (link_result_record),
      .link_result_cluster_valid (link_result_cluster_valid),
      .link_result_cluster       (link_result_cluster),
      .link_result_em            (link_result_em),
      .link_result_muon          (link_result_muon),
      .in_hadronic_read_data     (in_hadronic_read_data),
      .in_em_read_data           (in_em_read_data),
      .puppi_neutral_read_enable (puppi_neutral_read_enable),
      .puppi_neutral_read_address(puppi_neutral_read_address),
      .puppi_neutral_read_bank   (puppi_neutral_read_bank),
      .puppi_forward_read_enable (puppi_forward_read_enable),
      .puppi_forward_read_address(puppi_forward_read_address),
      .puppi_forward_read_bank   (puppi_forward_read_bank),
      .esum_hadronic_read_enable (esum_hadronic_read_enable),
      .esum_hadronic_read_address(esum_hadronic_read_address),
      .esum_hadronic_read_bank   (esum_hadronic_read_bank),
      .esum_em_read_enable       (esum_em_read_enable),
      .esum_em_read_address      (esum_em_read_address),
      .esum_em_read_bank         (esum_em_read_bank),
      .esum_gain_read_enable     (esum_gain_read_enable),
      .esum_gain_read_bank       (esum_gain_read_bank),
      .esum_gain_read_address    (esum_gain_read_address),
      .esum_done                 (esum_done),
      .esum_descriptor           (esum_descriptor),
      .esum_neutral_count        (esum_neutral_count),
      .esum_neutral_keep         (esum_neutral_keep),
      .esum_neutral_reference    (esum_neutral_reference),
      .esum_neutral_read_data    (esum_neutral_read_data),
      .esum_forward_read_data    (esum_forward_read_data),
      .esum_status_set           (esum_status_set)
  );

  // ---------------------------------------------------------------------------
  // Vertex association
  // ---------------------------------------------------------------------------
  fu_pv #(
      .TRACKS(TRACKS)
  ) u_pv (
      .clk                         (clk),
      .rst_n                       (rst_n_sync),
      .csr_config_bank0            (csr_config_bank0),
      .csr_config_bank1            (csr_config_bank1),
      .link_start                  (link_start),
      .link_descriptor             (link_descriptor),
      .link_result_valid           (link_result_valid),
      .link_result_index           (link_result_index),
      .link_result_record          (link_result_record),
      .link_result_em              (link_result_em),
      .link_result_muon            (link_result_muon),
      .puppi_reference_read_enable (puppi_reference_read_enable),
      .puppi_reference_read_address(puppi_reference_read_address),
      .puppi_reference_read_bank   (puppi_reference_read_bank),
      .out_charged_read_enable     (out_charged_read_enable),
      .out_charged_read_address    (out_charged_read_address),
      .out_charged_read_bank       (out_charged_read_bank),
      .pv_start                    (pv_start),
      .pv_descriptor               (pv_descriptor),
      .pv_key_valid                (pv_key_valid),
      .pv_key_pt                   (pv_key_pt),
      .pv_key_index                (pv_key_index),
      .pv_done                     (pv_done),
      .pv_reference_count          (pv_reference_count),
      .pv_reference_read_data      (pv_reference_read_data),
      .pv_charged_read_data        (pv_charged_read_data),
      .pv_status_set               (pv_status_set)
  );

  // ---------------------------------------------------------------------------
  // PUPPI weights
  // ---------------------------------------------------------------------------
  fu_puppi #(
      .TRACKS    (TRACKS),
      .NEUTRALS  (NEUTRALS),
      .PAIR_UNITS(PAIR_UNITS)
  ) u_puppi (
      .clk                            (clk),
      .rst_n                          (rst_n_sync),
      .csr_config_bank0               (csr_config_bank0),
      .csr_config_bank1               (csr_config_bank1),
      .csr_logistic_read_data         (csr_logistic_read_data),
      .esum_done                      (esum_done),
      .esum_descriptor                (esum_descriptor),
      .esum_neutral_count             (esum_neutral_count),
      .esum_neutral_keep              (esum_neutral_keep),
      .esum_neutral_reference         (esum_neutral_reference),
      .esum_neutral_read_data         (esum_neutral_read_data),
      .esum_forward_read_data         (esum_forward_read_data),
      .pv_done                        (pv_done),
      .pv_reference_count             (pv_reference_count),
      .pv_reference_read_data         (pv_reference_read_data),
      .out_neutral_read_enable        (out_neutral_read_enable),
      .out_neutral_read_address       (out_neutral_read_address),
      .out_neutral_read_bank          (out_neutral_read_bank),
      .puppi_neutral_read_enable      (puppi_neutral_read_enable),
      .puppi_neutral_read_address     (puppi_neutral_read_address),
      .puppi_neutral_read_bank        (puppi_neutral_read_bank),
      .puppi_forward_read_enable      (puppi_forward_read_enable),
      .puppi_forward_read_address     (puppi_forward_read_address),
      .puppi_forward_read_bank        (puppi_forward_read_bank),
      .puppi_reference_read_enable    (puppi_reference_read_enable),
      .puppi_reference_read_address   (puppi_reference_read_address),
      .puppi_reference_read_bank      (puppi_reference_read_bank),
      .puppi_logistic_read_enable     (puppi_logistic_read_enable),
      .puppi_logistic_read_bank       (puppi_logistic_read_bank),
      .puppi_logistic_read_address    (puppi_logistic_read_address),
      .puppi_start                    (puppi_start),
      .puppi_key_strobe               (puppi_key_strobe),
      .puppi_key_valid                (puppi_key_valid),
      .puppi_key_pt                   (puppi_key_pt),
      .puppi_key_index                (puppi_key_index),
      .puppi_done                     (puppi_done),
      .puppi_descriptor               (puppi_descriptor),
      .puppi_neutral_payload_read_data(puppi_neutral_payload_read_data),
      .puppi_status_set               (puppi_status_set)
  );

  // ---------------------------------------------------------------------------
  // Sorter
  // ---------------------------------------------------------------------------
  fu_sort #(
      .TRACKS    (TRACKS),
      .PAIR_UNITS(PAIR_UNITS),
      .CANDIDATES(CANDIDATES)
  ) u_sort (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .pv_start        (pv_start),
      .pv_descriptor   (pv_descriptor),
      .pv_key_valid    (pv_key_valid),
      .pv_key_pt       (pv_key_pt),
      .pv_key_index    (pv_key_index),
      .puppi_start     (puppi_start),
      .puppi_key_strobe(puppi_key_strobe),
      .puppi_key_valid (puppi_key_valid),
      .puppi_key_pt    (puppi_key_pt),
      .puppi_key_index (puppi_key_index),
      .puppi_done      (puppi_done),
      .puppi_descriptor(puppi_descriptor),
      .sort_start      (sort_start),
      .sort_descriptor (sort_descriptor),
      .sort_count      (sort_count),
      .sort_index_valid(sort_index_valid),
      .sort_index      (sort_index),
      .sort_status_set (sort_status_set)
  );

  // ---------------------------------------------------------------------------
  // Output formatter
  // ---------------------------------------------------------------------------
  fu_out #(
      .CANDIDATES(CANDIDATES)
  ) u_out (
      .clk                            (clk),
      .rst_n                          (rst_n_sync),
      .csr_config_bank0               (csr_config_bank0),
      .csr_config_bank1               (csr_config_bank1),
      .sort_start                     (sort_start),
      .sort_descriptor                (sort_descriptor),
      .sort_count                     (sort_count),
      .sort_index_valid               (sort_index_valid),
      .sort_index                     (sort_index),
      .pv_charged_read_data           (pv_charged_read_data),
      .puppi_neutral_payload_read_data(puppi_neutral_payload_read_data),
      .out_charged_read_enable        (out_charged_read_enable),
      .out_charged_read_address       (out_charged_read_address),
      .out_charged_read_bank          (out_charged_read_bank),
      .out_neutral_read_enable        (out_neutral_read_enable),
      .out_neutral_read_address       (out_neutral_read_address),
      .out_neutral_read_bank          (out_neutral_read_bank),
      .out_tdata                      (out_tdata),
      .out_tvalid                     (out_tvalid),
      .out_tready                     (out_tready),
      .out_tlast                      (out_tlast),
      .out_retire                     (out_retire),
      .out_retire_bank                (out_retire_bank),
      .out_emitted                    (out_emitted),
      .out_dropped                    (out_dropped),
      .out_status_set                 (out_status_set)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  fu_csr #(
      .TRACKS  (TRACKS),
      .HADRONIC(HADRONIC),
      .EM      (EM),
      .MUONS   (MUONS)
  ) u_csr (
      .clk                        (clk),
      .rst_n                      (rst_n_sync),
      .apb_paddr                  (apb_paddr),
      .apb_psel                   (apb_psel),
      .apb_penable                (apb_penable),
      .apb_pwrite                 (apb_pwrite),
      .apb_pwdata                 (apb_pwdata),
      .apb_pstrb                  (apb_pstrb),
      .apb_pprot                  (apb_pprot),
      .apb_prdata                 (apb_prdata),
      .apb_pready                 (apb_pready),
      .apb_pslverr                (apb_pslverr),
      .in_bank_latch              (in_bank_latch),
      .in_closing                 (in_closing),
      .in_discard                 (in_discard),
      .out_retire                 (out_retire),
      .out_retire_bank            (out_retire_bank),
      .out_emitted                (out_emitted),
      .out_dropped                (out_dropped),
      .status_set                 (status_set),
      .esum_gain_read_enable      (esum_gain_read_enable),
      .esum_gain_read_bank        (esum_gain_read_bank),
      .esum_gain_read_address     (esum_gain_read_address),
      .puppi_logistic_read_enable (puppi_logistic_read_enable),
      .puppi_logistic_read_bank   (puppi_logistic_read_bank),
      .puppi_logistic_read_address(puppi_logistic_read_address),
      .csr_enable                 (csr_enable),
      .csr_active_bank            (csr_active_bank),
      .csr_config_bank0           (csr_config_bank0),
      .csr_config_bank1           (csr_config_bank1),
      .csr_gain_read_data         (csr_gain_read_data),
      .csr_logistic_read_data     (csr_logistic_read_data),
      .irq                        (irq)
  );

endmodule
