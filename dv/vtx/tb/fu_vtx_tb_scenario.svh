// =============================================================================
// fu_vtx_tb_scenario.svh
// Scenario file reader feeding the driver mailboxes
// =============================================================================
class fu_vtx_tb_scenario;

  string                       test_name;
  int unsigned                 seed;
  int unsigned                 reset_cycles;
  int unsigned                 end_cycle;
  int unsigned                 beat_count;
  mailbox #(link_beat_t)       beats       [TRACK_LINKS];
  mailbox #(apb_action_t)      apb_actions;
  reset_action_t               resets      [$];

  local string                 path;
  local int                    line_number;
  local string                 line;
  local string                 tokens      [$];
  local int unsigned           last_beat   [TRACK_LINKS];
  local int unsigned           last_apb;
  local int unsigned           last_reset_end;

  function new();
    test_name      = "unnamed";
    seed           = 1;
    reset_cycles   = 8;
    end_cycle      = 0;
    beat_count     = 0;
    last_apb       = 0;
    last_reset_end = 0;
    apb_actions    = new();
    foreach (beats[link]) begin
      beats[link]     = new();
      last_beat[link] = 0;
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
  // TEST name, SEED n, RESET_CYCLES n, END cycle, EXPECT_EMITTED n and
  // EXPECT_DISCARDED n (for the checker), W cycle link data last,
  // A cycle W address data strobes, A cycle R address, R cycle length
  // [fall rise]. Cycles are absolute. An A line gives the access cycle of
  // the transfer, whose setup phase is the cycle before it. An R line holds
  // rst_n low at edges cycle to cycle + length - 1. It falls fall time steps
  // after the edge that starts cycle and rises rise steps after the edge
  // that starts cycle + length, both from 1 to CLOCK_STEPS - 1 and the
  // falling clock edge when not given. Beats of one link, transfers and
  // resets come in increasing cycle order.
  function void load(string file_path);
    int          file;
    int unsigned   link;
    link_beat_t    beat;
    apb_action_t   action;
    reset_action_t reset;

    path = file_path;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open scenario %s", path);
    line_number = 0;
    while ($fgets(line, file) > 0) begin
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
        "EXPECT_EMITTED", "EXPECT_DISCARDED": expect_count(2);
        "W": begin
          expect_count(5);
          link = decimal(2);
          if (link >= TRACK_LINKS) fail("names a link beyond TRACK_LINKS");
          beat.cycle = decimal(1);
          beat.data  = hexadecimal(3);
          if (tokens[4] != "0" && tokens[4] != "1") fail("has a bad tlast");
          beat.last = tokens[4] == "1";
          if (beat.cycle <= last_beat[link]) fail("is not after the link's previous word");
          last_beat[link] = beat.cycle;
          void'(beats[link].try_put(beat));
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
          if (tokens.size() != 3) expect_count(5);
          reset.cycle  = decimal(1);
          reset.length = decimal(2);
          reset.fall   = tokens.size() == 5 ? decimal(3) : CLOCK_STEPS / 2;
          reset.rise   = tokens.size() == 5 ? decimal(4) : CLOCK_STEPS / 2;
          if (reset.length == 0) fail("has a reset of no cycles");
          if (reset.fall == 0 || reset.fall >= CLOCK_STEPS || reset.rise == 0 || reset.rise >= CLOCK_STEPS) begin
            fail("has a reset step outside the cycle");
          end
          if (reset.cycle <= last_reset_end) fail("does not start after the previous reset has ended");
          last_reset_end = reset.cycle + reset.length;
          resets.push_back(reset);
        end
        default: fail("is not understood");
      endcase
    end
    $fclose(file);
    if (end_cycle == 0) $fatal(1, "scenario %s has no END line", path);
  endfunction

endclass
