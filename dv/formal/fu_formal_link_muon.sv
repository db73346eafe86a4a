// =============================================================================
// fu_formal_link_muon.sv
// Formal harness for muon best track and arbitration
// =============================================================================

module fu_formal_link_muon #(
    parameter MUONS     = 4,
    parameter TRACKS    = 4,
    parameter LATE_MUON = MUONS
) (
    input wire                clk,
    input wire                rst_n,
    input wire                update_s3,
    input wire                track_valid_s3,
    input wire [   MUONS-1:0] muon_valid,
    input wire [        13:0] muon_cut,
    input wire [MUONS*15-1:0] muon_distance_s3
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [TRACK_INDEX_WIDTH-1:0] TRACK_LAST = TRACKS - 1;
  localparam GAP = 3;
  localparam SPLIT = (LATE_MUON < MUONS) ? 1 : 0;
  localparam [MUONS:0] EARLY_ONES = ({{MUONS{1'b0}}, 1'b1} << LATE_MUON) - 1'b1;
  localparam [MUONS-1:0] EARLY_MASK = EARLY_ONES[MUONS-1:0];
  localparam [MUONS-1:0] LATE_MASK = ~EARLY_MASK;

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Track stream of one event after another
  // ---------------------------------------------------------------------------
  // One pass of fu_link updates tracks 0 to TRACKS - 1 in index order. Gaps
  // may fall between updates, and the next event starts at least three
  // cycles after the last update, where fu_link leaves more than 30. Below
  // LATE_MUON the muons update in the first pass, and from LATE_MUON on in a
  // second pass, as where a pass boundary of fu_link falls between them. At
  // the default LATE_MUON every muon updates in one pass, as at the full size.
  reg                          event_active;
  reg                          late_pass;
  reg  [TRACK_INDEX_WIDTH-1:0] next_track;
  reg  [                  1:0] since_last;
  reg  [            MUONS-1:0] muon_valid_q;
  reg  [        CUT_WIDTH-1:0] muon_cut_q;

  wire [TRACK_INDEX_WIDTH-1:0] track_s3 = event_active ? next_track : {TRACK_INDEX_WIDTH{1'b0}};
  wire                         first_s3 = (track_s3 == {TRACK_INDEX_WIDTH{1'b0}});
  wire                         last_s3 = (track_s3 == TRACK_LAST);
  wire [            MUONS-1:0] update_mask = late_pass ? LATE_MASK : EARLY_MASK;
  wire [            MUONS-1:0] muon_update_s3 = {MUONS{update_s3}} & update_mask;
  wire                         event_start = update_s3 & ~event_active & ~late_pass;
  wire                         pass_end = update_s3 & last_s3;
  wire                         event_end = pass_end & (late_pass | ~SPLIT[0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_active <= 1'b0;
      late_pass    <= 1'b0;
      next_track   <= {TRACK_INDEX_WIDTH{1'b0}};
      since_last   <= GAP[1:0];
    end else begin
      if (update_s3) begin
        event_active <= ~last_s3;
        next_track   <= last_s3 ? {TRACK_INDEX_WIDTH{1'b0}} : track_s3 + 1'b1;
      end
      if (pass_end) begin
        late_pass <= SPLIT[0] & ~late_pass;
      end
      if (event_end) begin
        since_last <= 2'd1;
      end else if (since_last != GAP[1:0]) begin
        since_last <= since_last + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    muon_valid_q <= muon_valid;
    muon_cut_q   <= muon_cut;
  end

  always @(*) begin
    assume (rst_n || !update_s3);
    assume (!event_start || since_last == GAP[1:0]);
    if (event_active || late_pass) begin
      assume (muon_valid == muon_valid_q);
      assume (muon_cut == muon_cut_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire [                  MUONS-1:0] muon_linked_valid;
  wire [MUONS*TRACK_INDEX_WIDTH-1:0] muon_linked_track;

  fu_link_muon #(
      .MUONS(MUONS)
  ) u_muon (
      .clk              (clk),
      .rst_n            (rst_n),
      .update_s3        (muon_update_s3),
      .track_valid_s3   (track_valid_s3),
      .first_s3         (first_s3),
      .last_s3          (last_s3),
      .track_s3         (track_s3),
      .muon_valid       (muon_valid),
      .muon_cut         (muon_cut),
      .muon_distance_s3 (muon_distance_s3),
      .muon_linked_valid(muon_linked_valid),
      .muon_linked_track(muon_linked_track)
  );

  // ---------------------------------------------------------------------------
  // Hits of the event
  // ---------------------------------------------------------------------------
  // Every muon and track of the event is recorded as a hit (a valid track
  // within the muon cut) and its distance.
  reg     [          MUONS*TRACKS-1:0] recorded;
  reg     [          MUONS*TRACKS-1:0] hit_q;
  reg     [MUONS*TRACKS*CUT_WIDTH-1:0] distance_q;
  reg     [                       1:0] resolve_delay;

  integer                              muon_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recorded      <= {(MUONS * TRACKS) {1'b0}};
      resolve_delay <= 2'd0;
    end else begin
      resolve_delay <= {resolve_delay[0], event_end};
      for (muon_index = 0; muon_index < MUONS; muon_index = muon_index + 1) begin
        if (muon_update_s3[muon_index] && first_s3) begin
          recorded[muon_index*TRACKS+:TRACKS] <= {{(TRACKS - 1) {1'b0}}, 1'b1};
        end else if (muon_update_s3[muon_index]) begin
          recorded[muon_index*TRACKS+track_s3] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (muon_index = 0; muon_index < MUONS; muon_index = muon_index + 1) begin
      if (muon_update_s3[muon_index]) begin
        hit_q[muon_index*TRACKS+track_s3] <= track_valid_s3 & muon_valid[muon_index]
            & (muon_distance_s3[muon_index*DR2_WIDTH+:DR2_WIDTH] <= {1'b0, muon_cut});
        distance_q[(muon_index*TRACKS+track_s3)*CUT_WIDTH+:CUT_WIDTH] <=
            muon_distance_s3[muon_index*DR2_WIDTH+:CUT_WIDTH];
      end
    end
  end

  // The linked outputs of an event are fresh three cycles after its last update
  reg linked_fresh;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      linked_fresh <= 1'b0;
    end else begin
      linked_fresh <= resolve_delay[1];
    end
  end

  // ---------------------------------------------------------------------------
  // Reference best track per muon
  // ---------------------------------------------------------------------------
  // The smallest distance among the recorded hits, lower track on equal distance
  genvar muon;
  genvar other;
  genvar track;
  generate
    for (muon = 0; muon < MUONS; muon = muon + 1) begin : g_reference
      wire [TRACKS-1:0] hits = hit_q[muon*TRACKS+:TRACKS] & recorded[muon*TRACKS+:TRACKS];
      reg found;
      reg [TRACK_INDEX_WIDTH-1:0] best;
      reg [CUT_WIDTH-1:0] best_distance;
      integer candidate;

      always @(*) begin
        found = 1'b0;
        best = {TRACK_INDEX_WIDTH{1'b0}};
        best_distance = {CUT_WIDTH{1'b0}};
        for (candidate = TRACKS - 1; candidate >= 0; candidate = candidate - 1) begin
          if (hits[candidate]
              && (!found
                  || distance_q[(muon*TRACKS+candidate)*CUT_WIDTH+:CUT_WIDTH] <= best_distance)) begin
            found = 1'b1;
            best = candidate[TRACK_INDEX_WIDTH-1:0];
            best_distance = distance_q[(muon*TRACKS+candidate)*CUT_WIDTH+:CUT_WIDTH];
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Properties per muon
  // ---------------------------------------------------------------------------
  generate
    for (muon = 0; muon < MUONS; muon = muon + 1) begin : g_muon
      wire [TRACK_INDEX_WIDTH-1:0] linked_track =
          muon_linked_track[muon*TRACK_INDEX_WIDTH+:TRACK_INDEX_WIDTH];
      wire [TRACK_INDEX_WIDTH-1:0] unit_best_track =
          u_muon.best_track[muon*TRACK_INDEX_WIDTH+:TRACK_INDEX_WIDTH];
      wire [CUT_WIDTH-1:0] unit_best_distance = u_muon.best_distance[muon*CUT_WIDTH+:CUT_WIDTH];
      wire [MUONS-1:0] tied_with;
      wire [MUONS-1:0] beaten_by;
      wire [MUONS-1:0] shares_track;
      wire [TRACKS-1:0] linked_ordered;

      // Muon other beats this muon on a shared best track
      for (other = 0; other < MUONS; other = other + 1) begin : g_other
        wire same_best = g_reference[other].found && g_reference[muon].found
                       && g_reference[other].best == g_reference[muon].best;
        wire closer = g_reference[other].best_distance < g_reference[muon].best_distance;
        wire tie = g_reference[other].best_distance == g_reference[muon].best_distance;
        assign tied_with[other] = (other != muon) && same_best && tie;
        assign beaten_by[other] = (other != muon) && same_best && (closer || (tie && other < muon));
        assign shares_track[other] = (other != muon) && muon_linked_valid[other]
            && muon_linked_track[other*TRACK_INDEX_WIDTH+:TRACK_INDEX_WIDTH] == linked_track;
      end

      // Every hit of the muon is farther than its linked track, or as far
      // and at a higher index
      for (track = 0; track < TRACKS; track = track + 1) begin : g_track
        localparam [TRACK_INDEX_WIDTH-1:0] TRACK_INDEX = track;
        wire [CUT_WIDTH-1:0] track_distance = distance_q[(muon*TRACKS+track)*CUT_WIDTH+:CUT_WIDTH];
        wire [CUT_WIDTH-1:0] linked_distance =
            distance_q[(muon*TRACKS+linked_track)*CUT_WIDTH+:CUT_WIDTH];
        assign linked_ordered[track] = !g_reference[muon].hits[track]
                                     || track_distance > linked_distance
                                     || (track_distance == linked_distance && TRACK_INDEX >= linked_track);
      end

      wire linked_hit = (linked_track < TRACKS) && g_reference[muon].hits[linked_track];
      wire [TRACKS-1:0] best_ties;

      for (track = 0; track < TRACKS; track = track + 1) begin : g_tie
        localparam [TRACK_INDEX_WIDTH-1:0] TRACK_INDEX = track;
        assign best_ties[track] = g_reference[muon].hits[track]
            && TRACK_INDEX != g_reference[muon].best
            && distance_q[(muon*TRACKS+track)*CUT_WIDTH+:CUT_WIDTH] == g_reference[muon].best_distance;
      end

      always @(*) begin
        if (!first_cycle && rst_n) begin
          // Best track so far, the invariant that carries the induction
          a_best_valid : assert (u_muon.best_valid[muon] == g_reference[muon].found);
          a_best_track :
          assert (!g_reference[muon].found || unit_best_track == g_reference[muon].best);
          a_best_distance :
          assert (!g_reference[muon].found || unit_best_distance == g_reference[muon].best_distance);

          // Linked muons of the event just resolved
          a_linked_kept :
          assert (!linked_fresh
              || muon_linked_valid[muon] == (g_reference[muon].found && beaten_by == {MUONS{1'b0}}));
          a_linked_hit : assert (!linked_fresh || !muon_linked_valid[muon] || linked_hit);
          a_linked_minimum :
          assert (!linked_fresh || !muon_linked_valid[muon] || (&linked_ordered));
          c_beaten : cover (linked_fresh && g_reference[muon].found && !muon_linked_valid[muon]);
          c_track_tie : cover (linked_fresh && muon_linked_valid[muon] && (|best_ties));

          a_track_exclusive :
          assert (!linked_fresh || !muon_linked_valid[muon] || shares_track == {MUONS{1'b0}});
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Linked muons held between resolves
  // ---------------------------------------------------------------------------
  reg [                  MUONS-1:0] linked_valid_q;
  reg [MUONS*TRACK_INDEX_WIDTH-1:0] linked_track_q;

  always @(posedge clk) begin
    linked_valid_q <= muon_linked_valid;
    linked_track_q <= muon_linked_track;
  end

  // Tracks recorded so far, which the induction needs to be tied to the stream
  wire [TRACKS:0] recorded_expected = ({{TRACKS{1'b0}}, 1'b1} << next_track) - 1'b1;

  always @(*) begin
    if (!first_cycle && rst_n) begin
      a_linked_held :
      assert (linked_fresh
          || (muon_linked_valid == linked_valid_q && muon_linked_track == linked_track_q));
      a_stream_position : assert (!event_active || (next_track != 0 && next_track < TRACKS));
      a_pass_position : assert (SPLIT[0] || !late_pass);
      c_kept_on_tie : cover (linked_fresh && muon_linked_valid[0] && (|g_muon[0].tied_with));
    end
  end

  // Muons of one pass record alike, and the muons of the first pass have
  // recorded every track in the second
  generate
    for (muon = 0; muon < MUONS; muon = muon + 1) begin : g_recorded
      localparam FIRST_OF_PASS = (muon < LATE_MUON) ? 0 : LATE_MUON;
      wire [TRACKS-1:0] muon_recorded = recorded[muon*TRACKS+:TRACKS];
      wire              in_pass = update_mask[muon];

      always @(*) begin
        if (!first_cycle && rst_n) begin
          a_recorded :
          assert ((event_active && in_pass) ? muon_recorded == recorded_expected[TRACKS-1:0]
                  : (late_pass && !in_pass) ? muon_recorded == {TRACKS{1'b1}}
                  : (muon_recorded == {TRACKS{1'b0}} || muon_recorded == {TRACKS{1'b1}}));
          a_recorded_pass : assert (muon_recorded == recorded[FIRST_OF_PASS*TRACKS+:TRACKS]);
        end
      end
    end
  endgenerate

endmodule
