#!/usr/bin/env python3
# =============================================================================
# vtx_throughput.py
# Back-to-back event chunks, latency and the run report
# =============================================================================
#
# Usage: vtx_throughput.py plan <events> <chunks> <seed> <folder>
#        vtx_throughput.py chunk <chunk folder>
#        vtx_throughput.py measure <chunk folder>
#        vtx_throughput.py report <folder> [--seconds name=value ...]
# plan writes one settings line per chunk, chunk writes a chunk's scenario
# with a close every 63 cycles, measure takes the latency of every event from
# the chunk's sim.log, and report sums the chunks.

import argparse
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "accuracy"))

import vtx_generator  # noqa: E402

LATENCY_TARGET = 100
EVENTS_TARGET  = 10000
PILEUP_CYCLE   = (60.0, 140.0, 200.0)
CHECK_LINE     = re.compile(r"^check: (\d+) passed, (\d+) failed$")


# -----------------------------------------------------------------------------
# Chunk settings
# -----------------------------------------------------------------------------
def chunk_settings(index, seed, events):
    return vtx_generator.Settings(
        name="chunk%03d" % index, seed=seed + index, events=events, pileup=PILEUP_CYCLE[index % len(PILEUP_CYCLE)],
        window=1 + index % 4, quality_min=index % 3, pt_min=4 * (index % 2), pt_cap=(0xFFFF, 400)[index % 2],
        vertex_min_sum=1 + 4 * (index % 5), output_mode=index % 64,
        interval=(vtx_generator.EVENT_INTERVAL, vtx_generator.EVENT_INTERVAL))


def plan(arguments):
    base, extra = divmod(arguments.events, arguments.chunks)
    os.makedirs(arguments.folder, exist_ok=True)
    with open(os.path.join(arguments.folder, "plan.txt"), "w") as handle:
        for index in range(arguments.chunks):
            count = base + (1 if index < extra else 0)
            handle.write("%d %d %d\n" % (index, arguments.seed, count))
    return 0


def read_chunk(folder):
    with open(os.path.join(folder, "chunk.txt")) as handle:
        index, seed, events = (int(field) for field in handle.read().split())
    return chunk_settings(index, seed, events)


def chunk(arguments):
    settings = read_chunk(arguments.folder)
    events = vtx_generator.generate_sample(settings)
    text, closes = vtx_generator.scenario_text(settings, events, "vtx_throughput_" + settings.name,
                                               "dv/vtx/throughput/vtx_throughput.py")
    with open(os.path.join(arguments.folder, "scenario.txt"), "w") as handle:
        handle.write(text)
    with open(os.path.join(arguments.folder, "closes.txt"), "w") as handle:
        for event, close in zip(events, closes):
            handle.write("%04x %d\n" % (event.event_id, close))
    print("%s %d %d" % (settings.name, settings.seed, len(events)))
    return 0


# -----------------------------------------------------------------------------
# Latency
# -----------------------------------------------------------------------------
def measure(arguments):
    """latency.txt: one line per event, ID, C, the tlast cycle of every output link and the latency."""
    folder = arguments.folder
    closes = []
    with open(os.path.join(folder, "closes.txt")) as handle:
        for line in handle:
            event_id, close = line.split()
            closes.append((int(event_id, 16), int(close)))
    headers = {}
    lasts = {}
    problems = []
    with open(os.path.join(folder, "sim.log")) as handle:
        for line in handle:
            if " OUT " not in line:
                continue
            tokens = line.split()
            cycle, link, word, last = int(tokens[0]), int(tokens[2]), int(tokens[3], 16), tokens[4] == "1"
            if word >> 63:
                headers[link] = word & 0xFFFF
            elif last and link in headers:
                lasts.setdefault(headers.pop(link), {})[link] = cycle
            else:
                problems.append("cycle %d link %d: vertex word without header" % (cycle, link))
    with open(os.path.join(folder, "latency.txt"), "w") as handle:
        for event_id, close in closes:
            seen = lasts.get(event_id, {})
            cycles = sorted(set(seen.values()))
            if len(seen) != vtx_generator.OUTPUT_LINKS or len(cycles) != 1:
                handle.write("%04x %d missing %s\n" % (event_id, close, " ".join(str(c) for c in cycles) or "-"))
                continue
            handle.write("%04x %d %d %d\n" % (event_id, close, cycles[0], cycles[0] - close))
        for problem in problems:
            handle.write("problem %s\n" % problem)
    return 0


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def report(arguments):
    folder = arguments.folder
    chunks = sorted(name for name in os.listdir(folder) if name.startswith("chunk")
                    and os.path.isdir(os.path.join(folder, name)))
    planned = 0
    with open(os.path.join(folder, "plan.txt")) as handle:
        for line in handle:
            planned += int(line.split()[2])
    passed = failed = measured = 0
    latencies = {}
    problems = []
    rows = []
    for name in chunks:
        path = os.path.join(folder, name)
        settings = read_chunk(path)
        check = None
        try:
            with open(os.path.join(path, "check.out")) as handle:
                for line in handle:
                    match = CHECK_LINE.match(line.strip())
                    if match:
                        check = (int(match.group(1)), int(match.group(2)))
        except OSError:
            pass
        if check is None:
            problems.append("%s: no bit-exact check result" % name)
            check = (0, settings.events)
        elif check[1]:
            problems.append("%s: %d failures in the bit-exact check, see %s/check.out" % (name, check[1], name))
        passed += check[0]
        failed += check[1]
        chunk_latencies = {}
        try:
            with open(os.path.join(path, "latency.txt")) as handle:
                for line in handle:
                    fields = line.split()
                    if fields[0] == "problem":
                        problems.append("%s: %s" % (name, " ".join(fields[1:])))
                    elif fields[2] == "missing":
                        problems.append("%s: event %s (C %s) has no complete frame on every output link"
                                        % (name, fields[0], fields[1]))
                    else:
                        value = int(fields[3])
                        chunk_latencies[value] = chunk_latencies.get(value, 0) + 1
                        measured += 1
        except OSError:
            problems.append("%s: no latency measurement" % name)
        for value, count in chunk_latencies.items():
            latencies[value] = latencies.get(value, 0) + count
        rows.append("  %-9s seed %-6d events %-4d pile-up %-4.0f W %d  check %4d passed %3d failed  latency %s" % (
            name, settings.seed, settings.events, settings.pileup, settings.window, check[0], check[1],
            ",".join(str(value) for value in sorted(chunk_latencies)) or "-"))

    if planned < EVENTS_TARGET:
        problems.append("%d events planned, the target asks for %d" % (planned, EVENTS_TARGET))
    if passed != planned:
        problems.append("%d of %d planned events passed the bit-exact check" % (passed, planned))
    if measured != planned:
        problems.append("latency measured on %d of %d planned events" % (measured, planned))
    if len(latencies) != 1:
        problems.append("latency takes %d values" % len(latencies))
    elif max(latencies) > LATENCY_TARGET:
        problems.append("latency %d exceeds %d cycles" % (max(latencies), LATENCY_TARGET))

    lines = ["Vertex finder throughput and latency",
             "Target: %d generated events back to back, one close every %d cycles, every one bit-exact with the "
             "model, one latency value of at most %d cycles from the last input word to the last output word"
             % (EVENTS_TARGET, vtx_generator.EVENT_INTERVAL, LATENCY_TARGET), "",
             "Chunks (each one simulation from reset, events back to back):"]
    lines += rows
    lines.append("")
    lines.append("  events planned      %d" % planned)
    lines.append("  events bit-exact    %d passed, %d failed" % (passed, failed))
    lines.append("  events measured     %d" % measured)
    lines.append("  latency             %s" % ", ".join("%d cycles on %d events" % (value, count)
                                                       for value, count in sorted(latencies.items())))
    lines.append("  distinct latencies  %d" % len(latencies))
    lines.append("  close spacing       %d cycles" % vtx_generator.EVENT_INTERVAL)
    if arguments.seconds:
        lines.append("")
        lines.append("Run time in seconds:")
        lines += ["  %s" % item.replace("=", " ") for item in arguments.seconds]
    if problems:
        lines.append("")
        lines += ["FAIL %s" % problem for problem in problems[:100]]
        if len(problems) > 100:
            lines.append("FAIL ... %d more" % (len(problems) - 100))
    lines.append("")
    lines.append("throughput: %s" % ("target met" if not problems else "FAILED"))
    text = "\n".join(lines) + "\n"
    with open(os.path.join(folder, "report.txt"), "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 0 if not problems else 1


def main():
    parser = argparse.ArgumentParser(description="Vertex finder throughput run")
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("plan")
    command.add_argument("events", type=int)
    command.add_argument("chunks", type=int)
    command.add_argument("seed", type=int)
    command.add_argument("folder")
    for name in ("chunk", "measure"):
        command = commands.add_parser(name)
        command.add_argument("folder")
    command = commands.add_parser("report")
    command.add_argument("folder")
    command.add_argument("--seconds", nargs="*", default=[])
    arguments = parser.parse_args()
    return {"plan": plan, "chunk": chunk, "measure": measure, "report": report}[arguments.command](arguments)


if __name__ == "__main__":
    sys.exit(main())
