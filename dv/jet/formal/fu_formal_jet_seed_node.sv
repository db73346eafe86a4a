// =============================================================================
// fu_formal_jet_seed_node.sv
// Formal harness for one merge node of the seed tree
// =============================================================================

module fu_formal_jet_seed_node #(
    parameter KEY_WIDTH      = 3,
    parameter SEQUENCE_WIDTH = 3,
    parameter REGISTERED     = 1
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 node_clear,
    input wire                 left_valid,
    input wire                 left_real,
    input wire [KEY_WIDTH-1:0] left_key,
    input wire                 right_valid,
    input wire                 right_real,
    input wire [KEY_WIDTH-1:0] right_key,
    input wire                 node_pop
);

  // Candidate of the node: key in the low bits as fu_jet_seed places pT,
  // then the input it came from and its number within that input
  localparam SOURCE_LSB = KEY_WIDTH;
  localparam SEQUENCE_LSB = KEY_WIDTH + 1;
  localparam CANDIDATE_WIDTH = KEY_WIDTH + 1 + SEQUENCE_WIDTH;
  localparam [SEQUENCE_WIDTH-1:0] SEQUENCE_ONE = 1;

  // ---------------------------------------------------------------------------
  // Tagged inputs
  // ---------------------------------------------------------------------------
  // The node copies the bits above the key without looking at them, so the
  // harness uses them as a tag. Each real entry carries its input and its
  // number within the stream since the last clear.
  reg  [ SEQUENCE_WIDTH-1:0] left_sequence;
  reg  [ SEQUENCE_WIDTH-1:0] right_sequence;

  wire [CANDIDATE_WIDTH-1:0] left_candidate = {left_sequence, 1'b0, left_key};
  wire [CANDIDATE_WIDTH-1:0] right_candidate = {right_sequence, 1'b1, right_key};

  wire                       left_pop;
  wire                       right_pop;
  wire                       node_valid;
  wire                       node_real;
  wire [CANDIDATE_WIDTH-1:0] node_candidate;

  fu_jet_seed_node #(
      .CANDIDATE_WIDTH(CANDIDATE_WIDTH),
      .KEY_WIDTH      (KEY_WIDTH),
      .REGISTERED     (REGISTERED)
  ) u_node (
      .clk            (clk),
      .rst_n          (rst_n),
      .node_clear     (node_clear),
      .left_valid     (left_valid),
      .left_real      (left_real),
      .left_candidate (left_candidate),
      .left_pop       (left_pop),
      .right_valid    (right_valid),
      .right_real     (right_real),
      .right_candidate(right_candidate),
      .right_pop      (right_pop),
      .node_pop       (node_pop),
      .node_valid     (node_valid),
      .node_real      (node_real),
      .node_candidate (node_candidate)
  );

  wire [     KEY_WIDTH-1:0] node_key = node_candidate[KEY_WIDTH-1:0];
  wire                      node_source = node_candidate[SOURCE_LSB];
  wire [SEQUENCE_WIDTH-1:0] node_sequence = node_candidate[SEQUENCE_LSB+:SEQUENCE_WIDTH];

  // ---------------------------------------------------------------------------
  // Reset at the start
  // ---------------------------------------------------------------------------
  reg                       first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Stream models
  // ---------------------------------------------------------------------------
  // A clear starts new streams on both inputs and at the output, as the tree
  // clears its leaves and every node with one signal.
  reg left_valid_q;
  reg left_real_q;
  reg left_popped_q;
  reg [KEY_WIDTH-1:0] left_key_q;
  reg right_valid_q;
  reg right_real_q;
  reg right_popped_q;
  reg [KEY_WIDTH-1:0] right_key_q;
  reg node_valid_q;
  reg node_real_q;
  reg node_popped_q;
  reg [CANDIDATE_WIDTH-1:0] node_candidate_q;
  reg clear_q;

  // Key of the last real entry taken from each input and from the output
  reg left_taken;
  reg [KEY_WIDTH-1:0] left_taken_key;
  reg right_taken;
  reg [KEY_WIDTH-1:0] right_taken_key;
  reg node_taken;
  reg [KEY_WIDTH-1:0] node_taken_key;

  // Inputs whose real entries have not risen so far
  reg left_sorted;
  reg right_sorted;

  // Next entry number expected at the output from each input
  reg [SEQUENCE_WIDTH-1:0] left_expected;
  reg [SEQUENCE_WIDTH-1:0] right_expected;

  wire left_take = left_pop & left_valid & left_real & ~node_clear;
  wire right_take = right_pop & right_valid & right_real & ~node_clear;
  wire node_take = node_pop & node_valid & node_real & ~node_clear;
  wire left_rises = left_valid & left_real & left_taken & (left_key > left_taken_key);
  wire right_rises = right_valid & right_real & right_taken & (right_key > right_taken_key);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_sequence  <= {SEQUENCE_WIDTH{1'b0}};
      right_sequence <= {SEQUENCE_WIDTH{1'b0}};
      left_taken     <= 1'b0;
      right_taken    <= 1'b0;
      node_taken     <= 1'b0;
      left_sorted    <= 1'b1;
      right_sorted   <= 1'b1;
      left_expected  <= {SEQUENCE_WIDTH{1'b0}};
      right_expected <= {SEQUENCE_WIDTH{1'b0}};
      clear_q        <= 1'b1;
      left_valid_q   <= 1'b0;
      right_valid_q  <= 1'b0;
      node_valid_q   <= 1'b0;
    end else if (node_clear) begin
      left_sequence  <= {SEQUENCE_WIDTH{1'b0}};
      right_sequence <= {SEQUENCE_WIDTH{1'b0}};
      left_taken     <= 1'b0;
      right_taken    <= 1'b0;
      node_taken     <= 1'b0;
      left_sorted    <= 1'b1;
      right_sorted   <= 1'b1;
      left_expected  <= {SEQUENCE_WIDTH{1'b0}};
      right_expected <= {SEQUENCE_WIDTH{1'b0}};
      clear_q        <= 1'b1;
      left_valid_q   <= 1'b0;
      right_valid_q  <= 1'b0;
      node_valid_q   <= 1'b0;
    end else begin
      clear_q       <= 1'b0;
      left_valid_q  <= left_valid;
      right_valid_q <= right_valid;
      node_valid_q  <= node_valid;
      left_sorted   <= left_sorted & ~left_rises;
      right_sorted  <= right_sorted & ~right_rises;
      if (left_take) begin
        left_sequence <= left_sequence + SEQUENCE_ONE;
        left_taken    <= 1'b1;
      end
      if (right_take) begin
        right_sequence <= right_sequence + SEQUENCE_ONE;
        right_taken    <= 1'b1;
      end
      if (node_take) begin
        node_taken <= 1'b1;
        if (node_source) begin
          right_expected <= right_expected + SEQUENCE_ONE;
        end else begin
          left_expected <= left_expected + SEQUENCE_ONE;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (left_take) begin
      left_taken_key <= left_key;
    end
    if (right_take) begin
      right_taken_key <= right_key;
    end
    if (node_take) begin
      node_taken_key <= node_key;
    end
  end

  always @(posedge clk) begin
    left_real_q      <= left_real;
    left_popped_q    <= left_pop;
    left_key_q       <= left_key;
    right_real_q     <= right_real;
    right_popped_q   <= right_pop;
    right_key_q      <= right_key;
    node_real_q      <= node_real;
    node_popped_q    <= node_pop;
    node_candidate_q <= node_candidate;
  end

  // ---------------------------------------------------------------------------
  // Input streams
  // ---------------------------------------------------------------------------
  // An input holds its entry until it is popped, and an input at its end
  // stays there. The consumer pops only a valid node. The order of the keys
  // is not assumed.
  wire left_held = left_valid_q & ~left_popped_q & ~clear_q;
  wire right_held = right_valid_q & ~right_popped_q & ~clear_q;
  wire left_ended = left_valid_q & ~left_real_q & ~clear_q;
  wire right_ended = right_valid_q & ~right_real_q & ~clear_q;

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (!first_cycle && rst_n) begin
      if (left_held) begin
        assume (left_valid && left_real == left_real_q && left_key == left_key_q);
      end
      if (right_held) begin
        assume (right_valid && right_real == right_real_q && right_key == right_key_q);
      end
      if (left_ended) begin
        assume (left_valid && !left_real);
      end
      if (right_ended) begin
        assume (right_valid && !right_real);
      end
      assume (!node_pop || node_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  wire [SEQUENCE_WIDTH-1:0] left_inside = left_sequence - left_expected;
  wire [SEQUENCE_WIDTH-1:0] right_inside = right_sequence - right_expected;
  wire [SEQUENCE_WIDTH-1:0] node_expected = node_source ? right_expected : left_expected;
  wire node_held = node_valid_q & ~node_popped_q & ~clear_q;
  wire node_ended = node_valid_q & ~node_real_q & ~clear_q;
  wire inputs_sorted = left_sorted & right_sorted & ~left_rises & ~right_rises;

  // A registered node holds one taken entry in its head. A node without
  // register shows the entry that its input still holds.
  wire node_holds_left = (REGISTERED != 0) & node_valid & node_real & ~node_source;
  wire node_holds_right = (REGISTERED != 0) & node_valid & node_real & node_source;

  always @(*) begin
    if (!first_cycle && rst_n && !node_clear) begin
      // Pops and the choice of the head
      a_left_pop_valid : assert (!left_pop || left_valid);
      a_right_pop_valid : assert (!right_pop || right_valid);
      a_pop_one : assert (!(left_pop && right_pop));
      a_pop_left_real : assert (!left_pop || left_real);
      a_pop_right_real : assert (!right_pop || right_real || (left_valid && !left_real));
      a_left_choice : assert (!left_pop || (right_valid && (!right_real || left_key >= right_key)));
      a_right_choice : assert (!right_take || (left_valid && (!left_real || right_key > left_key)));

      // Output stream
      a_output_holds :
      assert (!node_held || (node_valid && node_real == node_real_q
          && node_candidate == node_candidate_q));
      a_output_end_stays : assert (!node_ended || (node_valid && !node_real));
      a_output_order :
      assert (!(node_valid && node_real && node_taken && inputs_sorted)
          || node_key <= node_taken_key);

      // Every entry leaves once and in order
      a_output_next : assert (!(node_valid && node_real) || node_sequence == node_expected);
      a_left_inside : assert (left_inside == (node_holds_left ? SEQUENCE_ONE : 0));
      a_right_inside : assert (right_inside == (node_holds_right ? SEQUENCE_ONE : 0));
      a_output_end_complete :
      assert (!(node_valid && !node_real) || (left_valid && !left_real && right_valid
          && !right_real && left_inside == 0 && right_inside == 0));
    end
    if (!first_cycle && rst_n && REGISTERED != 0) begin
      // One entry a cycle while both inputs are valid
      a_output_refills : assert (!(left_valid_q && right_valid_q && !clear_q) || node_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (!first_cycle && rst_n && !node_clear) begin
      c_tie_left :
      cover (left_pop && left_real && right_real && left_key == right_key && left_taken);
      c_right_then_left : cover (left_take && right_taken && left_taken && left_sequence == 1);
      c_end_after_both :
      cover (node_valid && !node_real && left_expected == 2 && right_expected == 2);
      c_stall : cover (node_held && node_real && left_valid && right_valid);
      c_unsorted : cover (!left_sorted && node_take);
      c_two_streams : cover (node_take && left_expected == 2 && right_expected == 2 && node_taken);
    end
  end

endmodule
