// =============================================================================
// fu_vtx_top.v
// Vertex finder top level
// =============================================================================
`include "fu_vtx_defaults.vh"

module fu_vtx_top #(
    parameter TRACK_LINKS  = `FU_VTX_TRACK_LINKS,
    parameter LINK_TRACKS  = `FU_VTX_LINK_TRACKS,
    parameter OUTPUT_LINKS = `FU_VTX_OUTPUT_LINKS
) (
    input wire clk,
    input wire rst_n,

    input wire [TRACK_LINKS*VTX_WORD_WIDTH-1:0] track_tdata,
    input wire [               TRACK_LINKS-1:0] track_tvalid,
    input wire [               TRACK_LINKS-1:0] track_tlast,

    output wire [OUTPUT_LINKS*VTX_WORD_WIDTH-1:0] vertex_tdata,
    output wire [               OUTPUT_LINKS-1:0] vertex_tvalid,
    output wire [               OUTPUT_LINKS-1:0] vertex_tlast,

    input  wire [VTX_APB_ADDRESS_WIDTH-1:0] apb_paddr,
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
  `include "fu_vtx_fields.vh"
  `include "fu_vtx_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam MODE_BUS_WIDTH = OUTPUT_LINKS * VTX_MODE_WIDTH;
  localparam BINS_WIDTH = VTX_LANES * VTX_GLOBAL_WIDTH;
  localparam WINDOW_BINS_WIDTH = VTX_WINDOW_MAXIMUM * VTX_GLOBAL_WIDTH;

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
  wire                                          csr_enable;
  wire                                          csr_enable_set;
  wire [                 VTX_QUALITY_WIDTH-1:0] csr_quality_min;
  wire [                      VTX_PT_WIDTH-1:0] csr_pt_min;
  wire [                      VTX_PT_WIDTH-1:0] csr_pt_cap;
  wire [                  VTX_WINDOW_WIDTH-1:0] csr_window;
  wire [                     VTX_SUM_WIDTH-1:0] csr_vertex_min_sum;
  wire [                    MODE_BUS_WIDTH-1:0] csr_output_mode;

  wire [                       TRACK_LINKS-1:0] in_hist_object;
  wire [                       TRACK_LINKS-1:0] in_hist_header;
  wire [          TRACK_LINKS*VTX_PT_WIDTH-1:0] in_hist_pt;
  wire [     TRACK_LINKS*VTX_QUALITY_WIDTH-1:0] in_hist_quality;
  wire [TRACK_LINKS*VTX_HIST_ADDRESS_WIDTH-1:0] in_hist_word;
  wire [        TRACK_LINKS*VTX_LANE_WIDTH-1:0] in_hist_lane;
  wire                                          in_fill_bank;
  wire                                          in_accept;
  wire                                          in_close;
  wire                                          in_close_bank;
  wire [                VTX_EVENT_ID_WIDTH-1:0] in_close_event_id;
  wire [              VTX_FRONT_FLAG_WIDTH-1:0] in_close_flags;
  wire [                  VTX_WINDOW_WIDTH-1:0] in_close_window;
  wire [                     VTX_SUM_WIDTH-1:0] in_close_vertex_min_sum;
  wire [                    MODE_BUS_WIDTH-1:0] in_close_output_mode;
  wire                                          in_error_capacity;
  wire                                          in_error_range;
  wire                                          in_error_framing;
  wire                                          in_discard;

  wire [   TRACK_LINKS*VTX_HIST_WORD_WIDTH-1:0] hist_read_data;
  wire [             TRACK_LINKS*VTX_BANKS-1:0] hist_saturate;

  wire                                          merge_read_enable;
  wire [            VTX_HIST_ADDRESS_WIDTH-1:0] merge_read_word;
  wire                                          merge_read_bank;
  wire                                          merge_group_valid;
  wire                                          merge_group_first;
  wire                                          merge_group_last;
  wire [                        BINS_WIDTH-1:0] merge_group_bins;
  wire [                VTX_EVENT_ID_WIDTH-1:0] merge_event_id;
  wire [                    VTX_FLAG_WIDTH-1:0] merge_flags;
  wire [                  VTX_WINDOW_WIDTH-1:0] merge_window;
  wire [                     VTX_SUM_WIDTH-1:0] merge_vertex_min_sum;
  wire [                    MODE_BUS_WIDTH-1:0] merge_output_mode;

  wire                                          peak_done;
  wire [                                   1:0] peak_valid;
  wire [                VTX_POSITION_WIDTH-1:0] peak_position0;
  wire [                VTX_POSITION_WIDTH-1:0] peak_position1;
  wire [                     VTX_SUM_WIDTH-1:0] peak_sum0;
  wire [                     VTX_SUM_WIDTH-1:0] peak_sum1;
  wire [                 WINDOW_BINS_WIDTH-1:0] peak_bins0;
  wire [                 WINDOW_BINS_WIDTH-1:0] peak_bins1;
  wire [                VTX_EVENT_ID_WIDTH-1:0] peak_event_id;
  wire [                    VTX_FLAG_WIDTH-1:0] peak_flags;
  wire [                  VTX_WINDOW_WIDTH-1:0] peak_window;
  wire [                    MODE_BUS_WIDTH-1:0] peak_output_mode;

  wire                                          centroid_done;
  wire [                                   1:0] centroid_valid;
  wire [                      VTX_Z0_WIDTH-1:0] centroid_z0_0;
  wire [                      VTX_Z0_WIDTH-1:0] centroid_z0_1;
  wire [                     VTX_SUM_WIDTH-1:0] centroid_sum0;
  wire [                     VTX_SUM_WIDTH-1:0] centroid_sum1;
  wire [                VTX_EVENT_ID_WIDTH-1:0] centroid_event_id;
  wire [                    VTX_FLAG_WIDTH-1:0] centroid_flags;
  wire [                    MODE_BUS_WIDTH-1:0] centroid_output_mode;

  wire                                          out_event_done;
  wire [                VTX_EVENT_ID_WIDTH-1:0] out_event_id;
  wire [                    VTX_FLAG_WIDTH-1:0] out_event_flags;
  wire [              VTX_OUT_VERTEX_WIDTH-1:0] out_event_vertex;
  wire [                     VTX_SUM_WIDTH-1:0] out_event_sum0;
  wire [                     VTX_SUM_WIDTH-1:0] out_event_sum1;

  // ---------------------------------------------------------------------------
  // Link framing and event close
  // ---------------------------------------------------------------------------
  fu_vtx_in #(
      .TRACK_LINKS (TRACK_LINKS),
      .LINK_TRACKS (LINK_TRACKS),
      .OUTPUT_LINKS(OUTPUT_LINKS)
  ) u_in (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .track_tdata            (track_tdata),
      .track_tvalid           (track_tvalid),
      .track_tlast            (track_tlast),
      .csr_enable             (csr_enable),
      .csr_enable_set         (csr_enable_set),
      .csr_window             (csr_window),
      .csr_vertex_min_sum     (csr_vertex_min_sum),
      .csr_output_mode        (csr_output_mode),
      .in_hist_object         (in_hist_object),
      .in_hist_header         (in_hist_header),
      .in_hist_pt             (in_hist_pt),
      .in_hist_quality        (in_hist_quality),
      .in_hist_word           (in_hist_word),
      .in_hist_lane           (in_hist_lane),
      .in_fill_bank           (in_fill_bank),
      .in_accept              (in_accept),
      .in_close               (in_close),
      .in_close_bank          (in_close_bank),
      .in_close_event_id      (in_close_event_id),
      .in_close_flags         (in_close_flags),
      .in_close_window        (in_close_window),
      .in_close_vertex_min_sum(in_close_vertex_min_sum),
      .in_close_output_mode   (in_close_output_mode),
      .in_error_capacity      (in_error_capacity),
      .in_error_range         (in_error_range),
      .in_error_framing       (in_error_framing),
      .in_discard             (in_discard)
  );

  // ---------------------------------------------------------------------------
  // Partial histograms, one per link
  // ---------------------------------------------------------------------------
  genvar link;
  generate
    for (link = 0; link < TRACK_LINKS; link = link + 1) begin : g_hist
      fu_vtx_hist u_hist (
          .clk              (clk),
          .rst_n            (rst_n_sync),
          .in_hist_object   (in_hist_object[link]),
          .in_hist_header   (in_hist_header[link]),
          .in_hist_pt       (in_hist_pt[link*VTX_PT_WIDTH+:VTX_PT_WIDTH]),
          .in_hist_quality  (in_hist_quality[link*VTX_QUALITY_WIDTH+:VTX_QUALITY_WIDTH]),
          .in_hist_word     (in_hist_word[link*VTX_HIST_ADDRESS_WIDTH+:VTX_HIST_ADDRESS_WIDTH]),
          .in_hist_lane     (in_hist_lane[link*VTX_LANE_WIDTH+:VTX_LANE_WIDTH]),
          .in_fill_bank     (in_fill_bank),
          .csr_quality_min  (csr_quality_min),
          .csr_pt_min       (csr_pt_min),
          .csr_pt_cap       (csr_pt_cap),
          .merge_read_enable(merge_read_enable),
          .merge_read_word  (merge_read_word),
          .merge_read_bank  (merge_read_bank),
          .hist_read_data   (hist_read_data[link*VTX_HIST_WORD_WIDTH+:VTX_HIST_WORD_WIDTH]),
          .hist_saturate    (hist_saturate[link*VTX_BANKS+:VTX_BANKS])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Global histogram
  // ---------------------------------------------------------------------------
  fu_vtx_merge #(
      .TRACK_LINKS (TRACK_LINKS),
      .OUTPUT_LINKS(OUTPUT_LINKS)
  ) u_merge (
      .clk                    (clk),
      .rst_n                  (rst_n_sync),
      .in_close               (in_close),
      .in_close_bank          (in_close_bank),
      .in_close_event_id      (in_close_event_id),
      .in_close_flags         (in_close_flags),
      .in_close_window        (in_close_window),
      .in_close_vertex_min_sum(in_close_vertex_min_sum),
      .in_close_output_mode   (in_close_output_mode),
      .hist_read_data         (hist_read_data),
      .hist_saturate          (hist_saturate),
      .merge_read_enable      (merge_read_enable),
      .merge_read_word        (merge_read_word),
      .merge_read_bank        (merge_read_bank),
      .merge_group_valid      (merge_group_valid),
      .merge_group_first      (merge_group_first),
      .merge_group_last       (merge_group_last),
      .merge_group_bins       (merge_group_bins),
      .merge_event_id         (merge_event_id),
      .merge_flags            (merge_flags),
      .merge_window           (merge_window),
      .merge_vertex_min_sum   (merge_vertex_min_sum),
      .merge_output_mode      (merge_output_mode)
  );

  // ---------------------------------------------------------------------------
  // Peak search
  // ---------------------------------------------------------------------------
  fu_vtx_peak #(
      .OUTPUT_LINKS(OUTPUT_LINKS)
  ) u_peak (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .merge_group_valid   (merge_group_valid),
      .merge_group_first   (merge_group_first),
      .merge_group_last    (merge_group_last),
      .merge_group_bins    (merge_group_bins),
      .merge_event_id      (merge_event_id),
      .merge_flags         (merge_flags),
      .merge_window        (merge_window),
      .merge_vertex_min_sum(merge_vertex_min_sum),
      .merge_output_mode   (merge_output_mode),
      .peak_done           (peak_done),
      .peak_valid          (peak_valid),
      .peak_position0      (peak_position0),
      .peak_position1      (peak_position1),
      .peak_sum0           (peak_sum0),
      .peak_sum1           (peak_sum1),
      .peak_bins0          (peak_bins0),
      .peak_bins1          (peak_bins1),
      .peak_event_id       (peak_event_id),
      .peak_flags          (peak_flags),
      .peak_window         (peak_window),
      .peak_output_mode    (peak_output_mode)
  );

  // ---------------------------------------------------------------------------
  // Centroids
  // ---------------------------------------------------------------------------
  fu_vtx_centroid #(
      .OUTPUT_LINKS(OUTPUT_LINKS)
  ) u_centroid (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .peak_done           (peak_done),
      .peak_valid          (peak_valid),
      .peak_position0      (peak_position0),
      .peak_position1      (peak_position1),
      .peak_sum0           (peak_sum0),
      .peak_sum1           (peak_sum1),
      .peak_bins0          (peak_bins0),
      .peak_bins1          (peak_bins1),
      .peak_event_id       (peak_event_id),
      .peak_flags          (peak_flags),
      .peak_window         (peak_window),
      .peak_output_mode    (peak_output_mode),
      .centroid_done       (centroid_done),
      .centroid_valid      (centroid_valid),
      .centroid_z0_0       (centroid_z0_0),
      .centroid_z0_1       (centroid_z0_1),
      .centroid_sum0       (centroid_sum0),
      .centroid_sum1       (centroid_sum1),
      .centroid_event_id   (centroid_event_id),
      .centroid_flags      (centroid_flags),
      .centroid_output_mode(centroid_output_mode)
  );

  // ---------------------------------------------------------------------------
  // Output links
  // ---------------------------------------------------------------------------
  fu_vtx_out #(
      .OUTPUT_LINKS(OUTPUT_LINKS)
  ) u_out (
      .clk                 (clk),
      .rst_n               (rst_n_sync),
      .centroid_done       (centroid_done),
      .centroid_valid      (centroid_valid),
      .centroid_z0_0       (centroid_z0_0),
      .centroid_z0_1       (centroid_z0_1),
      .centroid_sum0       (centroid_sum0),
      .centroid_sum1       (centroid_sum1),
      .centroid_event_id   (centroid_event_id),
      .centroid_flags      (centroid_flags),
      .centroid_output_mode(centroid_output_mode),
      .vertex_tdata        (vertex_tdata),
      .vertex_tvalid       (vertex_tvalid),
      .vertex_tlast        (vertex_tlast),
      .out_event_done      (out_event_done),
      .out_event_id        (out_event_id),
      .out_event_flags     (out_event_flags),
      .out_event_vertex    (out_event_vertex),
      .out_event_sum0      (out_event_sum0),
      .out_event_sum1      (out_event_sum1)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  fu_vtx_csr #(
      .TRACK_LINKS (TRACK_LINKS),
      .LINK_TRACKS (LINK_TRACKS),
      .OUTPUT_LINKS(OUTPUT_LINKS)
  ) u_csr (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .apb_paddr         (apb_paddr),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq),
      .in_fill_bank      (in_fill_bank),
      .in_accept         (in_accept),
      .in_error_capacity (in_error_capacity),
      .in_error_range    (in_error_range),
      .in_error_framing  (in_error_framing),
      .in_discard        (in_discard),
      .out_event_done    (out_event_done),
      .out_event_id      (out_event_id),
      .out_event_flags   (out_event_flags),
      .out_event_vertex  (out_event_vertex),
      .out_event_sum0    (out_event_sum0),
      .out_event_sum1    (out_event_sum1),
      .csr_enable        (csr_enable),
      .csr_enable_set    (csr_enable_set),
      .csr_quality_min   (csr_quality_min),
      .csr_pt_min        (csr_pt_min),
      .csr_pt_cap        (csr_pt_cap),
      .csr_window        (csr_window),
      .csr_vertex_min_sum(csr_vertex_min_sum),
      .csr_output_mode   (csr_output_mode)
  );

endmodule
