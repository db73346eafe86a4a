// =============================================================================
// fu_tb_scenario.svh
// Scenario file reader
// =============================================================================
class fu_tb_scenario;

  string          test_name;
  int unsigned    seed;
  int unsigned    reset_cycles;
  int unsigned    drain_cycles;
  int             expected_closes;
  apb_action_t    configuration   [$];
  stall_profile_t sink_profile;
  fu_tb_event     events          [$];

  local string    path;
  local int       line_number;
  local string    line;
  local string    tokens          [$];

  function new();
    test_name       = "unnamed";
    seed            = 1;
    reset_cycles    = 8;
    drain_cycles    = 800;
    expected_closes = -1;
    sink_profile    = '{kind: STALL_NONE, default: 0};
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

  local function void fail();
    $fatal(1, "scenario %s line %0d not understood: %s", path, line_number, line);
  endfunction

  local function void expect_count(int low, int high);
    if (tokens.size() < low || tokens.size() > high) fail();
  endfunction

  local function int decimal(int index);
    int value;
    if ($sscanf(tokens[index], "%d", value) != 1) fail();
    return value;
  endfunction

  local function logic [63:0] hexadecimal(int index);
    logic [63:0] value;
    if ($sscanf(tokens[index], "%h", value) != 1) fail();
    return value;
  endfunction

  local function int link_token(int index);
    int link = link_from_name(tokens[index]);
    if (link < 0) fail();
    return link;
  endfunction

  // ---------------------------------------------------------------------------
  // Fields
  // ---------------------------------------------------------------------------
  // NONE, RANDOM percent max_length budget, or HOLD delay length
  local function stall_profile_t stall_tokens(int first);
    stall_profile_t profile = '{kind: STALL_NONE, default: 0};
    case (tokens[first])
      "NONE":  expect_count(first + 1, first + 1);
      "RANDOM": begin
        expect_count(first + 4, first + 4);
        profile.kind       = STALL_RANDOM;
        profile.percent    = decimal(first + 1);
        profile.max_length = decimal(first + 2);
        profile.budget     = decimal(first + 3);
        if (profile.max_length == 0) fail();
      end
      "HOLD": begin
        expect_count(first + 3, first + 3);
        profile.kind   = STALL_HOLD;
        profile.delay  = decimal(first + 1);
        profile.length = decimal(first + 2);
      end
      default: fail();
    endcase
    return profile;
  endfunction

  // W address data strobe, or R address [expected data]
  local function apb_action_t apb_tokens(int first);
    apb_action_t action = '{cycle: 0, write: 1'b0, address: 16'h0, data: 32'h0, strobe: 4'h0, check: 1'b0,
                            expected: 32'h0};
    if (tokens.size() < first + 2) fail();
    action.address = hexadecimal(first + 1) [15:0];
    case (tokens[first])
      "W": begin
        expect_count(first + 4, first + 4);
        action.write  = 1'b1;
        action.data   = hexadecimal(first + 2) [31:0];
        action.strobe = hexadecimal(first + 3) [3:0];
      end
      "R": begin
        expect_count(first + 2, first + 3);
        if (tokens.size() == first + 3) begin
          action.check    = 1'b1;
          action.expected = hexadecimal(first + 2) [31:0];
        end
      end
      default: fail();
    endcase
    return action;
  endfunction

  // ---------------------------------------------------------------------------
  // File reader
  // ---------------------------------------------------------------------------
  // Outside an event: TEST name, SEED n, RESET_CYCLES n, DRAIN n, CLOSES n,
  // SINK profile, CONFIG W|R ..., EVENT id_hex gap, FINISH. Inside an event:
  // W link data_hex last, QUIET n, ALIGN, CLOSE link, BURST link, FIX link
  // offset, STALL profile, APB offset W|R ..., RESET offset cycles
  // [percent], READY_LOW offset cycles, END_EVENT. Offsets count cycles from
  // the event's planned close and may be negative. A fixed link sends its
  // words in consecutive cycles ending at the close plus its offset. RESET
  // offset is the first edge that samples rst_n low, cycles the number of
  // edges that do, and percent the point of the cycle before each of those
  // edges at which rst_n changes (0, the default, is just after the rising
  // edge). READY_LOW holds out_tready low over its cycles whatever the sink
  // profile says.
  function void load(string file_path);
    int         file;
    bit         finished;
    int         link;
    fu_tb_event current;

    path = file_path;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open scenario %s", path);
    line_number = 0;
    finished    = 1'b0;
    current     = null;

    while (!finished && $fgets(
        line, file
    ) > 0) begin
      line_number++;
      split();
      if (tokens.size() == 0 || tokens[0].substr(0, 0) == "#") continue;

      if (current == null) begin
        case (tokens[0])
          "TEST": begin
            expect_count(2, 2);
            test_name = tokens[1];
          end
          "SEED": begin
            expect_count(2, 2);
            seed = decimal(1);
          end
          "RESET_CYCLES": begin
            expect_count(2, 2);
            reset_cycles = decimal(1);
          end
          "DRAIN": begin
            expect_count(2, 2);
            drain_cycles = decimal(1);
          end
          "CLOSES": begin
            expect_count(2, 2);
            expected_closes = decimal(1);
          end
          "SINK":   sink_profile = stall_tokens(1);
          "CONFIG": configuration.push_back(apb_tokens(1));
          "EVENT": begin
            expect_count(3, 3);
            current = new(32'(hexadecimal(1) [15:0]), decimal(2));
          end
          "FINISH": finished = 1'b1;
          default:  fail();
        endcase
      end else begin
        case (tokens[0])
          "W": begin
            expect_count(4, 4);
            link = link_token(1);
            if (tokens[3] != "0" && tokens[3] != "1") fail();
            current.words[link].push_back(hexadecimal(2));
            current.lasts[link].push_back(tokens[3] == "1");
          end
          "QUIET": begin
            expect_count(2, 2);
            current.quiet = decimal(1);
          end
          "ALIGN": current.calo_aligned = 1'b1;
          "CLOSE": current.closing[link_token(1)] = 1'b1;
          "BURST": current.burst[link_token(1)] = 1'b1;
          "FIX": begin
            expect_count(3, 3);
            link = link_token(1);
            current.fixed[link]     = 1'b1;
            current.fixed_end[link] = decimal(2);
          end
          "STALL": begin
            current.stall     = stall_tokens(1);
            current.has_stall = 1'b1;
          end
          "APB": begin
            current.apb_offsets.push_back(decimal(1));
            current.apb_actions.push_back(apb_tokens(2));
          end
          "RESET": begin
            expect_count(3, 4);
            if (decimal(2) < 1) fail();
            if (tokens.size() == 4 && (decimal(3) < 0 || decimal(3) > 99)) fail();
            current.reset_offsets.push_back(decimal(1));
            current.reset_lengths.push_back(decimal(2));
            current.reset_percents.push_back(tokens.size() == 4 ? decimal(3) : 0);
          end
          "READY_LOW": begin
            expect_count(3, 3);
            current.ready_low_offsets.push_back(decimal(1));
            current.ready_low_lengths.push_back(decimal(2));
          end
          "END_EVENT": begin
            events.push_back(current);
            current = null;
          end
          default: fail();
        endcase
      end
    end
    $fclose(file);
    if (!finished) $fatal(1, "scenario %s has no FINISH line outside an event", path);
  endfunction

endclass
