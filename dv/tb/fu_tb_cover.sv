// =============================================================================
// fu_tb_cover.sv
// Test plan cover points at the ports of fu_top
// =============================================================================
module fu_tb_cover (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] out_tdata,
    input logic        out_tvalid,
    input logic        out_tready,
    input logic        out_tlast,
    input logic [15:0] apb_paddr,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [ 3:0] apb_pstrb,
    input logic [31:0] apb_prdata,
    input logic        apb_pready,
    input logic        apb_pslverr,
    input logic        irq,
    input logic        link_active
);

  // ---------------------------------------------------------------------------
  // Field positions of the output words
  // ---------------------------------------------------------------------------
  localparam int HEADER_BIT = 63;
  localparam int DROPS_LSB = 34;
  localparam int FLAGS_LSB = 25;
  localparam int COUNT_LSB = 19;
  localparam int BANK_BIT = 18;
  localparam int MODE_LSB = 16;
  localparam int NEUTRAL_BIT = 52;
  localparam int TYPE_LSB = 44;
  localparam int WEIGHT_LSB = 36;

  localparam int FLAG_CAPACITY = 0;
  localparam int FLAG_RANGE = 1;
  localparam int FLAG_FRAMING = 2;
  localparam int FLAG_MODE = 3;
  localparam int FLAG_DISCARD = 4;
  localparam int FLAG_NO_VERTEX = 5;
  localparam int FLAG_NEUTRAL_TRUNC = 6;
  localparam int FLAG_CANDIDATE_TRUNC = 7;
  localparam int FLAG_PUPPI_SATURATE = 8;
  localparam int FLAG_OUTPUT_DROP = 9;
  localparam int FLAG_OUTPUT_STALL = 10;

  localparam logic [1:0] MODE_BARREL = 2'd0;
  localparam logic [1:0] MODE_ENDCAP = 2'd1;
  localparam logic [1:0] MODE_FORWARD = 2'd2;
  localparam logic [1:0] MODE_RESERVED = 2'd3;

  localparam logic [15:0] ADDRESS_CONTROL = 16'h0000;
  localparam logic [15:0] ADDRESS_STATUS = 16'h0004;
  localparam logic [15:0] ADDRESS_STICKY = 16'h0008;
  localparam logic [11:0] GAIN_FIRST = 12'h400;
  localparam logic [11:0] GAIN_LAST = 12'h4FC;
  localparam logic [15:0] LOGISTIC_FIRST = 16'h1000;
  localparam logic [15:0] LOGISTIC_LAST = 16'h1FFC;

  // ---------------------------------------------------------------------------
  // Output word decode
  // ---------------------------------------------------------------------------
  wire         word_accept = out_tvalid & out_tready;
  wire         header_accept = word_accept & out_tdata[HEADER_BIT];
  wire         candidate_accept = word_accept & ~out_tdata[HEADER_BIT];
  wire  [ 7:0] header_drops = out_tdata[DROPS_LSB+:8];
  wire  [ 8:0] header_flags = out_tdata[FLAGS_LSB+:9];
  wire  [ 5:0] header_count = out_tdata[COUNT_LSB+:6];
  wire         header_bank = out_tdata[BANK_BIT];
  wire  [ 1:0] header_mode = out_tdata[MODE_LSB+:2];
  wire         candidate_neutral = out_tdata[NEUTRAL_BIT];
  wire  [ 2:0] candidate_type = out_tdata[TYPE_LSB+:3];
  wire  [ 7:0] candidate_weight = out_tdata[WEIGHT_LSB+:8];
  wire  [15:0] candidate_pt = out_tdata[15:0];

  // Previous emitted header and previous candidate of the same event
  logic        previous_header_seen;
  logic [ 1:0] previous_mode;
  logic        previous_bank;
  logic        previous_candidate_seen;
  logic [15:0] previous_pt;
  logic        previous_neutral;
  logic        previous_valid;
  logic        previous_last_accept;
  logic        previous_rst_n;
  logic [ 2:0] cycles_after_release;

  always_ff @(posedge clk) begin
    previous_rst_n <= rst_n;
    previous_valid <= out_tvalid & rst_n;
    previous_last_accept <= word_accept & out_tlast & rst_n;
    if (!rst_n) cycles_after_release <= 3'd0;
    else if (cycles_after_release != 3'd7) cycles_after_release <= cycles_after_release + 3'd1;

    if (!rst_n) begin
      previous_header_seen    <= 1'b0;
      previous_candidate_seen <= 1'b0;
    end else if (header_accept) begin
      previous_header_seen    <= 1'b1;
      previous_mode           <= header_mode;
      previous_bank           <= header_bank;
      previous_candidate_seen <= 1'b0;
    end else if (candidate_accept) begin
      previous_candidate_seen <= ~out_tlast;
      previous_pt             <= candidate_pt;
      previous_neutral        <= candidate_neutral;
    end
  end

  wire mode_switch = header_accept & previous_header_seen;
  wire equal_key = candidate_accept & previous_candidate_seen & (candidate_pt == previous_pt);

  // ---------------------------------------------------------------------------
  // APB decode
  // ---------------------------------------------------------------------------
  wire apb_done = apb_psel & apb_penable & apb_pready;
  wire apb_read_done = apb_done & ~apb_pwrite;
  wire apb_write_done = apb_done & apb_pwrite;
  wire [31:0] sticky_read = (apb_read_done & ~apb_pslverr & (apb_paddr == ADDRESS_STICKY)) ? apb_prdata : 32'h0;
  wire status_read = apb_read_done & ~apb_pslverr & (apb_paddr == ADDRESS_STATUS);
  wire bank_address = apb_paddr[15:14] == 2'b01 || apb_paddr[15:14] == 2'b10;
  wire gain_address = bank_address && apb_paddr[13:12] == 2'b00 && apb_paddr[11:0] >= GAIN_FIRST &&
      apb_paddr[11:0] <= GAIN_LAST && apb_paddr[1:0] == 2'b00;
  wire logistic_address = bank_address && {2'b00, apb_paddr[13:0]} >= LOGISTIC_FIRST &&
      {2'b00, apb_paddr[13:0]} <= LOGISTIC_LAST && apb_paddr[1:0] == 2'b00;
  wire table_address = gain_address | logistic_address;
  wire register_address = bank_address && apb_paddr[13:10] == 4'h0 && apb_paddr[1:0] == 2'b00;

  // ---------------------------------------------------------------------------
  // Header flags
  // ---------------------------------------------------------------------------
  c_flag_capacity :
  cover property (@(posedge clk) header_accept && header_flags[FLAG_CAPACITY]);
  c_flag_range :
  cover property (@(posedge clk) header_accept && header_flags[FLAG_RANGE]);
  c_flag_framing :
  cover property (@(posedge clk) header_accept && header_flags[FLAG_FRAMING]);
  c_flag_mode :
  cover property (@(posedge clk) header_accept && header_flags[FLAG_MODE]);
  c_flag_discard :
  cover property (@(posedge clk) header_accept && header_flags[FLAG_DISCARD]);
  c_flag_no_vertex :
  cover property (@(posedge clk) header_accept && header_flags[FLAG_NO_VERTEX]);
  c_flag_neutral_trunc :
  cover property (@(posedge clk) header_accept && header_flags[FLAG_NEUTRAL_TRUNC]);
  c_flag_candidate_trunc :
  cover property (@(posedge clk) header_accept && header_flags[FLAG_CANDIDATE_TRUNC]);
  c_flag_puppi_saturate :
  cover property (@(posedge clk) header_accept && header_flags[FLAG_PUPPI_SATURATE]);
  c_flag_several :
  cover property (@(posedge clk) header_accept && !$onehot0(header_flags));

  // ---------------------------------------------------------------------------
  // Sticky bits read back
  // ---------------------------------------------------------------------------
  c_sticky_capacity :
  cover property (@(posedge clk) sticky_read[FLAG_CAPACITY]);
  c_sticky_range :
  cover property (@(posedge clk) sticky_read[FLAG_RANGE]);
  c_sticky_framing :
  cover property (@(posedge clk) sticky_read[FLAG_FRAMING]);
  c_sticky_mode :
  cover property (@(posedge clk) sticky_read[FLAG_MODE]);
  c_sticky_discard :
  cover property (@(posedge clk) sticky_read[FLAG_DISCARD]);
  c_sticky_no_vertex :
  cover property (@(posedge clk) sticky_read[FLAG_NO_VERTEX]);
  c_sticky_neutral_trunc :
  cover property (@(posedge clk) sticky_read[FLAG_NEUTRAL_TRUNC]);
  c_sticky_candidate_trunc :
  cover property (@(posedge clk) sticky_read[FLAG_CANDIDATE_TRUNC]);
  c_sticky_puppi_saturate :
  cover property (@(posedge clk) sticky_read[FLAG_PUPPI_SATURATE]);
  c_sticky_output_drop :
  cover property (@(posedge clk) sticky_read[FLAG_OUTPUT_DROP]);
  c_sticky_output_stall :
  cover property (@(posedge clk) sticky_read[FLAG_OUTPUT_STALL]);
  c_stall_without_drop :
  cover property (@(posedge clk) sticky_read[FLAG_OUTPUT_STALL] && !sticky_read[FLAG_OUTPUT_DROP]);
  c_irq_raised :
  cover property (@(posedge clk) rst_n && irq);

  // ---------------------------------------------------------------------------
  // Modes, mode switches and banks
  // ---------------------------------------------------------------------------
  c_mode_barrel :
  cover property (@(posedge clk) header_accept && header_mode == MODE_BARREL);
  c_mode_endcap :
  cover property (@(posedge clk) header_accept && header_mode == MODE_ENDCAP);
  c_mode_forward :
  cover property (@(posedge clk) header_accept && header_mode == MODE_FORWARD);
  c_mode_reserved :
  cover property (@(posedge clk) header_accept && header_mode == MODE_RESERVED);
  c_switch_barrel_endcap :
  cover property (@(posedge clk)
      mode_switch && previous_mode == MODE_BARREL && header_mode == MODE_ENDCAP);
  c_switch_barrel_forward :
  cover property (@(posedge clk)
      mode_switch && previous_mode == MODE_BARREL && header_mode == MODE_FORWARD);
  c_switch_endcap_barrel :
  cover property (@(posedge clk)
      mode_switch && previous_mode == MODE_ENDCAP && header_mode == MODE_BARREL);
  c_switch_endcap_forward :
  cover property (@(posedge clk)
      mode_switch && previous_mode == MODE_ENDCAP && header_mode == MODE_FORWARD);
  c_switch_forward_barrel :
  cover property (@(posedge clk)
      mode_switch && previous_mode == MODE_FORWARD && header_mode == MODE_BARREL);
  c_switch_forward_endcap :
  cover property (@(posedge clk)
      mode_switch && previous_mode == MODE_FORWARD && header_mode == MODE_ENDCAP);
  c_switch_to_reserved :
  cover property (@(posedge clk)
      mode_switch && previous_mode != MODE_RESERVED && header_mode == MODE_RESERVED);
  c_switch_from_reserved :
  cover property (@(posedge clk)
      mode_switch && previous_mode == MODE_RESERVED && header_mode != MODE_RESERVED);
  c_bank_swap_0_to_1 :
  cover property (@(posedge clk) mode_switch && !previous_bank && header_bank);
  c_bank_swap_1_to_0 :
  cover property (@(posedge clk) mode_switch && previous_bank && !header_bank);
  c_swap_pending_seen :
  cover property (@(posedge clk) status_read && apb_prdata[1]);
  c_both_banks_busy :
  cover property (@(posedge clk) status_read && apb_prdata[2] && apb_prdata[3]);

  // ---------------------------------------------------------------------------
  // Occupancy, truncation and ordering
  // ---------------------------------------------------------------------------
  c_count_zero :
  cover property (@(posedge clk) header_accept && header_count == 6'd0);
  c_count_zero_not_reserved :
  cover property (@(posedge clk)
      header_accept && header_count == 6'd0 && header_mode != MODE_RESERVED);
  c_count_full :
  cover property (@(posedge clk) header_accept && header_count == 6'd32);
  c_equal_pt_tie :
  cover property (@(posedge clk) equal_key);
  c_equal_pt_tie_charged_neutral :
  cover property (@(posedge clk) equal_key && previous_neutral != candidate_neutral);
  c_type_charged_hadron :
  cover property (@(posedge clk) candidate_accept && candidate_type == 3'd0);
  c_type_electron :
  cover property (@(posedge clk) candidate_accept && candidate_type == 3'd1);
  c_type_muon :
  cover property (@(posedge clk) candidate_accept && candidate_type == 3'd2);
  c_type_photon :
  cover property (@(posedge clk) candidate_accept && candidate_type == 3'd3);
  c_type_neutral_hadron :
  cover property (@(posedge clk) candidate_accept && candidate_type == 3'd4);
  c_neutral_weight_zero :
  cover property (@(posedge clk) candidate_accept && candidate_neutral && candidate_weight == 8'd0);
  c_neutral_weight_full :
  cover property (@(posedge clk)
      candidate_accept && candidate_neutral && candidate_weight == 8'd255);

  // ---------------------------------------------------------------------------
  // Output link, stalls and drops
  // ---------------------------------------------------------------------------
  c_sink_stall :
  cover property (@(posedge clk) rst_n && out_tvalid && !out_tready);
  c_header_stalled :
  cover property (@(posedge clk) rst_n && out_tvalid && !out_tready && out_tdata[HEADER_BIT]);
  c_late_presentation :
  cover property (@(posedge clk)
      rst_n && previous_last_accept && out_tvalid && out_tdata[HEADER_BIT]);
  c_drop_in_header :
  cover property (@(posedge clk) header_accept && header_drops != 8'd0);
  c_drops_saturated :
  cover property (@(posedge clk) header_accept && header_drops == 8'd255);

  // ---------------------------------------------------------------------------
  // Registers and tables
  // ---------------------------------------------------------------------------
  c_table_read_refused :
  cover property (@(posedge clk) apb_read_done && table_address && apb_pslverr);
  c_table_read_done :
  cover property (@(posedge clk) apb_read_done && table_address && !apb_pslverr);
  c_table_write_refused :
  cover property (@(posedge clk) apb_write_done && table_address && apb_pslverr);
  c_table_write_partial_strobe :
  cover property (@(posedge clk)
      apb_write_done && table_address && apb_pstrb != 4'hF && apb_pslverr);
  c_bank_write_refused :
  cover property (@(posedge clk) apb_write_done && register_address && apb_pslverr);
  c_misaligned_access :
  cover property (@(posedge clk) apb_done && apb_paddr[1:0] != 2'b00 && apb_pslverr);
  c_apb_wait_state :
  cover property (@(posedge clk) rst_n && apb_psel && apb_penable && !apb_pready);
  c_control_partial_strobe :
  cover property (@(posedge clk)
      apb_write_done && apb_paddr == ADDRESS_CONTROL && apb_pstrb != 4'hF);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  c_reset_during_emission :
  cover property (@(posedge clk) previous_rst_n && previous_valid && !rst_n);
  c_reset_during_input :
  cover property (@(posedge clk) previous_rst_n && link_active && !rst_n);
  c_apb_first_cycle_after_reset :
  cover property (@(posedge clk)
      apb_done && rst_n && cycles_after_release == 3'd3 && previous_rst_n);

endmodule
