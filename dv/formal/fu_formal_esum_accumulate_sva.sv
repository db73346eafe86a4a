// =============================================================================
// fu_formal_esum_accumulate_sva.sv
// Cluster track sum properties as concurrent assertions
// =============================================================================
`include "fu_defaults.vh"

module fu_formal_esum_accumulate_sva #(
    parameter EM = `FU_EM
) (
    input wire        clk,
    input wire        rst_n,
    input wire        accumulate_clear,
    input wire        accumulate_clear_bank,
    input wire        accumulate_valid_r,
    input wire        accumulate_bank_r,
    input wire [ 5:0] accumulate_cluster_r,
    input wire [15:0] accumulate_pt_r,
    input wire        scan_read_enable,
    input wire        scan_read_bank,
    input wire [ 5:0] scan_read_address,
    input wire [17:0] scan_read_sum
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam EM_BASE = 20;
  localparam CLUSTERS = EM_BASE + EM;
  localparam BANKS = 2;
  localparam [CALIBRATED_WIDTH-1:0] SUM_FULL_SCALE = {CALIBRATED_WIDTH{1'b1}};

  // ---------------------------------------------------------------------------
  // Shadow sums
  // ---------------------------------------------------------------------------
  // Every update is added, saturating, in the cycle it enters
  reg [CALIBRATED_WIDTH-1:0] shadow_sum[0:BANKS-1][0:CLUSTERS-1];
  reg update_q1;
  reg update_q2;
  reg update_bank_q1;
  reg update_bank_q2;
  integer bank;
  integer cluster;

  wire    [  CALIBRATED_WIDTH:0] shadow_total = {1'b0, shadow_sum[accumulate_bank_r][accumulate_cluster_r]}
                                            + {3'd0, accumulate_pt_r};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        for (cluster = 0; cluster < CLUSTERS; cluster = cluster + 1) begin
          shadow_sum[bank][cluster] <= {CALIBRATED_WIDTH{1'b0}};
        end
      end
      update_q1 <= 1'b0;
      update_q2 <= 1'b0;
    end else begin
      if (accumulate_clear) begin
        for (cluster = 0; cluster < CLUSTERS; cluster = cluster + 1) begin
          shadow_sum[accumulate_clear_bank][cluster] <= {CALIBRATED_WIDTH{1'b0}};
        end
      end
      if (accumulate_valid_r && accumulate_cluster_r < CLUSTERS) begin
        shadow_sum[accumulate_bank_r][accumulate_cluster_r] <=
            shadow_total[CALIBRATED_WIDTH] ? SUM_FULL_SCALE : shadow_total[CALIBRATED_WIDTH-1:0];
      end
      update_q1 <= accumulate_valid_r;
      update_q2 <= update_q1;
    end
  end

  always @(posedge clk) begin
    update_bank_q1 <= accumulate_bank_r;
    update_bank_q2 <= update_bank_q1;
  end

  wire [CALIBRATED_WIDTH-1:0] read_expected = (scan_read_address < CLUSTERS)
      ? shadow_sum[scan_read_bank][scan_read_address] : {CALIBRATED_WIDTH{1'b0}};

  function automatic bank_busy(input check_bank, input valid_r, input bank_r, input valid_q1,
                               input bank_q1, input valid_q2, input bank_q2);
    begin
      bank_busy = (valid_r && bank_r == check_bank) || (valid_q1 && bank_q1 == check_bank)
               || (valid_q2 && bank_q2 == check_bank);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Environment of the proof
  // ---------------------------------------------------------------------------
  a_update_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      accumulate_valid_r |-> accumulate_cluster_r < CLUSTERS);

  a_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_read_enable |-> scan_read_address < CLUSTERS);

  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) accumulate_clear |-> !bank_busy(
      accumulate_clear_bank,
      accumulate_valid_r,
      accumulate_bank_r,
      update_q1,
      update_bank_q1,
      update_q2,
      update_bank_q2
  ));

  a_read_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) scan_read_enable |-> !bank_busy(
      scan_read_bank,
      accumulate_valid_r,
      accumulate_bank_r,
      update_q1,
      update_bank_q1,
      update_q2,
      update_bank_q2
  ));

  // ---------------------------------------------------------------------------
  // Read-out
  // ---------------------------------------------------------------------------
  a_read_sum :
  assert property (@(posedge clk) disable iff (!rst_n) scan_read_enable |=> scan_read_sum == $past(
      read_expected
  ));

endmodule

bind fu_esum_accumulate fu_formal_esum_accumulate_sva #(.EM(EM)) u_formal_sva (.*);
