// =============================================================================
// fu_jet_top.v
// Jet and missing-energy engine top level
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_top #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    input wire clk,
    input wire rst_n,

    input  wire [REGIONS*JET_WORD_WIDTH-1:0] region_tdata,
    input  wire [               REGIONS-1:0] region_tvalid,
    input  wire [               REGIONS-1:0] region_tlast,
    output wire [               REGIONS-1:0] region_tready,

    output wire [JET_WORD_WIDTH-1:0] jet_tdata,
    output wire                      jet_tvalid,
    output wire                      jet_tlast,

    input  wire [JET_APB_ADDRESS_WIDTH-1:0] apb_paddr,
    input  wire                             apb_psel,
    input  wire                             apb_penable,
    input  wire                             apb_pwrite,
    input  wire [                     31:0] apb_pwdata,
    input  wire [                      3:0] apb_pstrb,
    input  wire [                      2:0] apb_pprot,
    output wire [                     31:0] apb_prdata,
    output wire                             apb_pready,
    output wire                             apb_pslverr,

    output wire irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ETA_BUS_WIDTH = REGIONS * JET_ETA_WIDTH;
  localparam PHI_BUS_WIDTH = REGIONS * JET_PHI_WIDTH;
  localparam POSITION_BUS_WIDTH = REGIONS * JET_POSITION_WIDTH;
  localparam STORE_BUS_WIDTH = REGIONS * JET_STORE_WIDTH;
  localparam COUNT_WIDTH = JET_BANKS * JET_KEPT_COUNT_WIDTH;
  localparam COUNT_BUS_WIDTH = REGIONS * COUNT_WIDTH;
  localparam SEED_ETA_WIDTH = JET_SEEDS * JET_ETA_WIDTH;
  localparam SEED_PHI_WIDTH = JET_SEEDS * JET_PHI_WIDTH;
  localparam JET_PT_BUS_WIDTH = JET_SEEDS * JET_PT_WIDTH;
  localparam CONSTITUENT_BUS_WIDTH = JET_SEEDS * JET_CONSTITUENT_WIDTH;
  localparam SEED_INDEX_BUS_WIDTH = JET_SEEDS * JET_SEED_INDEX_WIDTH;

  // ---------------------------------------------------------------------------
  // Parameter range
  // ---------------------------------------------------------------------------
  generate
    if (REGIONS < 2 || REGIONS > 24 || KEPT < 1 || KEPT > 8) begin : g_size_check
      fu_jet_top_size_outside_datasheet_range u_size_check ();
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

  assign region_tready = {REGIONS{rst_n_sync}};

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  wire                              csr_enable;
  wire                              csr_enable_set;
  wire [             JET_TYPES-1:0] csr_type_mask;
  wire [          JET_PT_WIDTH-1:0] csr_candidate_pt_min;
  wire [          JET_PT_WIDTH-1:0] csr_seed_pt_min;
  wire [     JET_CONE_R2_WIDTH-1:0] csr_cone_r2;
  wire [          JET_PT_WIDTH-1:0] csr_ht_jet_pt_min;
  wire [         JET_ETA_WIDTH-1:0] csr_ht_eta_max;
  wire [               REGIONS-1:0] csr_region_enable;
  wire [JET_REGION_FLAGS_WIDTH-1:0] csr_region_flag_mask;
  wire [         ETA_BUS_WIDTH-1:0] csr_eta_offset;
  wire [         PHI_BUS_WIDTH-1:0] csr_phi_offset;

  wire [               REGIONS-1:0] in_store_write;
  wire [               REGIONS-1:0] in_store_clear;
  wire [    POSITION_BUS_WIDTH-1:0] in_store_position;
  wire [       STORE_BUS_WIDTH-1:0] in_store_data;
  wire [        JET_BANK_WIDTH-1:0] in_fill_bank;
  wire                              in_accept;
  wire                              in_event_start;
  wire [        JET_DESC_WIDTH-1:0] in_event_descriptor;
  wire                              in_error_capacity;
  wire                              in_error_range;
  wire                              in_error_framing;
  wire                              in_error_order;
  wire                              in_error_region_flag;
  wire                              in_discard;

  wire [       STORE_BUS_WIDTH-1:0] store_seed_data;
  wire [       STORE_BUS_WIDTH-1:0] store_cluster_data;
  wire [       COUNT_BUS_WIDTH-1:0] store_count;

  wire [               REGIONS-1:0] seed_read_enable;
  wire [        JET_BANK_WIDTH-1:0] seed_read_bank;
  wire [    POSITION_BUS_WIDTH-1:0] seed_read_position;
  wire                              seed_done;
  wire [        JET_DESC_WIDTH-1:0] seed_descriptor;
  wire [  JET_SEED_INDEX_WIDTH-1:0] seed_count;
  wire [        SEED_ETA_WIDTH-1:0] seed_eta;
  wire [        SEED_PHI_WIDTH-1:0] seed_phi;

  wire [               REGIONS-1:0] cluster_read_enable;
  wire [        JET_BANK_WIDTH-1:0] cluster_read_bank;
  wire [    POSITION_BUS_WIDTH-1:0] cluster_read_position;
  wire                              cluster_done;
  wire [        JET_DESC_WIDTH-1:0] cluster_descriptor;
  wire [  JET_SEED_INDEX_WIDTH-1:0] cluster_jet_count;
  wire [      JET_PT_BUS_WIDTH-1:0] cluster_jet_pt;
  wire [        SEED_ETA_WIDTH-1:0] cluster_jet_eta;
  wire [        SEED_PHI_WIDTH-1:0] cluster_jet_phi;
  wire [ CONSTITUENT_BUS_WIDTH-1:0] cluster_jet_constituents;
  wire [      JET_VECTOR_WIDTH-1:0] cluster_met_x;
  wire [      JET_VECTOR_WIDTH-1:0] cluster_met_y;
  wire [          JET_PT_WIDTH-1:0] cluster_scalar_sum;
  wire [      JET_VECTOR_WIDTH-1:0] cluster_mht_x;
  wire [      JET_VECTOR_WIDTH-1:0] cluster_mht_y;

  wire                              sums_done;
  wire [        JET_DESC_WIDTH-1:0] sums_descriptor;
  wire [  JET_SEED_INDEX_WIDTH-1:0] sums_jet_count;
  wire [      JET_PT_BUS_WIDTH-1:0] sums_jet_pt;
  wire [        SEED_ETA_WIDTH-1:0] sums_jet_eta;
  wire [        SEED_PHI_WIDTH-1:0] sums_jet_phi;
  wire [ CONSTITUENT_BUS_WIDTH-1:0] sums_jet_constituents;
  wire [  SEED_INDEX_BUS_WIDTH-1:0] sums_jet_seed;
  wire [          JET_PT_WIDTH-1:0] sums_met;
  wire [         JET_PHI_WIDTH-1:0] sums_met_phi;
  wire [          JET_PT_WIDTH-1:0] sums_scalar_sum;
  wire [          JET_PT_WIDTH-1:0] sums_mht;
  wire [         JET_PHI_WIDTH-1:0] sums_mht_phi;
  wire [          JET_PT_WIDTH-1:0] sums_ht;

  wire                              out_event_done;
  wire [    JET_EVENT_ID_WIDTH-1:0] out_event_id;
  wire [        JET_FLAG_WIDTH-1:0] out_event_flags;
  wire [  JET_SEED_INDEX_WIDTH-1:0] out_event_jets;
  wire [          JET_PT_WIDTH-1:0] out_event_met;
  wire [         JET_PHI_WIDTH-1:0] out_event_met_phi;
  wire [          JET_PT_WIDTH-1:0] out_event_ht;

  // ---------------------------------------------------------------------------
  // Region framing, keeping rule and event close
  // ---------------------------------------------------------------------------
  fu_jet_in #(
      .REGIONS(REGIONS),
      .KEPT   (KEPT)
  ) u_in (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .region_tdata        (region_tdata),
      .region_tvalid       (region_tvalid),
      .region_tlast        (region_tlast),
      .csr_enable          (csr_enable),
      .csr_enable_set      (csr_enable_set),
      .csr_type_mask       (csr_type_mask),
      .csr_candidate_pt_min(csr_candidate_pt_min),
      .csr_seed_pt_min     (csr_seed_pt_min),
      .csr_cone_r2         (csr_cone_r2),
      .csr_ht_jet_pt_min   (csr_ht_jet_pt_min),
      .csr_ht_eta_max      (csr_ht_eta_max),
      .csr_region_enable   (csr_region_enable),
      .csr_region_flag_mask(csr_region_flag_mask),
      .csr_eta_offset      (csr_eta_offset),
      .csr_phi_offset      (csr_phi_offset),
      .in_store_write      (in_store_write),
      .in_store_clear      (in_store_clear),
      .in_store_position   (in_store_position),
      .in_store_data       (in_store_data),
      .in_fill_bank        (in_fill_bank),
      .in_accept           (in_accept),
      .in_event_start      (in_event_start),
      .in_event_descriptor (in_event_descriptor),
      .in_error_capacity   (in_error_capacity),
      .in_error_range      (in_error_range),
      .in_error_framing    (in_error_framing),
      .in_error_order      (in_error_order),
      .in_error_region_flag(in_error_region_flag),
      .in_discard          (in_discard)
  );

  // ---------------------------------------------------------------------------
  // Kept candidate stores, one per region
  // ---------------------------------------------------------------------------
  genvar region;
  generate
    for (region = 0; region < REGIONS; region = region + 1) begin : g_store
      fu_jet_store #(
          .KEPT(KEPT)
      ) u_store (
          .clk                  (clk),
          .rst_n                (rst_n_sync),
          .in_store_write       (in_store_write[region]),
          .in_store_clear       (in_store_clear[region]),
          .in_store_position    (in_store_position[region*JET_POSITION_WIDTH+:JET_POSITION_WIDTH]),
          .in_store_data        (in_store_data[region*JET_STORE_WIDTH+:JET_STORE_WIDTH]),
          .in_fill_bank         (in_fill_bank),
          .in_accept            (in_accept),
          .seed_read_enable     (seed_read_enable[region]),
          .seed_read_bank       (seed_read_bank),
          .seed_read_position   (seed_read_position[region*JET_POSITION_WIDTH+:JET_POSITION_WIDTH]),
          .cluster_read_enable  (cluster_read_enable[region]),
          .cluster_read_bank    (cluster_read_bank),
          .cluster_read_position(cluster_read_position[region*JET_POSITION_WIDTH+:JET_POSITION_WIDTH]),
          .store_seed_data      (store_seed_data[region*JET_STORE_WIDTH+:JET_STORE_WIDTH]),
          .store_cluster_data   (store_cluster_data[region*JET_STORE_WIDTH+:JET_STORE_WIDTH]),
          .store_count          (store_count[region*COUNT_WIDTH+:COUNT_WIDTH])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Global order and seeds
  // ---------------------------------------------------------------------------
  fu_jet_seed #(
      .REGIONS(REGIONS),
      .KEPT   (KEPT)
  ) u_seed (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .in_event_start     (in_event_start),
      .in_event_descriptor(in_event_descriptor),
      .store_seed_data    (store_seed_data),
      .store_count        (store_count),
      .seed_read_enable   (seed_read_enable),
      .seed_read_bank     (seed_read_bank),
      .seed_read_position (seed_read_position),
      .seed_done          (seed_done),
      .seed_descriptor    (seed_descriptor),
      .seed_count         (seed_count),
      .seed_eta           (seed_eta),
      .seed_phi           (seed_phi)
  );

  // ---------------------------------------------------------------------------
  // Clustering and vector sums
  // ---------------------------------------------------------------------------
  fu_jet_cluster #(
      .REGIONS(REGIONS),
      .KEPT   (KEPT)
  ) u_cluster (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .seed_done               (seed_done),
      .seed_descriptor         (seed_descriptor),
      .seed_count              (seed_count),
      .seed_eta                (seed_eta),
      .seed_phi                (seed_phi),
      .store_cluster_data      (store_cluster_data),
      .store_count             (store_count),
      .cluster_read_enable     (cluster_read_enable),
      .cluster_read_bank       (cluster_read_bank),
      .cluster_read_position   (cluster_read_position),
      .cluster_done            (cluster_done),
      .cluster_descriptor      (cluster_descriptor),
      .cluster_jet_count       (cluster_jet_count),
      .cluster_jet_pt          (cluster_jet_pt),
      .cluster_jet_eta         (cluster_jet_eta),
      .cluster_jet_phi         (cluster_jet_phi),
      .cluster_jet_constituents(cluster_jet_constituents),
      .cluster_met_x           (cluster_met_x),
      .cluster_met_y           (cluster_met_y),
      .cluster_scalar_sum      (cluster_scalar_sum),
      .cluster_mht_x           (cluster_mht_x),
      .cluster_mht_y           (cluster_mht_y)
  );

  // ---------------------------------------------------------------------------
  // Jet order, HT, magnitudes and angles
  // ---------------------------------------------------------------------------
  fu_jet_sums #(
      .REGIONS(REGIONS)
  ) u_sums (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .cluster_done            (cluster_done),
      .cluster_descriptor      (cluster_descriptor),
      .cluster_jet_count       (cluster_jet_count),
      .cluster_jet_pt          (cluster_jet_pt),
      .cluster_jet_eta         (cluster_jet_eta),
      .cluster_jet_phi         (cluster_jet_phi),
      .cluster_jet_constituents(cluster_jet_constituents),
      .cluster_met_x           (cluster_met_x),
      .cluster_met_y           (cluster_met_y),
      .cluster_scalar_sum      (cluster_scalar_sum),
      .cluster_mht_x           (cluster_mht_x),
      .cluster_mht_y           (cluster_mht_y),
      .sums_done               (sums_done),
      .sums_descriptor         (sums_descriptor),
      .sums_jet_count          (sums_jet_count),
      .sums_jet_pt             (sums_jet_pt),
      .sums_jet_eta            (sums_jet_eta),
      .sums_jet_phi            (sums_jet_phi),
      .sums_jet_constituents   (sums_jet_constituents),
      .sums_jet_seed           (sums_jet_seed),
      .sums_met                (sums_met),
      .sums_met_phi            (sums_met_phi),
      .sums_scalar_sum         (sums_scalar_sum),
      .sums_mht                (sums_mht),
      .sums_mht_phi            (sums_mht_phi),
      .sums_ht                 (sums_ht)
  );

  // ---------------------------------------------------------------------------
  // Result link
  // ---------------------------------------------------------------------------
  fu_jet_out #(
      .REGIONS(REGIONS)
  ) u_out (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .sums_done            (sums_done),
      .sums_descriptor      (sums_descriptor),
      .sums_jet_count       (sums_jet_count),
      .sums_jet_pt          (sums_jet_pt),
      .sums_jet_eta         (sums_jet_eta),
      .sums_jet_phi         (sums_jet_phi),
      .sums_jet_constituents(sums_jet_constituents),
      .sums_jet_seed        (sums_jet_seed),
      .sums_met             (sums_met),
      .sums_met_phi         (sums_met_phi),
      .sums_scalar_sum      (sums_scalar_sum),
      .sums_mht             (sums_mht),
      .sums_mht_phi         (sums_mht_phi),
      .sums_ht              (sums_ht),
      .jet_tdata            (jet_tdata),
      .jet_tvalid           (jet_tvalid),
      .jet_tlast            (jet_tlast),
      .out_event_done       (out_event_done),
      .out_event_id         (out_event_id),
      .out_event_flags      (out_event_flags),
      .out_event_jets       (out_event_jets),
      .out_event_met        (out_event_met),
      .out_event_met_phi    (out_event_met_phi),
      .out_event_ht         (out_event_ht)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  fu_jet_csr #(
      .REGIONS(REGIONS),
      .KEPT   (KEPT)
  ) u_csr (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .apb_paddr           (apb_paddr),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr),
      .irq                 (irq),
      .in_fill_bank        (in_fill_bank),
      .in_accept           (in_accept),
      .in_error_capacity   (in_error_capacity),
      .in_error_range      (in_error_range),
      .in_error_framing    (in_error_framing),
      .in_error_order      (in_error_order),
      .in_error_region_flag(in_error_region_flag),
      .in_discard          (in_discard),
      .out_event_done      (out_event_done),
      .out_event_id        (out_event_id),
      .out_event_flags     (out_event_flags),
      .out_event_jets      (out_event_jets),
      .out_event_met       (out_event_met),
      .out_event_met_phi   (out_event_met_phi),
      .out_event_ht        (out_event_ht),
      .csr_enable          (csr_enable),
      .csr_enable_set      (csr_enable_set),
      .csr_type_mask       (csr_type_mask),
      .csr_candidate_pt_min(csr_candidate_pt_min),
      .csr_seed_pt_min     (csr_seed_pt_min),
      .csr_cone_r2         (csr_cone_r2),
      .csr_ht_jet_pt_min   (csr_ht_jet_pt_min),
      .csr_ht_eta_max      (csr_ht_eta_max),
      .csr_region_enable   (csr_region_enable),
      .csr_region_flag_mask(csr_region_flag_mask),
      .csr_eta_offset      (csr_eta_offset),
      .csr_phi_offset      (csr_phi_offset)
  );

endmodule
