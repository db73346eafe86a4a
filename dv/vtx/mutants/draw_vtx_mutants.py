#!/usr/bin/env python3
# =============================================================================
# draw_vtx_mutants.py
# Draw of one-line vertex finder faults for its mutant table
# =============================================================================
#
# Usage: draw_vtx_mutants.py [--seed S] [--count N] [--output FILE] [--candidates FILE]
#        draw_vtx_mutants.py --check
# Runs dv/mutants/draw_mutants.py with the vertex finder's file set, units,
# table and test rules. Candidate lines, classes, operators, the shuf draw and
# the options are those of that script.

import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))

import draw_mutants  # noqa: E402

# -----------------------------------------------------------------------------
# File set, units and table
# -----------------------------------------------------------------------------
# The reciprocal table is generated and fu_vtx_top.v holds only wiring. The
# shared RAM and reset wrappers are drawn by the correlator's table.
draw_mutants.FILE_PATTERN = "fu_vtx_*.v"
draw_mutants.UNIT_PREFIX = "fu_vtx_"
draw_mutants.EXCLUDED_FILES = ("fu_vtx_reciprocal.v", "fu_vtx_top.v")
draw_mutants.EXCLUDED_PREFIXES = ()
draw_mutants.UNITS = ("in", "hist", "merge", "peak", "centroid", "out", "csr")
# fu_vtx_out has one data line, and a draw that kept two rows for every unit
# stopped one data row short once the control half was full. One row per unit
# is the minimum here.
draw_mutants.UNIT_MINIMUM = 1
draw_mutants.ID_PREFIX = "v"
draw_mutants.SEED = "fusilier-vtx-mutants-1"
draw_mutants.TABLE = ROOT / "dv" / "vtx" / "mutants" / "mutants.tsv"
draw_mutants.HEADER = """\
# =============================================================================
# mutants.tsv
# Table of one-line vertex finder RTL mutants
# =============================================================================
# Every row is a deliberate bug for the mutation run. It is applied only to a
# copy of the repository by dv/vtx/mutants/run_vtx_mutants.sh, never to the
# product. Rows are drawn by dv/vtx/mutants/draw_vtx_mutants.py. A row leaves
# the table only if its mutant does not build or its line is gone, and later
# draws only add rows. Columns are tab-separated. Old and new text are the
# whole line, indentation included.
"""

# Histogram and centroid names that carry values
draw_mutants.DATA_WORDS = draw_mutants.DATA_WORDS | {"bin", "bins", "moment", "increment", "normal", "units",
                                                     "centroid", "threshold", "product", "partial"}

# -----------------------------------------------------------------------------
# Test choice
# -----------------------------------------------------------------------------
# First match wins. Reset values go to the reset test. Error logic of fu_vtx_in
# goes to the error test of its kind, histogram hazards to the tests that
# reach them, and the rest to the full-rate test or the peak test.
draw_mutants.RESET_TEST = "vtx_reset_mid_traffic"
draw_mutants.RESET_UNITS = ("in", "hist", "merge", "peak", "centroid", "out", "csr")
draw_mutants.TEST_RULES = (
    ("in", None, r"capacity|full|COUNT_LIMIT", "vtx_error_capacity"),
    ("in", None, r"COORD_RESERVED|eta|phi|z0 ==", "vtx_error_minus512"),
    ("in", None, r"invalid|range|RESERVED", "vtx_error_reserved"),
    ("in", None, r"older|newest|drop|pick|next_id|present", "vtx_older_id_tree"),
    ("in", None, r"flush|enable", "vtx_enable_edges"),
    ("in", None, r"since|SINCE|ready|reject|discard", "vtx_discard_spacing"),
    ("in", None, r"open|tlast|last", "vtx_error_lost_tlast"),
    ("in", None, r"framing|replace|pending|start|header", "vtx_error_replaced"),
    ("in", None, r"window|min_sum|output_mode", "vtx_review_commit_fields"),
    ("in", "data", None, "vtx_random_mix_1"),
    ("hist", None, r"saturat|FULL_SCALE|LIMIT|large", "vtx_saturation"),
    ("hist", None, r"forward|hit_h0", "vtx_same_word"),
    ("hist", None, r"cancel|clear|header", "vtx_replaced_mid_event"),
    ("hist", None, r"quality|pt_min|pt_cap|select_h0|weight", "vtx_review_commit_fields"),
    ("peak", None, r"threshold|minimum|min_sum", "vtx_vertex_count"),
    ("peak", None, None, "vtx_peak_edges"),
    ("centroid", None, None, "vtx_peak_edges"),
    ("csr", None, r"sticky|irq", "vtx_sticky_irq"),
    ("csr", None, r"commit|staging|active|idle|apply|flight", "vtx_commit_edges"),
    ("csr", None, r"enable", "vtx_enable_edges"),
    ("csr", None, r"event_count|discard_count|last_", "vtx_status_edges"),
    ("csr", None, None, "vtx_registers"),
    (None, "control", None, "vtx_back_to_back_full"),
    (None, "data", None, "vtx_random_mix_1"),
)

if __name__ == "__main__":
    sys.exit(draw_mutants.main())
