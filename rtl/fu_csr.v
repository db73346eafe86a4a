// =============================================================================
// fu_csr.v
// APB registers, configuration banks and tables
// =============================================================================
`include "fu_defaults.vh"

module fu_csr #(
    parameter TRACKS   = `FU_TRACKS,
    parameter HADRONIC = `FU_HADRONIC,
    parameter EM       = `FU_EM,
    parameter MUONS    = `FU_MUONS
) (
    input wire clk,
    input wire rst_n,

    input  wire [15:0] apb_paddr,
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    input  wire [ 2:0] apb_pprot,
    output reg  [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,

    input wire        in_bank_latch,
    input wire        in_closing,
    input wire        in_discard,
    input wire        out_retire,
    input wire        out_retire_bank,
    input wire        out_emitted,
    input wire        out_dropped,
    input wire [10:0] status_set,

    input wire       esum_gain_read_enable,
    input wire       esum_gain_read_bank,
    input wire [5:0] esum_gain_read_address,
    input wire       puppi_logistic_read_enable,
    input wire       puppi_logistic_read_bank,
    input wire [9:0] puppi_logistic_read_address,

    output reg          csr_enable,
    output reg          csr_active_bank,
    output wire [603:0] csr_config_bank0,
    output wire [603:0] csr_config_bank1,
    output wire [  9:0] csr_gain_read_data,
    output wire [  7:0] csr_logistic_read_data,
    output wire         irq
);

  /* verilator lint_off UNUSEDPARAM */
  `include "fu_fields.vh"
  `include "fu_csr_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANK_REGISTERS = 34;
  localparam REGISTER_INDEX_WIDTH = 6;
  localparam BUSY_WIDTH = 4;
  localparam COUNTER_WIDTH = 32;
  localparam MODES = 3;
  localparam MODE_REGISTERS = 9;
  localparam FIRST_MODE_REGISTER = 7;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  wire                              access_phase = apb_psel & apb_penable;
  wire                              aligned = (apb_paddr[1:0] == 2'b00);
  wire [                      12:0] bank_offset = apb_paddr[12:0];
  wire                              hit_bank0 = (apb_paddr[15:13] == 3'b010);
  wire                              hit_bank1 = (apb_paddr[15:13] == 3'b100);
  wire                              hit_bank = hit_bank0 | hit_bank1;
  wire                              target_bank = hit_bank1;
  wire                              hit_control = (apb_paddr[15:5] == 11'd0);

  wire                              hit_gain = hit_bank & (bank_offset[12:8] == 5'b00100);
  wire                              hit_logistic = hit_bank & (bank_offset[12] == 1'b1);
  wire [    GAIN_ADDRESS_WIDTH-1:0] gain_entry = bank_offset[7:2];
  wire [LOGISTIC_ADDRESS_WIDTH-1:0] logistic_entry = bank_offset[11:2];

  reg                               hit_register;
  reg  [  REGISTER_INDEX_WIDTH-1:0] register_index;

  always @(*) begin
    hit_register   = 1'b0;
    register_index = {REGISTER_INDEX_WIDTH{1'b0}};
    if (hit_bank && (bank_offset[12:5] == 8'd0) && (bank_offset[4:2] <= 3'd6)) begin
      hit_register   = 1'b1;
      register_index = {3'd0, bank_offset[4:2]};
    end else if (hit_bank && (bank_offset[12:8] == 5'b00001) && (bank_offset[7:6] != 2'b11)
                 && (bank_offset[5:2] < MODE_REGISTERS)) begin
      hit_register = 1'b1;
      register_index = FIRST_MODE_REGISTER[REGISTER_INDEX_WIDTH-1:0]
                     + bank_offset[7:6] * MODE_REGISTERS[REGISTER_INDEX_WIDTH-1:0]
                     + {2'd0, bank_offset[5:2]};
    end
  end

  wire hit_table = hit_gain | hit_logistic;
  wire mapped = aligned & (hit_control | hit_register | hit_table);

  // ---------------------------------------------------------------------------
  // Bank state
  // ---------------------------------------------------------------------------
  reg swap_pending;
  reg [BUSY_WIDTH-1:0] busy_count0;
  reg [BUSY_WIDTH-1:0] busy_count1;

  wire busy0 = (busy_count0 != {BUSY_WIDTH{1'b0}});
  wire busy1 = (busy_count1 != {BUSY_WIDTH{1'b0}});
  wire pipeline_empty = ~busy0 & ~busy1;
  wire idle_writable = ~csr_enable & pipeline_empty & ~in_closing;
  wire bank0_writable = idle_writable | (csr_active_bank & ~swap_pending & ~busy0);
  wire bank1_writable = idle_writable | (~csr_active_bank & ~swap_pending & ~busy1);
  wire target_writable = target_bank ? bank1_writable : bank0_writable;
  wire target_busy = target_bank ? busy1 : busy0;

  // ---------------------------------------------------------------------------
  // Access decision
  // ---------------------------------------------------------------------------
  reg table_wait;
  reg response_ready;
  reg response_error;

  wire table_read = hit_table & ~apb_pwrite;
  wire gain_strobes = (apb_pstrb[1:0] == 2'b11);
  wire table_strobes = hit_gain ? gain_strobes : apb_pstrb[0];
  wire refuse_write = apb_pwrite & (hit_register | hit_table) & ~target_writable;
  wire refuse_strobe = apb_pwrite & hit_table & ~table_strobes;
  wire refuse_read = table_read & target_busy;
  wire error = ~mapped | refuse_write | refuse_strobe | refuse_read;
  wire needs_wait = mapped & table_read & ~target_busy;

  // A write takes effect at the edge that ends its first access cycle, and a
  // read is captured there or, from a table RAM, one cycle later. PREADY and
  // PSLVERR follow from flops in the next cycle.
  assign apb_pready  = response_ready;
  assign apb_pslverr = response_error;

  wire request = access_phase & ~response_ready;
  wire write_sample = request & apb_pwrite;
  wire write_commit = write_sample & ~error;
  wire read_access = request & ~apb_pwrite;
  wire issue_table_read = read_access & needs_wait & ~table_wait;
  wire read_capture = read_access & (~needs_wait | table_wait);
  wire response_capture = write_sample | read_capture;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_wait     <= 1'b0;
      response_ready <= 1'b0;
      response_error <= 1'b0;
    end else begin
      table_wait     <= issue_table_read;
      response_ready <= response_capture;
      response_error <= response_capture & error;
    end
  end

  wire [31:0] strobe_mask = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };

  // ---------------------------------------------------------------------------
  // Control, status and counters
  // ---------------------------------------------------------------------------
  reg [STATUS_WIDTH-1:0] sticky;
  reg [STATUS_WIDTH-1:0] irq_enable;
  reg [COUNTER_WIDTH-1:0] event_count;
  reg [COUNTER_WIDTH-1:0] drop_count;
  reg [COUNTER_WIDTH-1:0] discard_count;

  wire write_control = write_commit & hit_control & (apb_paddr[4:2] == ADDR_CONTROL[4:2]);
  wire write_sticky = write_commit & hit_control & (apb_paddr[4:2] == ADDR_STICKY[4:2]);
  wire write_irq_enable = write_commit & hit_control & (apb_paddr[4:2] == ADDR_IRQ_ENABLE[4:2]);
  wire swap_request = write_control & apb_pstrb[0] & apb_pwdata[CONTROL_SWAP_BIT];
  wire swap_immediate = swap_request & idle_writable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_enable      <= 1'b0;
      csr_active_bank <= 1'b0;
      swap_pending    <= 1'b0;
    end else begin
      if (write_control && apb_pstrb[0]) begin
        csr_enable <= apb_pwdata[CONTROL_ENABLE_BIT];
      end
      if (swap_immediate) begin
        csr_active_bank <= ~csr_active_bank;
      end else if (in_bank_latch && swap_pending) begin
        csr_active_bank <= ~csr_active_bank;
      end
      if (swap_request && !swap_immediate) begin
        swap_pending <= 1'b1;
      end else if (in_bank_latch) begin
        swap_pending <= 1'b0;
      end
    end
  end

  // Busy counts per bank
  wire latch_bank0 = in_bank_latch & ~csr_active_bank;
  wire latch_bank1 = in_bank_latch & csr_active_bank;
  wire retire_bank0 = out_retire & ~out_retire_bank;
  wire retire_bank1 = out_retire & out_retire_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_count0 <= {BUSY_WIDTH{1'b0}};
      busy_count1 <= {BUSY_WIDTH{1'b0}};
    end else begin
      busy_count0 <= busy_count0 + {{BUSY_WIDTH - 1{1'b0}}, latch_bank0}
                                 - {{BUSY_WIDTH - 1{1'b0}}, retire_bank0};
      busy_count1 <= busy_count1 + {{BUSY_WIDTH - 1{1'b0}}, latch_bank1}
                                 - {{BUSY_WIDTH - 1{1'b0}}, retire_bank1};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky        <= {STATUS_WIDTH{1'b0}};
      irq_enable    <= {STATUS_WIDTH{1'b0}};
      event_count   <= {COUNTER_WIDTH{1'b0}};
      drop_count    <= {COUNTER_WIDTH{1'b0}};
      discard_count <= {COUNTER_WIDTH{1'b0}};
    end else begin
      if (write_sticky) begin
        sticky <= (sticky & ~(apb_pwdata[STATUS_WIDTH-1:0] & strobe_mask[STATUS_WIDTH-1:0]))
                | status_set;
      end else begin
        sticky <= sticky | status_set;
      end
      if (write_irq_enable) begin
        irq_enable <= (irq_enable & ~strobe_mask[STATUS_WIDTH-1:0])
                    | (apb_pwdata[STATUS_WIDTH-1:0] & strobe_mask[STATUS_WIDTH-1:0]);
      end
      event_count   <= event_count + {{COUNTER_WIDTH - 1{1'b0}}, out_emitted};
      drop_count    <= drop_count + {{COUNTER_WIDTH - 1{1'b0}}, out_dropped};
      discard_count <= discard_count + {{COUNTER_WIDTH - 1{1'b0}}, in_discard};
    end
  end

  assign irq = |(sticky & irq_enable);

  // ---------------------------------------------------------------------------
  // Bank registers
  // ---------------------------------------------------------------------------
  reg [31:0] bank0_register[0:BANK_REGISTERS-1];
  reg [31:0] bank1_register[0:BANK_REGISTERS-1];

  function [31:0] implemented_mask;
    input integer index;
    begin
      if (index < 4) begin
        implemented_mask = 32'h07FF_07FF;
      end else if (index < 6) begin
        implemented_mask = 32'h01FF_01FF;
      end else if (index == 6) begin
        implemented_mask = 32'h0000_003F;
      end else begin
        case ((index - FIRST_MODE_REGISTER) % MODE_REGISTERS)
          0:       implemented_mask = 32'h3FFF_3FFF;
          1:       implemented_mask = 32'h0000_010F;
          2:       implemented_mask = 32'hFFFF_FFFF;
          3:       implemented_mask = 32'h03FF_03FF;
          4:       implemented_mask = 32'h03FF_03FF;
          5:       implemented_mask = 32'h0000_03FF;
          6:       implemented_mask = 32'h0000_3FFF;
          7:       implemented_mask = 32'h0003_07FF;
          default: implemented_mask = 32'h0000_FFFF;
        endcase
      end
    end
  endfunction

  wire write_register = write_commit & hit_register;

  genvar r;
  generate
    for (r = 0; r < BANK_REGISTERS; r = r + 1) begin : g_register
      localparam [31:0] MASK = implemented_mask(r);
      wire [31:0] write_mask = strobe_mask & MASK;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank0_register[r] <= 32'd0;
          bank1_register[r] <= 32'd0;
        end else if (write_register && register_index == r) begin
          if (target_bank) begin
            bank1_register[r] <= (bank1_register[r] & ~write_mask) | (apb_pwdata & write_mask);
          end else begin
            bank0_register[r] <= (bank0_register[r] & ~write_mask) | (apb_pwdata & write_mask);
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Configuration vectors
  // ---------------------------------------------------------------------------
  genvar l;
  genvar m;
  generate
    for (l = 0; l < 4; l = l + 1) begin : g_link_offset
      assign csr_config_bank0[CFG_OFFSET_LSB+l*CFG_OFFSET_STRIDE+CFG_OFFSET_ETA+:OFFSET_WIDTH] =
          bank0_register[l][10:0];
      assign csr_config_bank0[CFG_OFFSET_LSB+l*CFG_OFFSET_STRIDE+CFG_OFFSET_PHI+:OFFSET_WIDTH] =
          bank0_register[l][26:16];
      assign csr_config_bank1[CFG_OFFSET_LSB+l*CFG_OFFSET_STRIDE+CFG_OFFSET_ETA+:OFFSET_WIDTH] =
          bank1_register[l][10:0];
      assign csr_config_bank1[CFG_OFFSET_LSB+l*CFG_OFFSET_STRIDE+CFG_OFFSET_PHI+:OFFSET_WIDTH] =
          bank1_register[l][26:16];
    end

    assign csr_config_bank0[CFG_ETA_CORE_LSB+:GEOMETRY_WIDTH]   = bank0_register[4][8:0];
    assign csr_config_bank0[CFG_ETA_MARGIN_LSB+:GEOMETRY_WIDTH] = bank0_register[4][24:16];
    assign csr_config_bank0[CFG_PHI_CORE_LSB+:GEOMETRY_WIDTH]   = bank0_register[5][8:0];
    assign csr_config_bank0[CFG_PHI_MARGIN_LSB+:GEOMETRY_WIDTH] = bank0_register[5][24:16];
    assign csr_config_bank0[CFG_SLACK_LSB+:SLACK_WIDTH]         = bank0_register[6][5:0];
    assign csr_config_bank1[CFG_ETA_CORE_LSB+:GEOMETRY_WIDTH]   = bank1_register[4][8:0];
    assign csr_config_bank1[CFG_ETA_MARGIN_LSB+:GEOMETRY_WIDTH] = bank1_register[4][24:16];
    assign csr_config_bank1[CFG_PHI_CORE_LSB+:GEOMETRY_WIDTH]   = bank1_register[5][8:0];
    assign csr_config_bank1[CFG_PHI_MARGIN_LSB+:GEOMETRY_WIDTH] = bank1_register[5][24:16];
    assign csr_config_bank1[CFG_SLACK_LSB+:SLACK_WIDTH]         = bank1_register[6][5:0];

    for (m = 0; m < MODES; m = m + 1) begin : g_mode
      fu_csr_mode_fields u_bank0 (
          .link_cut       (bank0_register[FIRST_MODE_REGISTER+m*MODE_REGISTERS+0]),
          .track_select   (bank0_register[FIRST_MODE_REGISTER+m*MODE_REGISTERS+1]),
          .resolution     (bank0_register[FIRST_MODE_REGISTER+m*MODE_REGISTERS+2]),
          .eta_band       (bank0_register[FIRST_MODE_REGISTER+m*MODE_REGISTERS+3]),
          .z0_cut_low     (bank0_register[FIRST_MODE_REGISTER+m*MODE_REGISTERS+4]),
          .z0_cut_high    (bank0_register[FIRST_MODE_REGISTER+m*MODE_REGISTERS+5]),
          .puppi_cone     (bank0_register[FIRST_MODE_REGISTER+m*MODE_REGISTERS+6]),
          .logistic_index (bank0_register[FIRST_MODE_REGISTER+m*MODE_REGISTERS+7]),
          .weighted_pt_min(bank0_register[FIRST_MODE_REGISTER+m*MODE_REGISTERS+8]),
          .mode_config    (csr_config_bank0[CFG_MODE_LSB+m*CFG_MODE_WIDTH+:CFG_MODE_WIDTH])
      );
      fu_csr_mode_fields u_bank1 (
          .link_cut       (bank1_register[FIRST_MODE_REGISTER+m*MODE_REGISTERS+0]),
          .track_select   (bank1_register[FIRST_MODE_REGISTER+m*MODE_REGISTERS+1]),
          .resolution     (bank1_register[FIRST_MODE_REGISTER+m*MODE_REGISTERS+2]),
          .eta_band       (bank1_register[FIRST_MODE_REGISTER+m*MODE_REGISTERS+3]),
          .z0_cut_low     (bank1_register[FIRST_MODE_REGISTER+m*MODE_REGISTERS+4]),
          .z0_cut_high    (bank1_register[FIRST_MODE_REGISTER+m*MODE_REGISTERS+5]),
          .puppi_cone     (bank1_register[FIRST_MODE_REGISTER+m*MODE_REGISTERS+6]),
          .logistic_index (bank1_register[FIRST_MODE_REGISTER+m*MODE_REGISTERS+7]),
          .weighted_pt_min(bank1_register[FIRST_MODE_REGISTER+m*MODE_REGISTERS+8]),
          .mode_config    (csr_config_bank1[CFG_MODE_LSB+m*CFG_MODE_WIDTH+:CFG_MODE_WIDTH])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  wire                    write_gain = write_commit & hit_gain;
  wire                    write_logistic = write_commit & hit_logistic;
  wire                    read_gain = issue_table_read & hit_gain;
  wire                    read_logistic = issue_table_read & hit_logistic;

  wire [  GAIN_WIDTH-1:0] gain_read_data0;
  wire [  GAIN_WIDTH-1:0] gain_read_data1;
  wire [WEIGHT_WIDTH-1:0] logistic_read_data0;
  wire [WEIGHT_WIDTH-1:0] logistic_read_data1;

  wire                    gain_apb_read0 = read_gain & ~target_bank;
  wire                    gain_apb_read1 = read_gain & target_bank;
  wire                    logistic_apb_read0 = read_logistic & ~target_bank;
  wire                    logistic_apb_read1 = read_logistic & target_bank;

  fu_ram_1r1w #(
      .DEPTH        (GAIN_TABLE_DEPTH),
      .WIDTH        (GAIN_WIDTH),
      .ADDRESS_WIDTH(GAIN_ADDRESS_WIDTH)
  ) u_gain_bank0 (
      .clk          (clk),
      .write_enable (write_gain & ~target_bank),
      .write_address(gain_entry),
      .write_data   (apb_pwdata[GAIN_WIDTH-1:0]),
      .read_enable  (gain_apb_read0 | (esum_gain_read_enable & ~esum_gain_read_bank)),
      .read_address (gain_apb_read0 ? gain_entry : esum_gain_read_address),
      .read_data    (gain_read_data0)
  );

  fu_ram_1r1w #(
      .DEPTH        (GAIN_TABLE_DEPTH),
      .WIDTH        (GAIN_WIDTH),
      .ADDRESS_WIDTH(GAIN_ADDRESS_WIDTH)
  ) u_gain_bank1 (
      .clk          (clk),
      .write_enable (write_gain & target_bank),
      .write_address(gain_entry),
      .write_data   (apb_pwdata[GAIN_WIDTH-1:0]),
      .read_enable  (gain_apb_read1 | (esum_gain_read_enable & esum_gain_read_bank)),
      .read_address (gain_apb_read1 ? gain_entry : esum_gain_read_address),
      .read_data    (gain_read_data1)
  );

  fu_ram_1r1w #(
      .DEPTH        (LOGISTIC_TABLE_DEPTH),
      .WIDTH        (WEIGHT_WIDTH),
      .ADDRESS_WIDTH(LOGISTIC_ADDRESS_WIDTH)
  ) u_logistic_bank0 (
      .clk          (clk),
      .write_enable (write_logistic & ~target_bank),
      .write_address(logistic_entry),
      .write_data   (apb_pwdata[WEIGHT_WIDTH-1:0]),
      .read_enable  (logistic_apb_read0 | (puppi_logistic_read_enable & ~puppi_logistic_read_bank)),
      .read_address (logistic_apb_read0 ? logistic_entry : puppi_logistic_read_address),
      .read_data    (logistic_read_data0)
  );

  fu_ram_1r1w #(
      .DEPTH        (LOGISTIC_TABLE_DEPTH),
      .WIDTH        (WEIGHT_WIDTH),
      .ADDRESS_WIDTH(LOGISTIC_ADDRESS_WIDTH)
  ) u_logistic_bank1 (
      .clk          (clk),
      .write_enable (write_logistic & target_bank),
      .write_address(logistic_entry),
      .write_data   (apb_pwdata[WEIGHT_WIDTH-1:0]),
      .read_enable  (logistic_apb_read1 | (puppi_logistic_read_enable & puppi_logistic_read_bank)),
      .read_address (logistic_apb_read1 ? logistic_entry : puppi_logistic_read_address),
      .read_data    (logistic_read_data1)
  );

  reg gain_bank_q;
  reg logistic_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_bank_q     <= 1'b0;
      logistic_bank_q <= 1'b0;
    end else begin
      if (esum_gain_read_enable) begin
        gain_bank_q <= esum_gain_read_bank;
      end
      if (puppi_logistic_read_enable) begin
        logistic_bank_q <= puppi_logistic_read_bank;
      end
    end
  end

  assign csr_gain_read_data     = gain_bank_q ? gain_read_data1 : gain_read_data0;
  assign csr_logistic_read_data = logistic_bank_q ? logistic_read_data1 : logistic_read_data0;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  wire [31:0] status_word = {27'd0, pipeline_empty, busy1, busy0, swap_pending, csr_active_bank};
  wire [31:0] config_id = {MUONS[7:0], EM[7:0], HADRONIC[7:0], TRACKS[7:0]};
  wire [31:0] selected_register = target_bank ? bank1_register[register_index]
                                              : bank0_register[register_index];
  wire [31:0] table_word = hit_gain
      ? {22'd0, (target_bank ? gain_read_data1 : gain_read_data0)}
      : {24'd0, (target_bank ? logistic_read_data1 : logistic_read_data0)};

  reg [31:0] read_word;

  always @(*) begin
    read_word = 32'd0;
    if (hit_control) begin
      case (apb_paddr[4:2])
        3'd0:    read_word = {30'd0, swap_pending, csr_enable};
        3'd1:    read_word = status_word;
        3'd2:    read_word = {21'd0, sticky};
        3'd3:    read_word = {21'd0, irq_enable};
        3'd4:    read_word = event_count;
        3'd5:    read_word = drop_count;
        3'd6:    read_word = discard_count;
        default: read_word = config_id;
      endcase
    end else if (hit_register) begin
      read_word = selected_register;
    end else begin
      read_word = table_word;
    end
  end

  // Read data register, zero outside a completing read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_prdata <= 32'd0;
    end else if (read_capture && !error) begin
      apb_prdata <= read_word;
    end else begin
      apb_prdata <= 32'd0;
    end
  end

  wire unused_inputs = &{1'b0, apb_pprot, bank_offset[1:0]};

endmodule
