// =============================================================================
// fu_jet_csr_checker.sv
// Bound assertions for the jet engine registers
// =============================================================================
`include "fu_jet_defaults.vh"

module fu_jet_csr_checker #(
    parameter REGIONS        = `FU_JET_REGIONS,
    parameter KEPT           = `FU_JET_KEPT,
    parameter CONFIG_WIDTH   = 88 + REGIONS,
    parameter FLIGHT_WIDTH   = 3,
    parameter FLIGHT_MAXIMUM = 4
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             apb_psel,
    input wire                             apb_penable,
    input wire                             apb_pwrite,
    input wire [                     31:0] apb_pwdata,
    input wire [                      3:0] apb_pstrb,
    input wire [                     31:0] apb_prdata,
    input wire                             apb_pready,
    input wire                             apb_pslverr,
    input wire                             irq,
    input wire                             sample,
    input wire                             refused,
    input wire [                     31:0] read_value,
    input wire                             write_accept,
    input wire                             write_accept_copy,
    input wire                             hit_staging,
    input wire                             hit_sticky,
    input wire                             response_ready,
    input wire                             response_ready_n,
    input wire                             in_accept,
    input wire                             in_error_capacity,
    input wire                             in_error_range,
    input wire                             in_error_framing,
    input wire                             in_error_order,
    input wire                             in_error_region_flag,
    input wire                             in_discard,
    input wire                             out_event_done,
    input wire [       JET_FLAG_WIDTH-1:0] out_event_flags,
    input wire                             csr_enable,
    input wire                             csr_enable_set,
    input wire [                      2:0] enable_history,
    input wire [         FLIGHT_WIDTH-1:0] flight_count,
    input wire                             commit_pending,
    input wire                             commit_pending_n,
    input wire                             commit_apply,
    input wire                             commit_held,
    input wire [         CONFIG_WIDTH-1:0] staging,
    input wire [REGIONS*JET_ETA_WIDTH-1:0] staging_eta,
    input wire [REGIONS*JET_PHI_WIDTH-1:0] staging_phi,
    input wire [         CONFIG_WIDTH-1:0] active,
    input wire [REGIONS*JET_ETA_WIDTH-1:0] active_eta,
    input wire [REGIONS*JET_PHI_WIDTH-1:0] active_phi,
    input wire [       JET_FLAG_WIDTH-1:0] sticky,
    input wire [       JET_FLAG_WIDTH-1:0] irq_enable,
    input wire [                     31:0] event_count,
    input wire [                     31:0] discard_count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COPY_WIDTH = CONFIG_WIDTH + REGIONS * (JET_ETA_WIDTH + JET_PHI_WIDTH);
  localparam [FLIGHT_WIDTH-1:0] FLIGHT_LIMIT = FLIGHT_MAXIMUM[FLIGHT_WIDTH-1:0];

  wire [COPY_WIDTH-1:0] staging_copy = {staging, staging_eta, staging_phi};
  wire [COPY_WIDTH-1:0] active_copy = {active, active_eta, active_phi};

  // Sticky causes and W1C clears from the ports, in STICKY bit order
  reg [JET_FLAG_WIDTH-1:0] sticky_cause;

  always @(*) begin
    sticky_cause                       = '0;
    sticky_cause[JET_FLAG_CAPACITY]    = in_error_capacity;
    sticky_cause[JET_FLAG_RANGE]       = in_error_range;
    sticky_cause[JET_FLAG_FRAMING]     = in_error_framing;
    sticky_cause[JET_FLAG_DISCARD]     = in_discard;
    sticky_cause[JET_FLAG_ORDER]       = in_error_order;
    sticky_cause[JET_FLAG_REGION_FLAG] = in_error_region_flag;
    sticky_cause[JET_FLAG_SEED_LIMIT]  = out_event_done && out_event_flags[JET_FLAG_SEED_LIMIT];
    sticky_cause[JET_FLAG_SATURATE]    = out_event_done && out_event_flags[JET_FLAG_SATURATE];
  end

  wire [JET_FLAG_WIDTH-1:0] sticky_w1c = (write_accept && hit_sticky && apb_pstrb[0])
                                       ? apb_pwdata[JET_FLAG_WIDTH-1:0] : '0;

  // Idle as the datasheet defines it, from the checker's own ENABLE history
  reg [2:0] enable_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_seen <= 3'b000;
    end else begin
      enable_seen <= {enable_seen[1:0], csr_enable};
    end
  end

  wire idle_seen = !csr_enable && enable_seen == 3'b000 && flight_count == '0;

  // ---------------------------------------------------------------------------
  // APB handshake
  // ---------------------------------------------------------------------------
  // The response flops hold the simulator's initial values until the reset
  // acts, which is after the first edge when the reset starts low.
  reg  powered;

  initial powered = 1'b0;

  always @(posedge clk) begin
    powered <= 1'b1;
  end

  a_ready_low_in_reset :
  assert property (@(posedge clk) disable iff (!powered) !rst_n |-> !apb_pready);

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({apb_pready, apb_pslverr}));

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  a_error_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_prdata == '0);

  a_data_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(apb_pready && !apb_pwrite) |-> apb_prdata == '0);

  // Ready low in the first access cycle and high in the second
  a_first_access_waits :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> !apb_pready);

  a_second_access_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !apb_penable ##1 apb_psel && apb_penable |=> apb_pready);

  // One completion per transfer, one cycle after the cycle that samples it
  a_sample_completes :
  assert property (@(posedge clk) disable iff (!rst_n) sample |=> apb_pready);

  a_sample_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sample |-> !apb_pready);

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready);

  // Responses from flops: each is the registered decision of the sampling
  // cycle, and none moves between two edges.
  a_responses_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> apb_pready == $past(
      sample
  ) && apb_pslverr == $past(
      sample && refused
  ) && apb_prdata == $past(
      (sample && !apb_pwrite) ? read_value : 32'h0
  ));

  reg [33:0] response_at_fall;

  always @(negedge clk) begin
    response_at_fall <= {apb_pready, apb_pslverr, apb_prdata};
  end

  a_responses_hold_in_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> {apb_pready, apb_pslverr, apb_prdata} == response_at_fall);

  a_write_accept_completes :
  assert property (@(posedge clk) disable iff (!rst_n) write_accept |=> apb_pready && !apb_pslverr);

  a_write_okay_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pready && apb_pwrite && !apb_pslverr |-> $past(
      write_accept
  ));

  a_response_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      response_ready_n == !response_ready && write_accept_copy == write_accept);

  // ---------------------------------------------------------------------------
  // Staging, commit and the active copy
  // ---------------------------------------------------------------------------
  a_commit_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_pending_n == !commit_pending && commit_held == !commit_apply);

  a_commit_needs_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_apply |-> commit_pending);

  a_commit_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_apply && !in_accept |-> idle_seen && enable_history == '0);

  a_commit_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_pending && (in_accept || idle_seen) |-> commit_apply);

  a_active_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) !(in_accept || idle_seen) |=> $stable(
      active_copy
  ));

  a_active_changes_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_apply |=> $stable(active_copy));

  a_active_takes_staging :
  assert property (@(posedge clk) disable iff (!rst_n) commit_apply |=> active_copy == $past(
      staging_copy
  ));

  a_staging_refused_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample && apb_pwrite && hit_staging && commit_pending |=> apb_pslverr);

  a_staging_frozen_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_pending |=> $stable(staging_copy));

  a_staging_changes_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_accept && hit_staging) |=> $stable(
      staging_copy
  ));

  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) flight_count <= FLIGHT_LIMIT);

  a_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_event_done |-> flight_count != '0 || in_accept);

  a_enable_set_edge :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> csr_enable_set == (csr_enable && !$past(
      csr_enable
  )));

  // ---------------------------------------------------------------------------
  // Sticky bits, interrupt and counters
  // ---------------------------------------------------------------------------
  a_sticky_clears_by_w1c :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ($past(
      sticky & ~sticky_w1c
  ) & ~sticky) == '0);

  a_sticky_sets :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ($past(
      sticky_cause
  ) & ~sticky) == '0);

  a_sticky_set_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (sticky & ~$past(
      sticky
  ) & ~$past(
      sticky_cause
  )) == '0);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(sticky & irq_enable));

  a_event_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> event_count == $past(
      event_count
  ) + {31'd0, $past(
      out_event_done
  )});

  a_discard_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> discard_count == $past(
      discard_count
  ) + {31'd0, $past(
      in_discard
  )});

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_commit_at_accept :
  cover property (@(posedge clk) disable iff (!rst_n) commit_apply && in_accept);

  c_commit_idle :
  cover property (@(posedge clk) disable iff (!rst_n) commit_apply && !in_accept);

  c_commit_write_at_apply :
  cover property (@(posedge clk) disable iff (!rst_n)
      commit_apply && write_accept && apb_pstrb[0] && apb_pwdata[1]);

  c_staging_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      sample && apb_pwrite && hit_staging && commit_pending);

  c_sticky_set_and_clear :
  cover property (@(posedge clk) disable iff (!rst_n) (sticky_cause & sticky_w1c) != '0);

  c_four_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) flight_count == FLIGHT_LIMIT);

  wire unused_bits = &{1'b0, apb_pwdata[31:JET_FLAG_WIDTH], apb_pstrb[3:1]};

endmodule

bind fu_jet_csr fu_jet_csr_checker #(
    .REGIONS       (REGIONS),
    .KEPT          (KEPT),
    .CONFIG_WIDTH  (CONFIG_WIDTH),
    .FLIGHT_WIDTH  (FLIGHT_WIDTH),
    .FLIGHT_MAXIMUM(FLIGHT_MAXIMUM)
) u_checker (.*);
