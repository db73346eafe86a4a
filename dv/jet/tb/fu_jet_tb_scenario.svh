// =============================================================================
// fu_jet_tb_scenario.svh
// Scenario file reader feeding the driver mailboxes
// =============================================================================
class fu_jet_tb_scenario;

  string                  test_name;
  int unsigned            seed;
  int unsigned            reset_cycles;
  int unsigned            end_cycle;
  int unsigned            beat_count;
  bit                     hold;
  mailbox #(link_beat_t)  beats        [REGIONS];
  handshake_expect_t      handshakes   [REGIONS] [$];
  mailbox #(apb_action_t) apb_actions;
  reset_action_t          resets       [      $];
  frame_expect_t          frames       [      $];

  local string            path;
  local int               line_number;
  local string            line;
  local string            tokens       [      $];
  local int unsigned      last_beat    [REGIONS];
  local int unsigned      last_apb;
  local int unsigned      last_frame;
  local int unsigned      reset_end;

  function new();
    test_name    = "unnamed";
    seed         = 1;
    reset_cycles = 8;
    end_cycle    = 0;
    beat_count   = 0;
    hold         = 1'b0;
    last_apb     = 0;
    reset_end    = 0;
    last_frame   = 0;
    apb_actions  = new();
    foreach (beats[region]) begin
      beats[region]     = new();
      last_beat[region] = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tokens
  // ---------------------------------------------------------------------------
  local function void split();
    string token;
    tokens.delete();
    token = "";
    for (int position = 0; position < line.len(); position++) begin
      byte character = line[position];
      if (character == " " || character == "\t" || character == "\n" || character == "\r") begin
        if (token.len() != 0) tokens.push_back(token);
        token = "";
      end else begin
        token = {token, string'(character)};
      end
    end
    if (token.len() != 0) tokens.push_back(token);
  endfunction

  local function void fail(string reason);
    $fatal(1, "scenario %s line %0d %s: %s", path, line_number, reason, line);
  endfunction

  local function void expect_count(int count);
    if (tokens.size() != count) fail("has the wrong number of fields");
  endfunction

  local function int unsigned decimal(int index);
    int unsigned value;
    if ($sscanf(tokens[index], "%d", value) != 1) fail("has a bad number");
    return value;
  endfunction

  local function logic [63:0] hexadecimal(int index);
    logic [63:0] value;
    if ($sscanf(tokens[index], "%h", value) != 1) fail("has a bad hexadecimal field");
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // File reader
  // ---------------------------------------------------------------------------
  // TEST name, SEED n, RESET_CYCLES n, END cycle, SIZES regions kept (must
  // match the build), EXPECT_EMITTED n and EXPECT_DISCARDED n (for the
  // checker), EXPECT_FRAME close id (for the watchdog), W cycle region data
  // last, A cycle W address data strobes, A cycle R address, R cycle length
  // with an optional fall point and rise point, HOLD 1 (the drivers hold a
  // word until it is transferred) and T cycle region taken (whether the word
  // presented in that cycle is transferred with the edge ending it). Cycles
  // are absolute. An A line gives the access cycle of the transfer, whose
  // setup phase is the cycle before it. rst_n falls in cycle and rises in
  // cycle + length, at the points given in steps after the edge that starts
  // each cycle, HALF_CYCLE by default. Beats and handshake checks of one
  // region, transfers, resets and expected frames come in increasing cycle
  // order.
  function void load(string file_path);
    int            file;
    int unsigned   region;
    link_beat_t    beat;
    apb_action_t   action;
    frame_expect_t frame;

    path = file_path;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open scenario %s", path);
    line_number = 0;
    while ($fgets(
        line, file
    ) > 0) begin
      line_number++;
      split();
      if (tokens.size() == 0 || tokens[0].substr(0, 0) == "#") continue;
      case (tokens[0])
        "TEST": begin
          expect_count(2);
          test_name = tokens[1];
        end
        "SEED": begin
          expect_count(2);
          seed = decimal(1);
        end
        "RESET_CYCLES": begin
          expect_count(2);
          reset_cycles = decimal(1);
        end
        "END": begin
          expect_count(2);
          end_cycle = decimal(1);
        end
        "SIZES": begin
          expect_count(3);
          if (decimal(1) != REGIONS || decimal(2) != KEPT) begin
            fail($sformatf("does not match the testbench build, REGIONS %0d KEPT %0d", REGIONS, KEPT));
          end
        end
        "EXPECT_EMITTED", "EXPECT_DISCARDED": expect_count(2);
        "EXPECT_FRAME": begin
          expect_count(3);
          frame.close    = decimal(1);
          frame.event_id = hexadecimal(2)[15:0];
          if (frame.close < last_frame) fail("is before the previous expected frame");
          last_frame = frame.close;
          frames.push_back(frame);
        end
        "W": begin
          expect_count(5);
          region = decimal(2);
          if (region >= REGIONS) fail("names a region beyond REGIONS");
          beat.cycle = decimal(1);
          beat.data  = hexadecimal(3);
          if (tokens[4] != "0" && tokens[4] != "1") fail("has a bad tlast");
          beat.last = tokens[4] == "1";
          if (beat.cycle <= last_beat[region]) fail("is not after the region's previous word");
          last_beat[region] = beat.cycle;
          void'(beats[region].try_put(beat));
          beat_count++;
        end
        "A": begin
          if (tokens.size() < 4) fail("has too few fields");
          action.cycle   = decimal(1);
          action.address = hexadecimal(3)[15:0];
          action.data    = 32'h0;
          action.strobe  = 4'h0;
          if (tokens[2] == "W") begin
            expect_count(6);
            action.write  = 1'b1;
            action.data   = hexadecimal(4)[31:0];
            action.strobe = hexadecimal(5)[3:0];
          end else if (tokens[2] == "R") begin
            expect_count(4);
            action.write = 1'b0;
          end else begin
            fail("is neither a read nor a write");
          end
          if (action.cycle < last_apb + 2) fail("overlaps the previous transfer");
          last_apb = action.cycle;
          void'(apb_actions.try_put(action));
        end
        "R": begin
          reset_action_t reset;
          if (tokens.size() != 3) expect_count(5);
          reset.cycle  = decimal(1);
          reset.length = decimal(2);
          reset.fall   = tokens.size() == 5 ? decimal(3) : HALF_CYCLE;
          reset.rise   = tokens.size() == 5 ? decimal(4) : HALF_CYCLE;
          if (reset.length == 0) fail("has a reset of no edge");
          if (reset.fall == 0 || reset.fall >= CYCLE_TIME || reset.rise == 0 || reset.rise >= CYCLE_TIME) begin
            fail("has a reset point outside a cycle");
          end
          if (reset.cycle <= reset_end) fail("does not start after the previous reset has ended");
          reset_end = reset.cycle + reset.length;
          resets.push_back(reset);
        end
        "HOLD": begin
          expect_count(2);
          hold = decimal(1) != 0;
        end
        "T": begin
          handshake_expect_t handshake;
          expect_count(4);
          region = decimal(2);
          if (region >= REGIONS) fail("names a region beyond REGIONS");
          handshake.cycle = decimal(1);
          if (tokens[3] != "0" && tokens[3] != "1") fail("has a bad taken field");
          handshake.taken = tokens[3] == "1";
          if (handshakes[region].size() != 0 && handshake.cycle <= handshakes[region][$].cycle) begin
            fail("is not after the region's previous handshake check");
          end
          handshakes[region].push_back(handshake);
        end
        default: fail("is not understood");
      endcase
    end
    $fclose(file);
    if (end_cycle == 0) $fatal(1, "scenario %s has no END line", path);
    if (resets.size() != 0 && resets[0].cycle <= reset_cycles) begin
      $fatal(1, "scenario %s has a reset in cycle %0d, before the first reset ends", path, resets[0].cycle);
    end
  endfunction

endclass
