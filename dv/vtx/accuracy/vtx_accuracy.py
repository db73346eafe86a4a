#!/usr/bin/env python3
# =============================================================================
# vtx_accuracy.py
# Vertex centroid accuracy against the float model
# =============================================================================
#
# Usage: vtx_accuracy.py scenarios|model|rtl <sample list> <folder>
# scenarios writes <folder>/<sample>/scenario.txt for the testbench, model
# compares the bit-exact model's centroids with the float model, and rtl
# compares the centroids in each sample's sim.log with the float model.

import argparse
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(1, os.path.join(HERE, "..", "..", "model"))

import vtx_float_model  # noqa: E402
import vtx_generator  # noqa: E402
from fu_log_check import BIT, HEX16, decode_line  # noqa: E402

TARGET_PERCENT = 99.0
MISS_LIST_LIMIT = 200
HARD_SCATTER_MATCH = 10.0
CHECK_PASSED = re.compile(r": check: [1-9][0-9]* passed, 0 failed$")


def signed10(value):
    value &= 0x3FF
    return value - 1024 if value & 0x200 else value


# -----------------------------------------------------------------------------
# Log of the testbench
# -----------------------------------------------------------------------------
def read_frames(path):
    """Vertex frames of output link 0 by event ID: (header, vertex word, tlast cycle).

    The log is read as bytes, so a line that is not UTF-8 is a problem naming
    the line, as in the bit-exact checker.
    """
    frames = {}
    problems = []
    header = None
    with open(path, "rb") as handle:
        for number, raw in enumerate(handle, 1):
            line, problem = decode_line(number, raw)
            if problem:
                problems.append(problem)
                continue
            tokens = line.split()
            if len(tokens) < 2 or tokens[1] != "OUT":
                continue
            if (len(tokens) != 5 or not tokens[0].isdigit() or not tokens[2].isdigit()
                    or not HEX16.match(tokens[3]) or tokens[4] not in BIT):
                problems.append("line %d: unparsed: %r" % (number, line.rstrip("\n")))
                continue
            if tokens[2] != "0":
                continue
            cycle, word, last = int(tokens[0]), int(tokens[3], 16), tokens[4] == "1"
            if word >> 63:
                header = word
                continue
            if header is None or not last:
                problems.append("cycle %d: vertex word without its header" % cycle)
                continue
            event_id = header & 0xFFFF
            if event_id in frames:
                problems.append("cycle %d: second frame of event %04x" % (cycle, event_id))
            frames[event_id] = (header, word, cycle)
            header = None
    return frames, problems


# -----------------------------------------------------------------------------
# Comparison
# -----------------------------------------------------------------------------
class Tally:
    def __init__(self, name):
        self.name = name
        self.events = 0
        self.vertices = 0
        self.within = 0
        self.largest = 0.0
        self.tracks = 0
        self.trimmed = 0
        self.pileup = 0
        self.hard_found = 0
        self.misses = []

    def add(self, event, vertex, integer_z0, reason=None):
        self.vertices += 1
        difference = None if integer_z0 is None else integer_z0 - vertex["float_z0"]
        if difference is not None:
            self.largest = max(self.largest, abs(difference))
        if reason is None and vertex_ok(integer_z0, vertex["float_z0"]):
            self.within += 1
            return
        if reason is None:
            reason = "difference %.3f" % difference
        self.misses.append("%s event %04x vertex %d position %d sum %d float %.3f model %d seen %s: %s" % (
            self.name, event.event_id, vertex["index"], vertex["position"], vertex["sum"], vertex["float_z0"],
            vertex["model_z0"], "-" if integer_z0 is None else integer_z0, reason))

    def percent(self):
        return 100.0 * self.within / self.vertices if self.vertices else 0.0

    def row(self):
        return "%-22s %6d %8d %8d %8.3f %9.3f %8.1f %7d %8.1f" % (
            self.name, self.events, self.vertices, self.within, self.percent(), self.largest,
            self.tracks / max(self.events, 1), self.trimmed, 100.0 * self.hard_found / max(self.events, 1))


def vertex_ok(integer_z0, float_z0):
    return integer_z0 is not None and vtx_float_model.within_tolerance(integer_z0, float_z0)


def rtl_vertex(frame, index):
    if frame is None:
        return None, "no output frame"
    word = frame[1]
    valid = (word >> (10 if index == 0 else 26)) & 1
    if not valid:
        return None, "vertex not valid in the output"
    return signed10(word >> (0 if index == 0 else 16)), None


def compare_sample(settings, folder, mode):
    tally = Tally(settings.name)
    events = vtx_generator.generate_sample(settings)
    config = vtx_float_model.configuration(settings)
    frames, problems = {}, []
    if mode == "rtl":
        log = os.path.join(folder, settings.name, "sim.log")
        if not os.path.isfile(log):
            return tally, ["%s: no sim.log" % settings.name]
        frames, problems = read_frames(log)
        problems = ["%s: %s" % (settings.name, problem) for problem in problems]
    for event in events:
        tally.events += 1
        tally.tracks += sum(len(link) for link in event.links)
        tally.trimmed += event.trimmed
        tally.pileup += len(event.pileup_z)
        vertices, _, _ = vtx_float_model.event_vertices(event, config)
        if vertices and abs(vertices[0]["float_z0"] - event.hard_z) <= HARD_SCATTER_MATCH:
            tally.hard_found += 1
        frame = frames.get(event.event_id)
        if mode == "rtl" and frame is not None:
            seen_valid = ((frame[1] >> 10) & 1, (frame[1] >> 26) & 1)
            for index in range(2):
                if seen_valid[index] and index >= len(vertices):
                    problems.append("%s event %04x: vertex %d valid in the output, absent in the model"
                                    % (settings.name, event.event_id, index))
        for vertex in vertices:
            if mode == "model":
                tally.add(event, vertex, vertex["model_z0"])
            else:
                integer_z0, reason = rtl_vertex(frame, vertex["index"])
                tally.add(event, vertex, integer_z0, reason)
    return tally, problems


def report(samples, folder, mode, check_lines):
    tallies = []
    problems = []
    for settings in samples:
        tally, sample_problems = compare_sample(settings, folder, mode)
        tallies.append(tally)
        problems += sample_problems
    total = Tally("all samples")
    for tally in tallies:
        for name in ("events", "vertices", "within", "tracks", "trimmed", "pileup", "hard_found"):
            setattr(total, name, getattr(total, name) + getattr(tally, name))
        total.largest = max(total.largest, tally.largest)
        total.misses += tally.misses

    source = "bit-exact model" if mode == "model" else "RTL (fu_vtx_top in the testbench)"
    lines = ["Vertex centroid accuracy: %s against the float model" % source,
             "Target: integer z0 within %.0f z0 LSB of the float centroid on at least %.1f%% of vertices"
             % (vtx_float_model.TOLERANCE_LSB, TARGET_PERCENT), ""]
    lines.append("Samples (pile-up is the Poisson mean of pile-up vertices per event):")
    for settings in samples:
        lines.append("  %-20s seed %-6d events %-4d pile-up %-5.0f W %d QUALITY_MIN %d PT_MIN %d PT_CAP %d "
                     "VERTEX_MIN_SUM %d" % (settings.name, settings.seed, settings.events, settings.pileup,
                                            settings.window, settings.quality_min, settings.pt_min,
                                            settings.pt_cap, settings.vertex_min_sum))
    lines.append("")
    lines.append("%-22s %6s %8s %8s %8s %9s %8s %7s %8s" % ("sample", "events", "vertices", "within", "percent",
                                                        "max|diff|", "tracks", "trimmed", "hard %"))
    lines += [tally.row() for tally in tallies]
    lines.append(total.row())
    lines.append("")
    lines.append("tracks is the mean per event, trimmed the softest tracks left out to keep within 18 x 48 words, "
                 "hard %% the events whose vertex 0 lies within %.0f z0 LSB of the hard scatter."
                 % HARD_SCATTER_MATCH)
    if check_lines:
        lines.append("")
        lines.append("Bit-exact check of the same runs (dv/vtx/model/fu_vtx_check.py):")
        lines += ["  " + line for line in check_lines]
    lines.append("")
    lines.append("Misses (%d):" % len(total.misses))
    lines += ["  " + miss for miss in total.misses[:MISS_LIST_LIMIT]]
    if len(total.misses) > MISS_LIST_LIMIT:
        lines.append("  ... %d more" % (len(total.misses) - MISS_LIST_LIMIT))
    if not total.misses:
        lines.append("  none")
    if problems:
        lines.append("")
        lines.append("Problems:")
        lines += ["  FAIL " + problem for problem in problems]
    # The run also needs every sample's bit-exact check to have passed
    check_failures = [line for line in check_lines if not CHECK_PASSED.search(line)]
    if check_failures:
        lines.append("")
        lines.append("Bit-exact checks that did not pass:")
        lines += ["  FAIL " + line for line in check_failures]
    checks_counted = mode != "rtl" or len(check_lines) == len(samples)
    if not checks_counted:
        lines.append("")
        lines.append("FAIL %d bit-exact check lines for %d samples" % (len(check_lines), len(samples)))
    met = (total.vertices > 0 and total.percent() >= TARGET_PERCENT and not problems and not check_failures
           and checks_counted)
    lines.append("")
    lines.append("accuracy %s: %d of %d vertices within %.0f LSB, %.3f%%, target %.1f%%: %s" % (
        mode, total.within, total.vertices, vtx_float_model.TOLERANCE_LSB, total.percent(), TARGET_PERCENT,
        "met" if met else ("nothing compared" if total.vertices == 0 else "MISSED")))
    return "\n".join(lines) + "\n", met


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Vertex centroid accuracy")
    parser.add_argument("step", choices=("scenarios", "model", "rtl"))
    parser.add_argument("samples")
    parser.add_argument("folder")
    parser.add_argument("--check", action="append", default=[], help="bit-exact check summary line")
    arguments = parser.parse_args()
    samples = vtx_generator.read_samples(arguments.samples)
    if not samples:
        print("accuracy: no samples in %s" % arguments.samples)
        return 1
    os.makedirs(arguments.folder, exist_ok=True)

    if arguments.step == "scenarios":
        for settings in samples:
            events = vtx_generator.generate_sample(settings)
            text, _ = vtx_generator.scenario_text(settings, events, settings.name,
                                                  "dv/vtx/accuracy/vtx_accuracy.py from %s" % arguments.samples)
            os.makedirs(os.path.join(arguments.folder, settings.name), exist_ok=True)
            with open(os.path.join(arguments.folder, settings.name, "scenario.txt"), "w") as handle:
                handle.write(text)
            print("%s %d %d" % (settings.name, settings.seed, len(events)))
        return 0

    text, met = report(samples, arguments.folder, arguments.step, arguments.check)
    with open(os.path.join(arguments.folder, "%s_report.txt" % arguments.step), "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
