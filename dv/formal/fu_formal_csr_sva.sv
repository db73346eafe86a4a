// =============================================================================
// fu_formal_csr_sva.sv
// Register file properties as concurrent assertions
// =============================================================================

module fu_formal_csr_sva (
    input wire         clk,
    input wire         rst_n,
    input wire [ 15:0] apb_paddr,
    input wire         apb_psel,
    input wire         apb_penable,
    input wire         apb_pwrite,
    input wire [ 31:0] apb_pwdata,
    input wire [  3:0] apb_pstrb,
    input wire [ 31:0] apb_prdata,
    input wire         apb_pready,
    input wire         apb_pslverr,
    input wire         in_bank_latch,
    input wire         in_closing,
    input wire         out_retire,
    input wire         out_retire_bank,
    input wire         csr_enable,
    input wire         csr_active_bank,
    input wire [603:0] csr_config_bank0,
    input wire [603:0] csr_config_bank1,
    input wire [  3:0] busy_count0,
    input wire [  3:0] busy_count1,
    input wire         swap_pending,
    input wire         gain_apb_read0,
    input wire         gain_apb_read1,
    input wire         logistic_apb_read0,
    input wire         logistic_apb_read1,
    input wire         write_gain,
    input wire         write_logistic,
    input wire         target_bank
);

  // ---------------------------------------------------------------------------
  // Address map from the register tables
  // ---------------------------------------------------------------------------
  wire        access = apb_psel && apb_penable;
  wire [12:0] offset = apb_paddr[12:0];
  wire        aligned = (apb_paddr[1:0] == 2'b00);
  wire        bank0_window = (apb_paddr[15:13] == 3'b010);
  wire        bank1_window = (apb_paddr[15:13] == 3'b100);
  wire        bank_window = bank0_window || bank1_window;
  wire        target1 = bank1_window;
  wire        control_window = (apb_paddr < 16'h0020);
  wire        mode_block = (offset >= 13'h100) && (offset < 13'h1C0) && (offset[5:0] <= 6'h20);
  wire        bank_register = bank_window && ((offset <= 13'h018) || mode_block);
  wire        gain_table = bank_window && (offset >= 13'h400) && (offset < 13'h500);
  wire        logistic_table = bank_window && (offset >= 13'h1000);
  wire        table_entry = gain_table || logistic_table;
  wire        mapped = aligned && (control_window || bank_register || table_entry);
  wire        table_read = mapped && table_entry && !apb_pwrite;
  wire        bank_write = mapped && (bank_register || table_entry) && apb_pwrite;
  wire        control_write = mapped && apb_pwrite && (apb_paddr == 16'h0000) && apb_pstrb[0];
  wire        status_read = mapped && !apb_pwrite && (apb_paddr == 16'h0004);
  wire        done = apb_pready;

  // ---------------------------------------------------------------------------
  // Bank model
  // ---------------------------------------------------------------------------
  reg  [ 3:0] flight0;
  reg  [ 3:0] flight1;
  reg         model_enable;
  reg         model_active;
  reg         model_pending;

  wire        busy0 = (flight0 != 0);
  wire        busy1 = (flight1 != 0);
  wire        idle = !model_enable && !busy0 && !busy1 && !in_closing;
  wire        writable0 = idle || (model_active && !model_pending && !busy0);
  wire        writable1 = idle || (!model_active && !model_pending && !busy1);
  wire        target_writable = target1 ? writable1 : writable0;
  wire        target_busy = target1 ? busy1 : busy0;
  wire        table_strobes = gain_table ? (apb_pstrb[1:0] == 2'b11) : apb_pstrb[0];
  wire        write_refused = bank_write && (!target_writable || (table_entry && !table_strobes));
  wire        write_error = !mapped || write_refused;
  reg         access_q;

  // An access phase that follows a setup phase or a reset starts a transfer.
  // A write takes effect at the end of that cycle and completes one later.
  wire        first_access = access && !access_q;
  wire        write_first = first_access && apb_pwrite;
  wire        write_ok = write_first && !write_error;
  wire        swap_request = write_ok && control_write && apb_pwdata[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight0       <= 4'd0;
      flight1       <= 4'd0;
      model_enable  <= 1'b0;
      model_active  <= 1'b0;
      model_pending <= 1'b0;
    end else begin
      flight0 <= flight0 + {3'd0, in_bank_latch && !model_active}
                         - {3'd0, out_retire && !out_retire_bank};
      flight1 <= flight1 + {3'd0, in_bank_latch && model_active}
                         - {3'd0, out_retire && out_retire_bank};
      if (write_ok && control_write) begin
        model_enable <= apb_pwdata[0];
      end
      if (swap_request && idle) begin
        model_active <= !model_active;
      end else if (in_bank_latch && model_pending) begin
        model_active <= !model_active;
      end
      if (swap_request && !idle) begin
        model_pending <= 1'b1;
      end else if (in_bank_latch) begin
        model_pending <= 1'b0;
      end
    end
  end

  reg       write0_allowed_q;
  reg       write1_allowed_q;
  reg       write_first_q;
  reg       write_error_q;
  reg       table_issued_q;
  reg       table_second_q;
  reg       target_busy_q;
  reg [4:0] status_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write0_allowed_q <= 1'b0;
      write1_allowed_q <= 1'b0;
      write_first_q    <= 1'b0;
      write_error_q    <= 1'b0;
      access_q         <= 1'b0;
      table_issued_q   <= 1'b0;
      table_second_q   <= 1'b0;
      target_busy_q    <= 1'b0;
      status_q         <= 5'd0;
    end else begin
      write0_allowed_q <= write_ok && bank_write && !target1;
      write1_allowed_q <= write_ok && bank_write && target1;
      write_first_q    <= write_first;
      write_error_q    <= write_error;
      access_q         <= access;
      table_issued_q   <= first_access && table_read && !target_busy;
      table_second_q   <= access && table_issued_q;
      target_busy_q    <= target_busy;
      status_q         <= {!busy0 && !busy1, busy1, busy0, model_pending, model_active};
    end
  end

  // ---------------------------------------------------------------------------
  // Busy counts and bank control
  // ---------------------------------------------------------------------------
  a_retire_has_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_retire |-> (out_retire_bank ? busy1 : busy0));

  a_busy0_count :
  assert property (@(posedge clk) disable iff (!rst_n) busy_count0 == flight0);

  a_busy1_count :
  assert property (@(posedge clk) disable iff (!rst_n) busy_count1 == flight1);

  // A read returns the state of the cycle before it completes
  a_status_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && status_read |-> apb_prdata[4:0] == status_q);

  a_enable_model :
  assert property (@(posedge clk) disable iff (!rst_n) csr_enable == model_enable);

  a_active_model :
  assert property (@(posedge clk) disable iff (!rst_n) csr_active_bank == model_active);

  a_pending_model :
  assert property (@(posedge clk) disable iff (!rst_n) swap_pending == model_pending);

  // ---------------------------------------------------------------------------
  // Writes only to writable banks
  // ---------------------------------------------------------------------------
  a_bank0_changes_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      csr_config_bank0
  ) |-> write0_allowed_q);

  a_bank1_changes_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      csr_config_bank1
  ) |-> write1_allowed_q);

  // The response of a write is the decision of its first access cycle
  a_refused_write_errors :
  assert property (@(posedge clk) disable iff (!rst_n) write_first && write_refused |=> apb_pslverr);

  a_write_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && apb_pwrite |-> write_first_q && apb_pslverr == write_error_q);

  a_table_write_writable :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_gain || write_logistic |-> write_ok && bank_write && target_bank == target1);

  // ---------------------------------------------------------------------------
  // Table reads of a busy bank
  // ---------------------------------------------------------------------------
  a_busy0_no_table_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      gain_apb_read0 || logistic_apb_read0 |-> !busy0);

  a_busy1_no_table_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      gain_apb_read1 || logistic_apb_read1 |-> !busy1);

  a_busy_table_read_errors :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && table_read && target_busy_q |-> apb_pslverr);

  // ---------------------------------------------------------------------------
  // APB completion
  // ---------------------------------------------------------------------------
  // The response flops hold the simulator's initial values until the reset
  // acts, which is after the first edge when the reset starts low, so the
  // checks that hold in reset as well begin at the second edge.
  reg powered;

  initial powered = 1'b0;

  always @(posedge clk) begin
    powered <= 1'b1;
  end

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!powered) apb_pready |-> access);

  a_ready_not_in_reset :
  assert property (@(posedge clk) disable iff (!powered) !rst_n |-> !apb_pready);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!powered) apb_pslverr |-> apb_pready);

  a_unmapped_errors :
  assert property (@(posedge clk) disable iff (!rst_n) done && !mapped |-> apb_pslverr);

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!powered) apb_pslverr |-> apb_prdata == 32'd0);

  a_write_reads_zero :
  assert property (@(posedge clk) disable iff (!powered) done && apb_pwrite |-> apb_prdata == 32'd0);

  a_first_access_waits :
  assert property (@(posedge clk) disable iff (!rst_n) first_access |-> !apb_pready);

  a_write_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) write_first |=> apb_pready);

  a_read_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !first_access && !apb_pwrite && !table_issued_q && !table_second_q |-> apb_pready);

  a_table_read_busy_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !first_access && table_read && !table_issued_q && !table_second_q |-> apb_pslverr);

  a_table_read_second_waits :
  assert property (@(posedge clk) disable iff (!rst_n) access && table_issued_q |-> !apb_pready);

  a_table_read_third_done :
  assert property (@(posedge clk) disable iff (!rst_n) access && table_second_q |-> apb_pready);

  a_bank_register_read_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !apb_pwrite && mapped && bank_register |-> !apb_pslverr);

  wire unused_bits = &{1'b0, apb_pwdata[31:2], apb_pstrb[3:2]};

endmodule

bind fu_csr fu_formal_csr_sva u_formal_sva (.*);
