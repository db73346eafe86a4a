#!/usr/bin/env python3
# =============================================================================
# vtx_two_modes.py
# Scenario and header check of the two-mode test
# =============================================================================
#
# Usage: vtx_two_modes.py scenario <case file> <scenario file>
#        vtx_two_modes.py headers <barrel log> <endcap log> <scenario file>
#        vtx_two_modes.py resets <vertex log> <barrel log> <endcap log> <scenario file>
# The vertex finder sends output link 0 in barrel mode to correlator A and
# link 1 in endcap mode to correlator B. Both correlators get the same object
# frames, which end before the vertex frame of their event arrives. A case
# with a resets key also resets the vertex finder alone in mid-traffic.

import argparse
import configparser
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
REPOSITORY = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(HERE, "..", "accuracy"))
sys.path.insert(0, os.path.join(REPOSITORY, "dv", "tests"))

import gen_cases  # noqa: E402
import vtx_float_model  # noqa: E402
import vtx_generator  # noqa: E402

MODES             = {"a": 0, "b": 1}
OUTPUT_MODES      = 0 | 1 << 2 | 2 << 4
CORRELATOR_LATENCY = 296
OBJECT_LAST       = 82
OBJECT_SPAN       = 38
PRIMARY_FRACTION  = 0.7
PRIMARY_SPREAD    = 6

CORRELATOR_IRQ_ENABLE = 0x000C
CORRELATOR_CONTROL    = 0x0000
CORRELATOR_STICKY     = 0x0008
CORRELATOR_EVENTS     = 0x0010
CORRELATOR_STICKY_ALL = 0x7FF
CORRELATOR_FRAMING    = 1 << 2

# Reset kinds, as the first edge A that samples rst_n low relative to the
# cycle of the vertex word. A vertex frame whose header leaves in cycle A + 1
# is cut by the reset.
RESET_KINDS       = {"vertex": 0, "header": -1, "cut": -2}
EARLY_FIRST       = 4
EARLY_LAST        = 40
STICKY_CLEAR      = 56
STICKY_BEFORE     = 66
STICKY_AFTER      = 96
RESTART_DELAY     = 8
TRACK_DELAY       = 8

# Header flags of the correlator checked on every output header
FLAG_BITS  = {"CAPACITY": 0, "RANGE": 1, "FRAMING": 2, "MODE": 3, "DISCARD": 4, "NO_VERTEX": 5}
FLAGS_LSB  = 25
MODE_LSB   = 16


def read_case(path):
    parser = configparser.ConfigParser()
    parser.read(path)
    if "case" not in parser:
        raise SystemExit("error: %s has no [case] section" % path)
    return dict(parser["case"])


# -----------------------------------------------------------------------------
# Scenario
# -----------------------------------------------------------------------------
def correlator_content(rng, vertex_z0):
    """A few tracks, clusters and muons, the tracks near the vertex or not."""
    counts = (rng.randint(6, 20), rng.randint(4, 14), rng.randint(3, 10), rng.randint(0, 3))
    content = gen_cases.random_content(rng, counts, vertex=False)
    for track in content["track"]:
        if rng.random() < PRIMARY_FRACTION:
            track["z0"] = max(-511, min(511, vertex_z0 + rng.randint(-PRIMARY_SPREAD, PRIMARY_SPREAD)))
        else:
            track["z0"] = rng.randint(-480, 480)
    return content


def object_frames(rng, event_id, content, bank):
    frames = []
    for link in gen_cases.OBJECT_LINKS:
        offsets = bank["offsets"][link]
        words = [gen_cases.header_word(rng, event_id)]
        words += [gen_cases.object_word(link, thing, offsets) for thing in content.get(link, [])]
        frames.append(words)
    return frames


def place(rng, words, first, last):
    cycles = sorted(rng.sample(range(first, last + 1), len(words)))
    return [(cycle, word, int(index == len(words) - 1)) for index, (cycle, word) in enumerate(zip(cycles, words))]


def sample_settings(case, name, events_count):
    seed = int(case["seed"])
    interval = int(case.get("interval", 80))
    if interval < vtx_generator.EVENT_INTERVAL:
        raise SystemExit("error: interval %d is below the event spacing" % interval)
    return vtx_generator.Settings(name=name, seed=seed, events=events_count,
                                  pileup=float(case.get("pileup", 40)), window=int(case.get("window", 3)),
                                  output_mode=OUTPUT_MODES, interval=(interval, interval))


def correlator_setup():
    """Bank 0 and the enable of both correlators, and the first free cycle."""
    lines = []
    writes = gen_cases.bank_writes(0, gen_cases.default_bank())
    writes += [(CORRELATOR_IRQ_ENABLE, CORRELATOR_STICKY_ALL), (CORRELATOR_CONTROL, gen_cases.CONTROL_ENABLE)]
    cycle = 12
    for address, data in writes:
        for target in MODES:
            lines.append("A %d %s W %04x %08x f" % (cycle, target, address, data))
        cycle += vtx_generator.TRANSFER
    return lines, cycle


def event_objects(rng, event, close, config, bank, first, last):
    """Object frames of one event for both correlators, in cycles close + first to close + last."""
    _, result, _ = vtx_float_model.event_vertices(event, config)
    vertex_z0 = result.z0[0] if result.valid[0] else 0
    lines = []
    frames = object_frames(rng, event.event_id, correlator_content(rng, vertex_z0), bank)
    for link, words in enumerate(frames):
        for cycle_word in place(rng, words, close + first, close + last):
            for target in MODES:
                lines.append("X %d %s %d %016x %d" % (cycle_word[0], target, link, cycle_word[1], cycle_word[2]))
    return lines, int(result.valid[0])


def final_reads(last):
    lines = []
    for target in MODES:
        lines.append("A %d %s R %04x" % (last, target, CORRELATOR_EVENTS))
        lines.append("A %d %s R %04x" % (last + vtx_generator.TRANSFER, target, CORRELATOR_STICKY))
    lines.append("A %d v R %04x" % (last, 0x010))
    lines.append("A %d v R %04x" % (last + vtx_generator.TRANSFER, 0x008))
    return lines


def scenario_text(name, seed, events, end, lines, notes):
    head = ["# Generated by dv/vtx/two_modes/vtx_two_modes.py", "TEST %s" % name, "SEED %d" % seed,
            "RESET_CYCLES %d" % vtx_generator.RESET_CYCLES, "END %d" % end,
            "# EVENTS %d %s" % (len(events), " ".join("%04x" % event.event_id for event in events))] + notes
    x_lines = sorted((line for line in lines if line.startswith("X")),
                     key=lambda line: (line.split()[2], int(line.split()[3]), int(line.split()[1])))
    a_lines = [line for line in lines if line.startswith("A")]
    a_lines.sort(key=lambda line: (line.split()[2], int(line.split()[1])))
    v_lines = sorted((line for line in lines if line.startswith("V")),
                     key=lambda line: (int(line.split()[2]), int(line.split()[1])))
    r_lines = [line for line in lines if line.startswith("R")]
    return "\n".join(head + a_lines + v_lines + x_lines + r_lines) + "\n"


def scenario(case, name):
    if "resets" in case:
        return reset_scenario(case, name)
    settings = sample_settings(case, name, int(case.get("events", 12)))
    rng = random.Random(settings.seed)
    events = vtx_generator.generate_sample(settings)
    config = vtx_float_model.configuration(settings)
    bank = gen_cases.default_bank()

    # Correlator programming, both in parallel, then the vertex finder
    lines, cycle = correlator_setup()
    actions, enable_cycle = vtx_generator.configuration_actions(settings, cycle + 4)
    lines += ["A %d v W %04x %08x f" % action for action in actions]

    # Vertex finder events, then the object frames of each event
    vertex_rng = vtx_generator.np.random.default_rng(settings.seed)
    beats, closes = vtx_generator.schedule(vertex_rng, events, enable_cycle + TRACK_DELAY, settings.interval)
    lines += ["V %d %d %016x %d" % beat for beat in beats]
    primaries = 0
    for event, close in zip(events, closes):
        objects, primary = event_objects(rng, event, close, config, bank, OBJECT_LAST - OBJECT_SPAN, OBJECT_LAST)
        lines += objects
        primaries += primary
    if primaries != len(events):
        raise SystemExit("error: %d of %d events have no vertex 0" % (len(events) - primaries, len(events)))

    last = closes[-1] + vtx_generator.LATENCY + CORRELATOR_LATENCY + 20
    lines += final_reads(last)
    return scenario_text(name, settings.seed, events, last + 20, lines, [])


def reset_scenario(case, name):
    """Segments of events, each but the last ended by a reset of the vertex finder alone.

    The reset of a segment hits the vertex frame of its last event but one,
    and its last event, closed 'interval' cycles later, is lost in flight.
    The vertex finder is programmed again after each release. The first
    event of the next segment sends its object frames early, and the
    correlators clear STICKY before its vertex header and read it before
    and after, so FRAMING in the second read comes from the vertex link.
    """
    resets = []
    for item in case["resets"].split():
        kind, _, step = item.partition(":")
        if kind not in RESET_KINDS or not step.isdigit():
            raise SystemExit("error: reset %s is not one of %s with a time step" % (item, ", ".join(RESET_KINDS)))
        resets.append((kind, int(step)))
    segment_events = int(case.get("segment_events", 4))
    reset_length = int(case.get("reset_length", 6))
    if segment_events < 3:
        raise SystemExit("error: a segment needs three events or more")
    settings = sample_settings(case, name, segment_events * (len(resets) + 1))
    if settings.interval[0] > vtx_generator.LATENCY + min(RESET_KINDS.values()):
        raise SystemExit("error: interval %d leaves no event in flight at a reset" % settings.interval[0])
    rng = random.Random(settings.seed)
    events = vtx_generator.generate_sample(settings)
    config = vtx_float_model.configuration(settings)
    bank = gen_cases.default_bank()
    vertex_rng = vtx_generator.np.random.default_rng(settings.seed)

    lines, start = correlator_setup()
    start += 4
    emitted = []
    notes = []
    early = False
    primaries = 0
    for segment in range(len(resets) + 1):
        chosen = events[segment * segment_events:(segment + 1) * segment_events]
        actions, enable_cycle = vtx_generator.configuration_actions(settings, start)
        lines += ["A %d v W %04x %08x f" % action for action in actions]
        beats, closes = vtx_generator.schedule(vertex_rng, chosen, enable_cycle + TRACK_DELAY, settings.interval)
        lines += ["V %d %d %016x %d" % beat for beat in beats]
        for index, (event, close) in enumerate(zip(chosen, closes)):
            if index == 0 and early:
                objects, primary = event_objects(rng, event, close, config, bank, EARLY_FIRST, EARLY_LAST)
                for target in MODES:
                    lines.append("A %d %s W %04x %08x f" % (close + STICKY_CLEAR, target, CORRELATOR_STICKY,
                                                            CORRELATOR_STICKY_ALL))
                    lines.append("A %d %s R %04x" % (close + STICKY_BEFORE, target, CORRELATOR_STICKY))
                    lines.append("A %d %s R %04x" % (close + STICKY_AFTER, target, CORRELATOR_STICKY))
            else:
                objects, primary = event_objects(rng, event, close, config, bank, OBJECT_LAST - OBJECT_SPAN,
                                                 OBJECT_LAST)
            lines += objects
            primaries += primary
        if segment == len(resets):
            emitted += chosen
            break
        kind, step = resets[segment]
        hit = closes[-2]
        first = hit + vtx_generator.LATENCY + RESET_KINDS[kind]
        lines.append("R %d %d %d %d" % (first, reset_length, step, step))
        notes.append("# RESET %s %d %d %04x %04x" % (kind, first, reset_length, chosen[-2].event_id,
                                                      chosen[-1].event_id))
        emitted += chosen[:-2] if kind == "cut" else chosen[:-1]
        start = first + reset_length + RESTART_DELAY
        early = True
    if primaries != len(events):
        raise SystemExit("error: %d of %d events have no vertex 0" % (len(events) - primaries, len(events)))

    notes.append("# EMITTED %d %s" % (len(emitted), " ".join("%04x" % event.event_id for event in emitted)))
    last = closes[-1] + vtx_generator.LATENCY + CORRELATOR_LATENCY + 20
    lines += final_reads(last)
    return scenario_text(name, settings.seed, events, last + 20, lines, notes)


# -----------------------------------------------------------------------------
# Output headers of the correlators
# -----------------------------------------------------------------------------
def output_headers(path):
    headers = []
    with open(path) as handle:
        for line in handle:
            tokens = line.split()
            if len(tokens) == 4 and tokens[1] == "OUT" and int(tokens[2], 16) >> 63:
                headers.append((int(tokens[0]), int(tokens[2], 16)))
    return headers


def candidate_lists(path):
    """Candidate words of every output event by event ID."""
    events = {}
    current = None
    with open(path) as handle:
        for line in handle:
            tokens = line.split()
            if len(tokens) != 4 or tokens[1] != "OUT":
                continue
            word = int(tokens[2], 16)
            if word >> 63:
                current = events.setdefault(word & 0xFFFF, [])
            elif current is not None:
                current.append(word)
    return events


def scenario_notes(scenario_path):
    """Planned event IDs, the IDs the vertex finder emits, and the resets."""
    planned = emitted = None
    resets = []
    with open(scenario_path) as handle:
        for line in handle:
            fields = line.split()
            if fields[:2] == ["#", "EVENTS"]:
                planned = [int(event_id, 16) for event_id in fields[3:]]
            elif fields[:2] == ["#", "EMITTED"]:
                emitted = [int(event_id, 16) for event_id in fields[3:]]
            elif fields[:2] == ["#", "RESET"]:
                resets.append({"kind": fields[2], "first": int(fields[3]), "length": int(fields[4]),
                               "hit": int(fields[5], 16), "lost": int(fields[6], 16)})
    if planned is None:
        raise SystemExit("error: %s has no EVENTS line" % scenario_path)
    return planned, (planned if emitted is None else emitted), resets


def check_headers(barrel_log, endcap_log, scenario_path):
    events, planned, resets = scenario_notes(scenario_path)
    order = {event_id: index for index, event_id in enumerate(events)}
    failures = []
    lines = []
    for name, path, mode in (("barrel", barrel_log, 0), ("endcap", endcap_log, 1)):
        headers = output_headers(path)
        seen = [word & 0xFFFF for _, word in headers]
        if seen != planned:
            failures.append("%s: output event IDs %s, expected %s" % (
                name, " ".join("%04x" % value for value in seen), " ".join("%04x" % value for value in planned)))
        modes = sorted(set((word >> MODE_LSB) & 3 for _, word in headers))
        if modes != [mode]:
            failures.append("%s: output header modes %s, expected %d" % (name, modes, mode))

        # The first event after each reset of the vertex finder follows one
        # whose object frames were replaced, so it carries FRAMING.
        framing = set()
        for reset in resets:
            later = [event_id for event_id in planned if order[event_id] > order[reset["lost"]]]
            if later:
                framing.add(later[0])
        for cycle, word in headers:
            flags = (word >> FLAGS_LSB) & 0x1FF
            raised = [flag for flag, bit in FLAG_BITS.items() if (flags >> bit) & 1]
            expected = ["FRAMING"] if (word & 0xFFFF) in framing else []
            if raised != expected:
                failures.append("%s cycle %d event %04x: header flags %s, expected %s" % (
                    name, cycle, word & 0xFFFF, "|".join(raised) or "none", "|".join(expected) or "none"))
        if resets:
            text = "FRAMING on the first event after each of %d resets and no other flag" % len(resets)
        else:
            text = "no %s flag on any" % "/".join(FLAG_BITS)
        if any(failure.startswith(name) for failure in failures):
            lines.append("%s: %d output headers, see failures" % (name, len(headers)))
        else:
            lines.append("%s: %d output headers, mode %s, %s" % (
                name, len(headers), ",".join(str(value) for value in modes), text))
    barrel, endcap = candidate_lists(barrel_log), candidate_lists(endcap_log)
    differing = sum(1 for event_id in planned if barrel.get(event_id) != endcap.get(event_id))
    lines.append("candidates differ between the modes on %d of %d events" % (differing, len(planned)))
    if differing == 0:
        failures.append("the two modes give the same candidates on every event, so the test shows nothing")
    lines += ["FAIL %s" % failure for failure in failures[:40]]
    lines.append("headers: %s" % ("pass" if not failures and planned else "FAIL"))
    sys.stdout.write("\n".join(lines) + "\n")
    return 0 if not failures and planned else 1


# -----------------------------------------------------------------------------
# Resets of the vertex finder alone
# -----------------------------------------------------------------------------
def read_log(path, vertex):
    """RESET, vertex link and APB lines of a log, by kind.

    In the vertex finder's log the vertex link words are its OUT words by
    link. In a correlator's log they are its IN vertex words, and its object
    link headers and APB transfers are kept too.
    """
    log = {"reset": [], "words": {}, "headers": [], "apb": []}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) < 2 or not fields[0].isdigit():
                continue
            cycle, kind = int(fields[0]), fields[1]
            if kind == "RESET":
                log["reset"].append((cycle, int(fields[2])))
            elif vertex and kind == "OUT":
                log["words"].setdefault(int(fields[2]), {})[cycle] = (int(fields[3], 16), int(fields[4]))
            elif not vertex and kind == "IN" and fields[2] == "vertex":
                log["words"].setdefault(0, {})[cycle] = (int(fields[3], 16), int(fields[4]))
            elif not vertex and kind == "IN" and int(fields[3], 16) >> 63:
                log["headers"].append((cycle, fields[2]))
            elif not vertex and kind == "APB":
                log["apb"].append((cycle, fields[2], int(fields[3], 16), int(fields[4], 16)))
    return log


def frames(words):
    """Whole frames (header cycle, ID) and cut headers (header cycle, ID) of one link."""
    whole, cut = [], []
    open_header = None
    for cycle in sorted(words):
        data, last = words[cycle]
        if data >> 63:
            if open_header is not None:
                cut.append(open_header)
            open_header = (cycle, data & 0xFFFF)
            if last:
                whole.append(open_header)
                open_header = None
        elif open_header is not None and last:
            whole.append(open_header)
            open_header = None
    if open_header is not None:
        cut.append(open_header)
    return whole, cut


def check_resets(vertex_log, barrel_log, endcap_log, scenario_path):
    _, emitted, resets = scenario_notes(scenario_path)
    vertex = read_log(vertex_log, True)
    correlators = (("barrel", read_log(barrel_log, False)), ("endcap", read_log(endcap_log, False)))
    failures = []
    lines = []
    if not resets:
        failures.append("the scenario plans no reset of the vertex finder")

    # Reset edges and frame positions at the vertex finder's ports
    falls = [cycle for cycle, value in vertex["reset"] if value == 0 and cycle > 0]
    rises = [cycle for cycle, value in vertex["reset"] if value == 1 and cycle > 0]
    for reset in resets:
        first = reset["first"]
        release = first + reset["length"]
        if first not in falls or release not in rises:
            failures.append("reset %s: rst_n not first sampled low at edge %d and high at edge %d (low at %s, high "
                            "at %s)" % (reset["kind"], first, release, falls, rises))
        for link in range(len(MODES)):
            words = vertex["words"].get(link, {})
            header = first - RESET_KINDS[reset["kind"]] - 1
            seen_header = words.get(header)
            seen_vertex = words.get(header + 1)
            if seen_header is None or not seen_header[0] >> 63 or seen_header[0] & 0xFFFF != reset["hit"]:
                failures.append("reset %s: link %d has no header of event %04x in cycle %d" % (
                    reset["kind"], link, reset["hit"], header))
            if reset["kind"] == "cut" and seen_vertex is not None:
                failures.append("reset %s: link %d has a word in cycle %d, after the reset took effect" % (
                    reset["kind"], link, header + 1))
            if reset["kind"] != "cut" and (seen_vertex is None or seen_vertex[0] >> 63 or not seen_vertex[1]):
                failures.append("reset %s: link %d has no vertex word with tlast in cycle %d" % (
                    reset["kind"], link, header + 1))
            quiet = [cycle for cycle in words if first + 2 <= cycle <= release + 1]
            if quiet:
                failures.append("reset %s: link %d drives words in cycles %s, inside the reset" % (
                    reset["kind"], link, quiet))
        lines.append("reset %s: rst_n low from edge %d to %d, event %04x %s, event %04x lost in flight" % (
            reset["kind"], first, release - 1, reset["hit"],
            "cut after its header" if reset["kind"] == "cut" else "emitted whole", reset["lost"]))

    for index, (name, log) in enumerate(correlators):
        driven = vertex["words"].get(index, {})
        taken = log["words"].get(0, {})

        # Words taken as the vertex finder drove them
        differing = sorted(cycle for cycle in set(driven) | set(taken) if driven.get(cycle) != taken.get(cycle))
        for cycle in differing[:10]:
            failures.append("%s: vertex link cycle %d, driven %s, taken %s" % (name, cycle, driven.get(cycle),
                                                                                taken.get(cycle)))
        whole, cut = frames(taken)
        whole_ids = [event_id for _, event_id in whole]
        if whole_ids != emitted:
            failures.append("%s: whole vertex frames %s, expected %s" % (
                name, " ".join("%04x" % value for value in whole_ids), " ".join("%04x" % value for value in emitted)))
        expected_cut = [reset["hit"] for reset in resets if reset["kind"] == "cut"]
        if [event_id for _, event_id in cut] != expected_cut:
            failures.append("%s: cut vertex frames %s, expected %s" % (
                name, " ".join("%04x" % event_id for _, event_id in cut),
                " ".join("%04x" % value for value in expected_cut)))
        lines.append("%s: took %d vertex words as driven, %d whole frames, %d cut" % (
            name, len(taken) - len(differing), len(whole), len(cut)))

        # FRAMING from the first vertex header after each reset
        for reset in resets:
            after = [cycle for cycle, _ in whole if cycle > reset["first"] + reset["length"]]
            if not after:
                failures.append("%s: no vertex frame after the %s reset" % (name, reset["kind"]))
                continue
            header = after[0]
            clears = [cycle for cycle, direction, address, _ in log["apb"]
                      if direction == "W" and address == CORRELATOR_STICKY and reset["first"] < cycle < header]
            reads = [(cycle - 1, data) for cycle, direction, address, data in log["apb"]
                     if direction == "R" and address == CORRELATOR_STICKY and clears and cycle > clears[-1]]
            before = [data for sample, data in reads if sample <= header + 3]
            later = [data for sample, data in reads if sample >= header + 4]
            if not clears or not before or not later:
                failures.append("%s: no STICKY clear and reads around the vertex header in cycle %d" % (name, header))
                continue
            last_read = min(sample for sample, _ in reads if sample >= header + 4)
            objects = [cycle for cycle, _ in log["headers"] if clears[-1] - 4 <= cycle <= last_read]
            if objects:
                failures.append("%s: object link headers in cycles %s, between the STICKY clear and the reads" % (
                    name, objects))
            expected = int(reset["kind"] == "cut")
            got = (int(before[0] & CORRELATOR_FRAMING != 0), int(later[0] & CORRELATOR_FRAMING != 0))
            if got != (0, expected):
                failures.append("%s: STICKY.FRAMING %d before and %d after the vertex header in cycle %d, expected "
                                "0 and %d" % (name, got[0], got[1], header, expected))
            lines.append("%s: STICKY.FRAMING %d before and %d after the first vertex header after the %s reset" % (
                name, got[0], got[1], reset["kind"]))

        # Vertex frames after every release
        for reset in resets:
            count = sum(1 for cycle, _ in whole if cycle > reset["first"] + reset["length"])
            if count == 0:
                failures.append("%s: no whole vertex frame after the %s reset" % (name, reset["kind"]))

    lines += ["FAIL %s" % failure for failure in failures[:40]]
    lines.append("resets: %s" % ("pass" if not failures else "FAIL"))
    sys.stdout.write("\n".join(lines) + "\n")
    return 0 if not failures else 1


def main():
    parser = argparse.ArgumentParser(description="Two-mode test of the vertex finder")
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("scenario")
    command.add_argument("case")
    command.add_argument("output")
    command = commands.add_parser("headers")
    command.add_argument("barrel")
    command.add_argument("endcap")
    command.add_argument("scenario")
    command = commands.add_parser("resets")
    command.add_argument("vertex")
    command.add_argument("barrel")
    command.add_argument("endcap")
    command.add_argument("scenario")
    arguments = parser.parse_args()
    if arguments.command == "scenario":
        name = os.path.splitext(os.path.basename(arguments.case))[0]
        text = scenario(read_case(arguments.case), name)
        with open(arguments.output, "w") as handle:
            handle.write(text)
        return 0
    if arguments.command == "resets":
        return check_resets(arguments.vertex, arguments.barrel, arguments.endcap, arguments.scenario)
    return check_headers(arguments.barrel, arguments.endcap, arguments.scenario)


if __name__ == "__main__":
    sys.exit(main())
