// =============================================================================
// fu_esum_accumulate.v
// Per-cluster track sums with forwarding
// =============================================================================
`include "fu_defaults.vh"

module fu_esum_accumulate #(
    parameter EM = `FU_EM
) (
    input wire clk,
    input wire rst_n,

    input wire                           accumulate_clear,
    input wire                           accumulate_clear_bank,
    input wire                           accumulate_valid_r,
    input wire                           accumulate_bank_r,
    input wire [CLUSTER_INDEX_WIDTH-1:0] accumulate_cluster_r,
    input wire [           PT_WIDTH-1:0] accumulate_pt_r,

    input  wire                           scan_read_enable,
    input  wire                           scan_read_bank,
    input  wire [CLUSTER_INDEX_WIDTH-1:0] scan_read_address,
    output wire [   CALIBRATED_WIDTH-1:0] scan_read_sum
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam EM_BASE = 20;
  localparam CLUSTERS = EM_BASE + EM;
  localparam TOUCH_INDEX_WIDTH = $clog2(CLUSTERS);
  localparam BANKS = 2;
  localparam [CALIBRATED_WIDTH-1:0] SUM_FULL_SCALE = {CALIBRATED_WIDTH{1'b1}};

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------
  reg valid_m;
  reg bank_m;
  reg [CLUSTER_INDEX_WIDTH-1:0] cluster_m;
  reg [PT_WIDTH-1:0] pt_m;
  reg forward_w_m;
  reg forward_w2_m;
  reg touched_m;

  reg valid_w;
  reg bank_w;
  reg [CLUSTER_INDEX_WIDTH-1:0] cluster_w;
  reg [CALIBRATED_WIDTH-1:0] sum_w;

  reg [CALIBRATED_WIDTH-1:0] sum_w2;

  reg [CLUSTERS-1:0] touched[0:BANKS-1];

  // The entry written in this cycle must not be read in it, so such a read
  // is dropped and its sum is taken from the write-back stage a cycle later.
  wire hit_m_r = valid_m & (bank_m == accumulate_bank_r) & (cluster_m == accumulate_cluster_r);
  wire hit_w_r = valid_w & (bank_w == accumulate_bank_r) & (cluster_w == accumulate_cluster_r);
  wire read_r = accumulate_valid_r & ~hit_m_r & ~hit_w_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m      <= 1'b0;
      forward_w_m  <= 1'b0;
      forward_w2_m <= 1'b0;
      touched_m    <= 1'b0;
    end else begin
      valid_m      <= accumulate_valid_r;
      forward_w_m  <= hit_m_r;
      forward_w2_m <= hit_w_r;
      touched_m    <= touched[accumulate_bank_r][accumulate_cluster_r[TOUCH_INDEX_WIDTH-1:0]];
    end
  end

  always @(posedge clk) begin
    bank_m    <= accumulate_bank_r;
    cluster_m <= accumulate_cluster_r;
    pt_m      <= accumulate_pt_r;
  end

  // ---------------------------------------------------------------------------
  // Modify stage
  // ---------------------------------------------------------------------------
  wire [CALIBRATED_WIDTH-1:0] ram_sum_m;
  wire [CALIBRATED_WIDTH-1:0] base_m = forward_w_m ? sum_w
                                     : forward_w2_m ? sum_w2
                                     : touched_m ? ram_sum_m
                                     : {CALIBRATED_WIDTH{1'b0}};
  wire [  CALIBRATED_WIDTH:0] total_m = {1'b0, base_m} + {{(CALIBRATED_WIDTH + 1 - PT_WIDTH){1'b0}}, pt_m};
  wire [CALIBRATED_WIDTH-1:0] sum_m = total_m[CALIBRATED_WIDTH] ? SUM_FULL_SCALE
                                                                : total_m[CALIBRATED_WIDTH-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_w <= 1'b0;
    end else begin
      valid_w <= valid_m;
    end
  end

  always @(posedge clk) begin
    bank_w    <= bank_m;
    cluster_w <= cluster_m;
    sum_w     <= sum_m;
    sum_w2    <= sum_w;
  end

  // ---------------------------------------------------------------------------
  // Touched flags
  // ---------------------------------------------------------------------------
  // The sum RAM is never cleared. An entry not yet written in the event of
  // its bank reads as zero through its flag, which link_start clears.
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_touched
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          touched[bank] <= {CLUSTERS{1'b0}};
        end else if (accumulate_clear && (accumulate_clear_bank == bank)) begin
          touched[bank] <= {CLUSTERS{1'b0}};
        end else if (valid_w && (bank_w == bank)) begin
          touched[bank][cluster_w[TOUCH_INDEX_WIDTH-1:0]] <= 1'b1;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Sum banks
  // ---------------------------------------------------------------------------
  wire [CALIBRATED_WIDTH-1:0] read_data      [0:BANKS-1];
  reg                         scan_bank_q;
  reg                         scan_touched_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_bank_q    <= 1'b0;
      scan_touched_q <= 1'b0;
    end else if (scan_read_enable) begin
      scan_bank_q    <= scan_read_bank;
      scan_touched_q <= touched[scan_read_bank][scan_read_address[TOUCH_INDEX_WIDTH-1:0]];
    end
  end

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire accumulate_read = read_r & (accumulate_bank_r == bank);
      wire scan_read = scan_read_enable & (scan_read_bank == bank);
      wire [CLUSTER_INDEX_WIDTH-1:0] read_address = accumulate_read ? accumulate_cluster_r
                                                                    : scan_read_address;

      fu_ram_1r1w #(
          .DEPTH        (CLUSTERS),
          .WIDTH        (CALIBRATED_WIDTH),
          .ADDRESS_WIDTH(CLUSTER_INDEX_WIDTH)
      ) u_sum (
          .clk          (clk),
          .write_enable (valid_w & (bank_w == bank)),
          .write_address(cluster_w),
          .write_data   (sum_w),
          .read_enable  (accumulate_read | scan_read),
          .read_address (read_address),
          .read_data    (read_data[bank])
      );
    end
  endgenerate

  assign ram_sum_m     = read_data[bank_m];
  assign scan_read_sum = scan_touched_q ? read_data[scan_bank_q] : {CALIBRATED_WIDTH{1'b0}};

endmodule
