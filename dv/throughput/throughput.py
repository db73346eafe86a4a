#!/usr/bin/env python3
# =============================================================================
# throughput.py
# Sustained throughput and fixed latency run
# =============================================================================
#
# Usage:
#   throughput.py scenarios <seeds> <folder> [--jobs N]   one scenario per run, prints "run seed closes"
#   throughput.py report <seeds> <folder> [--seconds step=s ...] [--problem text ...]
# Every run of the seed file is one simulation of its events back to back. The
# report step reads <folder>/<run>/events.txt, sim.log and check.out.

import argparse
import collections
import functools
import multiprocessing
import os
import random
import re
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "accuracy"))
sys.path.insert(0, os.path.join(HERE, "..", "tests"))

import gen_cases  # noqa: E402
import generator  # noqa: E402
import recipes_modes  # noqa: E402

# -----------------------------------------------------------------------------
# Targets and run size
# -----------------------------------------------------------------------------
EVENTS          = 10000
EVENT_INTERVAL  = 63
LATENCY_LIMIT   = 300
GEOMETRY        = "core"

MODE_NAMES      = {0: "barrel", 1: "endcap", 2: "forward", 3: "reserved"}
RESERVED_SHARE  = 0.015
PILEUPS         = (0, 50, 140, 200)

# Occupancy classes and their shares for modes 0 to 2
OCCUPANCY       = (("empty", 0.10), ("pileup", 0.30), ("partial", 0.30), ("full", 0.20), ("saturated", 0.10))


# -----------------------------------------------------------------------------
# Seeds
# -----------------------------------------------------------------------------
def read_seeds(path):
    """Run lines: name seed."""
    runs = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            tokens = text.split()
            if len(tokens) != 2 or not tokens[1].isdigit():
                raise ValueError("%s line %d not understood: %r" % (path, number, line.rstrip()))
            runs.append({"name": tokens[0], "seed": int(tokens[1])})
    if not runs:
        raise ValueError("%s holds no run" % path)
    return runs


# -----------------------------------------------------------------------------
# Configuration
# -----------------------------------------------------------------------------
# The suite's bank settings, with the link offsets of the generator geometry so
# that pile-up words convert to the coordinates they were drawn at.
def test_banks():
    banks = [gen_cases.default_bank(), gen_cases.default_bank()]
    for bank in banks:
        bank["offsets"] = dict(generator.GEOMETRIES[GEOMETRY])
    return banks


def configuration_lines(banks):
    lines = []
    for bank_number, bank in enumerate(banks):
        lines += ["CONFIG W %04x %08x f" % (address, data)
                  for address, data in gen_cases.bank_writes(bank_number, bank)]
    lines.append("CONFIG W %04x %08x f" % (gen_cases.ADDRESS_IRQ_ENABLE, gen_cases.STICKY_ALL))
    lines.append("CONFIG W %04x %08x f" % (gen_cases.ADDRESS_CONTROL, gen_cases.CONTROL_ENABLE))
    return lines


# -----------------------------------------------------------------------------
# Event content
# -----------------------------------------------------------------------------
def choose_occupancy(rng):
    draw = rng.random()
    for name, share in OCCUPANCY:
        if draw < share:
            return name
        draw -= share
    return OCCUPANCY[-1][0]


def empty_content(rng):
    return {"vertex": [gen_cases.random_vertex(rng)] if rng.random() < 0.7 else []}


def saturate(content):
    """Every object owned, every track good and primary, so the output list fills."""
    vertex = content["vertex"][0]
    vertex["valid"] = (1, vertex["valid"][1])
    for item in content["track"]:
        item.update(z0=vertex["z0"][0], quality=15)
    for link in ("track", "hadronic", "em"):
        for item in content[link]:
            item.update(eta=gen_cases.clamp(item["eta"], gen_cases.ETA_CORE),
                        phi=gen_cases.clamp(item["phi"], gen_cases.PHI_CORE))
    return content


def pileup_event(rng, numpy_rng, event, mode, pileup):
    """Generator frames with the suite's header words."""
    frames = generator.generate_event(numpy_rng, MODE_NAMES[mode], GEOMETRY, pileup)
    for link in gen_cases.OBJECT_LINKS:
        event.set_frame(link, [gen_cases.header_word(rng, event.event_id)] + frames[link])
    event.set_frame("vertex", [gen_cases.header_word(rng, event.event_id, mode, vertex=True)] + frames["vertex"])


def build_event(rng, numpy_rng, event, bank):
    """Fills event, returns (mode, occupancy label)."""
    if rng.random() < RESERVED_SHARE:
        mode = recipes_modes.MODE_RESERVED
        occupancy = "full" if rng.random() < 0.5 else "empty"
    else:
        mode = rng.randrange(3)
        occupancy = choose_occupancy(rng)
    if occupancy == "pileup":
        pileup = rng.choice(PILEUPS)
        pileup_event(rng, numpy_rng, event, mode, pileup)
        return mode, "pileup"
    if occupancy == "empty":
        content = empty_content(rng)
    elif mode == recipes_modes.MODE_RESERVED:
        content = recipes_modes.full_link_content(rng)
    elif occupancy == "saturated":
        content = saturate(recipes_modes.content_for_mode(rng, mode))
    else:
        content = recipes_modes.content_for_mode(rng, mode, full=occupancy == "full")
    gen_cases.encode_event(rng, event, content, bank, mode)
    return mode, occupancy


def object_counts(event):
    return tuple(max(0, len(event.words[link]) - 1) for link in gen_cases.OBJECT_LINKS)


# -----------------------------------------------------------------------------
# Scenario files
# -----------------------------------------------------------------------------
# Events are drawn in chunks with seeds of their own, so the scenario does not
# depend on how many worker processes draw them.
CHUNK = 250


def build_chunk(task):
    seed, chunk, first_id, count = task
    # gen_cases.raw_phi searches every raw value of each word, which dominates
    # the run time, and it is a pure function of its arguments.
    if not hasattr(gen_cases.raw_phi, "cache_info"):
        gen_cases.raw_phi = functools.lru_cache(maxsize=None)(gen_cases.raw_phi)
    rng = random.Random(seed * 1000 + chunk)
    numpy_rng = np.random.default_rng((seed, chunk))
    bank = test_banks()[0]
    lines = []
    manifest = []
    for number in range(count):
        event = gen_cases.Event(first_id + number, EVENT_INTERVAL)
        mode, occupancy = build_event(rng, numpy_rng, event, bank)
        lines += event.lines()
        counts = object_counts(event)
        manifest.append("%04x %d %s %s" % (event.event_id, mode, occupancy, ",".join(map(str, counts))))
    return lines, manifest


def write_scenarios(seeds_path, folder, jobs):
    for run in read_seeds(seeds_path):
        # The first ID is chosen so that the run crosses the 16-bit ID wrap.
        first_id = 0x10000 - EVENTS // 2 + random.Random(run["seed"]).randrange(256)
        tasks = [(run["seed"], chunk, first_id + chunk * CHUNK, min(CHUNK, EVENTS - chunk * CHUNK))
                 for chunk in range(-(-EVENTS // CHUNK))]
        with multiprocessing.Pool(jobs) as pool:
            chunks = pool.map(build_chunk, tasks)
        manifest = [entry for _, entries in chunks for entry in entries]
        lines = ["# Generated by dv/throughput/throughput.py from dv/tests/cases/throughput_seeds.txt",
                 "TEST throughput_%s" % run["name"], "SEED %d" % run["seed"], "SINK NONE", "DRAIN 800",
                 "CLOSES %d" % len(manifest)]
        lines += configuration_lines(test_banks())
        for event_lines, _ in chunks:
            lines += event_lines
        lines.append("FINISH")
        run_folder = os.path.join(folder, run["name"])
        os.makedirs(run_folder, exist_ok=True)
        with open(os.path.join(run_folder, "scenario.txt"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        with open(os.path.join(run_folder, "events.txt"), "w") as handle:
            handle.write("\n".join(manifest) + "\n")
        print("%s %d %d" % (run["name"], run["seed"], len(manifest)))
    return 0


# -----------------------------------------------------------------------------
# Checker output
# -----------------------------------------------------------------------------
EVENT_LINE   = re.compile(r"^event ([0-9a-f]{4}) C=(\d+) (.*?) (pass|FAIL) (.*)$")
LATENCY      = re.compile(r"^latency (\d+)$")
SUMMARY_LINE = re.compile(r"^check: (\d+) passed, (\d+) failed$")


def read_check(path, problems):
    """Per-event rows of fu_check.py, in close order, and its summary."""
    rows = []
    summary = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.rstrip("\n")
            match = EVENT_LINE.match(text)
            if match:
                event_id, close, latency_text, verdict, result = match.groups()
                latency = LATENCY.match(latency_text)
                rows.append({"id": int(event_id, 16), "close": int(close), "pass": verdict == "pass",
                             "emitted": result == "emitted" and verdict == "pass",
                             "latency": int(latency.group(1)) if latency else None, "text": text})
                if verdict == "pass" and result == "emitted" and latency is None:
                    problems.append("%s line %d: no latency on an emitted event" % (path, number))
                continue
            match = SUMMARY_LINE.match(text)
            if match:
                summary = (int(match.group(1)), int(match.group(2)))
                continue
            if text.startswith("config ") or text.startswith("    "):
                continue
            if text.startswith("FAIL "):
                problems.append("%s: checker %s" % (os.path.basename(os.path.dirname(path)), text))
                continue
            problems.append("%s line %d: unparsed: %r" % (path, number, text))
    if summary is None:
        problems.append("%s: no summary line" % path)
    return rows, summary


# -----------------------------------------------------------------------------
# Simulation log, read independently of the checker
# -----------------------------------------------------------------------------
def read_log(path, problems):
    """C of every event from its input frames, and its output end cycle and candidate count."""
    frame_id = {}
    frame_ends = collections.defaultdict(dict)
    outputs = {}
    output_id = None
    ended = False
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            tokens = line.split()
            if len(tokens) < 2 or not tokens[0].isdigit():
                problems.append("%s line %d: unparsed" % (path, number))
                continue
            cycle, kind = int(tokens[0]), tokens[1]
            if kind == "IN":
                link, word, last = tokens[2], int(tokens[3], 16), tokens[4] == "1"
                if word >> 63:
                    frame_id[link] = word & 0xFFFF
                if last and link in frame_id:
                    frame_ends[frame_id.pop(link)][link] = cycle
            elif kind == "OUT":
                word, last = int(tokens[2], 16), tokens[3] == "1"
                if word >> 63:
                    output_id = word & 0xFFFF
                    if output_id in outputs:
                        problems.append("%s: event %04x emitted twice" % (path, output_id))
                    outputs[output_id] = {"count": (word >> 19) & 0x3F, "end": None}
                if last and output_id is not None:
                    outputs[output_id]["end"] = cycle
                    output_id = None
            elif kind == "END":
                ended = True
    if not ended:
        problems.append("%s: no END line" % path)
    closes = {}
    for event_id, ends in frame_ends.items():
        if len(ends) == len(gen_cases.LINKS):
            closes[event_id] = max(ends.values())
    return closes, outputs


def read_manifest(path):
    events = []
    with open(path) as handle:
        for line in handle:
            event_id, mode, occupancy, counts = line.split()
            events.append({"id": int(event_id, 16), "mode": int(mode), "occupancy": occupancy,
                           "counts": tuple(int(value) for value in counts.split(","))})
    return events


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def value_list(counter, unit="events"):
    return ", ".join("%d (%d %s)" % (value, count, unit) for value, count in sorted(counter.items())) or "none"


def candidate_classes(counts):
    classes = collections.Counter()
    for count, events in counts.items():
        classes["0" if count == 0 else "32" if count == 32 else "1 to 31"] += events
    return ", ".join("%s %d" % (name, classes[name]) for name in ("0", "1 to 31", "32"))


def run_report(run, folder, problems):
    """Report lines of one run, problems appended."""
    name = run["name"]
    run_folder = os.path.join(folder, name)
    paths = {key: os.path.join(run_folder, key) for key in ("events.txt", "sim.log", "check.out")}
    missing = [key for key, path in paths.items() if not os.path.isfile(path)]
    if missing:
        problems.append("%s: missing %s" % (name, ", ".join(missing)))
        return ["Run %s (seed %d): not evaluated, %s missing" % (name, run["seed"], ", ".join(missing))]

    manifest = read_manifest(paths["events.txt"])
    rows, summary = read_check(paths["check.out"], problems)
    closes, outputs = read_log(paths["sim.log"], problems)
    labels = {event["id"]: (MODE_NAMES[event["mode"]], event["occupancy"]) for event in manifest}
    failed = sum(1 for row in rows if not row["pass"])
    latencies = collections.Counter()
    log_latencies = collections.Counter()
    spacings = collections.Counter()
    candidates = collections.Counter()
    by_class = collections.defaultdict(collections.Counter)

    if summary is not None and summary[1] != 0:
        problems.append("%s: checker reports %d failures" % (name, summary[1]))
    if [row["id"] for row in rows] != [event["id"] for event in manifest]:
        problems.append("%s: the checked events differ from the scenario's events in number or order" % name)
    previous = None
    for row in rows:
        if previous is not None:
            spacings[row["close"] - previous] += 1
        previous = row["close"]
        if not row["pass"]:
            problems.append("%s: %s" % (name, row["text"]))
            continue
        if not row["emitted"]:
            problems.append("%s: event %04x not emitted: %s" % (name, row["id"], row["text"]))
            continue
        latencies[row["latency"]] += 1
        by_class[labels.get(row["id"], ("unknown", "unknown"))][row["latency"]] += 1
        close = closes.get(row["id"])
        output = outputs.get(row["id"])
        if close is None or output is None or output["end"] is None:
            problems.append("%s: event %04x not found in the input or output of the log" % (name, row["id"]))
            continue
        candidates[output["count"]] += 1
        log_latencies[output["end"] - close] += 1
        if close != row["close"] or output["end"] - close != row["latency"]:
            problems.append("%s: event %04x log gives C=%d latency %d, checker C=%d latency %d"
                            % (name, row["id"], close, output["end"] - close, row["close"], row["latency"]))

    emitted = sum(latencies.values())
    modes = collections.Counter(MODE_NAMES[event["mode"]] for event in manifest)
    occupancies = collections.Counter(event["occupancy"] for event in manifest)
    at_capacity = collections.Counter()
    for event in manifest:
        for link, count in zip(gen_cases.OBJECT_LINKS, event["counts"]):
            at_capacity[link] += count >= generator.CAPACITY[link]

    lines = ["Run %s (seed %d), one simulation of %d events sent back to back:" % (name, run["seed"], len(manifest)),
             "  modes: " + ", ".join("%s %d" % (mode, modes[mode]) for mode in MODE_NAMES.values()),
             "  content: " + ", ".join("%s %d" % (occupancy, occupancies[occupancy])
                                        for occupancy, _ in OCCUPANCY),
             "  input frames at capacity: " + ", ".join("%s %d" % (link, at_capacity[link])
                                                         for link in gen_cases.OBJECT_LINKS),
             "  output candidates per event: " + candidate_classes(candidates),
             "",
             "  events checked                %d" % len(rows),
             "  events failed                 %d" % failed,
             "  events emitted and passed     %d" % emitted,
             "  checker summary               %s" % ("%d passed, %d failed" % summary if summary else "missing")]
    if latencies:
        lines.append("  latency C to last word        min %d, max %d" % (min(latencies), max(latencies)))
    else:
        lines.append("  latency C to last word        none measured")
    lines += ["  distinct latencies (checker)  %s" % value_list(latencies),
              "  distinct latencies (log)      %s" % value_list(log_latencies),
              "  close spacing                 %s" % value_list(spacings, "gaps"),
              "",
              "  Latency per mode and content:"]
    for (mode, occupancy), counter in sorted(by_class.items()):
        lines.append("    %-9s %-10s %s" % (mode, occupancy, value_list(counter)))

    if len(rows) < EVENTS:
        problems.append("%s: %d events checked, fewer than %d" % (name, len(rows), EVENTS))
    if emitted < EVENTS:
        problems.append("%s: %d events emitted and passed, fewer than %d" % (name, emitted, EVENTS))
    if failed:
        problems.append("%s: %d events failed" % (name, failed))
    if len(latencies) != 1:
        problems.append("%s: latency is not a single value: %s" % (name, value_list(latencies)))
    if latencies and max(latencies) > LATENCY_LIMIT:
        problems.append("%s: latency %d exceeds %d cycles" % (name, max(latencies), LATENCY_LIMIT))
    if set(spacings) != {EVENT_INTERVAL}:
        problems.append("%s: close spacing is not %d throughout: %s"
                        % (name, EVENT_INTERVAL, value_list(spacings, "gaps")))
    return lines


def write_report(seeds_path, folder, seconds, notes):
    problems = list(notes)
    lines = ["Sustained throughput and latency run (dv/throughput/run_throughput.sh)", "",
             "Target: one event every %d cycles, sustained over %d generated events, with zero latency variation"
             % (EVENT_INTERVAL, EVENTS),
             "and at most %d cycles from the last input word (C) to the last output word. Every event is"
             % LATENCY_LIMIT,
             "compared with the bit-exact model by dv/model/fu_check.py, and C and the last output word are",
             "also read from the simulation log directly. The sink is always ready. The banks hold the suite's",
             "settings with the link offsets of the generator's %s geometry." % GEOMETRY, ""]
    for run in read_seeds(seeds_path):
        lines += run_report(run, folder, problems)
        lines.append("")
    if seconds:
        lines.append("Run time: " + ", ".join("%s %s s" % item for item in seconds))
        lines.append("")
    if problems:
        lines.append("Problems:")
        lines += ["  " + problem for problem in problems[:100]]
        if len(problems) > 100:
            lines.append("  ... %d more" % (len(problems) - 100))
        lines.append("")
    lines.append("throughput: %s" % ("FAIL" if problems else "PASS"))
    text = "\n".join(lines) + "\n"
    with open(os.path.join(folder, "report.txt"), "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 1 if problems else 0


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description="Sustained throughput and fixed latency run")
    parser.add_argument("step", choices=("scenarios", "report"))
    parser.add_argument("seeds")
    parser.add_argument("folder")
    parser.add_argument("--jobs", type=int, default=2, help="processes that draw the events")
    parser.add_argument("--seconds", nargs="*", default=[], help="step=seconds pairs for the report")
    parser.add_argument("--problem", action="append", default=[], help="a failure found by the run script")
    arguments = parser.parse_args(argv)
    if arguments.step == "scenarios":
        return write_scenarios(arguments.seeds, arguments.folder, max(1, arguments.jobs))
    seconds = [tuple(item.split("=", 1)) for item in arguments.seconds if "=" in item]
    return write_report(arguments.seeds, arguments.folder, seconds, arguments.problem)


if __name__ == "__main__":
    sys.exit(main())
