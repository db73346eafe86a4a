// =============================================================================
// fu_puppi.v
// PUPPI pair array and neutral weights
// =============================================================================
`include "fu_defaults.vh"

module fu_puppi #(
    parameter TRACKS     = `FU_TRACKS,
    parameter NEUTRALS   = `FU_HADRONIC + `FU_EM,
    parameter PAIR_UNITS = `FU_PAIR_UNITS
) (
    clk,
    rst_n,
    csr_config_bank0,
    csr_config_bank1,
    csr_logistic_read_data,
    esum_done,
    esum_descriptor,
    esum_neutral_count,
    esum_neutral_keep,
    esum_neutral_reference,
    esum_neutral_read_data,
    esum_forward_read_data,
    pv_done,
    pv_reference_count,
    pv_reference_read_data,
    out_neutral_read_enable,
    out_neutral_read_address,
    out_neutral_read_bank,
    puppi_neutral_read_enable,
    puppi_neutral_read_address,
    puppi_neutral_read_bank,
    puppi_forward_read_enable,
    puppi_forward_read_address,
    puppi_forward_read_bank,
    puppi_reference_read_enable,
    puppi_reference_read_address,
    puppi_reference_read_bank,
    puppi_logistic_read_enable,
    puppi_logistic_read_bank,
    puppi_logistic_read_address,
    puppi_start,
    puppi_key_strobe,
    puppi_key_valid,
    puppi_key_pt,
    puppi_key_index,
    puppi_done,
    puppi_descriptor,
    puppi_neutral_payload_read_data,
    puppi_status_set
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_descriptor.vh"
  `include "fu_schedule.vh"
  `include "fu_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  // The first reference reaches chain stage 0 four cycles after the front
  // load: slot count, position encode, read, chain register. A pair unit
  // holds its sum six cycles after the reference reaches its chain stage, and
  // the weight pipeline presents the key seven cycles after the sum capture.
  localparam PASS_CYCLES = PUPPI_SECOND_BLOCK;
  localparam PASS_SLOT_WIDTH = $clog2(PASS_CYCLES);
  localparam UNIT_WIDTH = (PAIR_UNITS > 2) ? $clog2(PAIR_UNITS) : 1;
  localparam SLOTS = 2 * PAIR_UNITS;
  localparam NUMBER_WIDTH = $clog2(SLOTS);
  localparam RECORD_DEPTH = SLOTS;
  localparam NEUTRAL_NUMBER_LIMIT = 1 << (INDEX_WIDTH - 1);
  localparam CHAIN_LATENCY = 4;
  localparam PAIR_LATENCY = 6;
  localparam DRAIN_LATENCY = 7;
  localparam SQUARE_STAGE = 4;
  localparam FIRST_KEY_DELAY = CHAIN_LATENCY + PASS_CYCLES - 1 + PAIR_LATENCY + DRAIN_LATENCY;
  localparam START_DELAY = PUPPI_START_OFFSET - ESUM_DONE_OFFSET - FIRST_KEY_DELAY;
  localparam START_COUNT_WIDTH = $clog2(START_DELAY + 1);
  localparam DRAIN_LOAD_COUNT = CHAIN_LATENCY + PASS_CYCLES - 1 + PAIR_LATENCY - 2;
  localparam [PASS_SLOT_WIDTH-1:0] DRAIN_LOAD_SLOT = DRAIN_LOAD_COUNT - PASS_CYCLES;
  localparam [PASS_SLOT_WIDTH-1:0] PASS_LAST = PASS_CYCLES - 1;
  localparam [PASS_SLOT_WIDTH-1:0] UNIT_SLOTS = PAIR_UNITS[PASS_SLOT_WIDTH-1:0];
  localparam [PASS_SLOT_WIDTH-1:0] TRACK_SLOTS = TRACKS[PASS_SLOT_WIDTH-1:0];
  localparam [NUMBER_WIDTH-1:0] SECOND_PASS_BASE = PAIR_UNITS[NUMBER_WIDTH-1:0];
  localparam [START_COUNT_WIDTH-1:0] START_COUNT_LOAD = START_DELAY[START_COUNT_WIDTH-1:0];
  localparam [START_COUNT_WIDTH-1:0] START_COUNT_FIRE = 1;
  localparam [CLUSTER_INDEX_WIDTH-1:0] NO_POSITION = {CLUSTER_INDEX_WIDTH{1'b1}};
  localparam PT_CLIP_WIDTH = $clog2(PT2_CLIP + 1);
  localparam [PT_CLIP_WIDTH-1:0] PT_CLIP_MAXIMUM = PT2_CLIP[PT_CLIP_WIDTH-1:0];
  localparam NEUTRAL_FIELDS_WIDTH = NEUTRAL_RECORD_OVERLAP_BIT + 1;
  localparam RECORD_WIDTH = NEUTRAL_FIELDS_WIDTH + 1;

  input wire clk;
  input wire rst_n;
  input wire [CFG_WIDTH-1:0] csr_config_bank0;
  input wire [CFG_WIDTH-1:0] csr_config_bank1;
  input wire [WEIGHT_WIDTH-1:0] csr_logistic_read_data;
  input wire esum_done;
  input wire [DESC_WIDTH-1:0] esum_descriptor;
  // The list length and pv_done are read by the bound checker only. Kept
  // neutrals come from the keep mask.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CLUSTER_INDEX_WIDTH-1:0] esum_neutral_count;
  input wire pv_done;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [NEUTRALS-1:0] esum_neutral_keep;
  input wire [NEUTRALS-1:0] esum_neutral_reference;
  // Cluster indices are not needed, and forward references use pT, eta, phi
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NEUTRAL_RECORD_WIDTH-1:0] esum_neutral_read_data;
  input wire [NEUTRAL_RECORD_WIDTH-1:0] esum_forward_read_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CLUSTER_INDEX_WIDTH-1:0] pv_reference_count;
  input wire [REFERENCE_RECORD_WIDTH-1:0] pv_reference_read_data;
  input wire out_neutral_read_enable;
  input wire [TRACK_INDEX_WIDTH-1:0] out_neutral_read_address;
  input wire out_neutral_read_bank;
  output reg puppi_neutral_read_enable;
  output reg [CLUSTER_INDEX_WIDTH-1:0] puppi_neutral_read_address;
  output wire puppi_neutral_read_bank;
  output reg puppi_forward_read_enable;
  output reg [CLUSTER_INDEX_WIDTH-1:0] puppi_forward_read_address;
  output wire puppi_forward_read_bank;
  output reg puppi_reference_read_enable;
  output reg [TRACK_INDEX_WIDTH-1:0] puppi_reference_read_address;
  output wire [SLOT_WIDTH-1:0] puppi_reference_read_bank;
  output wire puppi_logistic_read_enable;
  output wire puppi_logistic_read_bank;
  output wire [LOGISTIC_ADDRESS_WIDTH-1:0] puppi_logistic_read_address;
  output wire puppi_start;
  output wire puppi_key_strobe;
  output wire puppi_key_valid;
  output wire [PT_WIDTH-1:0] puppi_key_pt;
  output wire [INDEX_WIDTH-1:0] puppi_key_index;
  output wire puppi_done;
  output wire [DESC_WIDTH-1:0] puppi_descriptor;
  output wire [PAYLOAD_WIDTH-1:0] puppi_neutral_payload_read_data;
  output wire [STATUS_WIDTH-1:0] puppi_status_set;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  generate
    // The reference chain shifts from one unit into the next
    if (PAIR_UNITS < 2) begin : g_error_pair_units
      fu_puppi_error_pair_units_below_two u_error ();
    end
    // Key indices of neutrals run from 32 to 63
    if (SLOTS > NEUTRAL_NUMBER_LIMIT) begin : g_error_slots
      fu_puppi_error_kept_neutrals_exceed_key_indices u_error ();
    end
    // One reference enters the chain per cycle of a pass
    if (TRACKS > PASS_CYCLES) begin : g_error_tracks
      fu_puppi_error_tracks_exceed_pass u_error ();
    end
    // The all-ones position marks a track reference
    if (NEUTRALS > NO_POSITION) begin : g_error_neutrals
      fu_puppi_error_neutrals_exceed_positions u_error ();
    end
  endgenerate

  // Lowest set bit of a list mask, and the mask without it
  function automatic [CLUSTER_INDEX_WIDTH-1:0] lowest_position;
    input [NEUTRALS-1:0] mask;
    reg     [NEUTRALS-1:0] lowest;
    integer                position;
    begin
      lowest          = mask & ~(mask -{{(NEUTRALS - 1) {1'b0}}, 1'b1});
      lowest_position = {CLUSTER_INDEX_WIDTH{1'b0}};
      for (position = 0; position < NEUTRALS; position = position + 1) begin
        if (lowest[position]) begin
          lowest_position = lowest_position | position[CLUSTER_INDEX_WIDTH-1:0];
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Start delay
  // ---------------------------------------------------------------------------
  // The array starts START_DELAY cycles after esum_done so that the first key
  // lands on its schedule slot. The reference count changes at the next
  // pv_done, which can come before the delay ends, so it is held here.
  reg  [  START_COUNT_WIDTH-1:0] start_count;
  reg  [CLUSTER_INDEX_WIDTH-1:0] start_reference_count;
  wire                           front_load = (start_count == START_COUNT_FIRE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_count           <= {START_COUNT_WIDTH{1'b0}};
      start_reference_count <= {CLUSTER_INDEX_WIDTH{1'b0}};
    end else begin
      if (esum_done) begin
        start_count           <= START_COUNT_LOAD;
        start_reference_count <= pv_reference_count;
      end else if (start_count != {START_COUNT_WIDTH{1'b0}}) begin
        start_count <= start_count - START_COUNT_FIRE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Front sequencer
  // ---------------------------------------------------------------------------
  reg                        front_active;
  reg                        front_pass;
  reg  [PASS_SLOT_WIDTH-1:0] front_slot;
  wire                       front_pass_end = (front_slot == PASS_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_active <= 1'b0;
      front_pass   <= 1'b0;
      front_slot   <= {PASS_SLOT_WIDTH{1'b0}};
    end else if (front_load) begin
      front_active <= 1'b1;
      front_pass   <= 1'b0;
      front_slot   <= {PASS_SLOT_WIDTH{1'b0}};
    end else if (front_active) begin
      if (front_pass_end) begin
        front_active <= ~front_pass;
        front_pass   <= 1'b1;
        front_slot   <= {PASS_SLOT_WIDTH{1'b0}};
      end else begin
        front_slot <= front_slot + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event configuration
  // ---------------------------------------------------------------------------
  // Unit pipelines of one event still run when the next event's first
  // neutrals load, so the cone is held per event parity.
  wire [MODE_WIDTH-1:0] load_mode = esum_descriptor[DESC_MODE_LSB+:MODE_WIDTH];
  // Only the cone is read from the bank here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CFG_WIDTH-1:0] load_config = esum_descriptor[DESC_BANK_BIT] ? csr_config_bank1 : csr_config_bank0;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [CUT_WIDTH-1:0] load_cone;

  always @(*) begin
    case (load_mode)
      MODE_BARREL: load_cone = load_config[CFG_MODE_LSB+CFG_CONE+:CUT_WIDTH];
      MODE_ENDCAP: load_cone = load_config[CFG_MODE_LSB+CFG_MODE_WIDTH+CFG_CONE+:CUT_WIDTH];
      MODE_FORWARD: load_cone = load_config[CFG_MODE_LSB+2*CFG_MODE_WIDTH+CFG_CONE+:CUT_WIDTH];
      default: load_cone = {CUT_WIDTH{1'b0}};
    endcase
  end

  reg                           front_parity;
  reg                           front_forward;
  reg                           front_list_bank;
  reg [         SLOT_WIDTH-1:0] front_reference_bank;
  reg [CLUSTER_INDEX_WIDTH-1:0] front_reference_count;
  reg [          CUT_WIDTH-1:0] cone0;
  reg [          CUT_WIDTH-1:0] cone1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_parity          <= 1'b0;
      front_forward         <= 1'b0;
      front_list_bank       <= 1'b0;
      front_reference_bank  <= {SLOT_WIDTH{1'b0}};
      front_reference_count <= {CLUSTER_INDEX_WIDTH{1'b0}};
    end else if (front_load) begin
      front_parity          <= ~front_parity;
      front_forward         <= (load_mode == MODE_FORWARD);
      front_list_bank       <= esum_descriptor[DESC_SLOT4_LSB];
      front_reference_bank  <= esum_descriptor[DESC_SLOT3_LSB+:SLOT_WIDTH];
      front_reference_count <= start_reference_count;
    end
  end

  always @(posedge clk) begin
    if (front_load & front_parity) begin
      cone0 <= load_cone;
    end
    if (front_load & ~front_parity) begin
      cone1 <= load_cone;
    end
  end

  assign puppi_neutral_read_bank   = front_list_bank;
  assign puppi_forward_read_bank   = front_list_bank;
  assign puppi_reference_read_bank = front_reference_bank;

  // ---------------------------------------------------------------------------
  // Neutral loads
  // ---------------------------------------------------------------------------
  // Kept neutral n is the n-th set bit of the keep mask. Pass two goes on
  // from the mask that pass one left.
  reg [NEUTRALS-1:0] keep_mask;
  wire load_request = front_active & (front_slot < UNIT_SLOTS);
  wire keep_found = |keep_mask;
  wire [CLUSTER_INDEX_WIDTH-1:0] keep_position = lowest_position(keep_mask);
  wire [NEUTRALS-1:0] keep_remaining = keep_mask & (keep_mask - {{(NEUTRALS - 1) {1'b0}}, 1'b1});

  reg load_valid_r1;
  reg load_found_r1;
  reg [PASS_SLOT_WIDTH-1:0] load_slot_r1;
  reg [NUMBER_WIDTH-1:0] load_number_r1;
  reg load_valid_r2;
  reg load_found_r2;
  reg [PASS_SLOT_WIDTH-1:0] load_slot_r2;
  reg [NUMBER_WIDTH-1:0] load_number_r2;
  reg [CLUSTER_INDEX_WIDTH-1:0] load_position_r2;

  wire [NUMBER_WIDTH-1:0] front_slot_number = front_slot[NUMBER_WIDTH-1:0];
  wire [NUMBER_WIDTH-1:0] front_pass_base = front_pass ? SECOND_PASS_BASE : {NUMBER_WIDTH{1'b0}};
  wire [NUMBER_WIDTH-1:0] load_number = front_slot_number + front_pass_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_mask                 <= {NEUTRALS{1'b0}};
      puppi_neutral_read_enable <= 1'b0;
      load_valid_r1             <= 1'b0;
      load_valid_r2             <= 1'b0;
    end else begin
      if (front_load) begin
        keep_mask <= esum_neutral_keep;
      end else if (load_request) begin
        keep_mask <= keep_remaining;
      end
      puppi_neutral_read_enable <= load_request & keep_found;
      load_valid_r1             <= load_request;
      load_valid_r2             <= load_valid_r1;
    end
  end

  always @(posedge clk) begin
    puppi_neutral_read_address <= keep_position;
    load_found_r1              <= keep_found;
    load_slot_r1               <= front_slot;
    load_number_r1             <= load_number;
    load_found_r2              <= load_found_r1;
    load_slot_r2               <= load_slot_r1;
    load_number_r2             <= load_number_r1;
    load_position_r2           <= puppi_neutral_read_address;
  end

  // ---------------------------------------------------------------------------
  // Neutral record store
  // ---------------------------------------------------------------------------
  // The weight pipeline reads neutral n about forty cycles after its load, and
  // the next event writes n again at least sixty cycles after this load, so
  // one bank of records is enough.
  wire                    record_read_enable;
  wire [NUMBER_WIDTH-1:0] record_read_address;
  wire [RECORD_WIDTH-1:0] record_read_data;

  fu_ram_1r1w #(
      .DEPTH        (RECORD_DEPTH),
      .WIDTH        (RECORD_WIDTH),
      .ADDRESS_WIDTH(NUMBER_WIDTH)
  ) u_record_store (
      .clk          (clk),
      .write_enable (load_valid_r2),
      .write_address(load_number_r2),
      .write_data   ({load_found_r2, esum_neutral_read_data[NEUTRAL_FIELDS_WIDTH-1:0]}),
      .read_enable  (record_read_enable),
      .read_address (record_read_address),
      .read_data    (record_read_data)
  );

  // ---------------------------------------------------------------------------
  // Reference reads
  // ---------------------------------------------------------------------------
  // Barrel and endcap references are reference list positions. Forward
  // references are the neutral list positions of the reference mask, read
  // again from the full mask for pass two.
  reg [NEUTRALS-1:0] reference_mask;
  wire reference_found = |reference_mask;
  wire [CLUSTER_INDEX_WIDTH-1:0] reference_position = lowest_position(reference_mask);
  wire [NEUTRALS-1:0] reference_remaining = reference_mask
                                          & (reference_mask - {{(NEUTRALS - 1) {1'b0}}, 1'b1});
  wire track_slot_valid = (front_slot < TRACK_SLOTS) & ({1'b0, front_slot} < front_reference_count);
  wire reference_request = front_forward ? reference_found : track_slot_valid;

  reg reference_valid_r1;
  reg reference_first_r1;
  reg [CLUSTER_INDEX_WIDTH-1:0] reference_position_r1;
  reg reference_valid_r2;
  reg reference_first_r2;
  reg [CLUSTER_INDEX_WIDTH-1:0] reference_position_r2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_mask              <= {NEUTRALS{1'b0}};
      puppi_reference_read_enable <= 1'b0;
      puppi_forward_read_enable   <= 1'b0;
      reference_valid_r1          <= 1'b0;
      reference_first_r1          <= 1'b0;
      reference_valid_r2          <= 1'b0;
      reference_first_r2          <= 1'b0;
    end else begin
      if (front_load | (front_active & front_pass_end)) begin
        reference_mask <= esum_neutral_reference;
      end else if (front_active) begin
        reference_mask <= reference_remaining;
      end
      puppi_reference_read_enable <= front_active & ~front_forward & track_slot_valid;
      puppi_forward_read_enable   <= front_active & front_forward & reference_found;
      reference_valid_r1          <= front_active & reference_request;
      reference_first_r1          <= front_active & (front_slot == {PASS_SLOT_WIDTH{1'b0}});
      reference_valid_r2          <= reference_valid_r1;
      reference_first_r2          <= reference_first_r1;
    end
  end

  always @(posedge clk) begin
    puppi_reference_read_address <= front_slot;
    puppi_forward_read_address   <= reference_position;
    reference_position_r1        <= front_forward ? reference_position : NO_POSITION;
    reference_position_r2        <= reference_position_r1;
  end

  // ---------------------------------------------------------------------------
  // Reference chain
  // ---------------------------------------------------------------------------
  // Each unit sees a reference one cycle after the unit before it. pT is
  // clipped, zeroed for an absent reference and squared once, in time for
  // the multiply stage of unit 0, so each unit taps pT squared and the
  // pass start flag at its own offset along the chain.
  wire [COORD_WIDTH-1:0] forward_eta = esum_forward_read_data[NEUTRAL_RECORD_ETA_LSB+:COORD_WIDTH];
  wire [COORD_WIDTH-1:0] forward_phi = esum_forward_read_data[NEUTRAL_RECORD_PHI_LSB+:COORD_WIDTH];
  wire [PT_WIDTH-1:0] forward_pt = esum_forward_read_data[NEUTRAL_RECORD_PT_LSB+:PT_WIDTH];
  wire [COORD_WIDTH-1:0] track_eta = pv_reference_read_data[REFERENCE_RECORD_ETA_LSB+:COORD_WIDTH];
  wire [COORD_WIDTH-1:0] track_phi = pv_reference_read_data[REFERENCE_RECORD_PHI_LSB+:COORD_WIDTH];
  wire [PT_WIDTH-1:0] track_pt = pv_reference_read_data[REFERENCE_RECORD_PT_LSB+:PT_WIDTH];

  wire [COORD_WIDTH-1:0] reference_eta = front_forward ? forward_eta : track_eta;
  wire [COORD_WIDTH-1:0] reference_phi = front_forward ? forward_phi : track_phi;
  wire [PT_WIDTH-1:0] reference_pt = front_forward ? forward_pt : track_pt;
  wire reference_clip = |reference_pt[PT_WIDTH-1:PT_CLIP_WIDTH];
  wire [PT_CLIP_WIDTH-1:0] reference_pt_clipped = reference_clip ? PT_CLIP_MAXIMUM : reference_pt[PT_CLIP_WIDTH-1:0];

  reg [PAIR_UNITS*COORD_WIDTH-1:0] chain_eta;
  reg [PAIR_UNITS*COORD_WIDTH-1:0] chain_phi;
  reg [PAIR_UNITS*CLUSTER_INDEX_WIDTH-1:0] chain_position;
  reg [SQUARE_STAGE*PT_CLIP_WIDTH-1:0] chain_pt;
  reg [PAIR_UNITS*PT2_WIDTH-1:0] chain_pt2;
  reg [PAIR_UNITS+PAIR_LATENCY-2:0] chain_first;

  wire [PT_CLIP_WIDTH-1:0] square_input = chain_pt[SQUARE_STAGE*PT_CLIP_WIDTH-1-:PT_CLIP_WIDTH];
  wire [PT2_WIDTH-1:0] square_output = square_input * square_input;

  always @(posedge clk) begin
    chain_eta <= {chain_eta[(PAIR_UNITS-1)*COORD_WIDTH-1:0], reference_eta};
    chain_phi <= {chain_phi[(PAIR_UNITS-1)*COORD_WIDTH-1:0], reference_phi};
    chain_position <= {
      chain_position[(PAIR_UNITS-1)*CLUSTER_INDEX_WIDTH-1:0], reference_position_r2
    };
    chain_pt <= {
      chain_pt[(SQUARE_STAGE-1)*PT_CLIP_WIDTH-1:0],
      reference_valid_r2 ? reference_pt_clipped : {PT_CLIP_WIDTH{1'b0}}
    };
    chain_pt2 <= {chain_pt2[(PAIR_UNITS-1)*PT2_WIDTH-1:0], square_output};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_first <= {(PAIR_UNITS + PAIR_LATENCY - 1) {1'b0}};
    end else begin
      chain_first <= {chain_first[PAIR_UNITS+PAIR_LATENCY-3:0], reference_first_r2};
    end
  end

  // ---------------------------------------------------------------------------
  // Pair units
  // ---------------------------------------------------------------------------
  wire [PAIR_UNITS*PUPPI_SUM_WIDTH-1:0] pair_sum;
  wire [                PAIR_UNITS-1:0] pair_saturated;

  genvar unit;
  generate
    for (unit = 0; unit < PAIR_UNITS; unit = unit + 1) begin : g_pair
      localparam [PASS_SLOT_WIDTH-1:0] UNIT_SLOT = unit;

      fu_puppi_pair u_pair (
          .clk                  (clk),
          .rst_n                (rst_n),
          .load_enable          (load_valid_r2 & (load_slot_r2 == UNIT_SLOT)),
          .load_eta             (esum_neutral_read_data[NEUTRAL_RECORD_ETA_LSB+:COORD_WIDTH]),
          .load_phi             (esum_neutral_read_data[NEUTRAL_RECORD_PHI_LSB+:COORD_WIDTH]),
          .load_position        (load_position_r2),
          .load_parity          (front_parity),
          .cone0                (cone0),
          .cone1                (cone1),
          .reference_eta_s0     (chain_eta[unit*COORD_WIDTH+:COORD_WIDTH]),
          .reference_phi_s0     (chain_phi[unit*COORD_WIDTH+:COORD_WIDTH]),
          .reference_position_s0(chain_position[unit*CLUSTER_INDEX_WIDTH+:CLUSTER_INDEX_WIDTH]),
          .reference_pt2_s4     (chain_pt2[unit*PT2_WIDTH+:PT2_WIDTH]),
          .reference_first_s5   (chain_first[unit+PAIR_LATENCY-1]),
          .pair_sum_s6          (pair_sum[unit*PUPPI_SUM_WIDTH+:PUPPI_SUM_WIDTH]),
          .pair_saturated_s6    (pair_saturated[unit])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Drain sequencer
  // ---------------------------------------------------------------------------
  // Unit u holds its pass sum for exactly one cycle, PAIR_LATENCY cycles after
  // the last reference of the pass passed it, so the capture walks the units
  // one per cycle behind the chain.
  wire drain_load = front_active & front_pass & (front_slot == DRAIN_LOAD_SLOT);
  reg drain_active;
  reg drain_pass;
  reg [PASS_SLOT_WIDTH-1:0] drain_slot;
  wire drain_pass_end = (drain_slot == PASS_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_active <= 1'b0;
      drain_pass   <= 1'b0;
      drain_slot   <= {PASS_SLOT_WIDTH{1'b0}};
    end else if (drain_load) begin
      drain_active <= 1'b1;
      drain_pass   <= 1'b0;
      drain_slot   <= {PASS_SLOT_WIDTH{1'b0}};
    end else if (drain_active) begin
      if (drain_pass_end) begin
        drain_active <= ~drain_pass;
        drain_pass   <= 1'b1;
        drain_slot   <= {PASS_SLOT_WIDTH{1'b0}};
      end else begin
        drain_slot <= drain_slot + 1'b1;
      end
    end
  end

  wire                       capture = drain_active & (drain_slot < UNIT_SLOTS);
  wire [     UNIT_WIDTH-1:0] capture_unit = drain_slot[UNIT_WIDTH-1:0];
  wire [   NUMBER_WIDTH-1:0] drain_slot_number = drain_slot[NUMBER_WIDTH-1:0];
  wire [   NUMBER_WIDTH-1:0] drain_pass_base = drain_pass ? SECOND_PASS_BASE : {NUMBER_WIDTH{1'b0}};

  reg                        weight_valid_w1;
  reg  [   NUMBER_WIDTH-1:0] weight_number_w1;
  reg  [PUPPI_SUM_WIDTH-1:0] weight_sum_w1;
  reg                        weight_saturated_w1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_valid_w1 <= 1'b0;
    end else begin
      weight_valid_w1 <= capture;
    end
  end

  always @(posedge clk) begin
    weight_number_w1    <= drain_slot_number + drain_pass_base;
    weight_sum_w1       <= pair_sum[capture_unit*PUPPI_SUM_WIDTH+:PUPPI_SUM_WIDTH];
    weight_saturated_w1 <= pair_saturated[capture_unit];
  end

  // ---------------------------------------------------------------------------
  // Weights, keys and payloads
  // ---------------------------------------------------------------------------
  // fu_out reads kept neutral numbers only, so address bits above them are zero
  generate
    if (NUMBER_WIDTH < TRACK_INDEX_WIDTH) begin : g_payload_address
      /* verilator lint_off UNUSEDSIGNAL */
      wire payload_address_unused = |out_neutral_read_address[TRACK_INDEX_WIDTH-1:NUMBER_WIDTH];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  fu_puppi_weight #(
      .PAIR_UNITS(PAIR_UNITS)
  ) u_weight (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .csr_config_bank0               (csr_config_bank0),
      .csr_config_bank1               (csr_config_bank1),
      .csr_logistic_read_data         (csr_logistic_read_data),
      .esum_descriptor                (esum_descriptor),
      .drain_load                     (drain_load),
      .weight_valid_w1                (weight_valid_w1),
      .weight_number_w1               (weight_number_w1),
      .weight_sum_w1                  (weight_sum_w1),
      .weight_saturated_w1            (weight_saturated_w1),
      .record_read_data               (record_read_data),
      .out_neutral_read_enable        (out_neutral_read_enable),
      .out_neutral_read_address       (out_neutral_read_address[NUMBER_WIDTH-1:0]),
      .out_neutral_read_bank          (out_neutral_read_bank),
      .record_read_enable             (record_read_enable),
      .record_read_address            (record_read_address),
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

endmodule
