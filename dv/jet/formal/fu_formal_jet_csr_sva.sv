// =============================================================================
// fu_formal_jet_csr_sva.sv
// Staging and commit proof as concurrent assertions
// =============================================================================

module fu_formal_jet_csr_sva #(
    parameter REGIONS = 18,
    parameter KEPT    = 8
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [          15:0] apb_paddr,
    input wire                  apb_psel,
    input wire                  apb_penable,
    input wire                  apb_pwrite,
    input wire [          31:0] apb_pwdata,
    // Only byte 0 of a write can request a commit
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [           3:0] apb_pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                  apb_pready,
    input wire                  apb_pslverr,
    input wire                  in_accept,
    input wire                  out_event_done,
    input wire                  csr_enable,
    input wire                  csr_enable_set,
    input wire                  commit_pending,
    input wire [COPY_WIDTH-1:0] active_copy,
    input wire [COPY_WIDTH-1:0] staging_copy
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_jet_fields.vh"
  `include "fu_jet_csr_map.vh"
  `include "fu_jet_schedule.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CONFIG_WIDTH = JET_TYPES + 3 * JET_PT_WIDTH + JET_CONE_R2_WIDTH + JET_ETA_WIDTH
                          + REGIONS + JET_REGION_FLAGS_WIDTH;
  localparam COPY_WIDTH = CONFIG_WIDTH + REGIONS * (JET_ETA_WIDTH + JET_PHI_WIDTH);
  localparam FLIGHT_WIDTH = 3;
  localparam integer FLIGHT_EVENTS = (JET_LATENCY - JET_ACCEPT_OFFSET + JET_EVENT_INTERVAL - 1)
                                   / JET_EVENT_INTERVAL;
  localparam [FLIGHT_WIDTH-1:0] FLIGHT_LIMIT = FLIGHT_EVENTS[FLIGHT_WIDTH-1:0];

  // ---------------------------------------------------------------------------
  // APB requester and events in flight
  // ---------------------------------------------------------------------------
  logic access_q;
  logic ready_access_q;
  logic [FLIGHT_WIDTH-1:0] flight;

  wire access = apb_psel && apb_penable;
  wire sampled = access && !access_q;
  wire flight_empty = flight == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q       <= 1'b0;
      ready_access_q <= 1'b0;
      flight         <= '0;
    end else begin
      access_q       <= access;
      ready_access_q <= access && apb_pready;
      flight         <= flight + FLIGHT_WIDTH'(in_accept) - FLIGHT_WIDTH'(out_event_done);
    end
  end

  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel);

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) ready_access_q |-> !apb_penable);

  a_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) out_event_done |-> !flight_empty);

  a_flight_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_accept && !out_event_done |-> flight != FLIGHT_LIMIT);

  // ---------------------------------------------------------------------------
  // Commit model
  // ---------------------------------------------------------------------------
  logic [2:0] enable_history;
  logic pending;

  wire idle = !csr_enable && enable_history == 3'b000 && flight_empty;
  wire apply = pending && (in_accept || idle);
  wire word_aligned = apb_paddr[1:0] == 2'b00;
  wire staging_address = word_aligned
      && ((apb_paddr >= JET_ADDR_TYPE_MASK && apb_paddr <= JET_ADDR_REGION_FLAG_MASK)
          || (apb_paddr >= JET_ADDR_REGION_OFFSET
              && 32'(apb_paddr) < 32'(JET_ADDR_REGION_OFFSET) + 4 * REGIONS));
  wire staging_write = sampled && apb_pwrite && staging_address;
  wire commit_write = sampled && apb_pwrite && apb_paddr == JET_ADDR_CONTROL && apb_pstrb[0]
                    && apb_pwdata[JET_CONTROL_COMMIT_BIT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_history <= 3'b000;
      pending        <= 1'b0;
    end else begin
      enable_history <= {enable_history[1:0], csr_enable};
      pending        <= !apply && (pending || commit_write);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_ready_after_sample :
  assert property (@(posedge clk) disable iff (!rst_n) sampled |=> apb_pready);

  a_ready_only_after_sample :
  assert property (@(posedge clk) disable iff (!rst_n) !sampled |=> !apb_pready);

  a_pending_model :
  assert property (@(posedge clk) disable iff (!rst_n) commit_pending == pending);

  a_enable_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_enable_set == (csr_enable && !enable_history[0]));

  a_active_only_by_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !apply |=> $stable(active_copy));

  a_active_whole_copy :
  assert property (@(posedge clk) disable iff (!rst_n) apply |=> active_copy == $past(
      staging_copy
  ));

  a_pending_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n) staging_write && pending |=> $stable(
      staging_copy
  ) && apb_pready && apb_pslverr);

  a_staging_only_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(staging_write && !pending) |=> $stable(
      staging_copy
  ));

endmodule

bind fu_jet_csr fu_formal_jet_csr_sva #(
    .REGIONS(REGIONS),
    .KEPT   (KEPT)
) u_formal_csr_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .apb_paddr     (apb_paddr),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_pwdata    (apb_pwdata),
    .apb_pstrb     (apb_pstrb),
    .apb_pready    (apb_pready),
    .apb_pslverr   (apb_pslverr),
    .in_accept     (in_accept),
    .out_event_done(out_event_done),
    .csr_enable    (csr_enable),
    .csr_enable_set(csr_enable_set),
    .commit_pending(commit_pending),
    .active_copy   ({csr_phi_offset, csr_eta_offset, active}),
    .staging_copy  ({staging_phi, staging_eta, staging})
);
