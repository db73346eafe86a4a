// =============================================================================
// fu_jet_tb_result_monitor.svh
// Result link monitor with the frame watchdog
// =============================================================================
class fu_jet_tb_result_monitor;

  int unsigned          slack;
  int unsigned          frames_seen;
  int unsigned          frames_matched;
  int unsigned          words_seen;
  bus_t                 bus;
  frame_expect_t        expected       [$];

  local logic    [15:0] frame_id;

  function new(bus_t monitor_bus, int unsigned watchdog_slack);
    bus            = monitor_bus;
    slack          = watchdog_slack;
    frames_seen    = 0;
    frames_matched = 0;
    words_seen     = 0;
    frame_id       = 16'h0;
  endfunction

  function void expect_frames(frame_expect_t frames[$]);
    foreach (frames[index]) expected.push_back(frames[index]);
  endfunction

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  // A frame that the scenario expects must end by C + L + slack. Its exact
  // cycle and contents are the log checker's job, so a frame of another ID
  // or at another cycle is left to it, and the expected one then still
  // trips the watchdog.
  local function void watch(int unsigned cycle);
    if (expected.size() != 0 && cycle > expected[0].close + LATENCY + slack) begin
      $fatal(1, "watchdog: no result frame of event %04h (C %0d) by cycle %0d, %0d of %0d expected frames seen",
             expected[0].event_id, expected[0].close, cycle, frames_matched, frames_matched + expected.size());
    end
  endfunction

  function void finish(int unsigned cycle);
    if (expected.size() != 0) begin
      $fatal(1, "watchdog: run ended in cycle %0d without the result frame of event %04h (C %0d), %0d missing", cycle,
             expected[0].event_id, expected[0].close, expected.size());
    end
  endfunction

  task run();
    forever begin
      @(posedge bus.clk);
      if (bus.outputs_defined && bus.jet_tvalid) begin
        words_seen++;
        if (bus.jet_tdata[HEADER_BIT]) frame_id = bus.jet_tdata[15:0];
        if (bus.jet_tlast) begin
          frames_seen++;
          if (expected.size() != 0 && expected[0].event_id == frame_id) begin
            void'(expected.pop_front());
            frames_matched++;
          end
        end
      end
      watch(bus.cycle);
    end
  endtask

endclass
