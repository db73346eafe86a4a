// =============================================================================
// fu_formal_esum_accumulate.sv
// Formal harness for the cluster track sums
// =============================================================================

module fu_formal_esum_accumulate #(
    parameter EM = 15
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
    input wire        watch_bank,
    input wire [ 5:0] watch_cluster
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam EM_BASE = 20;
  localparam CLUSTERS = EM_BASE + EM;
  localparam ENTRY_INDEX_WIDTH = $clog2(CLUSTERS);
  localparam [CALIBRATED_WIDTH-1:0] SUM_FULL_SCALE = {CALIBRATED_WIDTH{1'b1}};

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
  // Update stream
  // ---------------------------------------------------------------------------
  // Updates are free in every cycle, in either bank and to any cluster,
  // including one cluster in consecutive cycles. fu_esum clears a bank at
  // the start of its event and reads it in the scan three cycles after the
  // last update of the event, so a clear or a scan read of a bank meets no
  // update of that bank in the same cycle or in the two before.
  reg       update_q1;
  reg       update_q2;
  reg       update_bank_q1;
  reg       update_bank_q2;
  reg       watch_bank_q;
  reg [5:0] watch_cluster_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_q1 <= 1'b0;
      update_q2 <= 1'b0;
    end else begin
      update_q1 <= accumulate_valid_r;
      update_q2 <= update_q1;
    end
  end

  always @(posedge clk) begin
    update_bank_q1  <= accumulate_bank_r;
    update_bank_q2  <= update_bank_q1;
    watch_bank_q    <= watch_bank;
    watch_cluster_q <= watch_cluster;
  end

  wire clear_busy = (accumulate_valid_r & (accumulate_bank_r == accumulate_clear_bank))
                  | (update_q1 & (update_bank_q1 == accumulate_clear_bank))
                  | (update_q2 & (update_bank_q2 == accumulate_clear_bank));
  wire read_busy = (accumulate_valid_r & (accumulate_bank_r == scan_read_bank))
                 | (update_q1 & (update_bank_q1 == scan_read_bank))
                 | (update_q2 & (update_bank_q2 == scan_read_bank));

  always @(*) begin
    assume (rst_n || !accumulate_valid_r);
    assume (!accumulate_valid_r || accumulate_cluster_r < CLUSTERS);
    assume (!scan_read_enable || scan_read_address < CLUSTERS);
    assume (!accumulate_clear || !clear_busy);
    assume (!scan_read_enable || !read_busy);
    assume (watch_cluster < CLUSTERS);
    if (!first_cycle) begin
      assume (watch_bank == watch_bank_q);
      assume (watch_cluster == watch_cluster_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  wire [CALIBRATED_WIDTH-1:0] scan_read_sum;

  fu_esum_accumulate #(
      .EM(EM)
  ) u_accumulate (
      .clk                  (clk),
      .rst_n                (rst_n),
      .accumulate_clear     (accumulate_clear),
      .accumulate_clear_bank(accumulate_clear_bank),
      .accumulate_valid_r   (accumulate_valid_r),
      .accumulate_bank_r    (accumulate_bank_r),
      .accumulate_cluster_r (accumulate_cluster_r),
      .accumulate_pt_r      (accumulate_pt_r),
      .scan_read_enable     (scan_read_enable),
      .scan_read_bank       (scan_read_bank),
      .scan_read_address    (scan_read_address),
      .scan_read_sum        (scan_read_sum)
  );

  // ---------------------------------------------------------------------------
  // Shadow sum of the watched cluster
  // ---------------------------------------------------------------------------
  // The watched bank and cluster are free and held, so the proof holds for
  // every entry. The shadow takes each update in the cycle it enters.
  reg [CALIBRATED_WIDTH-1:0] shadow_sum;
  reg read_watched_q;
  reg [CALIBRATED_WIDTH-1:0] read_expected_q;

  wire                        update_watched = accumulate_valid_r & (accumulate_bank_r == watch_bank)
                                             & (accumulate_cluster_r == watch_cluster);
  wire clear_watched = accumulate_clear & (accumulate_clear_bank == watch_bank);
  wire [CALIBRATED_WIDTH:0] shadow_total = {1'b0, shadow_sum} + {3'd0, accumulate_pt_r};
  wire                        read_watched = scan_read_enable & (scan_read_bank == watch_bank)
                                           & (scan_read_address == watch_cluster);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_sum     <= {CALIBRATED_WIDTH{1'b0}};
      read_watched_q <= 1'b0;
    end else begin
      if (clear_watched) begin
        shadow_sum <= {CALIBRATED_WIDTH{1'b0}};
      end else if (update_watched) begin
        shadow_sum <= shadow_total[CALIBRATED_WIDTH] ? SUM_FULL_SCALE
                                                     : shadow_total[CALIBRATED_WIDTH-1:0];
      end
      read_watched_q <= read_watched;
    end
  end

  always @(posedge clk) begin
    read_expected_q <= shadow_sum;
  end

  // ---------------------------------------------------------------------------
  // Entry as the unit holds it
  // ---------------------------------------------------------------------------
  // The newest value of the watched entry is the sum in the modify stage,
  // else the one in the write-back stage, else the stored sum when its
  // touched flag is set, else zero.
  wire [ENTRY_INDEX_WIDTH-1:0] watch_index = watch_cluster[ENTRY_INDEX_WIDTH-1:0];
  wire [CALIBRATED_WIDTH-1:0] stored_bank0 = u_accumulate.g_bank[0].u_sum.g_flops.ram_array[watch_index];
  wire [CALIBRATED_WIDTH-1:0] stored_bank1 = u_accumulate.g_bank[1].u_sum.g_flops.ram_array[watch_index];
  wire [CALIBRATED_WIDTH-1:0] stored = watch_bank ? stored_bank1 : stored_bank0;
  wire touched_bank0 = u_accumulate.touched[0][watch_index];
  wire touched_bank1 = u_accumulate.touched[1][watch_index];
  wire touched = watch_bank ? touched_bank1 : touched_bank0;
  wire modify_watched = u_accumulate.valid_m & (u_accumulate.bank_m == watch_bank)
                      & (u_accumulate.cluster_m == watch_cluster);
  wire write_watched = u_accumulate.valid_w & (u_accumulate.bank_w == watch_bank)
                     & (u_accumulate.cluster_w == watch_cluster);
  wire [CALIBRATED_WIDTH-1:0] unit_sum = modify_watched ? u_accumulate.sum_m
                                       : write_watched ? u_accumulate.sum_w
                                       : touched ? stored
                                       : {CALIBRATED_WIDTH{1'b0}};

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (!first_cycle && rst_n) begin
      a_read_sum : assert (!read_watched_q || scan_read_sum == read_expected_q);
      a_entry_sum : assert (unit_sum == shadow_sum);
    end
  end

  // ---------------------------------------------------------------------------
  // Reached by the cover run
  // ---------------------------------------------------------------------------
  reg watched_q1;
  reg watched_q2;
  reg other_bank_q1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watched_q1    <= 1'b0;
      watched_q2    <= 1'b0;
      other_bank_q1 <= 1'b0;
    end else begin
      watched_q1 <= update_watched;
      watched_q2 <= watched_q1;
      other_bank_q1 <= accumulate_valid_r & (accumulate_bank_r != watch_bank)
                     & (accumulate_cluster_r == watch_cluster);
    end
  end

  always @(*) begin
    if (!first_cycle && rst_n) begin
      c_three_in_a_row : cover (update_watched && watched_q1 && watched_q2);
      c_other_bank_between : cover (update_watched && other_bank_q1 && watched_q2);
      c_read_saturated : cover (read_watched_q && scan_read_sum == SUM_FULL_SCALE);
    end
  end

endmodule
