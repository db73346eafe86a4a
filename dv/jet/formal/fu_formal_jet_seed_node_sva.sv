// =============================================================================
// fu_formal_jet_seed_node_sva.sv
// Merge node proof as concurrent assertions
// =============================================================================

module fu_formal_jet_seed_node_sva #(
    parameter CANDIDATE_WIDTH = 39,
    parameter KEY_WIDTH       = 16,
    parameter REGISTERED      = 1
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       node_clear,
    input wire                       left_valid,
    input wire                       left_real,
    input wire [CANDIDATE_WIDTH-1:0] left_candidate,
    input wire                       left_pop,
    input wire                       right_valid,
    input wire                       right_real,
    input wire [CANDIDATE_WIDTH-1:0] right_candidate,
    input wire                       right_pop,
    input wire                       node_pop,
    input wire                       node_valid,
    input wire                       node_real,
    input wire [CANDIDATE_WIDTH-1:0] node_candidate
);

  wire [KEY_WIDTH-1:0] left_key = left_candidate[KEY_WIDTH-1:0];
  wire [KEY_WIDTH-1:0] right_key = right_candidate[KEY_WIDTH-1:0];
  wire [KEY_WIDTH-1:0] node_key = node_candidate[KEY_WIDTH-1:0];

  wire left_take = left_pop && left_valid && left_real && !node_clear;
  wire right_take = right_pop && right_valid && right_real && !node_clear;
  wire node_take = node_pop && node_valid && node_real && !node_clear;

  // ---------------------------------------------------------------------------
  // Stream models
  // ---------------------------------------------------------------------------
  // A clear starts new streams everywhere. The registered node holds at most
  // one taken entry, which must leave before the next one is taken.
  logic left_taken;
  logic right_taken;
  logic node_taken;
  logic [KEY_WIDTH-1:0] left_taken_key;
  logic [KEY_WIDTH-1:0] right_taken_key;
  logic [KEY_WIDTH-1:0] node_taken_key;
  logic left_sorted;
  logic right_sorted;
  logic held_valid;
  // A node without register holds no entry
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CANDIDATE_WIDTH-1:0] held_candidate;
  /* verilator lint_on UNUSEDSIGNAL */

  wire left_rises = left_valid && left_real && left_taken && left_key > left_taken_key;
  wire right_rises = right_valid && right_real && right_taken && right_key > right_taken_key;
  wire inputs_sorted = left_sorted && right_sorted && !left_rises && !right_rises;
  wire [CANDIDATE_WIDTH-1:0] taken_candidate = left_take ? left_candidate : right_candidate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_taken   <= 1'b0;
      right_taken  <= 1'b0;
      node_taken   <= 1'b0;
      left_sorted  <= 1'b1;
      right_sorted <= 1'b1;
      held_valid   <= 1'b0;
    end else if (node_clear) begin
      left_taken   <= 1'b0;
      right_taken  <= 1'b0;
      node_taken   <= 1'b0;
      left_sorted  <= 1'b1;
      right_sorted <= 1'b1;
      held_valid   <= 1'b0;
    end else begin
      left_sorted  <= left_sorted && !left_rises;
      right_sorted <= right_sorted && !right_rises;
      if (left_take) begin
        left_taken     <= 1'b1;
        left_taken_key <= left_key;
      end
      if (right_take) begin
        right_taken     <= 1'b1;
        right_taken_key <= right_key;
      end
      if (node_take) begin
        node_taken     <= 1'b1;
        node_taken_key <= node_key;
      end
      if (REGISTERED != 0) begin
        if (left_take || right_take) begin
          held_valid     <= 1'b1;
          held_candidate <= taken_candidate;
        end else if (node_take) begin
          held_valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input streams
  // ---------------------------------------------------------------------------
  // Rules that the leaves, the nodes below and the consumer keep
  a_left_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      left_valid && !left_pop && !node_clear |=> left_valid && $stable(
      left_real
  ) && $stable(
      left_candidate
  ));

  a_right_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      right_valid && !right_pop && !node_clear |=> right_valid && $stable(
      right_real
  ) && $stable(
      right_candidate
  ));

  a_left_end_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
      left_valid && !left_real && !node_clear |=> left_valid && !left_real);

  a_right_end_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
      right_valid && !right_real && !node_clear |=> right_valid && !right_real);

  a_pop_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) node_pop && !node_clear |-> node_valid);

  // ---------------------------------------------------------------------------
  // Pops and the choice of the head
  // ---------------------------------------------------------------------------
  a_left_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n || node_clear) left_pop |-> left_valid);

  a_right_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n || node_clear) right_pop |-> right_valid);

  a_pop_one :
  assert property (@(posedge clk) disable iff (!rst_n || node_clear) !(left_pop && right_pop));

  a_pop_left_real :
  assert property (@(posedge clk) disable iff (!rst_n || node_clear) left_pop |-> left_real);

  a_pop_right_real :
  assert property (@(posedge clk) disable iff (!rst_n || node_clear)
      right_pop |-> right_real || (left_valid && !left_real));

  a_left_choice :
  assert property (@(posedge clk) disable iff (!rst_n || node_clear)
      left_pop |-> right_valid && (!right_real || left_key >= right_key));

  a_right_choice :
  assert property (@(posedge clk) disable iff (!rst_n || node_clear)
      right_pop && right_real |-> left_valid && (!left_real || right_key > left_key));

  // ---------------------------------------------------------------------------
  // Output stream
  // ---------------------------------------------------------------------------
  a_output_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_valid && !node_pop && !node_clear |=> node_valid && $stable(
      node_real
  ) && $stable(
      node_candidate
  ));

  a_output_end_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
      node_valid && !node_real && !node_clear |=> node_valid && !node_real);

  a_output_order :
  assert property (@(posedge clk) disable iff (!rst_n || node_clear)
      node_valid && node_real && node_taken && inputs_sorted |-> node_key <= node_taken_key);

  a_output_end_complete :
  assert property (@(posedge clk) disable iff (!rst_n || node_clear)
      node_valid && !node_real |-> left_valid && !left_real && right_valid && !right_real
                                   && !held_valid);

  // Every real entry taken from an input leaves once, unchanged
  generate
    if (REGISTERED != 0) begin : g_registered
      a_taken_leaves :
      assert property (@(posedge clk) disable iff (!rst_n || node_clear)
          left_take || right_take |-> !held_valid || node_take);

      a_output_is_taken :
      assert property (@(posedge clk) disable iff (!rst_n || node_clear)
          node_valid && node_real |-> held_valid && node_candidate == held_candidate);

      a_output_refills :
      assert property (@(posedge clk) disable iff (!rst_n)
          left_valid && right_valid && !node_clear |=> node_valid);
    end else begin : g_direct
      a_output_is_taken :
      assert property (@(posedge clk) disable iff (!rst_n || node_clear)
          node_take |-> (left_take || right_take) && node_candidate == taken_candidate);

      a_taken_leaves :
      assert property (@(posedge clk) disable iff (!rst_n || node_clear)
          left_take || right_take |-> node_take);
    end
  endgenerate

endmodule

bind fu_jet_seed_node fu_formal_jet_seed_node_sva #(
    .CANDIDATE_WIDTH(CANDIDATE_WIDTH),
    .KEY_WIDTH      (KEY_WIDTH),
    .REGISTERED     (REGISTERED)
) u_formal_seed_node_sva (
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
