// =============================================================================
// fu_jet_seed_tb.sv
// Unit test of the seed order and seed rule against a reference
// =============================================================================
// The reference forms the examination order by the head rule and picks the
// seeds one candidate at a time, as the datasheet states them. The stores
// are arrays that answer a read one cycle later and hold their read data.
// Every event's bank is written three cycles before its start, the banks
// of no running event are scribbled on, and starts keep the 63-cycle
// spacing. Blocking assignments update the reference and the stimulus, and
// random draws, field helpers and slot indices use only some of their bits.
`include "fu_jet_defaults.vh"

/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module fu_jet_seed_tb #(
    parameter int REGIONS = `FU_JET_REGIONS,
    parameter int KEPT    = `FU_JET_KEPT
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int STORE_BUS_WIDTH = REGIONS * JET_STORE_WIDTH;
  localparam int COUNT_WIDTH = JET_BANKS * JET_KEPT_COUNT_WIDTH;
  localparam int COUNT_BUS_WIDTH = REGIONS * COUNT_WIDTH;
  localparam int POSITION_BUS_WIDTH = REGIONS * JET_POSITION_WIDTH;
  localparam int SEED_ETA_WIDTH = JET_SEEDS * JET_ETA_WIDTH;
  localparam int SEED_PHI_WIDTH = JET_SEEDS * JET_PHI_WIDTH;
  localparam int CANDIDATES = REGIONS * KEPT;
  localparam int DONE_DELAY = JET_SEED_DONE_OFFSET - JET_EVENT_START_OFFSET;
  localparam int SLOTS = 8;
  localparam int NO_SLOT = -1;

  // ---------------------------------------------------------------------------
  // Clock, run control and counters
  // ---------------------------------------------------------------------------
  logic        clk;
  // The reset is asynchronous in the unit and sampled by the checker
  /* verilator lint_off SYNCASYNCNET */
  logic        rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  int          cycle = 0;
  int unsigned seed = 1;
  int unsigned random_events = 300;
  int unsigned cycle_limit = 0;
  int unsigned errors = 0;
  int unsigned done_checks = 0;
  int unsigned hold_checks = 0;
  int unsigned stream_checks = 0;
  int unsigned cone_checks = 0;
  int unsigned cone_inside_seen = 0;
  int unsigned events_started = 0;
  int unsigned seeds_expected = 0;
  int unsigned ten_seed_events = 0;
  int unsigned limit_events = 0;
  int unsigned empty_events = 0;
  int unsigned unsorted_events = 0;
  int unsigned back_to_back_starts = 0;
  int unsigned reset_events = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic report_error(input string message);
    errors++;
    if (errors <= 40) $display("cycle %0d ERROR %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                            in_event_start = 1'b0;
  logic [      JET_DESC_WIDTH-1:0] in_event_descriptor = '0;
  logic [     STORE_BUS_WIDTH-1:0] store_seed_data;
  logic [     COUNT_BUS_WIDTH-1:0] store_count;
  logic [             REGIONS-1:0] seed_read_enable;
  logic [      JET_BANK_WIDTH-1:0] seed_read_bank;
  logic [  POSITION_BUS_WIDTH-1:0] seed_read_position;
  logic                            seed_done;
  logic [      JET_DESC_WIDTH-1:0] seed_descriptor;
  logic [JET_SEED_INDEX_WIDTH-1:0] seed_count;
  logic [      SEED_ETA_WIDTH-1:0] seed_eta;
  logic [      SEED_PHI_WIDTH-1:0] seed_phi;

  fu_jet_seed #(
      .REGIONS(REGIONS),
      .KEPT   (KEPT)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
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
  // Store model
  // ---------------------------------------------------------------------------
  logic [     JET_STORE_WIDTH-1:0] store_word[REGIONS][JET_BANKS] [KEPT];
  logic [JET_KEPT_COUNT_WIDTH-1:0] store_kept[REGIONS][JET_BANKS];

  always_comb begin
    for (int region = 0; region < REGIONS; region++) begin
      for (int bank = 0; bank < JET_BANKS; bank++) begin
        store_count[region*COUNT_WIDTH+bank*JET_KEPT_COUNT_WIDTH+:JET_KEPT_COUNT_WIDTH] =
            store_kept[region][bank];
      end
    end
  end

  always @(posedge clk) begin
    for (int region = 0; region < REGIONS; region++) begin
      if (seed_read_enable[region]) begin
        store_seed_data[region*JET_STORE_WIDTH+:JET_STORE_WIDTH] <= store_word[region][seed_read_bank]
            [int'(seed_read_position[region*JET_POSITION_WIDTH+:JET_POSITION_WIDTH])];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stand-alone cone unit
  // ---------------------------------------------------------------------------
  logic [    JET_ETA_WIDTH-1:0] cone_candidate_eta = '0;
  logic [    JET_PHI_WIDTH-1:0] cone_candidate_phi = '0;
  logic [    JET_ETA_WIDTH-1:0] cone_seed_eta = '0;
  logic [    JET_PHI_WIDTH-1:0] cone_seed_phi = '0;
  logic [JET_CONE_R2_WIDTH-1:0] cone_r2 = 14'd1;
  logic                         cone_inside;
  // Expected results of the inputs driven one and two cycles back
  bit                           cone_expected           [JET_CONE_LATENCY];
  bit                           cone_driven             [JET_CONE_LATENCY];

  fu_jet_cone u_cone (
      .clk               (clk),
      .cone_candidate_eta(cone_candidate_eta),
      .cone_candidate_phi(cone_candidate_phi),
      .cone_seed_eta     (cone_seed_eta),
      .cone_seed_phi     (cone_seed_phi),
      .cone_r2           (cone_r2),
      .cone_inside       (cone_inside)
  );

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------
  function automatic int word_pt(input logic [JET_STORE_WIDTH-1:0] word);
    return int'(word[JET_STORE_PT_LSB+:JET_PT_WIDTH]);
  endfunction

  function automatic int word_eta(input logic [JET_STORE_WIDTH-1:0] word);
    return int'(signed'(word[JET_STORE_ETA_LSB+:JET_ETA_WIDTH]));
  endfunction

  function automatic int word_phi(input logic [JET_STORE_WIDTH-1:0] word);
    return int'(word[JET_STORE_PHI_LSB+:JET_PHI_WIDTH]);
  endfunction

  function automatic logic [JET_STORE_WIDTH-1:0] make_word(input int pt, input int eta,
                                                           input int phi, input int kind);
    logic [JET_STORE_WIDTH-1:0] word;
    word = '0;
    word[JET_STORE_PT_LSB+:JET_PT_WIDTH] = JET_PT_WIDTH'(pt);
    word[JET_STORE_ETA_LSB+:JET_ETA_WIDTH] = JET_ETA_WIDTH'(eta);
    word[JET_STORE_PHI_LSB+:JET_PHI_WIDTH] = JET_PHI_WIDTH'(phi);
    word[JET_STORE_TYPE_LSB+:JET_TYPE_WIDTH] = JET_TYPE_WIDTH'(kind);
    return word;
  endfunction

  // Cone test of the datasheet, with the phi difference wrapped into -720 to 719
  function automatic bit reference_in_cone(input int candidate_eta, input int candidate_phi,
                                           input int seed_eta_value, input int seed_phi_value,
                                           input int r2);
    int delta_eta;
    int delta_phi;
    delta_eta = candidate_eta - seed_eta_value;
    delta_phi = candidate_phi - seed_phi_value;
    if (delta_phi >= JET_PHI_HALF_TURN) delta_phi -= JET_PHI_STEPS;
    else if (delta_phi < -JET_PHI_HALF_TURN) delta_phi += JET_PHI_STEPS;
    if (delta_eta >= JET_DELTA_LIMIT || delta_eta <= -JET_DELTA_LIMIT) return 1'b0;
    if (delta_phi >= JET_DELTA_LIMIT || delta_phi <= -JET_DELTA_LIMIT) return 1'b0;
    return delta_eta * delta_eta + delta_phi * delta_phi < r2;
  endfunction

  // Event contents and expectations, by slot
  logic [JET_STORE_WIDTH-1:0] event_word         [SLOTS] [   REGIONS] [KEPT];
  int                         event_kept         [SLOTS] [   REGIONS];
  logic [ JET_DESC_WIDTH-1:0] event_descriptor   [SLOTS];
  int                         event_bank         [SLOTS];
  int                         event_start        [SLOTS];
  bit                         event_pending      [SLOTS];
  int                         event_number       [SLOTS];
  logic [JET_STORE_WIDTH-1:0] expected_order     [SLOTS] [CANDIDATES];
  int                         expected_length    [SLOTS];
  int                         expected_count     [SLOTS];
  int                         expected_eta       [SLOTS] [ JET_SEEDS];
  int                         expected_phi       [SLOTS] [ JET_SEEDS];
  logic [ JET_DESC_WIDTH-1:0] expected_descriptor[SLOTS];
  bit                         expected_limit     [SLOTS];

  function automatic int descriptor_field(input logic [JET_DESC_WIDTH-1:0] descriptor,
                                          input int lsb, input int width);
    logic [JET_DESC_WIDTH-1:0] mask;
    mask = (JET_DESC_WIDTH'(1) << width) - JET_DESC_WIDTH'(1);
    return int'((descriptor >> lsb) & mask);
  endfunction

  task automatic reference_event(input int slot);
    int position[REGIONS];
    int count[REGIONS];
    int enable;
    int best;
    int best_pt;
    int length;
    int seeds;
    int examined;
    int seed_pt_min;
    int r2;
    bit stopped;
    bit covered;
    logic [JET_STORE_WIDTH-1:0] word;
    logic [JET_DESC_WIDTH-1:0] descriptor;

    descriptor = event_descriptor[slot];
    enable = descriptor_field(descriptor, JET_DESC_ENABLE_LSB, REGIONS);
    seed_pt_min = descriptor_field(descriptor, JET_DESC_SEED_PT_MIN_LSB, JET_PT_WIDTH);
    r2 = descriptor_field(descriptor, JET_DESC_CONE_R2_LSB, JET_CONE_R2_WIDTH);

    // Examination order by the head rule
    for (int region = 0; region < REGIONS; region++) begin
      position[region] = 0;
      count[region] = ((enable >> region) & 1) != 0 ? event_kept[slot][region] : 0;
    end
    length = 0;
    forever begin
      best = -1;
      best_pt = 0;
      for (int region = 0; region < REGIONS; region++) begin
        if (position[region] < count[region]) begin
          word = event_word[slot][region][position[region]];
          if (best < 0 || word_pt(word) > best_pt) begin
            best = region;
            best_pt = word_pt(word);
          end
        end
      end
      if (best < 0) break;
      expected_order[slot][length] = event_word[slot][best][position[best]];
      position[best]++;
      length++;
    end
    expected_length[slot] = length;

    // Seeds
    seeds = 0;
    examined = 0;
    stopped = 1'b0;
    for (int index = 0; index < JET_SEED_EXAMINE && index < length; index++) begin
      word = expected_order[slot][index];
      if (word_pt(word) < seed_pt_min) begin
        stopped = 1'b1;
        break;
      end
      examined++;
      if (seeds < JET_SEEDS) begin
        covered = 1'b0;
        for (int other = 0; other < seeds; other++) begin
          if (reference_in_cone(
                  word_eta(
                      word
                  ),
                  word_phi(
                      word
                  ),
                  expected_eta[slot][other],
                  expected_phi[slot][other],
                  r2
              )) begin
            covered = 1'b1;
          end
        end
        if (!covered) begin
          expected_eta[slot][seeds] = word_eta(word);
          expected_phi[slot][seeds] = word_phi(word);
          seeds++;
        end
      end
    end
    expected_count[slot] = seeds;
    expected_limit[slot] = !stopped && examined == JET_SEED_EXAMINE && seeds < JET_SEEDS
                         && length > JET_SEED_EXAMINE
                         && word_pt(expected_order[slot][JET_SEED_EXAMINE]) >= seed_pt_min;
    descriptor[JET_DESC_KEPT_LSB+:JET_KEPT_TOTAL_WIDTH] = JET_KEPT_TOTAL_WIDTH'(length);
    if (expected_limit[slot]) descriptor[JET_DESC_FLAGS_LSB+JET_FLAG_SEED_LIMIT] = 1'b1;
    expected_descriptor[slot] = descriptor;

    seeds_expected += seeds;
    if (seeds == JET_SEEDS) ten_seed_events++;
    if (expected_limit[slot]) limit_events++;
    if (length == 0) empty_events++;
  endtask

  // ---------------------------------------------------------------------------
  // Event construction
  // ---------------------------------------------------------------------------
  function automatic int random_signed(input int magnitude);
    return int'($urandom_range(0, 2 * magnitude)) - magnitude;
  endfunction

  function automatic int wrap_phi(input int phi);
    int value = phi % JET_PHI_STEPS;
    if (value < 0) value += JET_PHI_STEPS;
    return value;
  endfunction

  function automatic int clamp_eta(input int eta);
    if (eta > 2047) return 2047;
    if (eta < -2048) return -2048;
    return eta;
  endfunction

  function automatic logic [JET_STORE_WIDTH-1:0] random_word();
    int pt = int'($urandom_range(0, 65535));
    int eta = random_signed(2047);
    int phi = int'($urandom_range(0, JET_PHI_STEPS - 1));
    int kind = int'($urandom_range(0, 4));
    return make_word(pt, eta, phi, kind);
  endfunction

  function automatic logic [JET_DESC_WIDTH-1:0] random_descriptor(input int seed_pt_min,
                                                                  input int r2, input int enable);
    logic [JET_DESC_WIDTH-1:0] descriptor;
    descriptor = '0;
    descriptor[JET_DESC_ID_LSB+:JET_EVENT_ID_WIDTH] = JET_EVENT_ID_WIDTH'($urandom);
    descriptor[JET_DESC_FLAGS_LSB+:6] = 6'($urandom);
    descriptor[JET_DESC_SEED_PT_MIN_LSB+:JET_PT_WIDTH] = JET_PT_WIDTH'(seed_pt_min);
    descriptor[JET_DESC_CONE_R2_LSB+:JET_CONE_R2_WIDTH] = JET_CONE_R2_WIDTH'(r2);
    descriptor[JET_DESC_HT_PT_MIN_LSB+:JET_PT_WIDTH] = JET_PT_WIDTH'($urandom);
    descriptor[JET_DESC_HT_ETA_MAX_LSB+:JET_ETA_WIDTH] = JET_ETA_WIDTH'($urandom);
    descriptor[JET_DESC_ENABLE_LSB+:REGIONS] = REGIONS'(enable);
    return descriptor;
  endfunction

  // An empty event with every region enabled and junk in every position
  task automatic clear_event(input int slot, input int seed_pt_min, input int r2);
    for (int region = 0; region < REGIONS; region++) begin
      event_kept[slot][region] = 0;
      for (int position = 0; position < KEPT; position++) begin
        event_word[slot][region][position] = random_word();
      end
    end
    event_descriptor[slot] = random_descriptor(seed_pt_min, r2, (1 << REGIONS) - 1);
  endtask

  // Appends a candidate to a region's list
  task automatic add_candidate(input int slot, input int region, input int pt, input int eta,
                               input int phi);
    int position = event_kept[slot][region];
    if (position >= KEPT) $fatal(1, "testbench: region %0d is full", region);
    event_word[slot][region][position] =
        make_word(pt, clamp_eta(eta), wrap_phi(phi), int'($urandom_range(0, 4)));
    event_kept[slot][region] = position + 1;
  endtask

  // Appends a candidate to the first region with room, from the given one on
  task automatic add_anywhere(input int slot, input int first_region, input int pt, input int eta,
                              input int phi);
    for (int step = 0; step < REGIONS; step++) begin
      int region = (first_region + step) % REGIONS;
      if (event_kept[slot][region] < KEPT) begin
        add_candidate(slot, region, pt, eta, phi);
        return;
      end
    end
    $fatal(1, "testbench: every region is full");
  endtask

  task automatic build_random_event(input int slot);
    int centers;
    int center_eta  [6];
    int center_phi  [6];
    int pt_top;
    int seed_pt_min;
    int r2;
    int enable;
    int count;
    int pt;
    int eta;
    int phi;
    int pick;
    int spread;
    int choice;
    bit unsorted;
    bit dense;

    // A dense event has every candidate above SEED_PT_MIN in a few wide
    // cones, so the examination limit is often reached with seeds free.
    dense  = $urandom_range(0, 5) == 0;
    choice = int'($urandom_range(0, 3));
    case (choice)
      0: r2 = JET_CONE_R2_MAXIMUM;
      1: r2 = 8403;
      2: r2 = dense ? 12000 : int'($urandom_range(1, 40));
      default: r2 = int'($urandom_range(dense ? 8403 : 1, JET_CONE_R2_MAXIMUM));
    endcase
    choice = int'($urandom_range(0, 3));
    case (choice)
      0: pt_top = 65535;
      1: pt_top = 30;
      2: pt_top = 400;
      default: pt_top = 4000;
    endcase
    choice = int'($urandom_range(0, 4));
    case (choice)
      0: seed_pt_min = 0;
      1: seed_pt_min = 20;
      2: seed_pt_min = int'($urandom_range(0, pt_top));
      3: seed_pt_min = pt_top / 8;
      default: seed_pt_min = int'($urandom_range(0, 65535));
    endcase
    if (dense) seed_pt_min = int'($urandom_range(0, 1));
    clear_event(slot, seed_pt_min, r2);
    if ($urandom_range(0, 4) == 0) enable = int'($urandom_range(0, (1 << REGIONS) - 1));
    else enable = (1 << REGIONS) - 1;
    event_descriptor[slot][JET_DESC_ENABLE_LSB+:REGIONS] = REGIONS'(enable);
    unsorted = !dense && $urandom_range(0, 9) == 0;
    if (unsorted) unsorted_events++;

    centers = int'($urandom_range(1, dense ? 4 : 6));
    spread  = dense ? 40 : 160;
    for (int center = 0; center < centers; center++) begin
      center_eta[center] = random_signed(1500);
      center_phi[center] = int'($urandom_range(0, JET_PHI_STEPS - 1));
    end

    for (int region = 0; region < REGIONS; region++) begin
      choice = int'($urandom_range(0, 19));
      if (choice < 3) count = 0;
      else if (choice < 10 || dense) count = KEPT;
      else count = int'($urandom_range(0, KEPT));
      pt = pt_top;
      for (int position = 0; position < count; position++) begin
        if (unsorted) pt = int'($urandom_range(0, pt_top));
        else if ($urandom_range(0, 2) != 0) pt = int'($urandom_range(dense ? pt / 2 : 0, pt));
        if (dense || $urandom_range(0, 9) < 7) begin
          pick = int'($urandom_range(0, centers - 1));
          eta  = center_eta[pick] + random_signed(spread);
          phi  = center_phi[pick] + random_signed(spread);
        end else begin
          eta = random_signed(2048);
          phi = int'($urandom_range(0, JET_PHI_STEPS - 1));
        end
        add_candidate(slot, region, pt, eta, phi);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed events
  // ---------------------------------------------------------------------------
  // Spread positions, far apart in eta, phi or both
  function automatic int spread_eta(input int index);
    return -1800 + 300 * (index % 13);
  endfunction

  function automatic int spread_phi(input int index);
    return 200 * (index / 13) + 37 * (index % 3);
  endfunction

  task automatic build_directed_event(input int slot, input int kind);
    int r2;
    int delta_eta;
    int delta_phi;
    int total;
    case (kind)
      // Equal pT across regions: the lower region comes first
      0: begin
        clear_event(slot, 10, 8403);
        for (int region = REGIONS - 1; region >= 0; region--) begin
          for (int position = 0; position < KEPT; position++) begin
            add_candidate(slot, region, 100 - 10 * position, spread_eta(region), spread_phi(
                          region + position));
          end
        end
      end
      // Equal pT within one region and against a later region
      1: begin
        clear_event(slot, 10, 900);
        for (int position = 0; position < KEPT; position++) begin
          add_candidate(slot, 1, 50, spread_eta(position), 300 * position);
          add_candidate(slot, REGIONS - 1, 50, spread_eta(position + 5), 300 * position + 150);
        end
        add_candidate(slot, 0, 50, 0, 0);
      end
      // Every region empty
      2: clear_event(slot, 20, 8403);
      // Full regions, all disabled
      3: begin
        clear_event(slot, 0, 8403);
        for (int region = 0; region < REGIONS; region++) begin
          for (int position = 0; position < KEPT; position++) begin
            add_candidate(slot, region, 500, spread_eta(position), spread_phi(region));
          end
        end
        event_descriptor[slot][JET_DESC_ENABLE_LSB+:REGIONS] = '0;
      end
      // One region holds every candidate, first and last region
      4, 5: begin
        clear_event(slot, 5, 2000);
        for (int position = 0; position < KEPT; position++) begin
          add_candidate(slot, kind == 4 ? 0 : REGIONS - 1, 1000 - position, spread_eta(position),
                        90 * position);
        end
      end
      // Covered by the seed one ahead: c1 is still in flight when c2 enters
      6: begin
        clear_event(slot, 10, 8403);
        add_anywhere(slot, 0, 300, 0, 100);
        add_anywhere(slot, 0, 290, 1000, 600);
        add_anywhere(slot, 0, 280, 1050, 640);
        add_anywhere(slot, 0, 270, -1000, 1200);
      end
      // Covered by the seed two ahead
      7: begin
        clear_event(slot, 10, 8403);
        add_anywhere(slot, 0, 300, 0, 100);
        add_anywhere(slot, 0, 290, 1000, 600);
        add_anywhere(slot, 0, 280, 40, 60);
        add_anywhere(slot, 0, 270, -1000, 1200);
      end
      // In the cone of an undecided candidate that does not become a seed
      8: begin
        clear_event(slot, 10, 8403);
        add_anywhere(slot, 0, 300, 0, 0);
        add_anywhere(slot, 0, 290, 80, 0);
        add_anywhere(slot, 0, 280, 160, 0);
        add_anywhere(slot, 0, 270, 240, 1439);
        add_anywhere(slot, 0, 260, 320, 1);
      end
      // Eleven qualifying separated candidates
      9: begin
        clear_event(slot, 20, 8403);
        for (int index = 0; index < 11 && index < CANDIDATES; index++) begin
          add_anywhere(slot, index % REGIONS, 1000 - index, spread_eta(index), spread_phi(index));
        end
      end
      // SEED_LIMIT at the 49th candidate: set, 49th below SEED_PT_MIN,
      // only 48 candidates, ten seeds among the 48, and set with a 49th
      // candidate that would be a seed
      10, 11, 12, 13, 23: begin
        clear_event(slot, 100, 8403);
        total = (kind == 12) ? 48 : 60;
        for (int index = 0; index < total && index < CANDIDATES; index++) begin
          int pt = 1000 - 10 * index;
          int cone = index % 3;
          if (kind == 11 && index >= 48) pt = 99;
          if (kind == 13 && index < 10) cone = index;
          if (kind == 23 && index == 48) cone = 7;
          add_anywhere(slot, (index * 7) % REGIONS, pt, spread_eta(cone) + (index % 5), spread_phi(
                       cone) + index % 7);
        end
      end
      // Examination stopped early by a candidate below SEED_PT_MIN that
      // heads every region's tail, with the 49th candidate above it again
      14: begin
        clear_event(slot, 100, 8403);
        for (int region = 0; region < REGIONS; region++) begin
          add_candidate(slot, region, 1000 + region, spread_eta(region % 3), spread_phi(region % 3
                        ));
          if (KEPT > 1)
            add_candidate(slot, region, 50, spread_eta(region % 3), spread_phi(region % 3) + 9);
          for (int position = 2; position < KEPT; position++) begin
            add_candidate(slot, region, 900, spread_eta(region % 3) + position, spread_phi(
                          region % 3));
          end
        end
        unsorted_events++;
      end
      // Cone edge: dR^2 = CONE_R2 - 1 is inside, dR^2 = CONE_R2 is not
      15, 16, 17, 18: begin
        delta_eta = random_signed(127);
        delta_phi = random_signed(127);
        r2 = delta_eta * delta_eta + delta_phi * delta_phi;
        if (kind == 15 || kind == 17) r2 = r2 + 1;
        if (r2 < 1) r2 = 1;
        if (r2 > JET_CONE_R2_MAXIMUM) begin
          delta_eta = 89;
          delta_phi = 89;
          r2 = 2 * 89 * 89 + ((kind == 15 || kind == 17) ? 1 : 0);
        end
        clear_event(slot, 1, r2);
        if (kind < 17) begin
          add_anywhere(slot, 0, 700, 100, 700);
          add_anywhere(slot, 0, 600, 100 + delta_eta, 700 + delta_phi);
        end else begin
          add_anywhere(slot, 0, 700, 1900, 5);
          add_anywhere(slot, 0, 600, 1900 + delta_eta, 5 + delta_phi);
        end
      end
      // Phi wrap at 0 and 1439
      19: begin
        clear_event(slot, 1, 2);
        add_anywhere(slot, 0, 900, 0, 0);
        add_anywhere(slot, 0, 800, 0, 1439);
        add_anywhere(slot, 0, 700, 500, 1439);
        add_anywhere(slot, 0, 600, 500, 0);
        add_anywhere(slot, 0, 500, 500, 1);
        add_anywhere(slot, 0, 400, -500, 720);
        add_anywhere(slot, 0, 300, -500, 0);
      end
      20: begin
        clear_event(slot, 1, JET_CONE_R2_MAXIMUM);
        add_anywhere(slot, 0, 900, 0, 0);
        add_anywhere(slot, 0, 800, 0, 1313);
        add_anywhere(slot, 0, 700, 0, 1312);
        add_anywhere(slot, 0, 600, 0, 127);
        add_anywhere(slot, 0, 590, 0, 128);
        add_anywhere(slot, 0, 580, 126, 0);
        add_anywhere(slot, 0, 570, -127, 0);
        add_anywhere(slot, 0, 560, 2047, 1439);
        add_anywhere(slot, 0, 550, -2048, 1439);
        add_anywhere(slot, 0, 540, 1920, 1439);
      end
      // Lists against the order rule, merged by the head rule
      21, 22: begin
        clear_event(slot, 5, 400);
        for (int region = 0; region < REGIONS; region++) begin
          for (int position = 0; position < KEPT; position++) begin
            int pt = (kind == 21) ? 10 + 20 * position + region : int'($urandom_range(0, 60));
            add_candidate(slot, region, pt, spread_eta(region + position), spread_phi(position));
          end
        end
        unsorted_events++;
      end
      default: $fatal(1, "testbench: no directed event %0d", kind);
    endcase
  endtask

  localparam int DIRECTED_EVENTS = 24;

  // ---------------------------------------------------------------------------
  // Checks of one cycle
  // ---------------------------------------------------------------------------
  int output_slot = NO_SLOT;
  int stream_slot = NO_SLOT;

  task automatic compare_outputs(input int slot, input string what);
    int count = expected_count[slot];
    if (seed_count !== JET_SEED_INDEX_WIDTH'(count)) begin
      report_error(
          $sformatf(
          "%s event %0d: seed_count %0d, expected %0d", what, event_number[slot], seed_count, count
          ));
    end
    if (seed_descriptor !== expected_descriptor[slot]) begin
      report_error($sformatf(
                   "%s event %0d: seed_descriptor %h, expected %h",
                   what,
                   event_number[slot],
                   seed_descriptor,
                   expected_descriptor[slot]
                   ));
    end
    for (int index = 0; index < count; index++) begin
      if (seed_eta[index*JET_ETA_WIDTH+:JET_ETA_WIDTH] !== JET_ETA_WIDTH'(expected_eta[slot][index])
          || seed_phi[index*JET_PHI_WIDTH+:JET_PHI_WIDTH] !== JET_PHI_WIDTH'(expected_phi[slot][index])) begin
        report_error($sformatf(
                     "%s event %0d: seed %0d at (%0d, %0d), expected (%0d, %0d)",
                     what,
                     event_number[slot],
                     index,
                     int'(signed'(seed_eta[index*JET_ETA_WIDTH+:JET_ETA_WIDTH])),
                     int'(seed_phi[index*JET_PHI_WIDTH+:JET_PHI_WIDTH]),
                     expected_eta[slot][index],
                     expected_phi[slot][index]
                     ));
      end
    end
  endtask

  task automatic check_cycle();
    int done_slot = NO_SLOT;
    int index;
    logic [JET_STORE_WIDTH-1:0] expected_word;

    // seed_done and the outputs
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (event_pending[slot] && event_start[slot] + DONE_DELAY == cycle) done_slot = slot;
    end
    if (seed_done !== (done_slot != NO_SLOT)) begin
      report_error($sformatf("seed_done %b, expected %b", seed_done, done_slot != NO_SLOT));
    end
    if (done_slot != NO_SLOT) begin
      done_checks++;
      compare_outputs(done_slot, "done");
      event_pending[done_slot] = 1'b0;
      output_slot = done_slot;
    end else if (output_slot != NO_SLOT) begin
      hold_checks++;
      compare_outputs(output_slot, "hold");
    end

    // Candidate stream at the root against the examination order
    if (stream_slot != NO_SLOT && dut.stream_take) begin
      index = int'(dut.stream_index_q);
      stream_checks++;
      if (index < expected_length[stream_slot]) begin
        expected_word = expected_order[stream_slot][index];
        if (!dut.root_real || dut.root_candidate !== expected_word[JET_STORE_TYPE_LSB-1:0]) begin
          report_error($sformatf(
                       "event %0d candidate %0d: real %b pt %0d eta %0d phi %0d, expected pt %0d eta %0d phi %0d",
                       event_number[stream_slot],
                       index,
                       dut.root_real,
                       int'(dut.root_candidate[JET_STORE_PT_LSB+:JET_PT_WIDTH]),
                       int'(signed'(dut.root_candidate[JET_STORE_ETA_LSB+:JET_ETA_WIDTH])),
                       int'(dut.root_candidate[JET_STORE_PHI_LSB+:JET_PHI_WIDTH]),
                       word_pt(
                           expected_word
                       ),
                       word_eta(
                           expected_word
                       ),
                       word_phi(
                           expected_word
                       )
                       ));
        end
      end else if (dut.root_real) begin
        report_error($sformatf(
                     "event %0d candidate %0d: real, expected the end of the stream",
                     event_number[stream_slot],
                     index
                     ));
      end
    end

    // Stand-alone cone unit
    if (cone_driven[JET_CONE_LATENCY-1]) begin
      cone_checks++;
      if (cone_inside) cone_inside_seen++;
      if (cone_inside !== cone_expected[JET_CONE_LATENCY-1]) begin
        report_error(
            $sformatf(
            "cone unit: inside %b, expected %b", cone_inside, cone_expected[JET_CONE_LATENCY-1]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drive of one cycle
  // ---------------------------------------------------------------------------
  int next_start = -1;
  int next_slot = NO_SLOT;

  task automatic drive_cone();
    int choice;
    int candidate_eta;
    int candidate_phi;
    int seed_eta_value;
    int seed_phi_value;
    int r2;
    seed_eta_value = clamp_eta(random_signed(2048));
    seed_phi_value = int'($urandom_range(0, JET_PHI_STEPS - 1));
    choice = int'($urandom_range(0, 5));
    case (choice)
      0: begin
        candidate_eta = clamp_eta(random_signed(2048));
        candidate_phi = int'($urandom_range(0, JET_PHI_STEPS - 1));
      end
      1: begin
        // Seed next to the wrap
        if ($urandom_range(0, 1) == 0) seed_phi_value = int'($urandom_range(0, 130));
        else seed_phi_value = int'($urandom_range(JET_PHI_STEPS - 131, JET_PHI_STEPS - 1));
        candidate_eta = clamp_eta(seed_eta_value + random_signed(130));
        candidate_phi = wrap_phi(seed_phi_value + random_signed(130));
      end
      default: begin
        candidate_eta = clamp_eta(seed_eta_value + random_signed(130));
        candidate_phi = wrap_phi(seed_phi_value + random_signed(130));
      end
    endcase
    r2 = int'($urandom_range(1, JET_CONE_R2_MAXIMUM));
    if ($urandom_range(0, 1) == 0) begin
      int delta_eta = candidate_eta - seed_eta_value;
      int delta_phi = candidate_phi - seed_phi_value;
      if (delta_phi >= JET_PHI_HALF_TURN) delta_phi -= JET_PHI_STEPS;
      else if (delta_phi < -JET_PHI_HALF_TURN) delta_phi += JET_PHI_STEPS;
      r2 = delta_eta * delta_eta + delta_phi * delta_phi + int'($urandom_range(0, 1));
      if (r2 < 1) r2 = 1;
      if (r2 > JET_CONE_R2_MAXIMUM) r2 = JET_CONE_R2_MAXIMUM;
    end
    cone_candidate_eta = JET_ETA_WIDTH'(candidate_eta);
    cone_candidate_phi = JET_PHI_WIDTH'(candidate_phi);
    cone_seed_eta = JET_ETA_WIDTH'(seed_eta_value);
    cone_seed_phi = JET_PHI_WIDTH'(seed_phi_value);
    cone_r2 = JET_CONE_R2_WIDTH'(r2);
    for (int stage = JET_CONE_LATENCY - 1; stage > 0; stage--) begin
      cone_expected[stage] = cone_expected[stage-1];
      cone_driven[stage]   = cone_driven[stage-1];
    end
    cone_expected[0] =
        reference_in_cone(candidate_eta, candidate_phi, seed_eta_value, seed_phi_value, r2);
    cone_driven[0] = 1'b1;
  endtask

  // Junk in the banks of no running event: the one the next event but one
  // will use and the one of the previous event
  task automatic scribble(input int bank_now);
    int bank = (bank_now + 2 + int'($urandom_range(0, 1))) % JET_BANKS;
    int region = int'($urandom_range(0, REGIONS - 1));
    store_kept[region][bank] = JET_KEPT_COUNT_WIDTH'($urandom_range(0, KEPT));
    store_word[region][bank][$urandom_range(0, KEPT-1)] = random_word();
  endtask

  int bank_in_use = 0;

  task automatic tick();
    @(negedge clk);
    cycle++;
    if (cycle_limit != 0 && cycle > int'(cycle_limit))
      $fatal(1, "testbench: cycle watchdog at %0d", cycle);
    check_cycle();
    drive_cone();
    if (rst_n && $urandom_range(0, 3) == 0) scribble(bank_in_use);
    if (cycle == next_start) begin
      in_event_start = 1'b1;
      in_event_descriptor = event_descriptor[next_slot];
      event_pending[next_slot] = 1'b1;
      stream_slot = next_slot;
      bank_in_use = event_bank[next_slot];
      events_started++;
    end else begin
      // The descriptor holds until the next start
      in_event_start = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Event sequence
  // ---------------------------------------------------------------------------
  int last_start = -1000;

  // Writes the event's bank three cycles before its start, then starts it
  task automatic run_event(input int number, input int kind, input int gap);
    int slot = number % SLOTS;
    int start;
    if (event_pending[slot]) $fatal(1, "testbench: slot %0d still pending", slot);
    if (kind >= 0) build_directed_event(slot, kind);
    else build_random_event(slot);
    event_number[slot] = number;
    event_bank[slot] = number % JET_BANKS;
    event_descriptor[slot][JET_DESC_BANK_LSB+:JET_BANK_WIDTH] = JET_BANK_WIDTH'(event_bank[slot]);
    reference_event(slot);
    start = last_start + gap;
    if (start < cycle + 4) start = cycle + 4;
    if (start - last_start == JET_EVENT_INTERVAL) back_to_back_starts++;
    while (cycle < start - 3) tick();
    for (int region = 0; region < REGIONS; region++) begin
      store_kept[region][event_bank[slot]] = JET_KEPT_COUNT_WIDTH'(event_kept[slot][region]);
      for (int position = 0; position < KEPT; position++) begin
        store_word[region][event_bank[slot]][position] = event_word[slot][region][position];
      end
    end
    event_start[slot] = start;
    next_start = start;
    next_slot = slot;
    while (cycle < start) tick();
    last_start = start;
  endtask

  // Reset in the middle of an event, whose seeds are then never given
  task automatic reset_mid_event(input int delay);
    repeat (delay) tick();
    @(negedge clk);
    rst_n = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) event_pending[slot] = 1'b0;
    output_slot = NO_SLOT;
    stream_slot = NO_SLOT;
    for (int stage = 0; stage < JET_CONE_LATENCY; stage++) cone_driven[stage] = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cycle += 4;
    reset_events++;
    last_start = cycle - JET_EVENT_INTERVAL;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    process self_process;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("events=%d", random_events));
    cycle_limit = (DIRECTED_EVENTS + random_events + 8) * 100 + 2000;
    void'($value$plusargs("cycle_limit=%d", cycle_limit));
    self_process = process::self();
    self_process.srandom(seed);

    for (int slot = 0; slot < SLOTS; slot++) event_pending[slot] = 1'b0;
    for (int stage = 0; stage < JET_CONE_LATENCY; stage++) cone_driven[stage] = 1'b0;
    for (int region = 0; region < REGIONS; region++) begin
      for (int bank = 0; bank < JET_BANKS; bank++) begin
        store_kept[region][bank] = JET_KEPT_COUNT_WIDTH'($urandom_range(0, KEPT));
        for (int position = 0; position < KEPT; position++)
        store_word[region][bank][position] = random_word();
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Directed events back to back, then once more with random gaps, an
    // event cut by a reset, and random events, mostly back to back
    for (int number = 0; number < 2 * DIRECTED_EVENTS + 1 + int'(random_events); number++) begin
      int kind;
      int gap;
      kind = -1;
      gap  = JET_EVENT_INTERVAL;
      if (number < 2 * DIRECTED_EVENTS) kind = number % DIRECTED_EVENTS;
      if (number >= DIRECTED_EVENTS && number < 2 * DIRECTED_EVENTS)
        gap += int'($urandom_range(0, 40));
      if (number > 2 * DIRECTED_EVENTS + 4 && $urandom_range(0, 3) == 0)
        gap += int'($urandom_range(1, 90));
      run_event(number, kind, gap);
      if (number == 2 * DIRECTED_EVENTS) reset_mid_event(30);
    end
    repeat (DONE_DELAY + 8) tick();

    $display(
        "fu_jet_seed_tb: REGIONS %0d KEPT %0d seed %0d, %0d cycles, %0d events (%0d back to back, %0d reset)",
        REGIONS, KEPT, seed, cycle, events_started, back_to_back_starts, reset_events);
    $display(
        "fu_jet_seed_tb: %0d done checks, %0d hold checks, %0d stream checks, %0d cone checks (%0d inside)",
        done_checks, hold_checks, stream_checks, cone_checks, cone_inside_seen);
    $display(
        "fu_jet_seed_tb: %0d seeds, %0d events with ten seeds, %0d with SEED_LIMIT, %0d empty, %0d unsorted",
        seeds_expected, ten_seed_events, limit_events, empty_events, unsorted_events);
    if (done_checks == 0 || hold_checks == 0 || stream_checks == 0 || cone_checks == 0 || cone_inside_seen == 0
        || ten_seed_events == 0 || empty_events == 0 || unsorted_events == 0 || back_to_back_starts == 0) begin
      report_error("a check class was never exercised");
    end
    if (CANDIDATES > JET_SEED_EXAMINE && limit_events == 0)
      report_error("SEED_LIMIT was never expected");
    if (errors == 0) $display("fu_jet_seed_tb PASS");
    else $display("fu_jet_seed_tb FAIL: %0d errors", errors);
    $finish;
  end

endmodule
