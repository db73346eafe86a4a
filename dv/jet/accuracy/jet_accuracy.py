#!/usr/bin/env python3
# =============================================================================
# jet_accuracy.py
# Jet equivalence and sums accuracy against the float model
# =============================================================================
#
# Usage: jet_accuracy.py --model-only [--build folder]
#        jet_accuracy.py --scenarios folder
#        jet_accuracy.py --rtl folder
# --model-only replays every sample's scenario through the bit-exact model,
# which writes the log the testbench would, and compares its result frames
# with the float model. --scenarios writes <folder>/<sample>/scenario.txt for
# the testbench, and --rtl checks each <folder>/<sample>/sim.log bit for bit
# with the model and compares its frames with the float model.

import argparse
import io
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
REPOSITORY = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, HERE)
sys.path.insert(1, os.path.join(HERE, "..", "model"))
sys.path.insert(2, os.path.join(HERE, "..", "..", "model"))

import fu_jet_check  # noqa: E402
import fu_jet_model  # noqa: E402
import jet_float_model  # noqa: E402
import jet_generator  # noqa: E402
from fu_log_check import BIT, HEX16, decode_line  # noqa: E402

TARGET_PERCENT  = 99.0
SUMS_ANGLE_MIN  = 10.0
ANGLE_TOLERANCE = 1.0
MISS_LIST_LIMIT = 100
PT_LSB_GEV      = 0.25
ANGLE_LSB_DEG   = 0.25

# -----------------------------------------------------------------------------
# Samples
# -----------------------------------------------------------------------------
# Pile-up is the Poisson mean of pile-up candidates per event after the
# correlator's weighting. CONE_R2 4727 is R = 0.3 and 13131 is R = 0.5.
SAMPLES = (
    jet_generator.Settings("qcd_pu100", 4101, 600, 100.0, "qcd"),
    jet_generator.Settings("qcd_pu300", 4102, 600, 300.0, "qcd"),
    jet_generator.Settings("top_pu200", 4103, 400, 200.0, "top"),
    jet_generator.Settings("minbias_pu300", 4104, 300, 300.0, "none"),
    jet_generator.Settings("qcd_cuts_pu200", 4105, 500, 200.0, "qcd", type_mask=0x0F, candidate_pt_min=4,
                           seed_pt_min=40, cone_r2=4727, ht_jet_pt_min=160, ht_eta_max=458),
    jet_generator.Settings("top_wide_pu200", 4106, 400, 200.0, "top", seed_pt_min=8, cone_r2=13131),
)

# Events denser than real ones, which reach the examination limit. They are
# reported apart and count in no target, and a jet miss of theirs must have
# SEED_LIMIT as its cause.
STRESS_SAMPLES = (
    jet_generator.Settings("dense_pu30", 4107, 300, 30.0, "dense", cone_r2=16129),
)


def float_config(settings, kept):
    return jet_float_model.FloatConfig(kept=kept, type_mask=settings.type_mask,
                                       candidate_pt_min=settings.candidate_pt_min,
                                       seed_pt_min=settings.seed_pt_min, cone_r2=settings.cone_r2,
                                       ht_jet_pt_min=settings.ht_jet_pt_min, ht_eta_max=settings.ht_eta_max)


# -----------------------------------------------------------------------------
# Scenario replay through the model
# -----------------------------------------------------------------------------
def parse_scenario(text):
    """Resets, transfers as (access cycle, transfer) in order, words by cycle and the END cycle of a scenario."""
    resets, transfers, words = [], [], {}
    reset_cycles, end = 8, None
    for line in text.splitlines():
        tokens = line.split()
        if not tokens or tokens[0].startswith("#"):
            continue
        if tokens[0] == "RESET_CYCLES":
            reset_cycles = int(tokens[1])
        elif tokens[0] == "END":
            end = int(tokens[1])
        elif tokens[0] == "R":
            resets.append((int(tokens[1]), int(tokens[2])))
        elif tokens[0] == "A":
            write = tokens[2] == "W"
            data = int(tokens[4], 16) if write else 0
            strobes = int(tokens[5], 16) if write else 0
            transfers.append((int(tokens[1]), (write, int(tokens[3], 16), data, strobes)))
        elif tokens[0] == "W":
            words.setdefault(int(tokens[1]), {})[int(tokens[2])] = (int(tokens[3], 16), int(tokens[4]))
    transfers.sort(key=lambda entry: entry[0])
    return reset_cycles, resets, transfers, words, end


def replay_scenario(text, sizes, log, settings_text):
    """Runs a scenario through the model as the device and writes the testbench's log of it.

    Reset is low up to the middle of cycle RESET_CYCLES, so the first edge
    that samples it high ends that cycle, as in the testbench. A
    transfer is held, as the testbench's host holds it, until the block
    samples it, and the next one starts no earlier than two cycles after
    it completes.
    """
    reset_cycles, resets, transfers, words, end = parse_scenario(text)
    model = fu_jet_model.JetModel(sizes)
    log.write("0 CONFIG REGIONS=%d KEPT=%d %s\n" % (sizes.regions, sizes.kept, settings_text))
    previous_reset = None
    previous_irq = None
    completing = None
    pending = list(reversed(transfers))
    earliest = 0
    for cycle in range(end + 1):
        rst_n = int(cycle >= reset_cycles)
        for first, length in resets:
            if first <= cycle < first + length:
                rst_n = 0
        if cycle == 0 or rst_n != previous_reset:
            log.write("%d RESET %d\n" % (cycle, rst_n))
        previous_reset = rst_n
        cycle_words = words.get(cycle, {})
        apb = None
        if pending and max(pending[-1][0], earliest) <= cycle:
            apb = pending[-1][1]
        output, irq, expect = model.step(cycle, rst_n, cycle_words, apb)
        if cycle == 0:
            continue
        for link in sorted(cycle_words):
            log.write("%d IN %d %016x %d\n" % (cycle, link, cycle_words[link][0], cycle_words[link][1]))
        if completing is not None:
            log.write("%d APB %s\n" % (cycle, completing))
            completing = None
        if apb is not None and expect is not None:
            access = max(pending[-1][0], earliest)
            pending.pop()
            write, address, data, strobes = apb
            seen = data if write else (0 if expect.error else expect.data)
            completing = "%s %04x %08x %x %d %d" % ("W" if write else "R", address, seen, strobes,
                                                   expect.error, access - 1)
            earliest = cycle + 3
        if output is not None:
            log.write("%d OUT 0 %016x %d\n" % (cycle, output[0], output[1]))
        if irq != previous_irq:
            log.write("%d IRQ %d\n" % (cycle, irq))
        previous_irq = irq
    log.write("%d END\n" % end)


# -----------------------------------------------------------------------------
# Result frames of a log
# -----------------------------------------------------------------------------
def read_frames(path):
    """Result frames by event ID as (words, cycle of the last word), and the problems found."""
    frames = {}
    problems = []
    current = []
    with open(path, "rb") as handle:
        for number, raw in enumerate(handle, 1):
            line, problem = decode_line(number, raw)
            if problem:
                problems.append(problem)
                continue
            tokens = line.split()
            if len(tokens) < 2 or tokens[1] != "OUT":
                continue
            fields = tokens[2:]
            if len(fields) == 3 and fields[0] == "0":
                fields = fields[1:]
            if (len(fields) != 2 or not tokens[0].isdigit() or not HEX16.match(fields[0])
                    or fields[1] not in BIT):
                problems.append("line %d: unparsed: %r" % (number, line.rstrip("\n")))
                continue
            word = int(fields[0], 16)
            if word >> 63 and current:
                problems.append("line %d: header before the previous frame's tlast" % number)
                current = []
            current.append(word)
            if fields[1] == "1":
                event_id = current[0] & 0xFFFF
                if event_id in frames:
                    problems.append("line %d: second frame of event %04x" % (number, event_id))
                frames[event_id] = (current, int(tokens[0]))
                current = []
    return frames, problems


def decode_frame(words):
    head = words[0]
    jets = []
    for word in words[3:]:
        jets.append((word >> 47 & 0xF, word & 0xFFFF, fu_jet_model.signed(word >> 16, 12), word >> 28 & 0x7FF,
                     word >> 39 & 0xFF))
    return {
        "flags": head >> 20 & 0xFF,
        "jet_count": head >> 16 & 0xF,
        "kept": head >> 28 & 0xFF,
        "met": (words[1] & 0xFFFF) * PT_LSB_GEV,
        "met_angle": (words[1] >> 16 & 0x7FF) * ANGLE_LSB_DEG,
        "scalar_sum": words[1] >> 32 & 0xFFFF,
        "mht": (words[2] & 0xFFFF) * PT_LSB_GEV,
        "mht_angle": (words[2] >> 16 & 0x7FF) * ANGLE_LSB_DEG,
        "ht": words[2] >> 32 & 0xFFFF,
        "jets": sorted(jets),
        "length": len(words),
    }


# -----------------------------------------------------------------------------
# Comparison
# -----------------------------------------------------------------------------
class Tally:
    def __init__(self, name):
        self.name = name
        self.events = 0
        self.jets_equal = 0
        self.sums_within = 0
        self.seed_limit = 0
        self.saturate = 0
        self.kept = 0
        self.jets = 0
        self.truncated = 0
        self.met_worst = 0.0
        self.mht_worst = 0.0
        self.met_angle_worst = 0.0
        self.mht_angle_worst = 0.0
        self.jet_misses = []
        self.sums_misses = []

    def percent(self, count):
        return 100.0 * count / self.events if self.events else 0.0

    def merge(self, other):
        for name in ("events", "jets_equal", "sums_within", "seed_limit", "saturate", "kept", "jets", "truncated"):
            setattr(self, name, getattr(self, name) + getattr(other, name))
        for name in ("met_worst", "mht_worst", "met_angle_worst", "mht_angle_worst"):
            setattr(self, name, max(getattr(self, name), getattr(other, name)))
        self.jet_misses += other.jet_misses
        self.sums_misses += other.sums_misses

    def row(self):
        return "%-16s %6d %7.3f %7.3f %5d %5d %6.1f %5.2f %8.3f %8.3f %7.3f %7.3f" % (
            self.name, self.events, self.percent(self.jets_equal), self.percent(self.sums_within), self.seed_limit,
            self.saturate, self.kept / max(self.events, 1), self.jets / max(self.events, 1), self.met_worst,
            self.mht_worst, self.met_angle_worst, self.mht_angle_worst)


def float_jets(result):
    return sorted((jet["seed"], min(int(round(jet["pt"] / PT_LSB_GEV)), 65535), jet["eta_step"], jet["phi_step"],
                   jet["constituents"]) for jet in result.jets)


def jet_cause(seen, result):
    """Why the jets differ: SEED_LIMIT when the event carries it, else the first differing jet."""
    if seen["flags"] >> fu_jet_model.FLAG_SEED_LIMIT & 1:
        return "SEED_LIMIT"
    expected = float_jets(result)
    if len(seen["jets"]) != len(expected):
        return "other: %d jets, float model %d" % (len(seen["jets"]), len(expected))
    for got, want in zip(seen["jets"], expected):
        if got != want:
            return "other: jet %s, float model %s" % (got, want)
    return "other"


def sums_misses(seen, result):
    """Text of every MET or MHT quantity outside its tolerance, and the differences."""
    problems = []
    differences = {}
    for name in ("met", "mht"):
        value, reference = seen[name], getattr(result, name)
        differences[name] = abs(value - reference)
        if not jet_float_model.within(value, reference):
            problems.append("%s %.2f GeV, float %.3f GeV" % (name.upper(), value, reference))
        differences[name + "_angle"] = 0.0
        if reference >= SUMS_ANGLE_MIN:
            angle = jet_float_model.angle_difference(seen[name + "_angle"], getattr(result, name + "_angle"))
            differences[name + "_angle"] = angle
            if angle > ANGLE_TOLERANCE:
                problems.append("%s angle %.2f deg, float %.3f deg" % (name.upper(), seen[name + "_angle"],
                                                                     getattr(result, name + "_angle")))
    return problems, differences


def compare_sample(settings, sizes, frames, events):
    tally = Tally(settings.name)
    problems = []
    offsets = jet_generator.tiling(sizes.regions).offsets()
    config = float_config(settings, sizes.kept)
    for event in events:
        tally.events += 1
        tally.truncated += event.truncated
        result = jet_float_model.event_sums(event.frames, offsets, config)
        frame = frames.get(event.event_id)
        if frame is None:
            problems.append("%s event %04x: no result frame" % (settings.name, event.event_id))
            tally.jet_misses.append("%s event %04x: no result frame" % (settings.name, event.event_id))
            tally.sums_misses.append("%s event %04x: no result frame" % (settings.name, event.event_id))
            continue
        seen = decode_frame(frame[0])
        tally.kept += seen["kept"]
        tally.jets += seen["jet_count"]
        tally.seed_limit += seen["flags"] >> fu_jet_model.FLAG_SEED_LIMIT & 1
        tally.saturate += seen["flags"] >> fu_jet_model.FLAG_SATURATE & 1
        if seen["kept"] != result.kept:
            problems.append("%s event %04x: %d kept, float model keeps %d"
                            % (settings.name, event.event_id, seen["kept"], result.kept))
        head = "%s event %04x kept %d" % (settings.name, event.event_id, seen["kept"])
        jets_equal = seen["jets"] == float_jets(result) and seen["jet_count"] == len(result.jets)
        if jets_equal:
            tally.jets_equal += 1
            if seen["ht"] != min(int(round(result.ht / PT_LSB_GEV)), 65535):
                problems.append("%s: HT %d, float model %.2f GeV with the same jets" % (head, seen["ht"], result.ht))
        else:
            tally.jet_misses.append("%s jets %d float %d: %s" % (head, seen["jet_count"], len(result.jets),
                                                                 jet_cause(seen, result)))
        if seen["scalar_sum"] != min(int(round(result.scalar_sum / PT_LSB_GEV)), 65535):
            problems.append("%s: scalar sum %d, float model %.2f GeV" % (head, seen["scalar_sum"], result.scalar_sum))
        misses, differences = sums_misses(seen, result)
        tally.met_worst = max(tally.met_worst, differences["met"])
        tally.mht_worst = max(tally.mht_worst, differences["mht"])
        tally.met_angle_worst = max(tally.met_angle_worst, differences["met_angle"])
        tally.mht_angle_worst = max(tally.mht_angle_worst, differences["mht_angle"])
        if misses:
            cause = "" if jets_equal else " (jets differ: %s)" % jet_cause(seen, result)
            tally.sums_misses.append("%s: %s%s" % (head, "; ".join(misses), cause))
        else:
            tally.sums_within += 1
    return tally, problems


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def sample_scenario(settings, sizes):
    events = jet_generator.generate_sample(settings, sizes.regions)
    text, _ = jet_generator.scenario_text(settings, events, "jet_accuracy_%s" % settings.name, sizes.regions,
                                          sizes.kept)
    return events, text


def check_log(path, expected):
    """Bit-exact check of a log with the model: its summary line and whether it passed."""
    output = io.StringIO()
    saved = sys.stdout
    sys.stdout = output
    try:
        status = fu_jet_check.main([path, "--expect-emitted", str(expected), "--expect-discarded", "0"])
    finally:
        sys.stdout = saved
    lines = output.getvalue().splitlines()
    failures = [line for line in lines if line.startswith("FAIL") or " FAIL " in line]
    return status == 0, (lines[-1] if lines else "no check output"), failures[:5]


def run(mode, folder, sizes, samples):
    tallies = []
    problems = []
    check_lines = []
    for settings in samples:
        sample_folder = os.path.join(folder, settings.name)
        os.makedirs(sample_folder, exist_ok=True)
        events, text = sample_scenario(settings, sizes)
        log = os.path.join(sample_folder, "model.log" if mode == "model" else "sim.log")
        if mode == "model":
            with open(log, "w") as handle:
                replay_scenario(text, sizes, handle, "test=jet_accuracy_%s seed=%d" % (settings.name, settings.seed))
        elif not os.path.isfile(log):
            problems.append("%s: no sim.log" % settings.name)
            tallies.append(Tally(settings.name))
            continue
        passed, summary, failures = check_log(log, len(events))
        check_lines.append("%s: %s" % (settings.name, summary))
        if not passed:
            problems.append("%s: bit-exact check failed: %s" % (settings.name, "; ".join(failures) or summary))
        frames, frame_problems = read_frames(log)
        problems += ["%s: %s" % (settings.name, problem) for problem in frame_problems]
        tally, sample_problems = compare_sample(settings, sizes, frames, events)
        tallies.append(tally)
        problems += sample_problems
    return tallies, problems, check_lines


def sample_lines(samples):
    return ["  %-16s seed %d events %d pile-up %.0f process %s TYPE_MASK %02x CANDIDATE_PT_MIN %d SEED_PT_MIN %d "
            "CONE_R2 %d HT_JET_PT_MIN %d HT_ETA_MAX %d"
            % (settings.name, settings.seed, settings.events, settings.pileup, settings.process, settings.type_mask,
               settings.candidate_pt_min, settings.seed_pt_min, settings.cone_r2, settings.ht_jet_pt_min,
               settings.ht_eta_max) for settings in samples]


def table_lines(tallies, total):
    lines = ["%-16s %6s %7s %7s %5s %5s %6s %5s %8s %8s %7s %7s" % (
        "sample", "events", "jets%", "sums%", "limit", "sat", "kept", "jets", "MET|d|", "MHT|d|", "METang", "MHTang")]
    lines += [tally.row() for tally in tallies]
    lines.append(total.row())
    return lines


def miss_lines(total):
    lines = []
    for title, misses in (("Jet misses", total.jet_misses), ("Sums misses", total.sums_misses)):
        lines.append("")
        lines.append("%s (%d):" % (title, len(misses)))
        lines += ["  " + miss for miss in misses[:MISS_LIST_LIMIT]]
        if len(misses) > MISS_LIST_LIMIT:
            lines.append("  ... %d more" % (len(misses) - MISS_LIST_LIMIT))
        if not misses:
            lines.append("  none")
    return lines


def unexpected_misses(total):
    return [miss for miss in total.jet_misses if not miss.endswith(": SEED_LIMIT")]


def report(mode, sizes, tallies, stress_tallies, problems, check_lines):
    total = Tally("all samples")
    for tally in tallies:
        total.merge(tally)
    stress = Tally("all stress")
    for tally in stress_tallies:
        stress.merge(tally)
    source = "bit-exact model" if mode == "model" else "RTL (fu_jet_top in the testbench)"
    lines = ["Jet engine accuracy: %s against the float model, REGIONS %d, KEPT %d" % (source, sizes.regions,
                                                                                       sizes.kept),
             "Targets: jets equal to the iterative seeded cone on the same kept candidates in at least %.0f%% of "
             "events; MET and MHT within 1 GeV or 1%% (the larger) and their angles within %.0f degree where the "
             "float magnitude is at least %.0f GeV, on at least %.0f%% of events"
             % (TARGET_PERCENT, ANGLE_TOLERANCE, SUMS_ANGLE_MIN, TARGET_PERCENT), ""]
    lines.append("Samples (pile-up is the Poisson mean of pile-up candidates per event):")
    lines += sample_lines(SAMPLES)
    lines.append("")
    lines += table_lines(tallies, total)
    lines.append("")
    lines.append("jets%% and sums%% are the events within each target, limit and sat the events flagged SEED_LIMIT "
                 "and SATURATE, kept and jets the means per event, |d| the largest MET and MHT differences in GeV "
                 "and ang the largest angle differences in degrees where the float magnitude is at least %.0f GeV. "
                 "%d candidates were truncated by the correlator's 32-word frames in all."
                 % (SUMS_ANGLE_MIN, total.truncated))
    lines += miss_lines(total)
    if stress_tallies:
        lines.append("")
        lines.append("Stress samples, denser than real events and outside the targets, whose jet misses must all "
                     "have SEED_LIMIT as their cause:")
        lines += sample_lines(STRESS_SAMPLES)
        lines.append("")
        lines += table_lines(stress_tallies, stress)
        lines += miss_lines(stress)
    lines.append("")
    lines.append("Bit-exact check of the same logs (dv/jet/model/fu_jet_check.py):")
    lines += ["  " + line for line in check_lines] or ["  none run"]
    unexpected = unexpected_misses(total) + unexpected_misses(stress)
    problems = problems + ["jet miss with a cause other than SEED_LIMIT: %s" % miss for miss in unexpected]
    if problems:
        lines.append("")
        lines.append("Problems:")
        lines += ["  FAIL " + problem for problem in problems[:MISS_LIST_LIMIT]]
    jets_met = total.events > 0 and total.percent(total.jets_equal) >= TARGET_PERCENT
    sums_met = total.events > 0 and total.percent(total.sums_within) >= TARGET_PERCENT
    met = jets_met and sums_met and not problems
    lines.append("")
    lines.append("jet equivalence: %d of %d events, %.3f%%, target %.0f%%: %s; %d misses with a cause other than "
                 "SEED_LIMIT" % (total.jets_equal, total.events, total.percent(total.jets_equal), TARGET_PERCENT,
                                 "met" if jets_met else "MISSED", len(unexpected_misses(total))))
    lines.append("sums accuracy: %d of %d events, %.3f%%, target %.0f%%: %s" % (
        total.sums_within, total.events, total.percent(total.sums_within), TARGET_PERCENT,
        "met" if sums_met else "MISSED"))
    if stress_tallies:
        lines.append("stress samples: %d events, %d flagged SEED_LIMIT, %d jet misses, %d with another cause" % (
            stress.events, stress.seed_limit, len(stress.jet_misses), len(unexpected_misses(stress))))
    lines.append("accuracy %s: %s" % (mode, "met" if met else ("nothing compared" if not total.events else "FAILED")))
    return "\n".join(lines) + "\n", met


def main():
    parser = argparse.ArgumentParser(description="Jet engine accuracy against the float model")
    action = parser.add_mutually_exclusive_group(required=True)
    action.add_argument("--model-only", action="store_true", help="bit-exact model against the float model")
    action.add_argument("--scenarios", metavar="FOLDER", help="write the scenario of every sample")
    action.add_argument("--rtl", metavar="FOLDER", help="compare the sim.log of every sample")
    parser.add_argument("--build", default=os.path.join(REPOSITORY, "build", "jet_accuracy"),
                        help="folder of the model-only run")
    parser.add_argument("--regions", type=int, default=jet_generator.REGIONS)
    parser.add_argument("--kept", type=int, default=jet_generator.KEPT)
    arguments = parser.parse_args()
    sizes = fu_jet_model.Sizes(arguments.regions, arguments.kept)

    if arguments.scenarios:
        for settings in SAMPLES + STRESS_SAMPLES:
            events, text = sample_scenario(settings, sizes)
            folder = os.path.join(arguments.scenarios, settings.name)
            os.makedirs(folder, exist_ok=True)
            with open(os.path.join(folder, "scenario.txt"), "w") as handle:
                handle.write(text)
            print("%s %d %d" % (settings.name, settings.seed, len(events)))
        return 0

    mode = "model" if arguments.model_only else "rtl"
    folder = arguments.build if mode == "model" else arguments.rtl
    os.makedirs(folder, exist_ok=True)
    tallies, problems, check_lines = run(mode, folder, sizes, SAMPLES)
    stress_tallies, stress_problems, stress_checks = run(mode, folder, sizes, STRESS_SAMPLES)
    text, met = report(mode, sizes, tallies, stress_tallies, problems + stress_problems, check_lines + stress_checks)
    with open(os.path.join(folder, "%s_report.txt" % mode), "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
