#!/usr/bin/env python3
# =============================================================================
# draw_jet_mutants.py
# Draw of one-line jet engine faults for its mutant table
# =============================================================================
#
# Usage: draw_jet_mutants.py [--seed S] [--count N] [--output FILE] [--candidates FILE]
#        draw_jet_mutants.py --add --seed S [--count N] [--class control|data] [--unit UNIT]
#        draw_jet_mutants.py --check
# Runs dv/mutants/draw_mutants.py with the jet engine's file set, units,
# table and test rules. Classes, operators, the shuf draw and the options are
# those of that script, and --unit limits an added draw to one unit's files.

import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))

import draw_mutants  # noqa: E402

# -----------------------------------------------------------------------------
# File set, units and table
# -----------------------------------------------------------------------------
# The trig table is generated and fu_jet_top.v holds only wiring. The shared
# RAM and reset wrappers are drawn by the correlator's table. The cone test is
# shared by fu_jet_seed and fu_jet_cluster and counts as a unit of its own.
draw_mutants.FILE_PATTERN = "fu_jet_*.v"
draw_mutants.UNIT_PREFIX = "fu_jet_"
draw_mutants.EXCLUDED_FILES = ("fu_jet_trig_table.v", "fu_jet_top.v")
draw_mutants.EXCLUDED_PREFIXES = ()
draw_mutants.UNITS = ("in", "store", "seed", "cone", "cluster", "sums", "out", "csr")
# Every line of fu_jet_store is control logic. With at least one row per unit
# the draw of the seed stopped at 29 rows, because the control half was full
# before fu_jet_store had a row, so no unit has a minimum here.
draw_mutants.UNIT_MINIMUM = 0
draw_mutants.ID_PREFIX = "j"
draw_mutants.SEED = "fusilier-jet-mutants-1"
draw_mutants.TABLE = ROOT / "dv" / "jet" / "mutants" / "mutants.tsv"
draw_mutants.HEADER = """\
# =============================================================================
# mutants.tsv
# Table of one-line jet engine RTL mutants
# =============================================================================
# Every row is a deliberate bug for the mutation run. It is applied only to a
# copy of the repository by dv/jet/mutants/run_jet_mutants.sh, never to the
# product. Rows are drawn by dv/jet/mutants/draw_jet_mutants.py. A row leaves
# the table only if its mutant does not build or its line is gone, and later
# draws only add rows. Columns are tab-separated. Old and new text are the
# whole line, indentation included.
"""

# Jet, vector and angle names that carry values
draw_mutants.DATA_WORDS = draw_mutants.DATA_WORDS | {"met", "mht", "ht", "x", "y", "angle", "vector", "scalar",
                                                     "square", "r2", "trig", "quadrant", "turn", "constituent",
                                                     "constituents"}

# -----------------------------------------------------------------------------
# Lines left out
# -----------------------------------------------------------------------------
# The correlator's script leaves out parameter definitions and one-line
# generate conditions. The jet units also continue a localparam over several
# lines and guard their schedules with generate blocks that instantiate an
# undefined module when the parameters do not fit. Neither is logic, so both
# are left out here too.
CHECK_LABEL = re.compile(r"begin\s*:\s*g_\w*check\s*$")


def elaboration_lines(lines):
    """Line numbers of localparam continuations and of elaboration check blocks."""
    skipped = set()
    code = [draw_mutants.strip_comment(line).strip() for line in lines]
    index = 0
    while index < len(code):
        if re.match(r"^(localparam|parameter)\b", code[index]) and not code[index].endswith(";"):
            index += 1
            while index < len(code):
                skipped.add(index + 1)
                if code[index].endswith(";"):
                    break
                index += 1
        index += 1
    for label, text in enumerate(code):
        if not CHECK_LABEL.search(text):
            continue
        first = label
        while first > 0 and not re.match(r"^if\s*\(", code[first]):
            first -= 1
        indent = len(lines[first]) - len(lines[first].lstrip())
        last = label + 1
        while last < len(code) and not (code[last] == "end" and len(lines[last]) - len(lines[last].lstrip()) == indent):
            last += 1
        skipped.update(range(first + 1, last + 2))
    return skipped


correlator_candidates = draw_mutants.Source.candidates

# Unit of an added draw limited by --unit
ONLY_UNIT = None


def jet_candidates(source):
    if ONLY_UNIT is not None and source.unit != ONLY_UNIT:
        return
    skipped = elaboration_lines(source.lines)
    for number, kind, in_reset in correlator_candidates(source):
        if number not in skipped:
            yield number, kind, in_reset


draw_mutants.Source.candidates = jet_candidates

# -----------------------------------------------------------------------------
# Test choice
# -----------------------------------------------------------------------------
# First match wins. Reset values go to the reset test. Error logic of fu_jet_in
# goes to the error test of its kind, seed rules to the seed tests, sums and
# saturation to their tests, register logic to the register tests, and the
# rest to the full-rate test or the random test.
draw_mutants.RESET_TEST = "jet_reset_mid_traffic"
draw_mutants.RESET_UNITS = ("in", "store", "seed", "cone", "cluster", "sums", "out", "csr")
draw_mutants.TEST_RULES = (
    ("in", None, r"capacity|full|accepted|ACCEPTED", "jet_error_capacity"),
    ("in", None, r"TYPE_LAST", "jet_error_range_type"),
    ("in", None, r"eta ==", "jet_error_range_eta"),
    ("in", None, r"phi ==", "jet_error_range_phi"),
    ("in", None, r"invalid|RESERVED|range", "jet_error_range_reserved"),
    ("in", None, r"miscount|remaining|excess|word_count", "jet_error_count"),
    ("in", None, r"order|rising|previous_pt|pt_above", "jet_error_order"),
    ("in", None, r"older|newest|present|pick", "jet_older_id_tree"),
    ("in", None, r"since|SINCE|reject|discard", "jet_error_discard"),
    ("in", None, r"flag_mask|flagged|flag_error|REGION_FLAG", "jet_review_j4"),
    ("in", None, r"framing|replace|drop|flush", "jet_error_replaced"),
    ("in", None, r"open|tlast|word_last", "jet_error_lost_tlast"),
    ("in", None, r"type_mask|pt_min|room|KEPT_LIMIT|selected|kept_count", "jet_kept_rule"),
    ("in", None, r"offset|phi|eta_global|turn", "jet_phi_wrap"),
    ("in", None, r"region_enable", "jet_review_j3"),
    ("in", None, r"enable", "jet_enable_edges"),
    ("in", None, r"match", "jet_missing_frames"),
    ("store", None, r"carry|carried|previous_bank", "jet_review_j3"),
    ("store", None, None, "jet_back_to_back_mixed"),
    ("seed", None, r"limit|LIMIT|EXAMINE|room", "jet_seed_limit"),
    ("seed", None, r"covered|ahead|made_e|inside", "jet_in_flight_seed"),
    ("cone", None, r"wrap", "jet_phi_wrap"),
    ("cone", None, None, "jet_cone_edge"),
    ("cluster", None, r"saturat|overflow|clamp|MAXIMUM", "jet_saturation"),
    ("cluster", None, r"met|mht|vector|trig|lane_x|lane_y|subtract|quadrant|mirror|product|scalar|ht_", "jet_sums"),
    ("sums", None, r"saturat|overflow|large|MAXIMUM", "jet_saturation"),
    ("sums", None, r"rank|ahead|key|pick|stage_", "jet_equal_pt"),
    ("sums", None, None, "jet_sums"),
    ("csr", None, r"sticky|irq", "jet_sticky_irq"),
    ("csr", None, r"enable_set", "jet_enable_set_edge"),
    ("csr", None, r"idle|flight|empty", "jet_idle_commit"),
    ("csr", None, r"commit|staging|active|held|apply|boundary", "jet_config_boundaries"),
    ("csr", None, r"enable", "jet_enable_edges"),
    ("csr", None, r"event_count|discard_count|last_|status", "jet_status_edges"),
    ("csr", None, None, "jet_registers"),
    (None, "control", None, "jet_back_to_back_mixed"),
    (None, "data", None, "jet_random_mix_1"),
)


# -----------------------------------------------------------------------------
# Options
# -----------------------------------------------------------------------------
def main():
    global ONLY_UNIT
    parser = argparse.ArgumentParser(add_help=False)
    parser.add_argument("--unit", choices=draw_mutants.UNITS)
    known, rest = parser.parse_known_args()
    if known.unit and ("--add" not in rest or "--check" in rest):
        raise SystemExit("draw: --unit limits an added draw only, use it with --add")
    ONLY_UNIT = known.unit
    sys.argv = sys.argv[:1] + rest
    return draw_mutants.main()


if __name__ == "__main__":
    sys.exit(main())
