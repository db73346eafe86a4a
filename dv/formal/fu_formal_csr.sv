// =============================================================================
// fu_formal_csr.sv
// Formal harness for the register file and banks
// =============================================================================

module fu_formal_csr #(
    parameter IN_FLIGHT_LIMIT = 8
) (
    input wire        clk,
    input wire        rst_n,
    input wire [15:0] apb_paddr,
    input wire        apb_psel,
    input wire        apb_penable,
    input wire        apb_pwrite,
    input wire [31:0] apb_pwdata,
    input wire [ 3:0] apb_pstrb,
    input wire [ 2:0] apb_pprot,
    input wire        in_bank_latch,
    input wire        in_closing,
    input wire        in_discard,
    input wire        out_retire,
    input wire        out_retire_bank,
    input wire        out_emitted,
    input wire        out_dropped,
    input wire [10:0] status_set,
    input wire        esum_gain_read_enable,
    input wire        esum_gain_read_bank,
    input wire [ 5:0] esum_gain_read_address,
    input wire        puppi_logistic_read_enable,
    input wire        puppi_logistic_read_bank,
    input wire [ 9:0] puppi_logistic_read_address
);

  localparam CFG_WIDTH = 604;
  localparam COUNT_WIDTH = 4;

  wire [         31:0] apb_prdata;
  wire                 apb_pready;
  wire                 apb_pslverr;
  wire                 csr_enable;
  wire                 csr_active_bank;
  wire [CFG_WIDTH-1:0] csr_config_bank0;
  wire [CFG_WIDTH-1:0] csr_config_bank1;
  wire [          9:0] csr_gain_read_data;
  wire [          7:0] csr_logistic_read_data;
  wire                 irq;

  fu_csr #(
      .TRACKS  (4),
      .HADRONIC(3),
      .EM      (2),
      .MUONS   (1)
  ) u_csr (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .apb_paddr                  (apb_paddr),
      .apb_psel                   (apb_psel),
      .apb_penable                (apb_penable),
      .apb_pwrite                 (apb_pwrite),
      .apb_pwdata                 (apb_pwdata),
      .apb_pstrb                  (apb_pstrb),
      .apb_pprot                  (apb_pprot),
      .apb_prdata                 (apb_prdata),
      .apb_pready                 (apb_pready),
      .apb_pslverr                (apb_pslverr),
      .in_bank_latch              (in_bank_latch),
      .in_closing                 (in_closing),
      .in_discard                 (in_discard),
      .out_retire                 (out_retire),
      .out_retire_bank            (out_retire_bank),
      .out_emitted                (out_emitted),
      .out_dropped                (out_dropped),
      .status_set                 (status_set),
      .esum_gain_read_enable      (esum_gain_read_enable),
      .esum_gain_read_bank        (esum_gain_read_bank),
      .esum_gain_read_address     (esum_gain_read_address),
      .puppi_logistic_read_enable (puppi_logistic_read_enable),
      .puppi_logistic_read_bank   (puppi_logistic_read_bank),
      .puppi_logistic_read_address(puppi_logistic_read_address),
      .csr_enable                 (csr_enable),
      .csr_active_bank            (csr_active_bank),
      .csr_config_bank0           (csr_config_bank0),
      .csr_config_bank1           (csr_config_bank1),
      .csr_gain_read_data         (csr_gain_read_data),
      .csr_logistic_read_data     (csr_logistic_read_data),
      .irq                        (irq)
  );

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
  // APB host rules
  // ---------------------------------------------------------------------------
  wire        access = apb_psel & apb_penable;
  wire        setup = apb_psel & ~apb_penable;
  reg         setup_q;
  reg         access_q;
  reg         pready_q;
  reg         reset_q;
  reg  [15:0] paddr_q;
  reg         pwrite_q;
  reg  [31:0] pwdata_q;
  reg  [ 3:0] pstrb_q;

  always @(posedge clk) begin
    setup_q  <= setup;
    access_q <= access;
    pready_q <= apb_pready;
    reset_q  <= rst_n;
    paddr_q  <= apb_paddr;
    pwrite_q <= apb_pwrite;
    pwdata_q <= apb_pwdata;
    pstrb_q  <= apb_pstrb;
  end

  wire transfer_held = setup_q | (access_q & ~pready_q);
  wire same_transfer = (apb_paddr == paddr_q) & (apb_pwrite == pwrite_q)
                     & (apb_pwdata == pwdata_q) & (apb_pstrb == pstrb_q);

  always @(*) begin
    assume (!apb_penable || apb_psel);
    if (first_cycle) begin
      assume (!apb_psel);
    end else if (transfer_held) begin
      assume (access && same_transfer);
    end else begin
      assume (!apb_penable);
    end
  end

  // ---------------------------------------------------------------------------
  // Events in flight per bank
  // ---------------------------------------------------------------------------
  reg  [COUNT_WIDTH-1:0] flight0;
  reg  [COUNT_WIDTH-1:0] flight1;
  reg                    model_enable;
  reg                    model_active;
  reg                    model_pending;

  wire                   busy0 = (flight0 != 0);
  wire                   busy1 = (flight1 != 0);
  wire                   latch0 = in_bank_latch & ~model_active;
  wire                   latch1 = in_bank_latch & model_active;
  wire                   retire0 = out_retire & ~out_retire_bank;
  wire                   retire1 = out_retire & out_retire_bank;

  // A retire needs an event of its bank in flight, and the pipeline holds
  // few events, so the environment keeps to both.
  always @(*) begin
    assume (!retire0 || busy0);
    assume (!retire1 || busy1);
    assume (!in_bank_latch || (flight0 + flight1 < IN_FLIGHT_LIMIT));
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight0 <= {COUNT_WIDTH{1'b0}};
      flight1 <= {COUNT_WIDTH{1'b0}};
    end else begin
      flight0 <= flight0 + latch0 - retire0;
      flight1 <= flight1 + latch1 - retire1;
    end
  end

  // ---------------------------------------------------------------------------
  // Address map from the register tables
  // ---------------------------------------------------------------------------
  wire [12:0] offset = apb_paddr[12:0];
  wire        aligned = (apb_paddr[1:0] == 2'b00);
  wire        bank0_window = (apb_paddr[15:13] == 3'b010);
  wire        bank1_window = (apb_paddr[15:13] == 3'b100);
  wire        bank_window = bank0_window | bank1_window;
  wire        target1 = bank1_window;
  wire        control_window = (apb_paddr < 16'h0020);
  wire        mode_block = (offset >= 13'h100) & (offset < 13'h1C0) & (offset[5:0] <= 6'h20);
  wire        bank_register = bank_window & ((offset <= 13'h018) | mode_block);
  wire        gain_table = bank_window & (offset >= 13'h400) & (offset < 13'h500);
  wire        logistic_table = bank_window & (offset >= 13'h1000);
  wire        table_entry = gain_table | logistic_table;
  wire        mapped = aligned & (control_window | bank_register | table_entry);
  wire        table_read = mapped & table_entry & ~apb_pwrite;
  wire        bank_write = mapped & (bank_register | table_entry) & apb_pwrite;
  wire        control_write = mapped & apb_pwrite & (apb_paddr == 16'h0000) & apb_pstrb[0];
  wire        status_read = mapped & ~apb_pwrite & (apb_paddr == 16'h0004);

  // ---------------------------------------------------------------------------
  // Enable, active bank and swap from the bank rules
  // ---------------------------------------------------------------------------
  wire        idle = ~model_enable & ~busy0 & ~busy1 & ~in_closing;
  wire        idle_pipeline = ~busy0 & ~busy1;
  wire        writable0 = idle | (model_active & ~model_pending & ~busy0);
  wire        writable1 = idle | (~model_active & ~model_pending & ~busy1);
  wire        target_writable = target1 ? writable1 : writable0;
  wire        target_busy = target1 ? busy1 : busy0;
  wire        done = apb_pready;

  // An access phase that follows a setup phase or a reset starts a transfer.
  // A write takes effect at the end of that cycle and completes one later.
  wire        first_access = access & ~(access_q & reset_q);
  wire        write_first = first_access & apb_pwrite;
  wire        table_strobes = gain_table ? (apb_pstrb[1:0] == 2'b11) : apb_pstrb[0];
  wire        write_refused = bank_write & (~target_writable | (table_entry & ~table_strobes));
  wire        write_error = ~mapped | write_refused;
  wire        write_ok = rst_n & write_first & ~write_error;
  wire        swap_request = write_ok & control_write & apb_pwdata[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_enable  <= 1'b0;
      model_active  <= 1'b0;
      model_pending <= 1'b0;
    end else begin
      if (write_ok && control_write) begin
        model_enable <= apb_pwdata[0];
      end
      if (swap_request && idle) begin
        model_active <= ~model_active;
      end else if (in_bank_latch && model_pending) begin
        model_active <= ~model_active;
      end
      if (swap_request && !idle) begin
        model_pending <= 1'b1;
      end else if (in_bank_latch) begin
        model_pending <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Previous configuration and write permission
  // ---------------------------------------------------------------------------
  reg [CFG_WIDTH-1:0] config0_q;
  reg [CFG_WIDTH-1:0] config1_q;
  reg                 write0_allowed_q;
  reg                 write1_allowed_q;
  reg                 table_issued_q;
  reg                 table_second_q;
  reg                 target_busy_q;
  reg [          4:0] status_q;
  reg                 write_first_q;
  reg                 write_error_q;
  reg                 write_refused_q;

  always @(posedge clk) begin
    config0_q        <= csr_config_bank0;
    config1_q        <= csr_config_bank1;
    write0_allowed_q <= write_ok & bank_write & ~target1;
    write1_allowed_q <= write_ok & bank_write & target1;
    write_first_q    <= rst_n & write_first;
    write_error_q    <= write_error;
    write_refused_q  <= write_refused;
    table_issued_q   <= rst_n & first_access & table_read & ~target_busy;
    table_second_q   <= rst_n & access & table_issued_q;
    target_busy_q    <= target_busy;
    status_q         <= {idle_pipeline, busy1, busy0, model_pending, model_active};
  end

  // ---------------------------------------------------------------------------
  // Busy counts never wrap
  // ---------------------------------------------------------------------------
  a_busy0_count :
  assert property (@(posedge clk) !rst_n || u_csr.busy_count0 == flight0);

  a_busy1_count :
  assert property (@(posedge clk) !rst_n || u_csr.busy_count1 == flight1);

  // A read returns the state of the cycle before it completes
  a_status_busy :
  assert property (@(posedge clk) !done || !status_read || apb_prdata[4:0] == status_q);

  // ---------------------------------------------------------------------------
  // Bank control follows the rules
  // ---------------------------------------------------------------------------
  a_enable_model :
  assert property (@(posedge clk) !rst_n || csr_enable == model_enable);

  a_active_model :
  assert property (@(posedge clk) !rst_n || csr_active_bank == model_active);

  a_pending_model :
  assert property (@(posedge clk) !rst_n || u_csr.swap_pending == model_pending);

  // ---------------------------------------------------------------------------
  // Writes only to writable banks
  // ---------------------------------------------------------------------------
  a_bank0_changes_by_write :
  assert property (@(posedge clk) first_cycle || !rst_n || !reset_q
                   || csr_config_bank0 == config0_q || write0_allowed_q);

  a_bank1_changes_by_write :
  assert property (@(posedge clk) first_cycle || !rst_n || !reset_q
                   || csr_config_bank1 == config1_q || write1_allowed_q);

  // The response of a write is the decision of its first access cycle
  a_refused_write_errors :
  assert property (@(posedge clk) !done || !apb_pwrite || !write_refused_q || apb_pslverr);

  a_write_response :
  assert property (@(posedge clk) !done || !apb_pwrite || apb_pslverr == write_error_q);

  a_gain0_write :
  assert property (@(posedge clk) !rst_n || !u_csr.u_gain_bank0.write_enable
                   || (write_ok && bank_write && !target1));

  a_gain1_write :
  assert property (@(posedge clk) !rst_n || !u_csr.u_gain_bank1.write_enable
                   || (write_ok && bank_write && target1));

  a_logistic0_write :
  assert property (@(posedge clk) !rst_n || !u_csr.u_logistic_bank0.write_enable
                   || (write_ok && bank_write && !target1));

  a_logistic1_write :
  assert property (@(posedge clk) !rst_n || !u_csr.u_logistic_bank1.write_enable
                   || (write_ok && bank_write && target1));

  // ---------------------------------------------------------------------------
  // Table reads of a busy bank
  // ---------------------------------------------------------------------------
  a_busy0_no_table_read :
  assert property (@(posedge clk) !rst_n || !(u_csr.gain_apb_read0 || u_csr.logistic_apb_read0)
                   || !busy0);

  a_busy1_no_table_read :
  assert property (@(posedge clk) !rst_n || !(u_csr.gain_apb_read1 || u_csr.logistic_apb_read1)
                   || !busy1);

  a_busy_table_read_errors :
  assert property (@(posedge clk) !done || !table_read || !target_busy_q || apb_pslverr);

  // ---------------------------------------------------------------------------
  // APB completion
  // ---------------------------------------------------------------------------
  a_ready_in_access :
  assert property (@(posedge clk) !apb_pready || access);

  a_ready_not_in_reset :
  assert property (@(posedge clk) rst_n || !apb_pready);

  a_error_with_ready :
  assert property (@(posedge clk) !apb_pslverr || apb_pready);

  a_unmapped_errors :
  assert property (@(posedge clk) !done || mapped || apb_pslverr);

  a_error_reads_zero :
  assert property (@(posedge clk) !apb_pslverr || apb_prdata == 32'd0);

  a_write_reads_zero :
  assert property (@(posedge clk) !done || !apb_pwrite || apb_prdata == 32'd0);

  a_first_access_waits :
  assert property (@(posedge clk) !first_access || !apb_pready);

  a_write_one_wait :
  assert property (@(posedge clk) !rst_n || !access || !write_first_q || apb_pready);

  a_write_only_first :
  assert property (@(posedge clk) !rst_n || !access || !apb_pwrite || first_access || write_first_q);

  a_read_one_wait :
  assert property (@(posedge clk) !rst_n || !access || first_access || apb_pwrite || table_issued_q
                   || table_second_q || apb_pready);

  a_table_read_busy_one_wait :
  assert property (@(posedge clk) !rst_n || !access || first_access || !table_read
                   || table_issued_q || table_second_q || apb_pslverr);

  a_table_read_second_waits :
  assert property (@(posedge clk) !access || !table_issued_q || !apb_pready);

  a_table_read_third_done :
  assert property (@(posedge clk) !rst_n || !access || !table_second_q || apb_pready);

  a_bank_register_read_allowed :
  assert property (@(posedge clk) !done || apb_pwrite || !mapped || !bank_register || !apb_pslverr);

endmodule
