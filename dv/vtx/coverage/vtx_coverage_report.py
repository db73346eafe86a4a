#!/usr/bin/env python3
# =============================================================================
# vtx_coverage_report.py
# Vertex finder coverage report from verilator_coverage
# =============================================================================

import argparse
import fnmatch
import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "coverage"))

from coverage_report import (BRANCH_TARGET, LINE_TARGET, annotated_lines, branch_points,  # noqa: E402
                             excluded, percent, plan_cover_labels, read_exclusions, read_points, user_points)

COVER_DESCRIPTION = re.compile(r"^\s*//\s*(.+?)\s*\n\s*(c_\w+)\s*:\s*cover\s+property\b", re.MULTILINE)
COVER_MODULE = re.compile(r"^module\s+(\w+)", re.MULTILINE)


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def rtl_files_of(file_list, pattern):
    with open(file_list, encoding="utf-8") as handle:
        names = [text.strip() for text in handle
                 if text.strip() and not re.match(r"^\s*(#|//|[-+])", text)]
    return [name for name in names if fnmatch.fnmatch(name, pattern)]


def cover_plan(path):
    """(label, unit module, description) of every cover point, in file order."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    modules = [(match.start(), match.group(1)) for match in COVER_MODULE.finditer(text)]
    plan = []
    for match in COVER_DESCRIPTION.finditer(text):
        owner = [name for start, name in modules if start < match.start()]
        unit = owner[-1].replace("_cover", "") if owner else "-"
        plan.append((match.group(2), unit, match.group(1)))
    return plan


def read_lines(path):
    with open(path, encoding="utf-8") as handle:
        return [text.rstrip("\n") for text in handle if text.strip()]


def known_issues(path):
    if not path:
        return set()
    names = set()
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            if text.strip() and not text.lstrip().startswith("#"):
                names.add(text.split()[0])
    return names


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description="Coverage report of the vertex finder RTL")
    parser.add_argument("--merged", required=True)
    parser.add_argument("--annotate", required=True)
    parser.add_argument("--annotate-summary", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--rtl-pattern", required=True, help="files of the list that are counted")
    parser.add_argument("--cover-source", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--known-issues")
    parser.add_argument("--plan-table", help="write the cover point table as reStructuredText here")
    parser.add_argument("--report", required=True)
    args = parser.parse_args(argv)

    failures = []
    out = []

    rtl_files = rtl_files_of(args.file_list, args.rtl_pattern)
    if not rtl_files:
        failures.append("no file of %s matches %s" % (args.file_list, args.rtl_pattern))

    # Tests
    tests = read_lines(args.tests)
    results = read_lines(args.results)
    known = known_issues(args.known_issues)
    passed = [text for text in results if text.startswith("PASS ")]
    failed = [text for text in results if not text.startswith("PASS ")]
    if len(results) != len(tests):
        failures.append("%d tests listed, %d results" % (len(tests), len(results)))
    for text in failed:
        name = text.split()[1].rstrip(":") if len(text.split()) > 1 else ""
        if name not in known:
            failures.append("test failed: %s" % text)

    try:
        points = read_points(args.merged)
    except (OSError, ValueError) as error:
        print("error: %s" % error)
        print("coverage: FAIL")
        return 1

    # Lines
    entries, problems = read_exclusions(args.exclusions, rtl_files)
    failures.extend(problems)
    per_file = []
    uncovered_lines = []
    no_points = []
    for name in rtl_files:
        lines, problems = annotated_lines(args.annotate, name)
        failures.extend(problems)
        if lines is None:
            no_points.append(name)
            continue
        counted = {line: covered for line, covered in lines.items() if not excluded(entries, name, line)}
        for entry in entries:
            if entry["file"] == name:
                spanned = [line for line in lines if entry["first"] <= line <= entry["last"]]
                entry["lines"] = len(spanned)
                entry["covered"] = sum(1 for line in spanned if lines[line])
                if not spanned:
                    failures.append("exclusions.txt:%d: the range holds no annotated line" % entry["line"])
        with open(name, encoding="utf-8") as handle:
            source = handle.read().split("\n")
        for line, covered in sorted(counted.items()):
            if not covered:
                uncovered_lines.append("%s:%d: %s" % (name, line, source[line - 1].strip()))
        per_file.append({"file": name, "lines": len(counted), "lines_hit": sum(counted.values()),
                         "lines_excluded": len(lines) - len(counted)})

    # Branches
    arms = branch_points(points, set(rtl_files))
    uncovered_arms = []
    for row in per_file:
        name = row["file"]
        mine = {key: count for key, count in arms.items() if key[0] == name}
        counted = {key: count for key, count in mine.items() if not excluded(entries, name, key[1])}
        row["branches"] = len(counted)
        row["branches_hit"] = sum(1 for count in counted.values() if count > 0)
        row["branches_excluded"] = len(mine) - len(counted)
        for key, count in sorted(counted.items()):
            if count == 0:
                uncovered_arms.append("%s:%d col %d: %s %s" % key)
    for name in no_points:
        if any(key[0] == name for key in arms):
            failures.append("%s has branch points but no annotated source" % name)

    total_lines = sum(row["lines"] for row in per_file)
    total_lines_hit = sum(row["lines_hit"] for row in per_file)
    total_branches = sum(row["branches"] for row in per_file)
    total_branches_hit = sum(row["branches_hit"] for row in per_file)
    line_percent = percent(total_lines_hit, total_lines)
    branch_percent = percent(total_branches_hit, total_branches)
    if total_lines == 0 or total_branches == 0:
        failures.append("no line or branch point of the RTL was found")
    if line_percent < LINE_TARGET:
        failures.append("line coverage %.2f%% is below %.0f%%" % (line_percent, LINE_TARGET))
    if branch_percent < BRANCH_TARGET:
        failures.append("branch coverage %.2f%% is below %.0f%%" % (branch_percent, BRANCH_TARGET))
    for entry in entries:
        if not any(entry["file"] == row["file"] for row in per_file):
            failures.append("exclusions.txt:%d: %s has no coverage points" % (entry["line"], entry["file"]))

    # Cover points
    labels = plan_cover_labels(args.cover_source)
    plan = cover_plan(args.cover_source)
    with open(args.cover_source, encoding="utf-8") as handle:
        properties = len(re.findall(r"\bcover\s+property\b", handle.read()))
    if not labels:
        failures.append("no cover property found in %s" % args.cover_source)
    if properties != len(labels) or len(plan) != len(labels):
        failures.append("%d cover properties in %s, %d labelled c_*, %d with a description" % (
            properties, args.cover_source, len(labels), len(plan)))
    if len(set(labels)) != len(labels):
        failures.append("a cover point label appears twice in %s" % args.cover_source)
    users = user_points(points)
    cover_file = os.path.relpath(args.cover_source)
    folder = os.path.join(os.path.dirname(args.merged), "tests")
    per_test = {label: [] for label in labels}
    for test in tests:
        path = os.path.join(folder, test, "coverage.dat")
        if not os.path.isfile(path):
            continue
        for (point_file, label), count in user_points(read_points(path)).items():
            if point_file == cover_file and label in per_test and count > 0:
                per_test[label].append(test)
    plan_rows = []
    for label, unit, description in plan:
        if (cover_file, label) not in users:
            failures.append("cover point %s missing from the coverage data" % label)
            plan_rows.append((label, unit, description, "missing", []))
            continue
        count = users[(cover_file, label)]
        plan_rows.append((label, unit, description, count, per_test[label]))
        if count == 0:
            failures.append("cover point %s never hit" % label)
    checker_rows = sorted((point_file, label, count) for (point_file, label), count in users.items()
                          if point_file != cover_file)

    # -------------------------------------------------------------------------
    # Text
    # -------------------------------------------------------------------------
    out.append("Vertex finder coverage report (dv/vtx/coverage/run_coverage.sh)")
    out.append("")
    out.append("1. Run")
    out.append("")
    out.append("Tests run with coverage on: %d, passed %d, failed %d." % (len(tests), len(passed), len(failed)))
    for text in results:
        name = text.split()[1].rstrip(":") if len(text.split()) > 1 else ""
        note = " (known issue, does not fail the run)" if not text.startswith("PASS ") and name in known else ""
        out.append("  " + text + note)
    out.append("")
    out.append("2. Method")
    out.append("")
    out.append("The testbench of dv/vtx/tb is built with Verilator --coverage-line --coverage-user and")
    out.append("runs every test of dv/vtx/tests.list. The tests' .dat files are merged by")
    out.append("verilator_coverage --write and annotated by --annotate --annotate-all --annotate-points.")
    out.append("Counted are the files of %s that match %s, never dv/." % (args.file_list, args.rtl_pattern))
    out.append("The shared RAM and reset wrappers are counted by the correlator's coverage run.")
    out.append("Lines, branch arms and exclusions are read as in dv/coverage/coverage_report.py,")
    out.append("whose functions this report calls: a line counts when the annotation gives it a count")
    out.append("and is covered unless it is marked '%', and a branch arm is a non-block point summed")
    out.append("over instances.")
    out.append("For reference, verilator_coverage's own summary over every annotated file, dv/ included:")
    with open(args.annotate_summary, encoding="utf-8") as handle:
        for text in handle:
            if "lines with all attached points covered" in text:
                out.append("  " + text.strip())
    out.append("")
    out.append("3. Line and branch coverage per file")
    out.append("")
    out.append("%-28s %17s %8s %17s %8s %5s %5s" % ("File", "Lines hit/total", "Lines %", "Branches hit/total",
                                                    "Br. %", "Excl.", "Excl."))
    out.append("%-28s %17s %8s %17s %8s %5s %5s" % ("", "", "", "", "", "lines", "arms"))
    for row in per_file:
        out.append("%-28s %8d/%-8d %8.2f %8d/%-8d %8.2f %5d %5d" % (
            row["file"], row["lines_hit"], row["lines"], percent(row["lines_hit"], row["lines"]),
            row["branches_hit"], row["branches"], percent(row["branches_hit"], row["branches"]),
            row["lines_excluded"], row["branches_excluded"]))
    out.append("%-28s %8d/%-8d %8.2f %8d/%-8d %8.2f %5d %5d" % (
        "Total", total_lines_hit, total_lines, line_percent, total_branches_hit, total_branches, branch_percent,
        sum(row["lines_excluded"] for row in per_file), sum(row["branches_excluded"] for row in per_file)))
    out.append("")
    out.append("Files without any coverage point (continuous assignments and instances only):")
    out.extend("  " + name for name in no_points)
    if not no_points:
        out.append("  none")
    out.append("")
    out.append("4. Exclusions (%s)" % args.exclusions)
    out.append("")
    for entry in entries:
        out.append("  %s %d-%d (%d lines, %d hit): %s" % (entry["file"], entry["first"], entry["last"],
                                                       entry.get("lines", 0), entry["covered"], entry["reason"]))
    if not entries:
        out.append("  none")
    out.append("")
    out.append("5. Test plan cover points (%s)" % args.cover_source)
    out.append("")
    out.append("%-28s %-9s %10s %6s  %s" % ("Cover point", "Unit", "Hits", "Tests", "First tests that hit it"))
    for label, unit, _, count, names in plan_rows:
        out.append("%-28s %-9s %10s %6d  %s" % (label, unit.replace("fu_vtx_", ""), count, len(names),
                                                 " ".join(names[:3]) or "-"))
    hit = sum(1 for row in plan_rows if isinstance(row[3], int) and row[3] > 0)
    out.append("Cover points hit: %d of %d." % (hit, len(plan_rows)))
    out.append("")
    out.append("6. Cover properties of the bound checkers (information, not part of the verdict)")
    out.append("")
    for point_file, label, count in checker_rows:
        out.append("  %-44s %-26s %10d" % (point_file, label, count))
    out.append("")
    out.append("7. Uncovered lines")
    out.append("")
    out.extend("  " + text for text in uncovered_lines)
    if not uncovered_lines:
        out.append("  none")
    out.append("")
    out.append("8. Uncovered branch arms")
    out.append("")
    out.extend("  " + text for text in uncovered_arms)
    if not uncovered_arms:
        out.append("  none")
    out.append("")
    out.append("9. Verdict")
    out.append("")
    out.append("Line coverage %.2f%% (target %.0f%%), branch coverage %.2f%% (target %.0f%%), "
               "cover points %d of %d." % (line_percent, LINE_TARGET, branch_percent, BRANCH_TARGET, hit,
                                           len(plan_rows)))
    for failure in failures:
        out.append("FAIL " + failure)
    out.append("coverage: %s" % ("PASS" if not failures else "FAIL"))

    with open(args.report, "w", encoding="utf-8") as handle:
        handle.write("\n".join(out) + "\n")

    if args.plan_table:
        rows = [(label, unit.replace("fu_vtx_", ""), description, str(count), str(len(names)))
                for label, unit, description, count, names in plan_rows]
        header = ("Cover point", "Unit", "Description", "Hits", "Tests")
        widths = [max(len(row[index]) for row in rows + [header]) for index in range(len(header))]
        rule = " ".join("=" * width for width in widths)
        table = [rule, " ".join(text.ljust(width) for text, width in zip(header, widths)).rstrip(), rule]
        for row in rows:
            table.append(" ".join(text.ljust(width) for text, width in zip(row, widths)).rstrip())
        table.append(rule)
        with open(args.plan_table, "w", encoding="utf-8") as handle:
            handle.write("\n".join(table) + "\n")

    print("line coverage %.2f%%, branch coverage %.2f%%, cover points %d of %d" % (
        line_percent, branch_percent, hit, len(plan_rows)))
    for failure in failures:
        print("FAIL " + failure)
    print("coverage: %s" % ("PASS" if not failures else "FAIL"))
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
