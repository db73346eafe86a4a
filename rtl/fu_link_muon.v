// =============================================================================
// fu_link_muon.v
// Muon best track and arbitration
// =============================================================================
`include "fu_defaults.vh"

module fu_link_muon #(
    parameter MUONS = `FU_MUONS
) (
    clk,
    rst_n,
    update_s3,
    track_valid_s3,
    first_s3,
    last_s3,
    track_s3,
    muon_valid,
    muon_cut,
    muon_distance_s3,
    muon_linked_valid,
    muon_linked_track
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [MUONS-1:0] update_s3;
  input wire track_valid_s3;
  input wire first_s3;
  input wire last_s3;
  input wire [TRACK_INDEX_WIDTH-1:0] track_s3;
  input wire [MUONS-1:0] muon_valid;
  input wire [CUT_WIDTH-1:0] muon_cut;
  input wire [MUONS*DR2_WIDTH-1:0] muon_distance_s3;
  output reg [MUONS-1:0] muon_linked_valid;
  output reg [MUONS*TRACK_INDEX_WIDTH-1:0] muon_linked_track;

  // ---------------------------------------------------------------------------
  // Best track per muon
  // ---------------------------------------------------------------------------
  reg  [                  MUONS-1:0] best_valid;
  reg  [        MUONS*CUT_WIDTH-1:0] best_distance;
  reg  [MUONS*TRACK_INDEX_WIDTH-1:0] best_track;

  wire [                  MUONS-1:0] hit_s3;
  wire [                  MUONS-1:0] take_s3;

  genvar muon;
  genvar other;
  generate
    for (muon = 0; muon < MUONS; muon = muon + 1) begin : g_best
      wire [DR2_WIDTH-1:0] distance_s3 = muon_distance_s3[muon*DR2_WIDTH+:DR2_WIDTH];

      // Tracks arrive in index order, so a strict compare keeps the lower index.
      // A hit lies within the cut, so its distance fits the cut width.
      assign hit_s3[muon] = update_s3[muon] & track_valid_s3 & muon_valid[muon] & (distance_s3 <= {1'b0, muon_cut});
      assign take_s3[muon] = hit_s3[muon] & (first_s3 | ~best_valid[muon] |
                                             (distance_s3[CUT_WIDTH-1:0] < best_distance[muon*CUT_WIDTH+:CUT_WIDTH]));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          best_valid[muon] <= 1'b0;
        end else if (update_s3[muon] & first_s3) begin
          best_valid[muon] <= hit_s3[muon];
        end else if (take_s3[muon]) begin
          best_valid[muon] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (take_s3[muon]) begin
          best_distance[muon*CUT_WIDTH+:CUT_WIDTH] <= distance_s3[CUT_WIDTH-1:0];
          best_track[muon*TRACK_INDEX_WIDTH+:TRACK_INDEX_WIDTH] <= track_s3;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------
  reg                   resolved_s4;
  reg                   resolved_s5;
  reg [MUONS*MUONS-1:0] beaten_s5;

  // Each muon updates in the pass of its lane, and the last muon sits in the
  // last of these passes, so its last track closes the search of every muon.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolved_s4 <= 1'b0;
      resolved_s5 <= 1'b0;
    end else begin
      resolved_s4 <= update_s3[MUONS-1] & last_s3;
      resolved_s5 <= resolved_s4;
    end
  end

  // Bit other of row muon is set when muon other takes the track from muon.
  // The lower muon of a pair keeps the track on equal distance.
  generate
    for (muon = 0; muon < MUONS; muon = muon + 1) begin : g_arbitrate
      always @(posedge clk) begin
        beaten_s5[muon*MUONS+muon] <= 1'b0;
      end

      for (other = muon + 1; other < MUONS; other = other + 1) begin : g_pair
        wire same_track = best_valid[muon] & best_valid[other]
            & (best_track[muon*TRACK_INDEX_WIDTH+:TRACK_INDEX_WIDTH]
               == best_track[other*TRACK_INDEX_WIDTH+:TRACK_INDEX_WIDTH]);
        wire lower_closer = best_distance[muon*CUT_WIDTH+:CUT_WIDTH]
                         <= best_distance[other*CUT_WIDTH+:CUT_WIDTH];

        always @(posedge clk) begin
          beaten_s5[muon*MUONS+other] <= same_track & ~lower_closer;
          beaten_s5[other*MUONS+muon] <= same_track & lower_closer;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Linked muons
  // ---------------------------------------------------------------------------
  // Held from T0 + 35 until the next event resolves at T0 + 97 or later,
  // because the best tracks change from T0 + 66 on.
  generate
    for (muon = 0; muon < MUONS; muon = muon + 1) begin : g_linked
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          muon_linked_valid[muon] <= 1'b0;
        end else if (resolved_s5) begin
          muon_linked_valid[muon] <= best_valid[muon] & ~|beaten_s5[muon*MUONS+:MUONS];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (resolved_s5) begin
      muon_linked_track <= best_track;
    end
  end

endmodule
