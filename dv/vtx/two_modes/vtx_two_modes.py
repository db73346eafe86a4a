#!/usr/bin/env python3
# =============================================================================
# vtx_two_modes.py
# Scenario and header check of the two-mode test
# =============================================================================
#
# Usage: vtx_two_modes.py scenario <case file> <scenario file>
#        vtx_two_modes.py headers <barrel log> <endcap log> <scenario file>
# The vertex finder sends output link 0 in barrel mode to correlator A and
# link 1 in endcap mode to correlator B. Both correlators get the same object
# frames, which end before the vertex frame of their event arrives.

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

# Header flags of the correlator that a vertex frame taken in its own mode
# must not raise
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


def scenario(case, name):
    seed = int(case["seed"])
    events_count = int(case.get("events", 12))
    interval = int(case.get("interval", 80))
    settings = vtx_generator.Settings(name=name, seed=seed, events=events_count,
                                      pileup=float(case.get("pileup", 40)), window=int(case.get("window", 3)),
                                      output_mode=OUTPUT_MODES, interval=(interval, interval))
    if interval < vtx_generator.EVENT_INTERVAL:
        raise SystemExit("error: interval %d is below the event spacing" % interval)
    rng = random.Random(seed)
    events = vtx_generator.generate_sample(settings)
    config = vtx_float_model.configuration(settings)
    bank = gen_cases.default_bank()

    # Correlator programming, both in parallel, then the vertex finder
    lines = []
    writes = gen_cases.bank_writes(0, bank)
    writes += [(CORRELATOR_IRQ_ENABLE, CORRELATOR_STICKY_ALL), (CORRELATOR_CONTROL, gen_cases.CONTROL_ENABLE)]
    cycle = 12
    for address, data in writes:
        for target in MODES:
            lines.append("A %d %s W %04x %08x f" % (cycle, target, address, data))
        cycle += vtx_generator.TRANSFER
    actions, enable_cycle = vtx_generator.configuration_actions(settings, cycle + 4)
    lines += ["A %d v W %04x %08x f" % action for action in actions]

    # Vertex finder events, then the object frames of each event
    vertex_rng = vtx_generator.np.random.default_rng(seed)
    beats, closes = vtx_generator.schedule(vertex_rng, events, enable_cycle + 8, settings.interval)
    beats.sort(key=lambda beat: (beat[1], beat[0]))
    lines += ["V %d %d %016x %d" % beat for beat in beats]
    primaries = 0
    for event, close in zip(events, closes):
        _, result, _ = vtx_float_model.event_vertices(event, config)
        vertex_z0 = result.z0[0] if result.valid[0] else 0
        primaries += result.valid[0]
        frames = object_frames(rng, event.event_id, correlator_content(rng, vertex_z0), bank)
        for link, words in enumerate(frames):
            for cycle_word in place(rng, words, close + OBJECT_LAST - OBJECT_SPAN, close + OBJECT_LAST):
                for target in MODES:
                    lines.append("X %d %s %d %016x %d" % (cycle_word[0], target, link, cycle_word[1], cycle_word[2]))
    if primaries != len(events):
        raise SystemExit("error: %d of %d events have no vertex 0" % (len(events) - primaries, len(events)))

    last = closes[-1] + vtx_generator.LATENCY + CORRELATOR_LATENCY + 20
    for target in MODES:
        lines.append("A %d %s R %04x" % (last, target, CORRELATOR_EVENTS))
        lines.append("A %d %s R %04x" % (last + vtx_generator.TRANSFER, target, CORRELATOR_STICKY))
    lines.append("A %d v R %04x" % (last, 0x010))
    lines.append("A %d v R %04x" % (last + vtx_generator.TRANSFER, 0x008))
    head = ["# Generated by dv/vtx/two_modes/vtx_two_modes.py", "TEST %s" % name, "SEED %d" % seed,
            "RESET_CYCLES %d" % vtx_generator.RESET_CYCLES, "END %d" % (last + 20),
            "# EVENTS %d %s" % (len(events), " ".join("%04x" % event.event_id for event in events))]
    x_lines = sorted((line for line in lines if line.startswith("X")),
                     key=lambda line: (line.split()[2], int(line.split()[3]), int(line.split()[1])))
    a_lines = [line for line in lines if line.startswith("A")]
    a_lines.sort(key=lambda line: (line.split()[2], int(line.split()[1])))
    v_lines = [line for line in lines if line.startswith("V")]
    return "\n".join(head + a_lines + v_lines + x_lines) + "\n"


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


def check_headers(barrel_log, endcap_log, scenario_path):
    with open(scenario_path) as handle:
        planned = next(line.split()[3:] for line in handle if line.startswith("# EVENTS"))
    planned = [int(event_id, 16) for event_id in planned]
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
        for cycle, word in headers:
            flags = (word >> FLAGS_LSB) & 0x1FF
            raised = [flag for flag, bit in FLAG_BITS.items() if (flags >> bit) & 1]
            if raised:
                failures.append("%s cycle %d event %04x: header flags %s" % (name, cycle, word & 0xFFFF,
                                                                              "|".join(raised)))
        lines.append("%s: %d output headers, mode %s, no %s flag on any" % (
            name, len(headers), ",".join(str(value) for value in modes), "/".join(FLAG_BITS))
                     if not any(failure.startswith(name) for failure in failures) else
                     "%s: %d output headers, see failures" % (name, len(headers)))
    barrel, endcap = candidate_lists(barrel_log), candidate_lists(endcap_log)
    differing = sum(1 for event_id in planned if barrel.get(event_id) != endcap.get(event_id))
    lines.append("candidates differ between the modes on %d of %d events" % (differing, len(planned)))
    if differing == 0:
        failures.append("the two modes give the same candidates on every event, so the test shows nothing")
    lines += ["FAIL %s" % failure for failure in failures[:40]]
    lines.append("headers: %s" % ("pass" if not failures and planned else "FAIL"))
    sys.stdout.write("\n".join(lines) + "\n")
    return 0 if not failures and planned else 1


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
    arguments = parser.parse_args()
    if arguments.command == "scenario":
        name = os.path.splitext(os.path.basename(arguments.case))[0]
        text = scenario(read_case(arguments.case), name)
        with open(arguments.output, "w") as handle:
            handle.write(text)
        return 0
    return check_headers(arguments.barrel, arguments.endcap, arguments.scenario)


if __name__ == "__main__":
    sys.exit(main())
