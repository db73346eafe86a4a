// =============================================================================
// fu_unit_tb_common.svh
// Run control shared by the unit testbenches
// =============================================================================
// Included in the module body of a unit testbench after its clk declaration
// and its TB_NAME, REPORT_PHASE, MAX_EVENTS, RANDOM_WIDTH, REPORT_LIMIT,
// FIRST_EVENT_LEAD, DRAIN_CYCLES and WATCHDOG_MARGIN values, and after
// fu_fields.vh and fu_csr_map.vh.

// -----------------------------------------------------------------------------
// Clock
// -----------------------------------------------------------------------------
initial clk = 1'b0;
always #5 clk = ~clk;

// -----------------------------------------------------------------------------
// Events and run state
// -----------------------------------------------------------------------------
localparam CASE_VALUE_WIDTH = 1024;

int     event_count;
int     gap_cycles     [MAX_EVENTS];
longint close_cycle    [MAX_EVENTS];
bit     event_started  [MAX_EVENTS];
bit     phase_active;
int     phase_index;
int     total_events;
int     next_event;

longint cycle;
longint watchdog_limit;
int     errors;
int     checks;

task automatic clear_run_state();
  cycle          = 0;
  watchdog_limit = 0;
  errors         = 0;
  checks         = 0;
  phase_active   = 1'b0;
  phase_index    = 0;
  total_events   = 0;
  next_event     = 0;
endtask

function automatic logic [RANDOM_WIDTH-1:0] random_bits();
  logic [RANDOM_WIDTH-1:0] value;
  for (int word = 0; word < RANDOM_WIDTH / 32; word++) value[word*32+:32] = $urandom;
  return value;
endfunction

task automatic report_error(input string text);
  errors++;
  if (errors <= REPORT_LIMIT) begin
    if (REPORT_PHASE)
      $display("%s: ERROR cycle %0d phase %0d: %s", TB_NAME, cycle, phase_index, text);
    else $display("%s: ERROR cycle %0d: %s", TB_NAME, cycle, text);
  end
endtask

// A check counted from more than one always block goes through this task.
task automatic count_check();
  checks++;
endtask

/* verilator lint_off UNUSEDSIGNAL */
function automatic longint offset_of(input int number, input longint offset);
  return cycle - (close_cycle[number] + offset);
endfunction

function automatic bit in_window(input int number, input longint first, input longint last);
  return offset_of(number, first) >= 0 && offset_of(number, last) <= 0;
endfunction
/* verilator lint_on UNUSEDSIGNAL */

// -----------------------------------------------------------------------------
// Cycle count and watchdog
// -----------------------------------------------------------------------------
always @(posedge clk) begin
  cycle <= cycle + 1;
  if (watchdog_limit != 0 && cycle > watchdog_limit) begin
    if (REPORT_PHASE)
      $display(
          "%s: FAIL watchdog at cycle %0d, phase %0d did not complete", TB_NAME, cycle, phase_index
      );
    else $display("%s: FAIL watchdog at cycle %0d, the run did not complete", TB_NAME, cycle);
    $fatal(1, "%s: watchdog", TB_NAME);
  end
end

// -----------------------------------------------------------------------------
// Case file
// -----------------------------------------------------------------------------
/* verilator lint_off UNUSEDSIGNAL */
function automatic logic [CASE_VALUE_WIDTH-1:0] read_value(input int file);
  logic [CASE_VALUE_WIDTH-1:0] value;
  value = '0;
  if ($fscanf(file, "%h", value) != 1) begin
    $display("%s: FAIL case file ended early or holds an unparsed token", TB_NAME);
    $fatal(1, "%s: case file", TB_NAME);
  end
  return value;
endfunction

task automatic read_config_banks(input int file, output logic [CFG_WIDTH-1:0] bank0,
                                 output logic [CFG_WIDTH-1:0] bank1);
  logic [CASE_VALUE_WIDTH-1:0] value;
  value = read_value(file);
  bank0 = value[CFG_WIDTH-1:0];
  value = read_value(file);
  bank1 = value[CFG_WIDTH-1:0];
endtask
/* verilator lint_on UNUSEDSIGNAL */

// -----------------------------------------------------------------------------
// Phases
// -----------------------------------------------------------------------------
// Close strobes follow the gaps of the case, and the phase ends when the last
// event has drained.
task automatic run_events();
  close_cycle[0] = cycle + FIRST_EVENT_LEAD;
  for (int number = 1; number < event_count; number++)
    close_cycle[number] = close_cycle[number-1] + longint'(gap_cycles[number]);
  next_event     = 0;
  watchdog_limit = close_cycle[event_count-1] + DRAIN_CYCLES + WATCHDOG_MARGIN;
  phase_active   = 1'b1;
  while (cycle < close_cycle[event_count-1] + DRAIN_CYCLES) @(negedge clk);
endtask

task automatic end_phase();
  phase_active = 1'b0;
  total_events += event_count;
  repeat (10) @(negedge clk);
endtask

task automatic check_started(input string strobe_name);
  for (int number = 0; number < event_count; number++)
    if (!event_started[number])
      report_error($sformatf("event %0d: no %s seen", number, strobe_name));
endtask

// -----------------------------------------------------------------------------
// Status flags
// -----------------------------------------------------------------------------
// A status strobe carries only the unit's own flag, and it falls in the window
// of an event that expects the flag. Every such event counts as seen.
task automatic claim_status(input logic [STATUS_WIDTH-1:0] status, input int flag,
                            input string flag_name, input string event_kind,
                            input longint window_start, input longint window_end,
                            const ref bit expected[MAX_EVENTS], ref bit seen[MAX_EVENTS]);
  bit claimed;
  if (status == '0) return;
  claimed = 1'b0;
  if (status != STATUS_WIDTH'(1) << flag)
    report_error($sformatf("status %h seen, only %s is expected", status, flag_name));
  for (int number = 0; number < event_count; number++) begin
    if (expected[number] && in_window(number, window_start, window_end)) begin
      claimed = 1'b1;
      seen[number] = 1'b1;
    end
  end
  if (!claimed)
    report_error($sformatf("%s status with no %s event in flight", flag_name, event_kind));
endtask

task automatic check_status_seen(input string flag_name, const ref bit expected[MAX_EVENTS],
                                 const ref bit seen[MAX_EVENTS]);
  for (int number = 0; number < event_count; number++)
    if (expected[number] && !seen[number])
      report_error($sformatf("event %0d: %s status not seen", number, flag_name));
endtask

// -----------------------------------------------------------------------------
// Verdict
// -----------------------------------------------------------------------------
// A negative expected count leaves the number of checks unjudged.
task automatic finish_run(input int expected_checks, input string check_name);
  if (errors == 0 && (expected_checks < 0 || checks == expected_checks))
    $display("%s: PASS %0d events, %0d %s", TB_NAME, total_events, checks, check_name);
  else begin
    if (expected_checks < 0)
      $display(
          "%s: FAIL %0d errors, %0d events, %0d %s",
          TB_NAME,
          errors,
          total_events,
          checks,
          check_name
      );
    else
      $display(
          "%s: FAIL %0d errors, %0d events, %0d of %0d %s",
          TB_NAME,
          errors,
          total_events,
          checks,
          expected_checks,
          check_name
      );
    $fatal(1, "%s: failed", TB_NAME);
  end
  $finish;
endtask
