// =============================================================================
// fu_jet_in_keep.v
// Store stage of one region link
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_in_keep #(
    parameter REGIONS = `FU_JET_REGIONS,
    parameter KEPT    = `FU_JET_KEPT
) (
    clk,
    rst_n,
    keep_p1,
    start_p1,
    continue_p1,
    field_p1,
    type_p1,
    event_start,
    csr_type_mask,
    csr_candidate_pt_min,
    csr_eta_offset,
    csr_phi_offset,
    keep_write,
    keep_clear,
    keep_position,
    keep_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FIELD_WIDTH = JET_CANDIDATE_PHI_LSB + JET_LOCAL_WIDTH;
  localparam TYPE_MASK_WIDTH = 1 << JET_TYPE_WIDTH;
  localparam [JET_KEPT_COUNT_WIDTH-1:0] KEPT_LIMIT = KEPT[JET_KEPT_COUNT_WIDTH-1:0];
  localparam [JET_KEPT_COUNT_WIDTH-1:0] KEPT_ONE = 1;
  localparam [JET_ETA_WIDTH-1:0] PHI_TURN = JET_PHI_STEPS;
  localparam [JET_ETA_WIDTH-1:0] PHI_TURN_BACK = -JET_PHI_STEPS;

  input wire clk;
  input wire rst_n;
  input wire keep_p1;
  input wire start_p1;
  input wire continue_p1;
  input wire [FIELD_WIDTH-1:0] field_p1;
  input wire [JET_TYPE_WIDTH-1:0] type_p1;
  input wire event_start;
  input wire [JET_TYPES-1:0] csr_type_mask;
  input wire [JET_PT_WIDTH-1:0] csr_candidate_pt_min;
  input wire [JET_ETA_WIDTH-1:0] csr_eta_offset;
  input wire [JET_PHI_WIDTH-1:0] csr_phi_offset;
  output wire keep_write;
  output wire keep_clear;
  output wire [JET_POSITION_WIDTH-1:0] keep_position;
  output wire [JET_STORE_WIDTH-1:0] keep_data;

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------
  // Header fields share the candidate bits of field_p1 and are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FIELD_WIDTH-1:0] field_unused = field_p1;
  /* verilator lint_on UNUSEDSIGNAL */

  reg keep_p2;
  reg start_p2;
  reg continue_p2;
  reg keep_p3;
  reg start_p3;
  reg continue_p3;
  reg [JET_PT_WIDTH-1:0] pt_p2;
  reg [JET_LOCAL_WIDTH-1:0] eta_p2;
  reg [JET_LOCAL_WIDTH-1:0] phi_p2;
  reg [JET_TYPE_WIDTH-1:0] type_p2;
  reg [JET_PT_WIDTH-1:0] pt_p3;
  reg [JET_LOCAL_WIDTH-1:0] eta_p3;
  reg [JET_LOCAL_WIDTH-1:0] phi_p3;
  reg [JET_TYPE_WIDTH-1:0] type_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_p2     <= 1'b0;
      start_p2    <= 1'b0;
      continue_p2 <= 1'b0;
      keep_p3     <= 1'b0;
      start_p3    <= 1'b0;
      continue_p3 <= 1'b0;
    end else begin
      keep_p2     <= keep_p1;
      start_p2    <= start_p1;
      continue_p2 <= continue_p1;
      keep_p3     <= keep_p2;
      start_p3    <= start_p2;
      continue_p3 <= continue_p2;
    end
  end

  always @(posedge clk) begin
    pt_p2   <= field_p1[JET_CANDIDATE_PT_LSB+:JET_PT_WIDTH];
    eta_p2  <= field_p1[JET_CANDIDATE_ETA_LSB+:JET_LOCAL_WIDTH];
    phi_p2  <= field_p1[JET_CANDIDATE_PHI_LSB+:JET_LOCAL_WIDTH];
    type_p2 <= type_p1;
    pt_p3   <= pt_p2;
    eta_p3  <= eta_p2;
    phi_p3  <= phi_p2;
    type_p3 <= type_p2;
  end

  // ---------------------------------------------------------------------------
  // Keeping rule
  // ---------------------------------------------------------------------------
  // The rule and the global coordinates use the active copy of this cycle, so
  // they are formed here and not registered.
  reg  [JET_KEPT_COUNT_WIDTH-1:0] kept_count;

  wire [     TYPE_MASK_WIDTH-1:0] type_mask = {{TYPE_MASK_WIDTH - JET_TYPES{1'b0}}, csr_type_mask};
  wire                            room = (kept_count < KEPT_LIMIT);
  wire                            selected = type_mask[type_p3] & (pt_p3 >= csr_candidate_pt_min);
  wire                            write = keep_p3 & selected & room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_count <= {JET_KEPT_COUNT_WIDTH{1'b0}};
    end else if (start_p3) begin
      kept_count <= {JET_KEPT_COUNT_WIDTH{1'b0}};
    end else if (write) begin
      kept_count <= kept_count + KEPT_ONE;
    end
  end

  // ---------------------------------------------------------------------------
  // Global coordinates
  // ---------------------------------------------------------------------------
  // eta_g wraps in 12 bits
  wire [JET_ETA_WIDTH-1:0] eta_global = {
    {JET_ETA_WIDTH - JET_LOCAL_WIDTH{eta_p3[JET_LOCAL_WIDTH-1]}}, eta_p3
  } + csr_eta_offset;

  // A negative local phi can only fall below zero and a positive one can only
  // reach a full turn, so one correction by a turn is tried, chosen by the
  // sign of phi, and kept when its sum has the expected sign.
  wire phi_negative = phi_p3[JET_LOCAL_WIDTH-1];
  wire [JET_ETA_WIDTH-1:0] phi_sum = {
    {JET_ETA_WIDTH - JET_LOCAL_WIDTH{phi_negative}}, phi_p3
  } + {{JET_ETA_WIDTH - JET_PHI_WIDTH{1'b0}}, csr_phi_offset};
  wire [JET_ETA_WIDTH-1:0] phi_turned = phi_sum + (phi_negative ? PHI_TURN : PHI_TURN_BACK);
  wire turned = phi_negative ? phi_sum[JET_ETA_WIDTH-1] : ~phi_turned[JET_ETA_WIDTH-1];
  // Both sums lie in 0 to 1439 when taken, so their sign bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [JET_ETA_WIDTH-1:0] phi_global = turned ? phi_turned : phi_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Store port
  // ---------------------------------------------------------------------------
  // A frame of a disabled region may span the accept edge with candidates
  // already kept. No region has written the new fill bank in the cycle after
  // the accept, so a clear in that cycle would change nothing and is used to
  // tell the store to carry the frame into the new fill bank instead.
  wire carry = continue_p3 & (kept_count != {JET_KEPT_COUNT_WIDTH{1'b0}});

  assign keep_write = write;
  assign keep_clear = event_start ? carry : start_p3;
  assign keep_position = kept_count[JET_POSITION_WIDTH-1:0];
  assign keep_data[JET_STORE_PT_LSB+:JET_PT_WIDTH] = pt_p3;
  assign keep_data[JET_STORE_ETA_LSB+:JET_ETA_WIDTH] = eta_global;
  assign keep_data[JET_STORE_PHI_LSB+:JET_PHI_WIDTH] = phi_global[JET_PHI_WIDTH-1:0];
  assign keep_data[JET_STORE_TYPE_LSB+:JET_TYPE_WIDTH] = type_p3;

endmodule
