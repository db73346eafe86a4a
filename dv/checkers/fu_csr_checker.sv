// =============================================================================
// fu_csr_checker.sv
// Bound assertions for the register block
// =============================================================================
module fu_csr_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       apb_psel,
    input logic       apb_penable,
    input logic       apb_pwrite,
    input logic       apb_pready,
    input logic       apb_pslverr,
    input logic       write_sample,
    input logic       write_commit,
    input logic       in_bank_latch,
    input logic       in_closing,
    input logic       out_retire,
    input logic       out_retire_bank,
    input logic       csr_enable,
    input logic       csr_active_bank,
    input logic [3:0] busy_count0,
    input logic [3:0] busy_count1,
    input logic       esum_gain_read_enable,
    input logic       esum_gain_read_bank,
    input logic       puppi_logistic_read_enable,
    input logic       puppi_logistic_read_bank,
    input logic       issue_table_read,
    input logic       target_bank
);

  // ---------------------------------------------------------------------------
  // APB handshake
  // ---------------------------------------------------------------------------
  property ready_in_access;
    @(posedge clk) disable iff (!rst_n) apb_pready |-> (apb_psel && apb_penable);
  endproperty
  assert property (ready_in_access);

  property error_with_ready;
    @(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready;
  endproperty
  assert property (error_with_ready);

  // The first access cycle only samples, so every transfer waits at least once
  property first_access_waits;
    @(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> !apb_pready;
  endproperty
  assert property (first_access_waits);

  property write_one_wait;
    @(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable && apb_pwrite |=> ##1 apb_pready;
  endproperty
  assert property (write_one_wait);

  property ready_one_cycle;
    @(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready;
  endproperty
  assert property (ready_one_cycle);

  // A write takes effect once, in the cycle before its OKAY response
  property write_sampled_before_ready;
    @(posedge clk) disable iff (!rst_n) write_sample |-> !apb_pready;
  endproperty
  assert property (write_sampled_before_ready);

  property write_commit_completes;
    @(posedge clk) disable iff (!rst_n) write_commit |=> apb_pready && !apb_pslverr;
  endproperty
  assert property (write_commit_completes);

  property write_okay_committed;
    @(posedge clk) disable iff (!rst_n) apb_pready && apb_pwrite && !apb_pslverr |-> $past(
        write_commit
    );
  endproperty
  assert property (write_okay_committed);

  property table_read_completes;
    @(posedge clk) disable iff (!rst_n) issue_table_read |=> ##1 apb_pready;
  endproperty
  assert property (table_read_completes);

  // ---------------------------------------------------------------------------
  // Bank accounting
  // ---------------------------------------------------------------------------
  // The enable bit is sampled with the last word, three cycles before the latch.
  property no_latch_while_disabled;
    @(posedge clk) disable iff (!rst_n) in_bank_latch |-> $past(
        csr_enable, 3
    );
  endproperty
  assert property (no_latch_while_disabled);

  // The event is tagged with the bank that was active at its close decision.
  property bank_steady_while_closing;
    @(posedge clk) disable iff (!rst_n) in_closing && !in_bank_latch |=> $stable(
        csr_active_bank
    );
  endproperty
  assert property (bank_steady_while_closing);

  property retire_has_event;
    @(posedge clk) disable iff (!rst_n)
      out_retire |-> ((out_retire_bank ? busy_count1 : busy_count0) != 4'd0)
                     || (in_bank_latch && (csr_active_bank == out_retire_bank));
  endproperty
  assert property (retire_has_event);

  property busy_no_overflow;
    @(posedge clk) disable iff (!rst_n) (busy_count0 != 4'hF) && (busy_count1 != 4'hF);
  endproperty
  assert property (busy_no_overflow);

  // The datapath reads a table only for an event tagged with that bank, and APB
  // reads only a bank that is not busy, so the read ports never meet.
  property gain_read_busy_bank;
    @(posedge clk) disable iff (!rst_n)
      esum_gain_read_enable |-> ((esum_gain_read_bank ? busy_count1 : busy_count0) != 4'd0);
  endproperty
  assert property (gain_read_busy_bank);

  property logistic_read_busy_bank;
    @(posedge clk) disable iff (!rst_n)
      puppi_logistic_read_enable |-> ((puppi_logistic_read_bank ? busy_count1 : busy_count0) != 4'd0);
  endproperty
  assert property (logistic_read_busy_bank);

  property table_ports_disjoint;
    @(posedge clk) disable iff (!rst_n)
      issue_table_read |-> !((esum_gain_read_enable && esum_gain_read_bank == target_bank)
                          || (puppi_logistic_read_enable && puppi_logistic_read_bank == target_bank));
  endproperty
  assert property (table_ports_disjoint);

endmodule

bind fu_csr fu_csr_checker u_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .apb_psel                  (apb_psel),
    .apb_penable               (apb_penable),
    .apb_pwrite                (apb_pwrite),
    .apb_pready                (apb_pready),
    .apb_pslverr               (apb_pslverr),
    .write_sample              (write_sample),
    .write_commit              (write_commit),
    .in_bank_latch             (in_bank_latch),
    .in_closing                (in_closing),
    .out_retire                (out_retire),
    .out_retire_bank           (out_retire_bank),
    .csr_enable                (csr_enable),
    .csr_active_bank           (csr_active_bank),
    .busy_count0               (busy_count0),
    .busy_count1               (busy_count1),
    .esum_gain_read_enable     (esum_gain_read_enable),
    .esum_gain_read_bank       (esum_gain_read_bank),
    .puppi_logistic_read_enable(puppi_logistic_read_enable),
    .puppi_logistic_read_bank  (puppi_logistic_read_bank),
    .issue_table_read          (issue_table_read),
    .target_bank               (target_bank)
);
