#!/usr/bin/env python3
# =============================================================================
# accuracy.py
# PUPPI weight accuracy against the floating-point model
# =============================================================================
#
# Usage:
#   accuracy.py model <seeds> <folder>             integer model against float model
#   accuracy.py scenarios <seeds> <folder>         one testbench scenario per sample
#   accuracy.py rtl <seeds> <folder>               simulation logs against float model
# The rtl step reads <folder>/<sample>/sim.log and <folder>/<sample>/check.out.

import argparse
import os
import re
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import float_model  # noqa: E402
import fu_model  # noqa: E402
import generator  # noqa: E402
from fu_log_check import BIT, HEX16, decode_line  # noqa: E402

TOLERANCE        = 2
LOG2_TRUNCATION_BIAS = 0.72
TARGET_FRACTION  = 0.99
EVENT_GAP        = 63
FIRST_EVENT_ID   = 0x1000

# -----------------------------------------------------------------------------
# Test configuration
# -----------------------------------------------------------------------------
# The table spans 64 * log2(sum) from 192 to 1215 (sums of 8 to 2^19). The
# steep part of f (10% to 90% of full weight, centre +- 2.2 widths) was sized
# to the 10th to 90th percentile of 64 * log2 of non-zero neutral sums, 340 to
# 1015, in a 100-event barrel pile-up draw made before the samples were fixed.
# The model report prints the percentiles of the committed samples.
LOGISTIC_FUNCTION = float_model.Logistic(centre=128, width=38)
LOGISTIC_BASE     = 192
LOGISTIC_SHIFT    = 2

MODE_SETTINGS = {
    "cluster_cut":     400,
    "muon_cut":        300,
    "quality_min":     1,
    "vertex_select":   0,
    "res_hadronic":    8,
    "res_em":          4,
    "eta_edges":       (-120, 120),
    "z0_cuts":         (12, 8, 12),
    "cone":            4761,
    "weighted_pt_min": 0,
}
GAIN_HADRONIC = 294
GAIN_EM       = 256


def signed_bits(value, width):
    return value & ((1 << width) - 1)


def bank_writes(geometry, function=LOGISTIC_FUNCTION, base=LOGISTIC_BASE, shift=LOGISTIC_SHIFT):
    """(offset, value) register and table writes of one configuration bank."""
    writes = []
    for link, register in fu_model.LINK_OFFSET_REGISTER.items():
        eta, phi = generator.GEOMETRIES[geometry][link]
        writes.append((register, signed_bits(eta, 11) | signed_bits(phi, 11) << 16))
    writes.append((fu_model.ETA_GEOMETRY, generator.ETA_CORE | generator.ETA_MARGIN << 16))
    writes.append((fu_model.PHI_GEOMETRY, generator.PHI_CORE | generator.PHI_MARGIN << 16))
    writes.append((fu_model.SLACK, 16))
    settings = MODE_SETTINGS
    for mode in range(3):
        block = fu_model.MODE_BLOCK_BASE + fu_model.MODE_BLOCK_STRIDE * mode
        writes += [
            (block + fu_model.LINK_CUT, settings["cluster_cut"] | settings["muon_cut"] << 16),
            (block + fu_model.TRACK_SELECT, settings["quality_min"] | settings["vertex_select"] << 8),
            (block + fu_model.RESOLUTION, settings["res_hadronic"] | settings["res_em"] << 16),
            (block + fu_model.ETA_BAND,
             signed_bits(settings["eta_edges"][0], 10) | signed_bits(settings["eta_edges"][1], 10) << 16),
            (block + fu_model.Z0_CUT_LOW, settings["z0_cuts"][0] | settings["z0_cuts"][1] << 16),
            (block + fu_model.Z0_CUT_HIGH, settings["z0_cuts"][2]),
            (block + fu_model.PUPPI_CONE, settings["cone"]),
            (block + fu_model.LOGISTIC_INDEX, base | shift << 16),
            (block + fu_model.WEIGHTED_PT_MIN, settings["weighted_pt_min"]),
        ]
    for entry in range(fu_model.GAIN_ENTRIES):
        writes.append((fu_model.GAIN_BASE + 4 * entry, GAIN_EM if (entry >> 3) & 1 else GAIN_HADRONIC))
    table = function.table()
    for entry in range(fu_model.LOGISTIC_ENTRIES):
        writes.append((fu_model.LOGISTIC_BASE + 4 * entry, table[entry % 256]))
    return writes


def model_config(writes):
    """EventConfig decoded by the integer model from the same writes."""
    bank = fu_model.Bank()
    for offset, value in writes:
        if offset >= fu_model.LOGISTIC_BASE:
            bank.write_table("logistic", (offset - fu_model.LOGISTIC_BASE) >> 2, value & fu_model.LOGISTIC_MASK)
        elif offset >= fu_model.GAIN_BASE:
            bank.write_table("gain", (offset - fu_model.GAIN_BASE) >> 2, value & fu_model.GAIN_MASK)
        else:
            bank.write_register(offset, value)
    return bank.config()


# -----------------------------------------------------------------------------
# Comparison of one event
# -----------------------------------------------------------------------------
def compare_event(sample, event, event_id, config, function):
    """One row per kept neutral: integer model weight beside the float weight."""
    result, call = float_model.integer_event(event_id, event["mode"], event["frames"], config)
    if call is None:
        return [], result, None
    exact = float_model.event_weights(call, function)
    rows = []
    for neutral, puppi, floating in zip(result.neutrals, result.weights, exact):
        rows.append({
            "sample": sample, "event": event["number"], "event_id": event_id, "mode": event["mode"],
            "number": neutral.number, "pt": neutral.pt, "eta": neutral.eta, "phi": neutral.phi,
            "overlap": neutral.overlap, "photon": neutral.is_em, "pairs": floating["pairs"],
            "clamped": floating["clamped"], "coincident": floating["coincident"],
            "sum": puppi.total, "float_sum": floating["sum"], "index": puppi.index,
            "float_index": floating["index"], "model_weight": puppi.weight, "float_weight": floating["weight"],
        })
    return rows, result, call


def samples_with_events(seeds_path, names=None):
    for sample in generator.read_seeds(seeds_path):
        if names and sample["name"] not in names:
            continue
        events = generator.generate_sample(sample["name"], sample["seed"], sample["mode"], sample["geometry"],
                                           sample["pileup"], sample["events"])
        yield sample, events


def event_id_of(number):
    return (FIRST_EVENT_ID + number) & 0xFFFF


# -----------------------------------------------------------------------------
# Statistics
# -----------------------------------------------------------------------------
def statistic(rows, key):
    if not rows:
        return {"count": 0, "within": 0, "fraction": None, "mean": 0.0, "rms": 0.0, "worst": 0.0}
    errors = np.array([row[key] - row["float_weight"] for row in rows], dtype=float)
    within = int(np.sum(np.abs(errors) <= TOLERANCE))
    return {"count": len(rows), "within": within, "fraction": within / len(rows), "mean": float(errors.mean()),
            "rms": float(np.sqrt(np.mean(errors ** 2))), "worst": float(np.max(np.abs(errors)))}


def format_statistic(label, stats):
    if stats["count"] == 0:
        return "%-50s %6d neutrals, none to compare" % (label, 0)
    return ("%-50s %6d neutrals %6d within 2  %7.3f %%  mean %+6.2f  rms %5.2f  worst %5.1f"
            % (label, stats["count"], stats["within"], 100 * stats["fraction"], stats["mean"], stats["rms"],
               stats["worst"]))


MISS_HEADER = ("sample                 event id     n    pt   eta   phi ovl pairs      sum     float sum "
               "index float index float w model w")


def format_miss(row, key="model_weight"):
    text = ("%-22s %5d %04x  %2d %5d %5d %5d   %d  %4d %8d %13.1f %5d %11.3f %7.2f %7d"
            % (row["sample"], row["event"], row["event_id"], row["number"], row["pt"], row["eta"], row["phi"],
               int(row["overlap"]), row["pairs"], row["sum"], row["float_sum"], row["index"], row["float_index"],
               row["float_weight"], row["model_weight"]))
    if key == "rtl_weight":
        text += " %5d" % row["rtl_weight"]
    return text


def misses(rows, key):
    return [row for row in rows if abs(row[key] - row["float_weight"]) > TOLERANCE]


def error_histogram(rows, key):
    errors = np.rint(np.array([row[key] - row["float_weight"] for row in rows], dtype=float)).astype(int)
    lines = []
    for value in range(int(errors.min()), int(errors.max()) + 1) if errors.size else []:
        count = int(np.sum(errors == value))
        if count:
            lines.append("  error %+3d: %6d" % (value, count))
    return lines


# -----------------------------------------------------------------------------
# Error attribution and sensitivity
# -----------------------------------------------------------------------------
def hybrid_statistic(calls, function, steps, table_function=None, mapping=None):
    """Statistic of the hybrid model against the float model, optionally with another base and shift."""
    rows = []
    for call in calls:
        if mapping is not None:
            call = dict(call, base=mapping[0], shift=mapping[1])
        exact = float_model.event_weights(call, function)
        hybrid = float_model.event_weights(call, function, steps, table_function)
        for floating, mixed in zip(exact, hybrid):
            rows.append({"float_weight": floating["weight"], "hybrid": mixed["weight"]})
    return statistic(rows, "hybrid")


def attribution(calls, function):
    """Statistic with one integer step at a time, all but one, and all of them."""
    variants = [("exact (self-check)", ())]
    variants += [("only " + step, (step,)) for step in float_model.STEPS]
    variants += [("all but " + step, tuple(other for other in float_model.STEPS if other != step))
                 for step in float_model.STEPS]
    variants.append(("all integer steps", tuple(float_model.STEPS)))
    return [format_statistic(label, hybrid_statistic(calls, function, steps)) for label, steps in variants]


def sensitivity(calls):
    """Same statistic for other logistic widths and shifts, and for two remedies of the index floor."""
    steps = tuple(float_model.STEPS)
    lines = []
    centre_level = LOGISTIC_BASE + LOGISTIC_FUNCTION.centre * (1 << LOGISTIC_SHIFT)
    width_levels = LOGISTIC_FUNCTION.width * (1 << LOGISTIC_SHIFT)
    for width in (16, 20, 28, 34, 38, 50, 64):
        function = float_model.Logistic(LOGISTIC_FUNCTION.centre, width)
        lines.append(format_statistic("width %d, shift %d" % (width, LOGISTIC_SHIFT),
                                      hybrid_statistic(calls, function, steps)))
    for shift in (0, 1, 3):
        width = width_levels / (1 << shift)
        base = int(max(0, centre_level - 128 * (1 << shift)))
        centre = (centre_level - base) / (1 << shift)
        function = float_model.Logistic(centre, width)
        lines.append(format_statistic("shift %d, base %d, width %g" % (shift, base, width),
                                      hybrid_statistic(calls, function, steps, mapping=(base, shift))))
    offset = ((1 << LOGISTIC_SHIFT) - 1) / (1 << (LOGISTIC_SHIFT + 1)) + LOG2_TRUNCATION_BIAS / (1 << LOGISTIC_SHIFT)
    function = LOGISTIC_FUNCTION
    shifted = float_model.Logistic(function.centre - offset, function.width)
    lines.append(format_statistic("table f(i + %.3f), software only" % offset,
                                  hybrid_statistic(calls, function, steps, table_function=shifted)))
    floored = tuple(step for step in steps if step != float_model.INDEX_NEAREST) + (float_model.INDEX_FLOOR,)
    lines.append(format_statistic("index floored, an alternative", hybrid_statistic(calls, function, floored)))
    return lines


# -----------------------------------------------------------------------------
# Pure-model run
# -----------------------------------------------------------------------------
def coverage_lines(coverage):
    lines = ["Corner cases in the samples:"]
    lines.append("  objects sent %(objects)d, through the phi wrap %(wrapped)d, in the overlap margin %(overlap)d"
                 % coverage)
    lines.append("  frames filled to capacity: %s" % ", ".join("%s %d" % item for item in coverage["full"].items()))
    lines.append("  PUPPI pairs %(pairs)d, with dR2 below 32 (clamped) %(clamped)d, with dR2 of zero %(coincident)d"
                 % coverage)
    lines.append("  events flagged: %s" % ", ".join("%s %d" % item for item in coverage["flags"].items()))
    return lines


def add_coverage(coverage, event, config, result, rows):
    for link in generator.OBJECT_LINKS:
        words = event["frames"][link]
        coverage["objects"] += len(words)
        if len(words) == generator.CAPACITY[link]:
            coverage["full"][link] += 1
        phi_offset = config.offsets[link][1]
        for word in words:
            raw_phi = fu_model.signed(word >> 26, 10)
            if not -720 <= raw_phi + phi_offset < 720:
                coverage["wrapped"] += 1
            status, thing = fu_model.check_object(link, word, config)
            if status == "ok" and thing.overlap:
                coverage["overlap"] += 1
    for name in coverage["flags"]:
        bit = fu_model.FLAG_NAMES.index(name)
        coverage["flags"][name] += (result.flags >> bit) & 1
    for row in rows:
        coverage["pairs"] += row["pairs"]
        coverage["clamped"] += row["clamped"]
        coverage["coincident"] += row["coincident"]


def new_coverage():
    return {"objects": 0, "wrapped": 0, "overlap": 0, "pairs": 0, "clamped": 0, "coincident": 0,
            "full": {link: 0 for link in generator.OBJECT_LINKS},
            "flags": {name: 0 for name in ("NO_VERTEX", "NEUTRAL_TRUNC", "CANDIDATE_TRUNC", "PUPPI_SATURATE",
                                           "RANGE", "CAPACITY")}}


def level_percentiles(rows):
    levels = np.array([64 * np.log2(row["float_sum"]) for row in rows if row["float_sum"] > 0])
    if levels.size == 0:
        return "  no neutral with a non-zero sum"
    points = (5, 10, 25, 50, 75, 90, 95)
    values = np.percentile(levels, points)
    return "  " + ", ".join("%d%% %.0f" % (point, value) for point, value in zip(points, values))


def run_model(seeds_path, folder):
    lines = ["Pure-model run: integer model (fu_model) against the float model, no simulator",
             "Every kept neutral is compared, overlap neutrals included, although only owned ones are emitted.", ""]
    all_rows = []
    calls = []
    mismatches = []
    per_sample = []
    coverage = new_coverage()
    for sample, events in samples_with_events(seeds_path):
        config = model_config(bank_writes(sample["geometry"]))
        rows = []
        for event in events:
            event_rows, result, call = compare_event(sample["name"], event, event_id_of(event["number"]), config,
                                                     LOGISTIC_FUNCTION)
            add_coverage(coverage, event, config, result, event_rows)
            if call is None:
                continue
            rows += event_rows
            calls.append(call)
            integer = float_model.event_weights(call, LOGISTIC_FUNCTION, float_model.STEPS)
            for row, check in zip(event_rows, integer):
                if int(check["weight"]) != row["model_weight"]:
                    mismatches.append((row, check["weight"]))
        per_sample.append((sample, rows))
        all_rows += rows
    lines += configuration_lines()
    lines += summary_lines(per_sample, all_rows, "model_weight")
    lines.append("")
    lines += coverage_lines(coverage)
    lines.append("")
    lines.append("64 * log2 of the non-zero float sums, percentiles (barrel_pileup_140):")
    lines.append(level_percentiles([row for row in all_rows if row["sample"] == "barrel_pileup_140"]))
    lines.append("64 * log2 of the non-zero float sums, percentiles (all samples):")
    lines.append(level_percentiles(all_rows))
    lines.append("")
    lines.append("Float model with every integer step switched on against fu_model: %d mismatches"
                 % len(mismatches))
    for row, value in mismatches[:20]:
        lines.append("  mismatch %s event %d neutral %d: fu_model %d, float model with integer steps %d"
                     % (row["sample"], row["event"], row["number"], row["model_weight"], value))
    lines.append("")
    lines.append("Error attribution over all kept neutrals (hybrid model with the named integer steps):")
    lines += attribution(calls, LOGISTIC_FUNCTION)
    lines.append("")
    lines.append("Sensitivity to the logistic table, all integer steps, all kept neutrals (study only):")
    lines += sensitivity(calls)
    lines.append("")
    lines += miss_lines(all_rows, "model_weight")
    passed = bool(all_rows) and statistic(all_rows, "model_weight")["fraction"] >= TARGET_FRACTION
    passed = passed and not mismatches
    lines.append("")
    lines.append("accuracy model: %s" % ("PASS" if passed else "FAIL"))
    write_report(folder, "model_report.txt", lines)
    return 0 if passed else 1


def configuration_lines():
    settings = MODE_SETTINGS
    return [
        "Test configuration (every mode):",
        "  f(i) = 255 / (1 + exp(-(i - %g) / %g)), LOGISTIC entry i = round(f(i))"
        % (LOGISTIC_FUNCTION.centre, LOGISTIC_FUNCTION.width),
        "  LOGISTIC_BASE %d, LOGISTIC_SHIFT %d, CONE %d, WEIGHTED_PT_MIN %d"
        % (LOGISTIC_BASE, LOGISTIC_SHIFT, settings["cone"], settings["weighted_pt_min"]),
        "  CLUSTER_CUT %d, MUON_CUT %d, QUALITY_MIN %d, Z0_CUT %s, ETA_EDGE %s, RES_HADRONIC %d, RES_EM %d"
        % (settings["cluster_cut"], settings["muon_cut"], settings["quality_min"], settings["z0_cuts"],
           settings["eta_edges"], settings["res_hadronic"], settings["res_em"]),
        "  GAIN %d hadronic, %d EM, every bin; tolerance %d/256, target %.0f %%"
        % (GAIN_HADRONIC, GAIN_EM, TOLERANCE, 100 * TARGET_FRACTION),
        "",
    ]


def summary_lines(per_sample, all_rows, key):
    lines = []
    for sample, rows in per_sample:
        label = "%s (%s, %s, PU %d)" % (sample["name"], sample["mode"], sample["geometry"], sample["pileup"])
        lines.append(format_statistic(label, statistic(rows, key)))
    lines.append("")
    for mode_name, mode in generator.MODES.items():
        rows = [row for row in all_rows if row["mode"] == mode]
        lines.append(format_statistic("mode %s" % mode_name, statistic(rows, key)))
        lines.append(format_statistic("mode %s, owned only" % mode_name,
                                      statistic([row for row in rows if not row["overlap"]], key)))
        lines.append(format_statistic("mode %s, non-zero sum only" % mode_name,
                                      statistic([row for row in rows if row["sum"] > 0], key)))
    lines.append(format_statistic("all modes", statistic(all_rows, key)))
    lines.append(format_statistic("all modes, non-zero sum only",
                                  statistic([row for row in all_rows if row["sum"] > 0], key)))
    return lines


def miss_lines(rows, key):
    found = misses(rows, key)
    lines = ["Error histogram (weight minus float weight, rounded):"]
    lines += error_histogram(rows, key)
    lines.append("")
    lines.append("Misses (|weight - float weight| > %d): %d" % (TOLERANCE, len(found)))
    if found:
        lines.append(MISS_HEADER + ("   rtl" if key == "rtl_weight" else ""))
        lines += [format_miss(row, key) for row in found]
    return lines


def write_report(folder, name, lines):
    os.makedirs(folder, exist_ok=True)
    text = "\n".join(lines) + "\n"
    with open(os.path.join(folder, name), "w") as handle:
        handle.write(text)
    sys.stdout.write(text)


# -----------------------------------------------------------------------------
# Scenarios for the top-level testbench
# -----------------------------------------------------------------------------
def scenario_lines(sample, events):
    lines = ["# Generated by dv/accuracy/accuracy.py from dv/tests/cases/accuracy_seeds.txt",
             "TEST accuracy_%s" % sample["name"], "SEED %d" % sample["seed"], "SINK NONE", "DRAIN 800",
             "CLOSES %d" % len(events)]
    base = fu_model.BANK_BASE[0]
    lines += ["CONFIG W %04x %08x f" % (base + offset, value) for offset, value in bank_writes(sample["geometry"])]
    lines.append("CONFIG W %04x %08x f" % (fu_model.IRQ_ENABLE, 0x7FF))
    lines.append("CONFIG W %04x %08x f" % (fu_model.CONTROL, 1))
    for event in events:
        event_id = event_id_of(event["number"])
        lines.append("EVENT %04x %d" % (event_id, EVENT_GAP))
        for link in fu_model.LINKS:
            header = 1 << 63 | event_id
            if link == "vertex":
                header |= event["mode"] << 16
            words = [header] + event["frames"][link]
            for position, word in enumerate(words):
                lines.append("W %s %016x %d" % (link, word, int(position == len(words) - 1)))
        lines.append("END_EVENT")
    lines.append("FINISH")
    return lines


def write_scenarios(seeds_path, folder):
    for sample, events in samples_with_events(seeds_path):
        path = os.path.join(folder, sample["name"], "scenario.txt")
        os.makedirs(os.path.dirname(path), exist_ok=True)
        with open(path, "w") as handle:
            handle.write("\n".join(scenario_lines(sample, events)) + "\n")
        print("%s %d %d" % (sample["name"], sample["seed"], len(events)))
    return 0


# -----------------------------------------------------------------------------
# RTL run: emitted neutrals from the simulation log
# -----------------------------------------------------------------------------
LOG_LINE = re.compile(r"^(\d+) (\S+)(.*)$")


def emitted_neutrals(log_path):
    """{event_id: [(neutral number, weight, pt), ...]} from the OUT lines, and problems found.

    The log is read as bytes, so a line that is not UTF-8 is a problem naming
    the line, as in the bit-exact checker.
    """
    events = {}
    problems = []
    current = None
    remaining = 0
    ended = False
    with open(log_path, "rb") as handle:
        for number, raw in enumerate(handle, 1):
            line, problem = decode_line(number, raw)
            if problem:
                problems.append(problem)
                continue
            match = LOG_LINE.match(line.rstrip("\n"))
            if not match:
                problems.append("line %d unparsed" % number)
                continue
            kind = match.group(2)
            if kind == "END":
                ended = True
                continue
            if kind != "OUT":
                continue
            fields = match.group(3).split()
            if len(fields) != 2 or not HEX16.match(fields[0]) or fields[1] not in BIT:
                problems.append("line %d unparsed" % number)
                continue
            word = int(fields[0], 16)
            if word >> 63:
                if remaining:
                    problems.append("line %d header before %d candidates of event %04x" % (number, remaining,
                                                                                             current))
                current = word & 0xFFFF
                remaining = (word >> 19) & 0x3F
                if current in events:
                    problems.append("line %d event %04x emitted twice" % (number, current))
                events[current] = []
                continue
            if current is None or remaining == 0:
                problems.append("line %d candidate outside an event" % number)
                continue
            remaining -= 1
            index = (word >> 47) & 0x3F
            if index >= 32:
                events[current].append((index - 32, (word >> 36) & 0xFF, word & 0xFFFF))
    if not ended:
        problems.append("no END line")
    return events, problems


def run_rtl(seeds_path, folder):
    lines = ["RTL run: neutrals emitted by fu_top in the top-level testbench against the float model", ""]
    lines += configuration_lines()
    lines.append("Only emitted neutrals carry a weight on the output. Overlap neutrals are never emitted, and")
    lines.append("neutrals beyond the 32 candidates of an event are truncated, so both are left out here and")
    lines.append("counted below. WEIGHTED_PT_MIN is 0, so every other kept neutral is emitted.")
    lines.append("")
    all_rows = []
    per_sample = []
    failures = []
    counts = {"kept": 0, "overlap": 0, "truncated": 0, "emitted": 0, "model_mismatch": 0}
    for sample, events in samples_with_events(seeds_path):
        sample_folder = os.path.join(folder, sample["name"])
        log_path = os.path.join(sample_folder, "sim.log")
        check_path = os.path.join(sample_folder, "check.out")
        if not os.path.isfile(log_path):
            failures.append("%s: no simulation log" % sample["name"])
            per_sample.append((sample, []))
            continue
        if os.path.isfile(check_path):
            with open(check_path, errors="replace") as handle:
                tail = [text.rstrip("\n") for text in handle if text.startswith("check:")]
            summary = tail[-1] if tail else "check: no summary line"
            if not re.match(r"check: \d+ passed, 0 failed$", summary):
                failures.append("%s: bit-exact checker reports '%s'" % (sample["name"], summary))
            lines.append("%s fu_check.py: %s" % (sample["name"], summary))
        else:
            failures.append("%s: bit-exact checker not run" % sample["name"])
        emitted, problems = emitted_neutrals(log_path)
        failures += ["%s: %s" % (sample["name"], problem) for problem in problems]
        config = model_config(bank_writes(sample["geometry"]))
        rows = []
        for event in events:
            event_id = event_id_of(event["number"])
            event_rows, result, _ = compare_event(sample["name"], event, event_id, config, LOGISTIC_FUNCTION)
            counts["kept"] += len(event_rows)
            if event_id not in emitted:
                failures.append("%s: event %d (id %04x) not emitted" % (sample["name"], event["number"], event_id))
                continue
            by_number = {row["number"]: row for row in event_rows}
            expected = set(candidate.index - 32 for candidate in result.candidates if candidate.index >= 32)
            seen = set()
            for number, weight, _ in emitted[event_id]:
                row = by_number.get(number)
                if row is None or number not in expected or number in seen:
                    failures.append("%s: event %d emits neutral %d that the model does not emit"
                                    % (sample["name"], event["number"], number))
                    continue
                seen.add(number)
                row = dict(row, rtl_weight=weight)
                if weight != row["model_weight"]:
                    counts["model_mismatch"] += 1
                rows.append(row)
            for number in sorted(expected - seen):
                failures.append("%s: event %d does not emit neutral %d" % (sample["name"], event["number"], number))
            for row in event_rows:
                if row["overlap"]:
                    counts["overlap"] += 1
                elif row["number"] not in expected:
                    counts["truncated"] += 1
        counts["emitted"] += len(rows)
        per_sample.append((sample, rows))
        all_rows += rows
    lines.append("")
    lines.append("Kept neutrals %d: emitted and compared %d, overlap (never emitted) %d, beyond 32 candidates %d"
                 % (counts["kept"], counts["emitted"], counts["overlap"], counts["truncated"]))
    lines.append("Emitted neutrals whose weight differs from the integer model: %d" % counts["model_mismatch"])
    lines.append("")
    lines += summary_lines(per_sample, all_rows, "rtl_weight")
    lines.append("")
    lines += miss_lines(all_rows, "rtl_weight")
    passed = bool(all_rows) and statistic(all_rows, "rtl_weight")["fraction"] >= TARGET_FRACTION
    if failures:
        passed = False
        lines.append("")
        lines.append("Failures:")
        lines += ["  " + failure for failure in failures[:200]]
        if len(failures) > 200:
            lines.append("  ... %d more" % (len(failures) - 200))
    lines.append("")
    lines.append("accuracy rtl: %s" % ("PASS" if passed else "FAIL"))
    write_report(folder, "rtl_report.txt", lines)
    return 0 if passed else 1


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description="PUPPI weight accuracy against the float model")
    parser.add_argument("step", choices=("model", "scenarios", "rtl"))
    parser.add_argument("seeds")
    parser.add_argument("folder")
    arguments = parser.parse_args(argv)
    if arguments.step == "model":
        return run_model(arguments.seeds, arguments.folder)
    if arguments.step == "scenarios":
        return write_scenarios(arguments.seeds, arguments.folder)
    return run_rtl(arguments.seeds, arguments.folder)


if __name__ == "__main__":
    sys.exit(main())
