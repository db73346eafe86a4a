#!/usr/bin/env python3
# =============================================================================
# fu_vtx_preview.py
# Runs a scenario through the model alone and writes its log
# =============================================================================
#
# Usage: fu_vtx_preview.py <scenario file> <log file>. The log has the
# testbench's format, with the model standing in for the design, so
# fu_vtx_check.py must pass on it. It shows what a scenario does (events
# emitted, discarded or lost) before any RTL exists.

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from fu_vtx_model import RESET_RELEASE_EDGES, Sizes, VtxModel  # noqa: E402


def read_scenario(path):
    scenario = {"words": {}, "apb": [], "resets": [], "reset_cycles": 8, "end": None, "name": "unnamed", "seed": 1}
    with open(path) as handle:
        for line in handle:
            tokens = line.split()
            if not tokens or tokens[0].startswith("#"):
                continue
            kind = tokens[0]
            if kind == "TEST":
                scenario["name"] = tokens[1]
            elif kind == "SEED":
                scenario["seed"] = int(tokens[1])
            elif kind == "RESET_CYCLES":
                scenario["reset_cycles"] = int(tokens[1])
            elif kind == "END":
                scenario["end"] = int(tokens[1])
            elif kind == "W":
                cycle, link = int(tokens[1]), int(tokens[2])
                scenario["words"].setdefault(cycle, {})[link] = (int(tokens[3], 16), int(tokens[4]))
            elif kind == "A":
                cycle = int(tokens[1])
                if tokens[2] == "W":
                    scenario["apb"].append((cycle, True, int(tokens[3], 16), int(tokens[4], 16), int(tokens[5], 16)))
                else:
                    scenario["apb"].append((cycle, False, int(tokens[3], 16), 0, 0))
            elif kind == "R":
                scenario["resets"].append((int(tokens[1]), int(tokens[2])))
    return scenario


def reset_low(scenario, cycle):
    if cycle < scenario["reset_cycles"]:
        return True
    return any(first <= cycle < first + length for first, length in scenario["resets"])


def preview(scenario, log_path, sizes=None):
    sizes = sizes or Sizes()
    model = VtxModel(sizes)
    queue = sorted(scenario["apb"])
    current = None
    irq_previous = None
    rst_previous = None
    with open(log_path, "w") as log:
        log.write("0 CONFIG TRACK_LINKS=%d LINK_TRACKS=%d OUTPUT_LINKS=%d test=%s seed=%d\n"
                  % (sizes.track_links, sizes.link_tracks, sizes.output_links, scenario["name"], scenario["seed"]))
        released_at = None
        for cycle in range(scenario["end"] + 1):
            rst_n = 0 if reset_low(scenario, cycle) else 1
            if rst_n != rst_previous:
                log.write("%d RESET %d\n" % (cycle, rst_n))
                rst_previous = rst_n
            if rst_n == 0:
                released_at = None
            elif released_at is None:
                released_at = cycle
            words = scenario["words"].get(cycle, {})
            for link in sorted(words):
                log.write("%d IN %d %016x %d\n" % (cycle, link, words[link][0], words[link][1]))
            if current is None and queue and queue[0][0] - 1 <= cycle:
                current = list(queue.pop(0)) + [cycle]
            apb = None
            ready = rst_n == 1 and released_at is not None and cycle >= released_at + RESET_RELEASE_EDGES
            if current is not None and cycle > current[5] and ready:
                apb = (current[1], current[2], current[3], current[4])
            outputs, irq, expect = model.step(cycle, rst_n, words, apb)
            if apb is not None:
                data = current[3] if current[1] else (0 if expect.error else expect.data)
                log.write("%d APB %s %04x %08x %x %d %d\n" % (cycle, "W" if current[1] else "R", current[2], data,
                                                             current[4], expect.error, current[5]))
                current = None
            for link in sorted(outputs):
                data, last, _ = outputs[link]
                log.write("%d OUT %d %016x %d\n" % (cycle, link, data, last))
            if cycle > 0 and irq != irq_previous:
                log.write("%d IRQ %d\n" % (cycle, irq))
                irq_previous = irq
        log.write("%d END\n" % scenario["end"])
    return model


def main(argv):
    if len(argv) != 3:
        print("usage: fu_vtx_preview.py <scenario file> <log file>", file=sys.stderr)
        return 2
    scenario = read_scenario(argv[1])
    if scenario["end"] is None:
        print("error: scenario has no END line", file=sys.stderr)
        return 2
    model = preview(scenario, argv[2])
    fates = {}
    for record in model.events:
        fates[record.fate] = fates.get(record.fate, 0) + 1
    print("%s: %s" % (scenario["name"], ", ".join("%d %s" % (count, fate) for fate, count in sorted(fates.items()))))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
