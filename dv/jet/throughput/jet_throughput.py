#!/usr/bin/env python3
# =============================================================================
# jet_throughput.py
# Back-to-back event stream, its bit-exact check and latency
# =============================================================================
#
# Usage: jet_throughput.py scenario <folder> [--events N] [--seed S] [--regions R] [--kept K]
#        jet_throughput.py model <folder>
#        jet_throughput.py check <folder> [--log name]
#        jet_throughput.py measure <folder> [--log name]
#        jet_throughput.py report <folder> [--log name] [--seconds name=value ...] [--problem text ...]
#        jet_throughput.py model-only <folder> [--events N] [--seed S] [--regions R] [--kept K]
# scenario writes <folder>/scenario.txt, one stream from one reset with a
# close every 63 cycles, and <folder>/closes.txt. The testbench runs it into
# <folder>/sim.log; model writes <folder>/model.log, the log that the model
# gives as the device, in its place. check, measure and report then work on
# either log, and model-only runs every step on the model.

import argparse
import io
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "accuracy"))
sys.path.insert(1, os.path.join(HERE, "..", "model"))
sys.path.insert(2, os.path.join(HERE, "..", "..", "model"))

import fu_jet_check  # noqa: E402
import fu_jet_model  # noqa: E402
import jet_accuracy  # noqa: E402
import jet_generator  # noqa: E402
from fu_stream_report import finish_report, latency_problems, read_check  # noqa: E402

EVENTS_TARGET  = 10000
LATENCY_TARGET = 200
DEFAULT_SEED   = 6301
TEST_NAME      = "jet_throughput_stream"

# Occupancy mix of the stream: process, pile-up mean and share of events.
# Empty events send header-only frames on every region.
MIX = (
    ("none", 0.0, 0.05),
    ("none", 20.0, 0.10),
    ("qcd", 100.0, 0.25),
    ("qcd", 300.0, 0.25),
    ("top", 200.0, 0.25),
    ("dense", 30.0, 0.10),
)


# -----------------------------------------------------------------------------
# Scenario
# -----------------------------------------------------------------------------
def stream_events(count, seed, regions):
    """count events of the mix, and the mix entry of each."""
    rng = np.random.default_rng(seed)
    tiles = jet_generator.tiling(regions)
    shares = np.array([entry[2] for entry in MIX])
    choices = rng.choice(len(MIX), size=count, p=shares / shares.sum())
    first_id = int(rng.integers(65536))
    events = []
    for index, choice in enumerate(choices.tolist()):
        process, pileup, _ = MIX[choice]
        settings = jet_generator.Settings("stream", seed, count, pileup, process)
        events.append(jet_generator.generate_event(rng, settings, (first_id + index) & 0xFFFF, tiles))
    return events, choices


def scenario(arguments):
    os.makedirs(arguments.folder, exist_ok=True)
    start = time.time()
    events, choices = stream_events(arguments.events, arguments.seed, arguments.regions)
    settings = jet_generator.Settings(TEST_NAME, arguments.seed, arguments.events, 0.0)
    text, closes = jet_generator.scenario_text(settings, events, TEST_NAME, arguments.regions, arguments.kept,
                                               interval=(jet_generator.EVENT_INTERVAL, jet_generator.EVENT_INTERVAL))
    with open(os.path.join(arguments.folder, "scenario.txt"), "w") as handle:
        handle.write(text)
    with open(os.path.join(arguments.folder, "closes.txt"), "w") as handle:
        handle.write("# REGIONS %d KEPT %d\n" % (arguments.regions, arguments.kept))
        for event, close, choice in zip(events, closes, choices.tolist()):
            words = sum(len(candidates) + 1 for _, candidates in event.frames)
            handle.write("%04x %d %s %d %d\n" % (event.event_id, close, MIX[choice][0], MIX[choice][1], words))
    words = sum(sum(len(candidates) + 1 for _, candidates in event.frames) for event in events)
    print("scenario: %d events, %d region words, closes %d to %d, %.0f s"
          % (len(events), words, closes[0], closes[-1], time.time() - start))
    return 0


def read_closes(folder):
    """Sizes and (event ID, C, process, pile-up, words) of every event."""
    sizes = None
    closes = []
    with open(os.path.join(folder, "closes.txt")) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "#":
                sizes = fu_jet_model.Sizes(int(fields[2]), int(fields[4]))
                continue
            closes.append((int(fields[0], 16), int(fields[1]), fields[2], float(fields[3]), int(fields[4])))
    return sizes, closes


# -----------------------------------------------------------------------------
# Model as the device
# -----------------------------------------------------------------------------
def model(arguments):
    sizes, _ = read_closes(arguments.folder)
    start = time.time()
    with open(os.path.join(arguments.folder, "scenario.txt")) as handle:
        text = handle.read()
    with open(os.path.join(arguments.folder, "model.log"), "w") as log:
        jet_accuracy.replay_scenario(text, sizes, log, "test=%s seed=%d" % (TEST_NAME, arguments_seed(text)))
    print("model: model.log written in %.0f s" % (time.time() - start))
    return 0


def arguments_seed(text):
    for line in text.splitlines():
        if line.startswith("SEED "):
            return int(line.split()[1])
    return 0


# -----------------------------------------------------------------------------
# Check and latency
# -----------------------------------------------------------------------------
def check(arguments):
    _, closes = read_closes(arguments.folder)
    start = time.time()
    log = os.path.join(arguments.folder, arguments.log)
    output = io.StringIO()
    saved = sys.stdout
    sys.stdout = output
    try:
        status = fu_jet_check.main([log, "--expect-emitted", str(len(closes)), "--expect-discarded", "0",
                                    "--report", os.path.join(arguments.folder, "check.out")])
    finally:
        sys.stdout = saved
    last = output.getvalue().splitlines()[-1:] or ["no check output"]
    print("check: %s in %.0f s" % (last[0].replace("check: ", ""), time.time() - start))
    return status


def measure(arguments):
    """latency.txt: ID, C, the cycle of the frame's last word, the latency and the frame's words."""
    _, closes = read_closes(arguments.folder)
    frames, problems = jet_accuracy.read_frames(os.path.join(arguments.folder, arguments.log))
    with open(os.path.join(arguments.folder, "latency.txt"), "w") as handle:
        for event_id, close, _, _, _ in closes:
            frame = frames.pop(event_id, None)
            if frame is None:
                handle.write("%04x %d missing\n" % (event_id, close))
                continue
            handle.write("%04x %d %d %d %d\n" % (event_id, close, frame[1], frame[1] - close, len(frame[0])))
        for event_id in sorted(frames):
            handle.write("problem frame of event %04x that the stream does not hold\n" % event_id)
        for problem in problems:
            handle.write("problem %s\n" % problem)
    return 0


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def read_latencies(folder, problems):
    latencies = {}
    lengths = {}
    try:
        with open(os.path.join(folder, "latency.txt")) as handle:
            for line in handle:
                fields = line.split()
                if fields[0] == "problem":
                    problems.append(" ".join(fields[1:]))
                elif fields[2] == "missing":
                    problems.append("event %s (C %s) has no complete result frame" % (fields[0], fields[1]))
                else:
                    latencies[int(fields[1])] = int(fields[3])
                    lengths[int(fields[1])] = int(fields[4])
    except OSError:
        problems.append("no latency measurement")
    return latencies, lengths


def report(arguments):
    folder = arguments.folder
    problems = list(arguments.problem)
    try:
        sizes, closes = read_closes(folder)
    except OSError:
        problems.append("no list of the events' C, the stream was not written")
        sizes, closes = None, []
    totals, verdicts = read_check(folder, problems)
    latencies, lengths = read_latencies(folder, problems)

    passed = sum(1 for _, close, _, _, _ in closes if verdicts.get(close) is True)
    values = {}
    for _, close, _, _, _ in closes:
        if close in latencies:
            values[latencies[close]] = values.get(latencies[close], 0) + 1
    measured = sum(values.values())
    spacing = sorted(set(b[1] - a[1] for a, b in zip(closes, closes[1:])))
    if len(closes) < EVENTS_TARGET:
        problems.append("%d events in the stream, the target asks for %d" % (len(closes), EVENTS_TARGET))
    if passed != len(closes):
        problems.append("%d of %d events passed the bit-exact check" % (passed, len(closes)))
    if measured != len(closes):
        problems.append("latency measured on %d of %d events" % (measured, len(closes)))
    latency_problems(values, LATENCY_TARGET, problems)
    if spacing and spacing != [jet_generator.EVENT_INTERVAL]:
        problems.append("close spacing takes the values %s" % spacing)

    mix_rows = []
    for process, pileup, _ in MIX:
        members = [entry for entry in closes if entry[2] == process and entry[3] == pileup]
        frame_words = [lengths[entry[1]] for entry in members if entry[1] in lengths]
        mix_rows.append("  %-6s pile-up %-5.0f events %-5d region words per event %6.1f  result words %s"
                        % (process, pileup, len(members), np.mean([entry[4] for entry in members]) if members else 0,
                           "%d to %d" % (min(frame_words), max(frame_words)) if frame_words else "-"))

    source = "the bit-exact model as the device (model.log)" if arguments.log == "model.log" \
        else "the RTL in the testbench (%s)" % arguments.log
    lines = ["Jet engine throughput and latency, %s" % source,
             "Target: %d generated events back to back, one close every %d cycles, every one bit-exact with the "
             "model, one latency value of at most %d cycles from the last input word to the last output word"
             % (EVENTS_TARGET, jet_generator.EVENT_INTERVAL, LATENCY_TARGET), ""]
    if sizes is not None:
        lines.append("Stream: one simulation from one reset, REGIONS %d KEPT %d, every region enabled, the "
                     "occupancy mix below:" % (sizes.regions, sizes.kept))
    lines += mix_rows
    lines.append("")
    lines.append("  events in the stream %d" % len(closes))
    lines.append("  close spacing        %s cycles" % (", ".join(str(value) for value in spacing) or "-"))
    lines.append("  events bit-exact     %d passed, %d not" % (passed, len(closes) - passed))
    if totals is not None:
        lines.append("  model check          %d passed, %d failed" % totals)
    lines.append("  events measured      %d" % measured)
    lines.append("  latency              %s" % (", ".join("%d cycles on %d events" % (value, count)
                                                          for value, count in sorted(values.items())) or "-"))
    lines.append("  distinct latencies   %d" % len(values))
    return finish_report(folder, lines, arguments.seconds, problems)


def model_only(arguments):
    seconds = []
    for name, step in (("scenario", scenario), ("model", model), ("check", check), ("measure", measure)):
        start = time.time()
        status = step(arguments)
        seconds.append("%s=%.0f" % (name, time.time() - start))
        if status and name != "check":
            arguments.problem.append("%s step failed" % name)
            break
    arguments.seconds = seconds
    return report(arguments)


def main():
    parser = argparse.ArgumentParser(description="Jet engine throughput stream")
    commands = parser.add_subparsers(dest="command", required=True)
    for name in ("scenario", "model-only"):
        command = commands.add_parser(name)
        command.add_argument("folder")
        command.add_argument("--events", type=int, default=EVENTS_TARGET)
        command.add_argument("--seed", type=int, default=DEFAULT_SEED)
        command.add_argument("--regions", type=int, default=jet_generator.REGIONS)
        command.add_argument("--kept", type=int, default=jet_generator.KEPT)
        command.set_defaults(log="model.log", seconds=[], problem=[])
    command = commands.add_parser("model")
    command.add_argument("folder")
    for name in ("check", "measure", "report"):
        command = commands.add_parser(name)
        command.add_argument("folder")
        command.add_argument("--log", default="sim.log")
        if name == "report":
            command.add_argument("--seconds", nargs="*", default=[])
            command.add_argument("--problem", action="append", default=[])
    arguments = parser.parse_args()
    handlers = {"scenario": scenario, "model": model, "check": check, "measure": measure, "report": report,
                "model-only": model_only}
    return handlers[arguments.command](arguments)


if __name__ == "__main__":
    sys.exit(main())
