// =============================================================================
// fu_vtx_csr_checker.sv
// Bound assertions for the vertex finder registers
// =============================================================================
`include "fu_vtx_defaults.vh"

module fu_vtx_csr_checker #(
    parameter OUTPUT_LINKS = `FU_VTX_OUTPUT_LINKS
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire                                   apb_psel,
    input wire                                   apb_penable,
    input wire                                   apb_pwrite,
    input wire [                           31:0] apb_prdata,
    input wire                                   apb_pready,
    input wire                                   apb_pslverr,
    input wire                                   sample,
    input wire                                   write_accept,
    input wire                                   hit_staging,
    input wire                                   in_accept,
    input wire                                   out_event_done,
    input wire                                   csr_enable,
    input wire                                   csr_enable_set,
    input wire [                            2:0] enable_history,
    input wire [                            1:0] flight_count,
    input wire                                   commit_pending,
    input wire                                   commit_apply,
    input wire [           VTX_WINDOW_WIDTH-1:0] csr_window,
    input wire [              VTX_SUM_WIDTH-1:0] csr_vertex_min_sum,
    input wire [OUTPUT_LINKS*VTX_MODE_WIDTH-1:0] csr_output_mode,
    input wire [               VTX_PT_WIDTH-1:0] csr_pt_cap,
    input wire [               VTX_PT_WIDTH-1:0] csr_pt_min,
    input wire [          VTX_QUALITY_WIDTH-1:0] csr_quality_min
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_vtx_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire [VTX_QUALITY_WIDTH+2*VTX_PT_WIDTH+VTX_WINDOW_WIDTH+VTX_SUM_WIDTH+OUTPUT_LINKS*VTX_MODE_WIDTH-1:0]
      active_copy = {
    csr_quality_min, csr_pt_min, csr_pt_cap, csr_window, csr_vertex_min_sum, csr_output_mode
  };

  // ---------------------------------------------------------------------------
  // APB handshake
  // ---------------------------------------------------------------------------
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready);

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

  // One wait state once the setup cycle was out of reset, because the first
  // access cycle only samples the transfer
  a_first_access_waits :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> !apb_pready);

  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !apb_penable |=> ##1 !apb_penable || apb_pready);

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready);

  // A write takes effect once, in the cycle before its OKAY response
  a_sample_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sample |-> !apb_pready);

  a_write_accept_completes :
  assert property (@(posedge clk) disable iff (!rst_n) write_accept |=> apb_pready && !apb_pslverr);

  a_write_okay_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pready && apb_pwrite && !apb_pslverr |-> $past(
      write_accept
  ));

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  a_commit_needs_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_apply |-> commit_pending);

  // Apart from an accept edge, a commit waits until no close can be under way
  // and no event is in flight.
  a_commit_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_apply && !in_accept |-> !csr_enable && enable_history == '0 && flight_count == '0);

  a_active_changes_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !commit_apply |=> active_copy == $past(
      active_copy
  ));

  a_staging_refused_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample && apb_pwrite && hit_staging && commit_pending |=> apb_pslverr);

  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) flight_count <= 2'd2);

  a_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_event_done |-> flight_count != '0 || in_accept);

  a_enable_set_edge :
  assert property (@(posedge clk) disable iff (!rst_n) csr_enable_set |-> csr_enable && !$past(
      csr_enable
  ));

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_commit_at_accept :
  cover property (@(posedge clk) disable iff (!rst_n) commit_apply && in_accept);

  c_commit_idle :
  cover property (@(posedge clk) disable iff (!rst_n) commit_apply && !in_accept);

  c_staging_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      sample && apb_pwrite && hit_staging && commit_pending);

  c_two_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) flight_count == 2'd2);

endmodule

bind fu_vtx_csr fu_vtx_csr_checker #(.OUTPUT_LINKS(OUTPUT_LINKS)) u_checker (.*);
