// =============================================================================
// fu_jet_csr.v
// Jet engine APB registers and staged configuration
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_csr #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    clk,
    rst_n,
    apb_paddr,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq,
    in_fill_bank,
    in_accept,
    in_error_capacity,
    in_error_range,
    in_error_framing,
    in_error_order,
    in_error_region_flag,
    in_discard,
    out_event_done,
    out_event_id,
    out_event_flags,
    out_event_jets,
    out_event_met,
    out_event_met_phi,
    out_event_ht,
    csr_enable,
    csr_enable_set,
    csr_type_mask,
    csr_candidate_pt_min,
    csr_seed_pt_min,
    csr_cone_r2,
    csr_ht_jet_pt_min,
    csr_ht_eta_max,
    csr_region_enable,
    csr_region_flag_mask,
    csr_eta_offset,
    csr_phi_offset
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_csr_map.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DATA_WIDTH = 32;
  localparam STROBE_WIDTH = DATA_WIDTH / 8;
  localparam COUNTER_WIDTH = 32;
  localparam ENABLE_HISTORY = 3;
  localparam ID_FIELD_WIDTH = 8;
  localparam ETA_BUS_WIDTH = REGIONS * JET_ETA_WIDTH;
  localparam PHI_BUS_WIDTH = REGIONS * JET_PHI_WIDTH;

  // Events in flight from the accept edge to the edge ending C + L, at most
  // one per 63 cycles of that span
  localparam FLIGHT_MAXIMUM = (JET_LATENCY - JET_ACCEPT_OFFSET + JET_EVENT_INTERVAL - 1)
                            / JET_EVENT_INTERVAL;
  localparam FLIGHT_WIDTH = $clog2(FLIGHT_MAXIMUM + 1);

  // Region register slots
  localparam SLOT_LSB = 2;
  localparam SLOT_WIDTH = $clog2(JET_REGION_SLOTS);
  localparam SLOT_BASE_LSB = SLOT_LSB + SLOT_WIDTH;
  localparam [SLOT_WIDTH:0] SLOTS_USED = REGIONS[SLOT_WIDTH:0];

  // Configuration fields, packed in the order of the register map
  localparam CONFIG_TYPE_MASK_LSB = 0;
  localparam CONFIG_CANDIDATE_PT_MIN_LSB = CONFIG_TYPE_MASK_LSB + JET_TYPES;
  localparam CONFIG_SEED_PT_MIN_LSB = CONFIG_CANDIDATE_PT_MIN_LSB + JET_PT_WIDTH;
  localparam CONFIG_CONE_R2_LSB = CONFIG_SEED_PT_MIN_LSB + JET_PT_WIDTH;
  localparam CONFIG_HT_JET_PT_MIN_LSB = CONFIG_CONE_R2_LSB + JET_CONE_R2_WIDTH;
  localparam CONFIG_HT_ETA_MAX_LSB = CONFIG_HT_JET_PT_MIN_LSB + JET_PT_WIDTH;
  localparam CONFIG_REGION_ENABLE_LSB = CONFIG_HT_ETA_MAX_LSB + JET_ETA_WIDTH;
  localparam CONFIG_FLAG_MASK_LSB = CONFIG_REGION_ENABLE_LSB + REGIONS;
  localparam CONFIG_WIDTH = CONFIG_FLAG_MASK_LSB + JET_REGION_FLAGS_WIDTH;

  localparam [CONFIG_WIDTH-1:0] CONFIG_RESET = {
    JET_RESET_REGION_FLAG_MASK,
    {REGIONS{1'b1}},
    JET_RESET_HT_ETA_MAX,
    JET_RESET_HT_JET_PT_MIN,
    JET_RESET_CONE_R2,
    JET_RESET_SEED_PT_MIN,
    JET_RESET_CANDIDATE_PT_MIN,
    JET_RESET_TYPE_MASK
  };

  localparam [JET_CONE_R2_WIDTH-1:0] CONE_R2_MAXIMUM = JET_CONE_R2_MAXIMUM;
  localparam [JET_PHI_WIDTH-1:0] PHI_OFFSET_MAXIMUM = JET_PHI_STEPS - 1;
  localparam [DATA_WIDTH-1:0] CONFIG_ID = {
    JET_SEED_EXAMINE[ID_FIELD_WIDTH-1:0],
    JET_SEEDS[ID_FIELD_WIDTH-1:0],
    KEPT[ID_FIELD_WIDTH-1:0],
    REGIONS[ID_FIELD_WIDTH-1:0]
  };

  input wire clk;
  input wire rst_n;
  input wire [JET_APB_ADDRESS_WIDTH-1:0] apb_paddr;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [DATA_WIDTH-1:0] apb_pwdata;
  input wire [STROBE_WIDTH-1:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  output reg [DATA_WIDTH-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq;
  input wire [JET_BANK_WIDTH-1:0] in_fill_bank;
  input wire in_accept;
  input wire in_error_capacity;
  input wire in_error_range;
  input wire in_error_framing;
  input wire in_error_order;
  input wire in_error_region_flag;
  input wire in_discard;
  input wire out_event_done;
  input wire [JET_EVENT_ID_WIDTH-1:0] out_event_id;
  input wire [JET_FLAG_WIDTH-1:0] out_event_flags;
  input wire [JET_SEED_INDEX_WIDTH-1:0] out_event_jets;
  input wire [JET_PT_WIDTH-1:0] out_event_met;
  input wire [JET_PHI_WIDTH-1:0] out_event_met_phi;
  input wire [JET_PT_WIDTH-1:0] out_event_ht;
  output reg csr_enable;
  output reg csr_enable_set;
  output wire [JET_TYPES-1:0] csr_type_mask;
  output wire [JET_PT_WIDTH-1:0] csr_candidate_pt_min;
  output wire [JET_PT_WIDTH-1:0] csr_seed_pt_min;
  output wire [JET_CONE_R2_WIDTH-1:0] csr_cone_r2;
  output wire [JET_PT_WIDTH-1:0] csr_ht_jet_pt_min;
  output wire [JET_ETA_WIDTH-1:0] csr_ht_eta_max;
  output wire [REGIONS-1:0] csr_region_enable;
  output wire [JET_REGION_FLAGS_WIDTH-1:0] csr_region_flag_mask;
  output wire [ETA_BUS_WIDTH-1:0] csr_eta_offset;
  output wire [PHI_BUS_WIDTH-1:0] csr_phi_offset;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  wire hit_control = (apb_paddr == JET_ADDR_CONTROL);
  wire hit_status = (apb_paddr == JET_ADDR_STATUS);
  wire hit_sticky = (apb_paddr == JET_ADDR_STICKY);
  wire hit_irq_enable = (apb_paddr == JET_ADDR_IRQ_ENABLE);
  wire hit_event_count = (apb_paddr == JET_ADDR_EVENT_COUNT);
  wire hit_discard_count = (apb_paddr == JET_ADDR_DISCARD_COUNT);
  wire hit_config_id = (apb_paddr == JET_ADDR_CONFIG_ID);
  wire hit_last_event = (apb_paddr == JET_ADDR_LAST_EVENT);
  wire hit_last_met = (apb_paddr == JET_ADDR_LAST_MET);
  wire hit_last_ht = (apb_paddr == JET_ADDR_LAST_HT);

  wire hit_type_mask = (apb_paddr == JET_ADDR_TYPE_MASK);
  wire hit_candidate_pt_min = (apb_paddr == JET_ADDR_CANDIDATE_PT_MIN);
  wire hit_seed_pt_min = (apb_paddr == JET_ADDR_SEED_PT_MIN);
  wire hit_cone_r2 = (apb_paddr == JET_ADDR_CONE_R2);
  wire hit_ht_jet_pt_min = (apb_paddr == JET_ADDR_HT_JET_PT_MIN);
  wire hit_ht_eta_max = (apb_paddr == JET_ADDR_HT_ETA_MAX);
  wire hit_region_enable = (apb_paddr == JET_ADDR_REGION_ENABLE);
  wire hit_flag_mask = (apb_paddr == JET_ADDR_REGION_FLAG_MASK);

  wire active_type_mask = (apb_paddr == JET_ADDR_TYPE_MASK + JET_ACTIVE_OFFSET);
  wire active_candidate_pt_min = (apb_paddr == JET_ADDR_CANDIDATE_PT_MIN + JET_ACTIVE_OFFSET);
  wire active_seed_pt_min = (apb_paddr == JET_ADDR_SEED_PT_MIN + JET_ACTIVE_OFFSET);
  wire active_cone_r2 = (apb_paddr == JET_ADDR_CONE_R2 + JET_ACTIVE_OFFSET);
  wire active_ht_jet_pt_min = (apb_paddr == JET_ADDR_HT_JET_PT_MIN + JET_ACTIVE_OFFSET);
  wire active_ht_eta_max = (apb_paddr == JET_ADDR_HT_ETA_MAX + JET_ACTIVE_OFFSET);
  wire active_region_enable = (apb_paddr == JET_ADDR_REGION_ENABLE + JET_ACTIVE_OFFSET);
  wire active_flag_mask = (apb_paddr == JET_ADDR_REGION_FLAG_MASK + JET_ACTIVE_OFFSET);

  // Configuration fields of the addressed register, one mask per copy
  wire [CONFIG_WIDTH-1:0] pick_staging_config = {
    {JET_REGION_FLAGS_WIDTH{hit_flag_mask}},
    {REGIONS{hit_region_enable}},
    {JET_ETA_WIDTH{hit_ht_eta_max}},
    {JET_PT_WIDTH{hit_ht_jet_pt_min}},
    {JET_CONE_R2_WIDTH{hit_cone_r2}},
    {JET_PT_WIDTH{hit_seed_pt_min}},
    {JET_PT_WIDTH{hit_candidate_pt_min}},
    {JET_TYPES{hit_type_mask}}
  };
  wire [CONFIG_WIDTH-1:0] pick_active_config = {
    {JET_REGION_FLAGS_WIDTH{active_flag_mask}},
    {REGIONS{active_region_enable}},
    {JET_ETA_WIDTH{active_ht_eta_max}},
    {JET_PT_WIDTH{active_ht_jet_pt_min}},
    {JET_CONE_R2_WIDTH{active_cone_r2}},
    {JET_PT_WIDTH{active_seed_pt_min}},
    {JET_PT_WIDTH{active_candidate_pt_min}},
    {JET_TYPES{active_type_mask}}
  };
  wire hit_config = |pick_staging_config;
  wire active_config = |pick_active_config;

  // Region slots of regions at or above REGIONS are unmapped.
  wire [SLOT_WIDTH-1:0] slot = apb_paddr[SLOT_LSB+:SLOT_WIDTH];
  wire [JET_APB_ADDRESS_WIDTH-1:0] slot_base = {
    apb_paddr[JET_APB_ADDRESS_WIDTH-1:SLOT_BASE_LSB], {SLOT_BASE_LSB{1'b0}}
  };
  wire slot_used = ({1'b0, slot} < SLOTS_USED) & (apb_paddr[SLOT_LSB-1:0] == {SLOT_LSB{1'b0}});
  wire hit_region = slot_used & (slot_base == JET_ADDR_REGION_OFFSET);
  wire active_region = slot_used & (slot_base == JET_ADDR_REGION_OFFSET + JET_ACTIVE_OFFSET);

  reg [REGIONS-1:0] region_select;
  integer slot_index;

  always @(*) begin
    for (slot_index = 0; slot_index < REGIONS; slot_index = slot_index + 1) begin
      region_select[slot_index] = (slot == slot_index[SLOT_WIDTH-1:0]);
    end
  end

  wire [REGIONS-1:0] write_region = {REGIONS{hit_region}} & region_select;

  wire hit_staging = hit_config | hit_region;
  wire mapped = hit_control | hit_status | hit_sticky | hit_irq_enable | hit_event_count
              | hit_discard_count | hit_config_id | hit_last_event | hit_last_met | hit_last_ht
              | hit_staging | active_config | active_region;

  // ---------------------------------------------------------------------------
  // Staging and active copies
  // ---------------------------------------------------------------------------
  // Both copies are held inverted. The library's flop with asynchronous reset
  // has only an inverted output, and the inverted sense lets synthesis leave
  // out the inverters behind the flops, among them one on every csr_* bit.
  reg [CONFIG_WIDTH-1:0] staging_n;
  reg [ETA_BUS_WIDTH-1:0] staging_eta_n;
  reg [PHI_BUS_WIDTH-1:0] staging_phi_n;
  reg [CONFIG_WIDTH-1:0] active_n;
  reg [ETA_BUS_WIDTH-1:0] active_eta_n;
  reg [PHI_BUS_WIDTH-1:0] active_phi_n;

  wire [CONFIG_WIDTH-1:0] staging = ~staging_n;
  wire [ETA_BUS_WIDTH-1:0] staging_eta = ~staging_eta_n;
  wire [PHI_BUS_WIDTH-1:0] staging_phi = ~staging_phi_n;
  wire [CONFIG_WIDTH-1:0] active = ~active_n;
  wire [ETA_BUS_WIDTH-1:0] active_eta = ~active_eta_n;
  wire [PHI_BUS_WIDTH-1:0] active_phi = ~active_phi_n;

  // Offsets of the addressed slot in each copy
  reg [JET_ETA_WIDTH-1:0] staging_eta_selected;
  reg [JET_PHI_WIDTH-1:0] staging_phi_selected;
  reg [JET_ETA_WIDTH-1:0] active_eta_selected;
  reg [JET_PHI_WIDTH-1:0] active_phi_selected;
  integer select_index;

  always @(*) begin
    staging_eta_selected = {JET_ETA_WIDTH{1'b0}};
    staging_phi_selected = {JET_PHI_WIDTH{1'b0}};
    active_eta_selected  = {JET_ETA_WIDTH{1'b0}};
    active_phi_selected  = {JET_PHI_WIDTH{1'b0}};
    for (select_index = 0; select_index < REGIONS; select_index = select_index + 1) begin
      staging_eta_selected = staging_eta_selected
                           | ({JET_ETA_WIDTH{region_select[select_index]}}
                              & staging_eta[select_index*JET_ETA_WIDTH+:JET_ETA_WIDTH]);
      staging_phi_selected = staging_phi_selected
                           | ({JET_PHI_WIDTH{region_select[select_index]}}
                              & staging_phi[select_index*JET_PHI_WIDTH+:JET_PHI_WIDTH]);
      active_eta_selected = active_eta_selected
                          | ({JET_ETA_WIDTH{region_select[select_index]}}
                             & active_eta[select_index*JET_ETA_WIDTH+:JET_ETA_WIDTH]);
      active_phi_selected = active_phi_selected
                          | ({JET_PHI_WIDTH{region_select[select_index]}}
                             & active_phi[select_index*JET_PHI_WIDTH+:JET_PHI_WIDTH]);
    end
  end

  wire [JET_ETA_WIDTH-1:0] eta_picked = ({JET_ETA_WIDTH{hit_region}} & staging_eta_selected)
                                      | ({JET_ETA_WIDTH{active_region}} & active_eta_selected);
  wire [JET_PHI_WIDTH-1:0] phi_picked = ({JET_PHI_WIDTH{hit_region}} & staging_phi_selected)
                                      | ({JET_PHI_WIDTH{active_region}} & active_phi_selected);
  wire [CONFIG_WIDTH-1:0] config_picked = (staging & pick_staging_config)
                                        | (active & pick_active_config);

  // Write data and strobes in the field layout of each copy
  wire [DATA_WIDTH-1:0] strobe_mask = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };
  wire [CONFIG_WIDTH-1:0] config_data = {
    apb_pwdata[JET_REGION_FLAGS_WIDTH-1:0],
    apb_pwdata[REGIONS-1:0],
    apb_pwdata[JET_ETA_WIDTH-1:0],
    apb_pwdata[JET_PT_WIDTH-1:0],
    apb_pwdata[JET_CONE_R2_WIDTH-1:0],
    apb_pwdata[JET_PT_WIDTH-1:0],
    apb_pwdata[JET_PT_WIDTH-1:0],
    apb_pwdata[JET_TYPES-1:0]
  };
  wire [CONFIG_WIDTH-1:0] config_strobe = {
    strobe_mask[JET_REGION_FLAGS_WIDTH-1:0],
    strobe_mask[REGIONS-1:0],
    strobe_mask[JET_ETA_WIDTH-1:0],
    strobe_mask[JET_PT_WIDTH-1:0],
    strobe_mask[JET_CONE_R2_WIDTH-1:0],
    strobe_mask[JET_PT_WIDTH-1:0],
    strobe_mask[JET_PT_WIDTH-1:0],
    strobe_mask[JET_TYPES-1:0]
  };
  wire [JET_ETA_WIDTH-1:0] eta_data = apb_pwdata[JET_OFFSET_ETA_LSB+:JET_ETA_WIDTH];
  wire [JET_PHI_WIDTH-1:0] phi_data = apb_pwdata[JET_OFFSET_PHI_LSB+:JET_PHI_WIDTH];
  wire [JET_ETA_WIDTH-1:0] eta_strobe = strobe_mask[JET_OFFSET_ETA_LSB+:JET_ETA_WIDTH];
  wire [JET_PHI_WIDTH-1:0] phi_strobe = strobe_mask[JET_OFFSET_PHI_LSB+:JET_PHI_WIDTH];

  // Resulting values of the two checked fields
  wire [JET_CONE_R2_WIDTH-1:0] cone_r2_staging = staging[CONFIG_CONE_R2_LSB+:JET_CONE_R2_WIDTH];
  wire [JET_CONE_R2_WIDTH-1:0] cone_r2_written =
      (cone_r2_staging & ~strobe_mask[JET_CONE_R2_WIDTH-1:0])
    | (apb_pwdata[JET_CONE_R2_WIDTH-1:0] & strobe_mask[JET_CONE_R2_WIDTH-1:0]);
  wire [JET_PHI_WIDTH-1:0] phi_written = (staging_phi_selected & ~phi_strobe)
                                       | (phi_data & phi_strobe);

  // ---------------------------------------------------------------------------
  // Transfer timing and refusal
  // ---------------------------------------------------------------------------
  // A transfer is decided in its first access cycle, where a write takes
  // effect and read data are captured, and completes from flops one cycle
  // later.
  reg response_ready;
  reg response_ready_n;
  reg response_error;
  reg commit_pending;
  reg commit_pending_n;

  wire sample = apb_psel & apb_penable & ~response_ready;

  wire cone_r2_bad = (apb_pstrb[0] | apb_pstrb[1])
                   & ((cone_r2_written == {JET_CONE_R2_WIDTH{1'b0}})
                      | (cone_r2_written > CONE_R2_MAXIMUM));
  wire phi_bad = (apb_pstrb[2] | apb_pstrb[3]) & (phi_written > PHI_OFFSET_MAXIMUM);
  wire write_refused = (hit_staging & commit_pending) | (hit_cone_r2 & cone_r2_bad)
                     | (hit_region & phi_bad);
  wire refused = ~mapped | (apb_pwrite & write_refused);
  wire write_accept = sample & apb_pwrite & ~refused;

  // The same condition from the inverted copy of response_ready. The staging
  // copies load with write_accept and hold with the inverse of this one, so
  // to the mapper the two terms are not each other's inverse and every
  // staging bit maps to one gate rather than to a two-cell multiplexer.
  wire write_accept_copy = apb_psel & apb_penable & response_ready_n & apb_pwrite & ~refused;

  assign apb_pready  = response_ready;
  assign apb_pslverr = response_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_ready   <= 1'b0;
      response_ready_n <= 1'b1;
      response_error   <= 1'b0;
    end else begin
      response_ready   <= sample;
      response_ready_n <= ~sample;
      response_error   <= sample & refused;
    end
  end

  // ---------------------------------------------------------------------------
  // Control and commit
  // ---------------------------------------------------------------------------
  reg [ENABLE_HISTORY-1:0] enable_history;
  reg [FLIGHT_WIDTH-1:0] flight_count;

  wire write_control = write_accept & hit_control & apb_pstrb[0];
  wire commit_request = write_control & apb_pwdata[JET_CONTROL_COMMIT_BIT];
  wire empty = (flight_count == {FLIGHT_WIDTH{1'b0}});
  wire idle = ~csr_enable & ~(|enable_history) & empty;
  wire commit_boundary = in_accept | idle;
  wire commit_apply = commit_pending & commit_boundary;
  // Hold term of the active copy, from the inverted copy of commit_pending
  // for the same reason as write_accept_copy
  wire commit_held = commit_pending_n | ~commit_boundary;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_enable       <= 1'b0;
      csr_enable_set   <= 1'b0;
      enable_history   <= {ENABLE_HISTORY{1'b0}};
      commit_pending   <= 1'b0;
      commit_pending_n <= 1'b1;
      flight_count     <= {FLIGHT_WIDTH{1'b0}};
    end else begin
      if (write_control) begin
        csr_enable <= apb_pwdata[JET_CONTROL_ENABLE_BIT];
      end
      csr_enable_set <= write_control & apb_pwdata[JET_CONTROL_ENABLE_BIT] & ~csr_enable;
      enable_history <= {enable_history[ENABLE_HISTORY-2:0], csr_enable};
      // A COMMIT written while one is pending adds nothing.
      commit_pending <= ~commit_apply & (commit_pending | commit_request);
      commit_pending_n <= commit_apply | ~(commit_pending | commit_request);
      flight_count <= flight_count + {{FLIGHT_WIDTH - 1{1'b0}}, in_accept}
                                   - {{FLIGHT_WIDTH - 1{1'b0}}, out_event_done};
    end
  end

  // ---------------------------------------------------------------------------
  // Staging writes and commit
  // ---------------------------------------------------------------------------
  wire [CONFIG_WIDTH-1:0] config_load = {CONFIG_WIDTH{write_accept}} & pick_staging_config
                                      & config_strobe;
  wire [CONFIG_WIDTH-1:0] config_hold = ~({CONFIG_WIDTH{write_accept_copy}} & pick_staging_config
                                        & config_strobe);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_n <= ~CONFIG_RESET;
    end else begin
      staging_n <= (config_load & ~config_data) | (config_hold & staging_n);
    end
  end

  // Each region takes the strobed bytes of a write to its own slot.
  reg [ETA_BUS_WIDTH-1:0] eta_load;
  reg [ETA_BUS_WIDTH-1:0] eta_hold;
  reg [PHI_BUS_WIDTH-1:0] phi_load;
  reg [PHI_BUS_WIDTH-1:0] phi_hold;
  integer write_index;

  always @(*) begin
    for (write_index = 0; write_index < REGIONS; write_index = write_index + 1) begin
      eta_load[write_index*JET_ETA_WIDTH+:JET_ETA_WIDTH] =
          {JET_ETA_WIDTH{write_accept & write_region[write_index]}} & eta_strobe;
      eta_hold[write_index*JET_ETA_WIDTH+:JET_ETA_WIDTH] =
          ~({JET_ETA_WIDTH{write_accept_copy & write_region[write_index]}} & eta_strobe);
      phi_load[write_index*JET_PHI_WIDTH+:JET_PHI_WIDTH] =
          {JET_PHI_WIDTH{write_accept & write_region[write_index]}} & phi_strobe;
      phi_hold[write_index*JET_PHI_WIDTH+:JET_PHI_WIDTH] =
          ~({JET_PHI_WIDTH{write_accept_copy & write_region[write_index]}} & phi_strobe);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_eta_n <= {ETA_BUS_WIDTH{1'b1}};
      staging_phi_n <= {PHI_BUS_WIDTH{1'b1}};
    end else begin
      staging_eta_n <= (eta_load & ~{REGIONS{eta_data}}) | (eta_hold & staging_eta_n);
      staging_phi_n <= (phi_load & ~{REGIONS{phi_data}}) | (phi_hold & staging_phi_n);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_n     <= ~CONFIG_RESET;
      active_eta_n <= {ETA_BUS_WIDTH{1'b1}};
      active_phi_n <= {PHI_BUS_WIDTH{1'b1}};
    end else begin
      active_n <= ({CONFIG_WIDTH{commit_apply}} & staging_n)
                | ({CONFIG_WIDTH{commit_held}} & active_n);
      active_eta_n <= ({ETA_BUS_WIDTH{commit_apply}} & staging_eta_n)
                    | ({ETA_BUS_WIDTH{commit_held}} & active_eta_n);
      active_phi_n <= ({PHI_BUS_WIDTH{commit_apply}} & staging_phi_n)
                    | ({PHI_BUS_WIDTH{commit_held}} & active_phi_n);
    end
  end

  assign csr_type_mask        = active[CONFIG_TYPE_MASK_LSB+:JET_TYPES];
  assign csr_candidate_pt_min = active[CONFIG_CANDIDATE_PT_MIN_LSB+:JET_PT_WIDTH];
  assign csr_seed_pt_min      = active[CONFIG_SEED_PT_MIN_LSB+:JET_PT_WIDTH];
  assign csr_cone_r2          = active[CONFIG_CONE_R2_LSB+:JET_CONE_R2_WIDTH];
  assign csr_ht_jet_pt_min    = active[CONFIG_HT_JET_PT_MIN_LSB+:JET_PT_WIDTH];
  assign csr_ht_eta_max       = active[CONFIG_HT_ETA_MAX_LSB+:JET_ETA_WIDTH];
  assign csr_region_enable    = active[CONFIG_REGION_ENABLE_LSB+:REGIONS];
  assign csr_region_flag_mask = active[CONFIG_FLAG_MASK_LSB+:JET_REGION_FLAGS_WIDTH];
  assign csr_eta_offset       = active_eta;
  assign csr_phi_offset       = active_phi;

  // ---------------------------------------------------------------------------
  // Sticky bits and interrupt
  // ---------------------------------------------------------------------------
  reg [JET_FLAG_WIDTH-1:0] sticky;
  reg [JET_FLAG_WIDTH-1:0] irq_enable;

  wire [JET_FLAG_WIDTH-1:0] sticky_set;
  wire [JET_FLAG_WIDTH-1:0] sticky_clear = (write_accept & hit_sticky)
                                         ? apb_pwdata[JET_FLAG_WIDTH-1:0]
                                           & strobe_mask[JET_FLAG_WIDTH-1:0]
                                         : {JET_FLAG_WIDTH{1'b0}};

  assign sticky_set[JET_FLAG_CAPACITY] = in_error_capacity;
  assign sticky_set[JET_FLAG_RANGE] = in_error_range;
  assign sticky_set[JET_FLAG_FRAMING] = in_error_framing;
  assign sticky_set[JET_FLAG_DISCARD] = in_discard;
  assign sticky_set[JET_FLAG_ORDER] = in_error_order;
  assign sticky_set[JET_FLAG_REGION_FLAG] = in_error_region_flag;
  assign sticky_set[JET_FLAG_SEED_LIMIT] = out_event_done & out_event_flags[JET_FLAG_SEED_LIMIT];
  assign sticky_set[JET_FLAG_SATURATE] = out_event_done & out_event_flags[JET_FLAG_SATURATE];

  // A set and a clear with one edge leave the bit set.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky     <= {JET_FLAG_WIDTH{1'b0}};
      irq_enable <= {JET_FLAG_WIDTH{1'b0}};
    end else begin
      sticky <= (sticky & ~sticky_clear) | sticky_set;
      if (write_accept && hit_irq_enable) begin
        irq_enable <= (irq_enable & ~strobe_mask[JET_FLAG_WIDTH-1:0])
                    | (apb_pwdata[JET_FLAG_WIDTH-1:0] & strobe_mask[JET_FLAG_WIDTH-1:0]);
      end
    end
  end

  assign irq = |(sticky & irq_enable);

  // ---------------------------------------------------------------------------
  // Counters and last event
  // ---------------------------------------------------------------------------
  reg [COUNTER_WIDTH-1:0] event_count;
  reg [COUNTER_WIDTH-1:0] discard_count;
  reg [JET_EVENT_ID_WIDTH-1:0] last_event_id;
  reg [JET_SEED_INDEX_WIDTH-1:0] last_jets;
  reg [JET_FLAG_WIDTH-1:0] last_flags;
  reg [JET_PT_WIDTH-1:0] last_met;
  reg [JET_PHI_WIDTH-1:0] last_met_phi;
  reg [JET_PT_WIDTH-1:0] last_ht;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_count   <= {COUNTER_WIDTH{1'b0}};
      discard_count <= {COUNTER_WIDTH{1'b0}};
    end else begin
      event_count   <= event_count + {{COUNTER_WIDTH - 1{1'b0}}, out_event_done};
      discard_count <= discard_count + {{COUNTER_WIDTH - 1{1'b0}}, in_discard};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_event_id <= {JET_EVENT_ID_WIDTH{1'b0}};
      last_jets     <= {JET_SEED_INDEX_WIDTH{1'b0}};
      last_flags    <= {JET_FLAG_WIDTH{1'b0}};
      last_met      <= {JET_PT_WIDTH{1'b0}};
      last_met_phi  <= {JET_PHI_WIDTH{1'b0}};
      last_ht       <= {JET_PT_WIDTH{1'b0}};
    end else if (out_event_done) begin
      last_event_id <= out_event_id;
      last_jets     <= out_event_jets;
      last_flags    <= out_event_flags;
      last_met      <= out_event_met;
      last_met_phi  <= out_event_met_phi;
      last_ht       <= out_event_ht;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  wire [DATA_WIDTH-1:0] control_word = {{DATA_WIDTH - 2{1'b0}}, commit_pending, csr_enable};
  wire [DATA_WIDTH-1:0] status_word = {
    {DATA_WIDTH - JET_STATUS_FILL_BANK_LSB - JET_BANK_WIDTH{1'b0}},
    in_fill_bank,
    idle,
    empty,
    commit_pending
  };
  wire [DATA_WIDTH-1:0] last_event_word = {
    {DATA_WIDTH - JET_LAST_FLAGS_LSB - JET_FLAG_WIDTH{1'b0}}, last_flags, last_jets, last_event_id
  };
  wire [DATA_WIDTH-1:0] last_met_word = {
    {DATA_WIDTH - JET_LAST_ANGLE_LSB - JET_PHI_WIDTH{1'b0}}, last_met_phi, last_met
  };

  // Every configuration field sits at bit 0 of its register.
  wire [DATA_WIDTH-1:0] config_word =
      {{DATA_WIDTH - JET_TYPES{1'b0}}, config_picked[CONFIG_TYPE_MASK_LSB+:JET_TYPES]}
    | {{DATA_WIDTH - JET_PT_WIDTH{1'b0}}, config_picked[CONFIG_CANDIDATE_PT_MIN_LSB+:JET_PT_WIDTH]}
    | {{DATA_WIDTH - JET_PT_WIDTH{1'b0}}, config_picked[CONFIG_SEED_PT_MIN_LSB+:JET_PT_WIDTH]}
    | {{DATA_WIDTH - JET_CONE_R2_WIDTH{1'b0}}, config_picked[CONFIG_CONE_R2_LSB+:JET_CONE_R2_WIDTH]}
    | {{DATA_WIDTH - JET_PT_WIDTH{1'b0}}, config_picked[CONFIG_HT_JET_PT_MIN_LSB+:JET_PT_WIDTH]}
    | {{DATA_WIDTH - JET_ETA_WIDTH{1'b0}}, config_picked[CONFIG_HT_ETA_MAX_LSB+:JET_ETA_WIDTH]}
    | {{DATA_WIDTH - REGIONS{1'b0}}, config_picked[CONFIG_REGION_ENABLE_LSB+:REGIONS]}
    | {
        {DATA_WIDTH - JET_REGION_FLAGS_WIDTH{1'b0}},
        config_picked[CONFIG_FLAG_MASK_LSB+:JET_REGION_FLAGS_WIDTH]
      };
  wire [DATA_WIDTH-1:0] region_word = {
    {DATA_WIDTH - JET_OFFSET_PHI_LSB - JET_PHI_WIDTH{1'b0}},
    phi_picked,
    {JET_OFFSET_PHI_LSB - JET_ETA_WIDTH{1'b0}},
    eta_picked
  };

  wire [DATA_WIDTH-1:0] read_value =
      ({DATA_WIDTH{hit_control}} & control_word)
    | ({DATA_WIDTH{hit_status}} & status_word)
    | ({DATA_WIDTH{hit_sticky}} & {{DATA_WIDTH - JET_FLAG_WIDTH{1'b0}}, sticky})
    | ({DATA_WIDTH{hit_irq_enable}} & {{DATA_WIDTH - JET_FLAG_WIDTH{1'b0}}, irq_enable})
    | ({DATA_WIDTH{hit_event_count}} & event_count)
    | ({DATA_WIDTH{hit_discard_count}} & discard_count)
    | ({DATA_WIDTH{hit_config_id}} & CONFIG_ID)
    | ({DATA_WIDTH{hit_last_event}} & last_event_word)
    | ({DATA_WIDTH{hit_last_met}} & last_met_word)
    | ({DATA_WIDTH{hit_last_ht}} & {{DATA_WIDTH - JET_PT_WIDTH{1'b0}}, last_ht})
    | config_word
    | region_word;

  // Read data is zero outside the cycle that completes a read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_prdata <= {DATA_WIDTH{1'b0}};
    end else if (sample && !apb_pwrite) begin
      apb_prdata <= read_value;
    end else begin
      apb_prdata <= {DATA_WIDTH{1'b0}};
    end
  end

  // Strobes of the bytes above every implemented field
  wire unused_bits = &{1'b0, apb_pprot, strobe_mask[DATA_WIDTH-1:JET_OFFSET_PHI_LSB+JET_PHI_WIDTH]};

endmodule
