// =============================================================================
// fu_tb_sink.svh
// Output sink with per-event stall profiles
// =============================================================================
class fu_tb_sink;

  int unsigned          seed;
  virtual fu_tb_if      bus;
  stall_profile_t       default_profile;
  local stall_profile_t profiles[int unsigned];
  local stall_profile_t profile;
  local int unsigned    stall_left;
  local int unsigned    budget_left;
  local int unsigned    since_present;
  local int unsigned    low_first     [$];
  local int unsigned    low_length    [$];

  function new(int unsigned sink_seed, virtual fu_tb_if sink_bus, stall_profile_t sink_profile);
    seed            = sink_seed;
    bus             = sink_bus;
    default_profile = sink_profile;
    profile         = sink_profile;
    stall_left      = 0;
    budget_left     = sink_profile.budget;
    since_present   = 0;
  endfunction

  function void set_event_profile(int unsigned event_id, stall_profile_t event_profile);
    profiles[event_id] = event_profile;
  endfunction

  // Holds out_tready low at edges first to first + length - 1 whatever the
  // profile says.
  function void add_low_window(int unsigned first, int unsigned length);
    low_first.push_back(first);
    low_length.push_back(length);
  endfunction

  // ---------------------------------------------------------------------------
  // Ready decision
  // ---------------------------------------------------------------------------
  // A profile takes effect in the cycle after its event's header is presented
  // and lasts until the next header. The random budget counts every stall
  // cycle since that header, held word or not. A hold starts delay cycles
  // after the cycle that follows the presentation.
  local function logic next_ready();
    case (profile.kind)
      STALL_RANDOM: begin
        if (stall_left == 0 && budget_left != 0 && $urandom_range(99) < profile.percent) begin
          stall_left = 1 + $urandom_range(profile.max_length - 1);
          if (stall_left > budget_left) stall_left = budget_left;
          budget_left -= stall_left;
        end
        if (stall_left != 0) begin
          stall_left--;
          return 1'b0;
        end
        return 1'b1;
      end
      STALL_HOLD: begin
        return !(since_present >= profile.delay && since_present < profile.delay + profile.length);
      end
      default: return 1'b1;
    endcase
  endfunction

  task run();
    process      self_process;
    logic        previous_valid;
    int unsigned event_id;
    logic        ready;
    self_process = process::self();
    self_process.srandom(seed);
    previous_valid = 1'b0;
    forever begin
      @(posedge bus.clk);
      since_present++;
      if (bus.outputs_defined && bus.out_tvalid && !previous_valid) begin
        event_id = int'(bus.out_tdata[15:0]);
        if (profiles.exists(event_id)) profile = profiles[event_id];
        else profile = default_profile;
        stall_left    = 0;
        budget_left   = profile.budget;
        since_present = 0;
      end
      previous_valid = bus.outputs_defined && bus.out_tvalid;
      ready = next_ready();
      foreach (low_first[index]) begin
        if (bus.cycle + 1 >= low_first[index] && bus.cycle + 1 < low_first[index] + low_length[index]) ready = 1'b0;
      end
      bus.out_tready <= ready;
    end
  endtask

endclass
