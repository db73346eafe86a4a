// =============================================================================
// fu_jet_tb_apb_host.svh
// APB4 requester running planned transfers in order
// =============================================================================
class fu_jet_tb_apb_host;

  int unsigned            seed;
  int unsigned            wait_limit;
  int unsigned            completed;
  int unsigned            late;
  bus_t                   bus;
  mailbox #(apb_action_t) actions;

  function new(int unsigned host_seed, bus_t host_bus, mailbox#(apb_action_t) host_actions);
    seed       = host_seed;
    bus        = host_bus;
    actions    = host_actions;
    wait_limit = 2000;
    completed  = 0;
    late       = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Bus phases
  // ---------------------------------------------------------------------------
  local task drive_idle();
    bus.apb_psel    <= 1'b0;
    bus.apb_penable <= 1'b0;
    bus.apb_paddr   <= 16'($urandom);
    bus.apb_pwrite  <= 1'($urandom);
    bus.apb_pwdata  <= $urandom;
    bus.apb_pstrb   <= 4'($urandom);
    bus.apb_pprot   <= 3'($urandom);
  endtask

  // Called at the edge that starts the setup cycle
  local task transfer(apb_action_t action);
    int unsigned waited;
    bus.apb_psel    <= 1'b1;
    bus.apb_penable <= 1'b0;
    bus.apb_paddr   <= action.address;
    bus.apb_pwrite  <= action.write;
    bus.apb_pwdata  <= action.write ? action.data : $urandom;
    bus.apb_pstrb   <= action.write ? action.strobe : 4'h0;
    bus.apb_pprot   <= 3'($urandom);
    @(posedge bus.clk);
    bus.apb_penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge bus.clk);
      waited++;
      if (waited > wait_limit) begin
        $fatal(1, "APB transfer to %04h not ready after %0d cycles", action.address, wait_limit);
      end
    end while (!bus.apb_pready);
    completed++;
  endtask

  // A transfer's setup phase is the cycle before its access cycle, or the
  // cycle after the previous transfer when that one completed late.
  task run();
    process      self_process;
    apb_action_t action;
    self_process = process::self();
    self_process.srandom(seed);
    drive_idle();
    forever begin
      actions.get(action);
      while (bus.cycle + 2 < action.cycle) @(posedge bus.clk);
      if (bus.cycle + 2 > action.cycle) late++;
      transfer(action);
      drive_idle();
    end
  endtask

endclass
