// =============================================================================
// fu_tb_apb_host.svh
// APB4 requester running queued transfers in order
// =============================================================================
class fu_tb_apb_host;

  int unsigned       seed;
  int unsigned       wait_limit;
  virtual fu_tb_if   bus;
  apb_action_t       completed  [$];
  int unsigned       check_failures;
  local apb_action_t queue      [$];
  local bit          busy;

  function new(int unsigned host_seed, virtual fu_tb_if host_bus);
    seed       = host_seed;
    bus        = host_bus;
    wait_limit = 10000;
    busy       = 1'b0;
    check_failures = 0;
  endfunction

  // A transfer starts its setup phase in its cycle, or as soon as the one
  // before it has completed.
  function void push(apb_action_t action);
    queue.push_back(action);
  endfunction

  function bit idle();
    return queue.size() == 0 && !busy;
  endfunction

  task wait_idle();
    while (!idle()) @(posedge bus.clk);
  endtask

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
    if (action.write && bus.apb_pslverr) begin
      $display("[%0d] note: APB write %04h=%08h returned PSLVERR", bus.cycle, action.address, action.data);
    end
    if (!action.write) action.data = bus.apb_prdata;
    if (!action.write && action.check && action.data !== action.expected) begin
      $display("[%0d] error: APB read %04h = %08h, scenario expects %08h", bus.cycle, action.address, action.data,
               action.expected);
      check_failures++;
    end
    action.cycle = bus.cycle;
    completed.push_back(action);
  endtask

  task run();
    process      self_process;
    apb_action_t action;
    self_process = process::self();
    self_process.srandom(seed);
    drive_idle();
    forever begin
      if (queue.size() != 0 && queue[0].cycle <= bus.cycle + 1) begin
        busy   = 1'b1;
        action = queue.pop_front();
        transfer(action);
        busy = 1'b0;
        drive_idle();
      end else begin
        @(posedge bus.clk);
      end
    end
  endtask

endclass
