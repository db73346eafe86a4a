// =============================================================================
// fu_formal_link_muon_sva.sv
// Muon best track and arbitration as concurrent assertions
// =============================================================================
`include "fu_defaults.vh"

module fu_formal_link_muon_sva #(
    parameter MUONS = `FU_MUONS
) (
    input wire                clk,
    input wire                rst_n,
    input wire [   MUONS-1:0] update_s3,
    input wire                track_valid_s3,
    input wire                first_s3,
    input wire                last_s3,
    input wire [         4:0] track_s3,
    input wire [   MUONS-1:0] muon_valid,
    input wire [        13:0] muon_cut,
    input wire [MUONS*15-1:0] muon_distance_s3,
    input wire [   MUONS-1:0] muon_linked_valid,
    input wire [ MUONS*5-1:0] muon_linked_track,
    input wire [   MUONS-1:0] best_valid,
    input wire [MUONS*14-1:0] best_distance,
    input wire [ MUONS*5-1:0] best_track
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TRACK_SLOTS = 1 << TRACK_INDEX_WIDTH;

  // ---------------------------------------------------------------------------
  // Hits of the event
  // ---------------------------------------------------------------------------
  // Each muon is recorded in its own updates, because muons whose lanes fall
  // in different passes of fu_link search the tracks at different times.
  reg [TRACK_SLOTS-1:0] recorded[0:MUONS-1];
  reg [TRACK_SLOTS-1:0] hit[0:MUONS-1];
  reg [CUT_WIDTH-1:0] distance[0:MUONS-1][0:TRACK_SLOTS-1];
  integer muon_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (muon_index = 0; muon_index < MUONS; muon_index = muon_index + 1) begin
        recorded[muon_index] <= {TRACK_SLOTS{1'b0}};
      end
    end else begin
      for (muon_index = 0; muon_index < MUONS; muon_index = muon_index + 1) begin
        if (update_s3[muon_index] && first_s3) begin
          recorded[muon_index] <= {{(TRACK_SLOTS - 1) {1'b0}}, 1'b1} << track_s3;
        end else if (update_s3[muon_index]) begin
          recorded[muon_index][track_s3] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (muon_index = 0; muon_index < MUONS; muon_index = muon_index + 1) begin
      if (update_s3[muon_index]) begin
        hit[muon_index][track_s3] <= track_valid_s3 && muon_valid[muon_index]
            && muon_distance_s3[muon_index*DR2_WIDTH+:DR2_WIDTH] <= {1'b0, muon_cut};
        distance[muon_index][track_s3] <= muon_distance_s3[muon_index*DR2_WIDTH+:CUT_WIDTH];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // End of the event's search
  // ---------------------------------------------------------------------------
  // The search of a muon ends with its update of the last track, and the
  // event resolves when the search of every muon has ended.
  reg  [MUONS-1:0] searched;
  wire [MUONS-1:0] search_end = update_s3 & {MUONS{last_s3}};
  wire             resolve = &(searched | search_end);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      searched <= {MUONS{1'b0}};
    end else if (resolve) begin
      searched <= {MUONS{1'b0}};
    end else begin
      searched <= searched | search_end;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference best track and arbitration
  // ---------------------------------------------------------------------------
  reg [MUONS-1:0] found;
  reg [TRACK_INDEX_WIDTH-1:0] reference_track[0:MUONS-1];
  reg [CUT_WIDTH-1:0] reference_distance[0:MUONS-1];
  reg [MUONS-1:0] expected_linked;
  integer muon;
  integer other;
  integer track;

  always @(*) begin
    for (muon = 0; muon < MUONS; muon = muon + 1) begin
      found[muon] = 1'b0;
      reference_track[muon] = {TRACK_INDEX_WIDTH{1'b0}};
      reference_distance[muon] = {CUT_WIDTH{1'b0}};
      for (track = 0; track < TRACK_SLOTS; track = track + 1) begin
        if (recorded[muon][track] && hit[muon][track]
            && (!found[muon] || distance[muon][track] < reference_distance[muon])) begin
          found[muon] = 1'b1;
          reference_track[muon] = track[TRACK_INDEX_WIDTH-1:0];
          reference_distance[muon] = distance[muon][track];
        end
      end
    end
    for (muon = 0; muon < MUONS; muon = muon + 1) begin
      expected_linked[muon] = found[muon];
      for (other = 0; other < MUONS; other = other + 1) begin
        if (other != muon && found[other] && reference_track[other] == reference_track[muon]
            && (reference_distance[other] < reference_distance[muon]
                || (reference_distance[other] == reference_distance[muon] && other < muon))) begin
          expected_linked[muon] = 1'b0;
        end
      end
    end
  end

  reg [MUONS-1:0] best_matches;
  reg [MUONS-1:0] linked_matches;
  reg             tracks_exclusive;

  always @(*) begin
    tracks_exclusive = 1'b1;
    for (muon = 0; muon < MUONS; muon = muon + 1) begin
      best_matches[muon] = best_valid[muon] == found[muon]
          && (!found[muon]
              || (best_track[muon*TRACK_INDEX_WIDTH+:TRACK_INDEX_WIDTH] == reference_track[muon]
                  && best_distance[muon*CUT_WIDTH+:CUT_WIDTH] == reference_distance[muon]));
      linked_matches[muon] = muon_linked_valid[muon] == expected_linked[muon]
          && (!expected_linked[muon]
              || muon_linked_track[muon*TRACK_INDEX_WIDTH+:TRACK_INDEX_WIDTH] == reference_track[muon]);
      for (other = muon + 1; other < MUONS; other = other + 1) begin
        if (muon_linked_valid[muon] && muon_linked_valid[other]
            && muon_linked_track[muon*TRACK_INDEX_WIDTH+:TRACK_INDEX_WIDTH]
               == muon_linked_track[other*TRACK_INDEX_WIDTH+:TRACK_INDEX_WIDTH]) begin
          tracks_exclusive = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_best_so_far :
  assert property (@(posedge clk) disable iff (!rst_n) best_matches == {MUONS{1'b1}});

  a_linked_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      resolve |-> ##3 linked_matches == {MUONS{1'b1}});

  a_track_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) resolve |-> ##3 tracks_exclusive);

  a_linked_held :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      resolve, 2
  ) |=> $stable(
      muon_linked_valid
  ) && $stable(
      muon_linked_track
  ));

endmodule

bind fu_link_muon fu_formal_link_muon_sva #(.MUONS(MUONS)) u_formal_sva (.*);
