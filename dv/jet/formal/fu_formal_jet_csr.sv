// =============================================================================
// fu_formal_jet_csr.sv
// Formal harness for the staging and commit rule
// =============================================================================

module fu_formal_jet_csr #(
    parameter REGIONS = 2,
    parameter KEPT    = 2
) (
    input wire        clk,
    input wire        rst_n,
    input wire [15:0] apb_paddr,
    input wire        apb_psel,
    input wire        apb_penable,
    input wire        apb_pwrite,
    input wire [31:0] apb_pwdata,
    input wire [ 3:0] apb_pstrb,
    input wire [ 2:0] apb_pprot,
    input wire [ 1:0] in_fill_bank,
    input wire        in_accept,
    input wire        in_error_capacity,
    input wire        in_error_range,
    input wire        in_error_framing,
    input wire        in_error_order,
    input wire        in_error_region_flag,
    input wire        in_discard,
    input wire        event_done,
    input wire [15:0] out_event_id,
    input wire [ 7:0] out_event_flags,
    input wire [ 3:0] out_event_jets,
    input wire [15:0] out_event_met,
    input wire [10:0] out_event_met_phi,
    input wire [15:0] out_event_ht
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_csr_map.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ETA_BUS_WIDTH = REGIONS * JET_ETA_WIDTH;
  localparam PHI_BUS_WIDTH = REGIONS * JET_PHI_WIDTH;
  localparam CONFIG_WIDTH = JET_TYPES + 3 * JET_PT_WIDTH + JET_CONE_R2_WIDTH + JET_ETA_WIDTH
                          + REGIONS + JET_REGION_FLAGS_WIDTH;
  localparam COPY_WIDTH = CONFIG_WIDTH + ETA_BUS_WIDTH + PHI_BUS_WIDTH;

  localparam FLIGHT_WIDTH = 3;
  localparam integer FLIGHT_EVENTS = (JET_LATENCY - JET_ACCEPT_OFFSET + JET_EVENT_INTERVAL - 1)
                                   / JET_EVENT_INTERVAL;
  localparam [FLIGHT_WIDTH-1:0] FLIGHT_LIMIT = FLIGHT_EVENTS[FLIGHT_WIDTH-1:0];

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire                              out_event_done;
  wire [                      31:0] apb_prdata;
  wire                              apb_pready;
  wire                              apb_pslverr;
  wire                              irq;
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

  fu_jet_csr #(
      .REGIONS(REGIONS),
      .KEPT   (KEPT)
  ) u_csr (
      .clk                 (clk),
      .rst_n               (rst_n),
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

  // The active copy as the datapath sees it, and the staging copy in the
  // same field order
  wire [COPY_WIDTH-1:0] active_copy = {
    csr_phi_offset,
    csr_eta_offset,
    csr_region_flag_mask,
    csr_region_enable,
    csr_ht_eta_max,
    csr_ht_jet_pt_min,
    csr_cone_r2,
    csr_seed_pt_min,
    csr_candidate_pt_min,
    csr_type_mask
  };
  wire [COPY_WIDTH-1:0] staging_copy = {u_csr.staging_phi, u_csr.staging_eta, u_csr.staging};

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // APB requester
  // ---------------------------------------------------------------------------
  // PENABLE comes only with PSEL, and the access phase ends with the cycle
  // in which PREADY is high. Addresses, data and strobes are free, and so is
  // the time between transfers.
  reg  access_q;
  reg  ready_access_q;

  wire access = apb_psel & apb_penable;
  wire sampled = access & ~access_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q       <= 1'b0;
      ready_access_q <= 1'b0;
    end else begin
      access_q       <= access;
      ready_access_q <= access & apb_pready;
    end
  end

  // ---------------------------------------------------------------------------
  // Events in flight
  // ---------------------------------------------------------------------------
  // An event is in flight from its accept edge to the edge ending C + L, in
  // whose cycle out_event_done is high. The harness counts them and lets
  // out_event_done come in any cycle with an event in flight, so the time
  // from the accept to the result is free. At most four events are in
  // flight at once, since accepts are at least 63 cycles apart.
  reg [FLIGHT_WIDTH-1:0] flight;

  wire flight_empty = (flight == {FLIGHT_WIDTH{1'b0}});

  assign out_event_done = event_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight <= {FLIGHT_WIDTH{1'b0}};
    end else begin
      flight <= flight + {{FLIGHT_WIDTH - 1{1'b0}}, in_accept}
                       - {{FLIGHT_WIDTH - 1{1'b0}}, event_done};
    end
  end

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (!first_cycle && rst_n) begin
      assume (!apb_penable || apb_psel);
      assume (!ready_access_q || !apb_penable);
      assume (!event_done || !flight_empty);
      assume (!in_accept || event_done || flight != FLIGHT_LIMIT);
    end
  end

  // ---------------------------------------------------------------------------
  // Commit model
  // ---------------------------------------------------------------------------
  // The block is idle in cycle X when ENABLE is clear in X - 3 to X and no
  // event is in flight. A pending commit applies with the edge ending an
  // accept cycle or an idle cycle. A COMMIT write at that edge leaves
  // nothing pending.
  reg [2:0] enable_history;
  reg commit_pending;

  wire idle = !csr_enable && enable_history == 3'b000 && flight_empty;
  wire apply = commit_pending && (in_accept || idle);

  wire word_aligned = apb_paddr[1:0] == 2'b00;
  wire staging_address = word_aligned
      && ((apb_paddr >= JET_ADDR_TYPE_MASK && apb_paddr <= JET_ADDR_REGION_FLAG_MASK)
          || (apb_paddr >= JET_ADDR_REGION_OFFSET
              && apb_paddr < JET_ADDR_REGION_OFFSET + 4 * REGIONS));
  wire staging_write = sampled && apb_pwrite && staging_address;
  wire commit_write = sampled && apb_pwrite && apb_paddr == JET_ADDR_CONTROL && apb_pstrb[0]
                    && apb_pwdata[JET_CONTROL_COMMIT_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_history <= 3'b000;
      commit_pending <= 1'b0;
    end else begin
      enable_history <= {enable_history[1:0], csr_enable};
      commit_pending <= !apply && (commit_pending || commit_write);
    end
  end

  // Values of the cycle before
  reg live_q;
  reg apply_q;
  reg refused_q;
  reg sampled_q;
  reg staging_write_q;
  reg [COPY_WIDTH-1:0] active_q;
  reg [COPY_WIDTH-1:0] staging_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q          <= 1'b0;
      apply_q         <= 1'b0;
      refused_q       <= 1'b0;
      sampled_q       <= 1'b0;
      staging_write_q <= 1'b0;
    end else begin
      live_q          <= 1'b1;
      apply_q         <= apply;
      refused_q       <= staging_write && commit_pending;
      sampled_q       <= sampled;
      staging_write_q <= staging_write && !commit_pending;
    end
  end

  always @(posedge clk) begin
    active_q  <= active_copy;
    staging_q <= staging_copy;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (!first_cycle && rst_n) begin
      a_ready_after_sample : assert (apb_pready == sampled_q);
      a_pending_model : assert (u_csr.commit_pending == commit_pending);
      a_enable_set : assert (csr_enable_set == (csr_enable && !enable_history[0]));
    end
    if (!first_cycle && rst_n && live_q) begin
      // The active copy changes only by a commit, and takes the whole
      // staging copy with one edge
      a_active_only_by_commit : assert (active_copy == active_q || apply_q);
      a_active_whole_copy : assert (!apply_q || active_copy == staging_q);

      // A staging write while a commit is pending changes nothing
      a_pending_write_refused :
      assert (!refused_q || (staging_copy == staging_q && apb_pready && apb_pslverr));
      a_staging_only_by_write : assert (staging_copy == staging_q || staging_write_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (!first_cycle && rst_n) begin
      c_apply_at_accept : cover (apply && in_accept && staging_copy != active_copy);
      c_apply_when_idle : cover (apply && !in_accept && staging_copy != active_copy);
      c_refused_write : cover (staging_write && commit_pending && apb_pstrb == 4'hF);
      c_write_at_apply : cover (staging_write && apply);
      c_commit_at_apply : cover (commit_write && apply);
      c_pending_in_flight :
      cover (commit_pending && !in_accept && csr_enable == 1'b0
          && enable_history == 3'b000 && !flight_empty);
    end
  end

endmodule
