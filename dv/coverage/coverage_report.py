#!/usr/bin/env python3
# =============================================================================
# coverage_report.py
# Line, branch and cover point report from verilator_coverage
# =============================================================================

import argparse
import fnmatch
import os
import re
import sys

ANNOTATED_SOURCE = re.compile(r"^([ %~])(\d{6,}) (.*)$")
ANNOTATED_POINT = re.compile(r"^[+-]\d{6,}  point: ")
PLAIN_SOURCE = re.compile(r"^ {8}(.*)$")
ANNOTATION_TITLE = "// verilator_coverage annotation"
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property\b", re.MULTILINE)
COVER_DESCRIPTION = re.compile(r"^\s*//\s*(.+?)\s*\n\s*(c_\w+)\s*:\s*cover\s+property\b", re.MULTILINE)
COVER_MODULE = re.compile(r"^module\s+(\w+)", re.MULTILINE)


# -----------------------------------------------------------------------------
# Coverage database
# -----------------------------------------------------------------------------
def read_points(path):
    """Points of a verilator_coverage .dat file as (fields, count)."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                raise ValueError("%s:%d: unparsed line" % (path, number))
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            for key in ("f", "l", "t", "o", "h"):
                if key not in fields:
                    raise ValueError("%s:%d: point without field %s" % (path, number, key))
            points.append((fields, int(match.group(2))))
    return points


def branch_points(points, rtl_files):
    """Branch arms of the RTL, counts summed over instances."""
    arms = {}
    for fields, count in points:
        if fields["f"] not in rtl_files or fields["t"] not in ("line", "branch") or fields["o"] == "block":
            continue
        key = (fields["f"], int(fields["l"]), int(fields.get("n", "0")), fields["t"], fields["o"])
        arms[key] = arms.get(key, 0) + count
    return arms


def user_points(points):
    result = {}
    for fields, count in points:
        if fields["t"] != "user":
            continue
        key = (fields["f"], fields["o"])
        result[key] = result.get(key, 0) + count
    return result


# -----------------------------------------------------------------------------
# Annotated sources
# -----------------------------------------------------------------------------
def annotated_lines(annotate_folder, rtl_file):
    """{line: covered} of the lines that carry a count, or None without annotation."""
    path = os.path.join(annotate_folder, os.path.basename(rtl_file))
    if not os.path.isfile(path):
        return None, []
    with open(rtl_file, encoding="utf-8") as handle:
        source = handle.read().split("\n")
    lines = {}
    problems = []
    number = 0
    with open(path, encoding="utf-8") as handle:
        annotation = handle.read().split("\n")
        if not annotation or ANNOTATION_TITLE not in annotation[0]:
            return None, ["%s: annotation without its title line" % path]
        for text in annotation[1:]:
            if ANNOTATED_POINT.match(text):
                continue
            number += 1
            match = ANNOTATED_SOURCE.match(text)
            if match:
                lines[number] = match.group(1) != "%"
                body = match.group(3)
            else:
                plain = PLAIN_SOURCE.match(text)
                body = plain.group(1) if plain else text
            if number <= len(source) and body.strip() != source[number - 1].strip():
                problems.append("%s:%d: annotation does not match the source" % (rtl_file, number))
                break
    return lines, problems


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path, rtl_files):
    """Entries 'file | anchor line text | first-last | reason'.

    The anchor must match exactly one line of the file (leading and trailing
    blanks ignored), and first-last counts lines from the anchor, so an entry
    follows the RTL when lines above it move and fails when its text changes.
    """
    entries = []
    problems = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            parts = [part.strip() for part in text.rstrip("\n").split(" | ")]
            if len(parts) != 4:
                problems.append("exclusions.txt:%d: expected 4 fields separated by ' | '" % number)
                continue
            name, anchor, span, reason = parts
            match = re.match(r"^(\d+)-(\d+)$", span)
            if name not in rtl_files:
                problems.append("exclusions.txt:%d: %s is not an RTL file of the list" % (number, name))
                continue
            if not match or int(match.group(1)) > int(match.group(2)):
                problems.append("exclusions.txt:%d: bad line range %s" % (number, span))
                continue
            if len(reason.split()) < 6 or not reason.endswith("."):
                problems.append("exclusions.txt:%d: the reason is missing or not a sentence" % number)
                continue
            with open(name, encoding="utf-8") as source:
                source_lines = source.read().split("\n")
            found = [index + 1 for index, line in enumerate(source_lines) if line.strip() == anchor]
            if len(found) != 1:
                problems.append("exclusions.txt:%d: '%s' matches %d lines of %s, not one" % (
                    number, anchor, len(found), name))
                continue
            first = found[0] + int(match.group(1))
            last = found[0] + int(match.group(2))
            if last > len(source_lines):
                problems.append("exclusions.txt:%d: range runs past the end of %s" % (number, name))
                continue
            if anchor.startswith("function ") and source_lines[last - 1].strip() != "endfunction":
                problems.append("exclusions.txt:%d: line %d of %s is not the endfunction of %s" % (
                    number, last, name, anchor))
                continue
            entries.append({"file": name, "first": first, "last": last, "anchor": anchor, "reason": reason,
                            "line": number, "covered": 0})
    return entries, problems


def excluded(entries, name, line):
    return any(entry["file"] == name and entry["first"] <= line <= entry["last"] for entry in entries)


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def rtl_files_of(file_list, pattern):
    with open(file_list, encoding="utf-8") as handle:
        names = [text.strip() for text in handle
                 if text.strip() and not re.match(r"^\s*(#|//|[-+])", text)]
    return [name for name in names if fnmatch.fnmatch(name, pattern)]


def read_lines(path):
    with open(path, encoding="utf-8") as handle:
        return [text.rstrip("\n") for text in handle if text.strip()]


def known_issues(path):
    if not path or not os.path.isfile(path):
        return set()
    names = set()
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            if text.strip() and not text.lstrip().startswith("#"):
                names.add(text.split()[0])
    return names


def test_name(result):
    words = result.split()
    return words[1].rstrip(":") if len(words) > 1 else ""


# -----------------------------------------------------------------------------
# Cover points
# -----------------------------------------------------------------------------
def cover_plan(path):
    """Labels, and (label, cover module, description) of the described ones, in file order."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    modules = [(match.start(), match.group(1)) for match in COVER_MODULE.finditer(text)]
    described = []
    for match in COVER_DESCRIPTION.finditer(text):
        owner = [name for start, name in modules if start < match.start()]
        described.append((match.group(2), owner[-1] if owner else "-", match.group(1)))
    labels = []
    for match in COVER_LABEL.finditer(text):
        owner = [name for start, name in modules if start < match.start()]
        labels.append((match.group(1), owner[-1] if owner else "-"))
    properties = len(re.findall(r"\bcover\s+property\b", text))
    return labels, described, properties


def unit_of(module, modules):
    """Unit column of a cover point, shown when the cover file holds several modules."""
    if len(modules) < 2:
        return None
    prefix = os.path.commonprefix(sorted(modules))
    prefix = prefix[:prefix.rfind("_") + 1]
    return module[len(prefix):].replace("_cover", "") or module


def read_log_cover(path):
    points, tests, problems = {}, {}, []
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            parts = text.rstrip("\n").split(" ", 4)
            if parts[0] == "POINT":
                points[parts[1]] = (int(parts[2]), int(parts[3]), parts[4])
            elif parts[0] == "TESTS":
                tests[parts[1]] = parts[2]
            elif parts[0] == "PROBLEM":
                problems.append(text.strip()[8:])
    return points, tests, problems


def rst_table(header, rows):
    widths = [max(len(row[index]) for row in rows + [header]) for index in range(len(header))]
    rule = " ".join("=" * width for width in widths)
    table = [rule, " ".join(text.ljust(width) for text, width in zip(header, widths)).rstrip(), rule]
    for row in rows:
        table.append(" ".join(text.ljust(width) for text, width in zip(row, widths)).rstrip())
    table.append(rule)
    return table


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(covered, total):
    return 100.0 * covered / total if total else 100.0


def main(argv=None):
    parser = argparse.ArgumentParser(description="Coverage report of a block's RTL")
    parser.add_argument("--title", required=True, help="block name in the report title")
    parser.add_argument("--target", required=True, help="make target that runs the report")
    parser.add_argument("--merged", required=True)
    parser.add_argument("--annotate", required=True)
    parser.add_argument("--annotate-summary", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--rtl-pattern", required=True, help="files of the list that are counted")
    parser.add_argument("--cover-source", required=True)
    parser.add_argument("--line-target", type=float, required=True)
    parser.add_argument("--branch-target", type=float, required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--log-cover", help="stimulus cover points counted from the logs")
    parser.add_argument("--log-cover-script", default="-", help="script that counted them")
    parser.add_argument("--known-issues", help="tests whose failure does not fail the run")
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
        if test_name(text) not in known:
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
    kinds = {}
    for row in per_file:
        name = row["file"]
        mine = {key: count for key, count in arms.items() if key[0] == name}
        counted = {key: count for key, count in mine.items() if not excluded(entries, name, key[1])}
        row["branches"] = len(counted)
        row["branches_hit"] = sum(1 for count in counted.values() if count > 0)
        row["branches_excluded"] = len(mine) - len(counted)
        for key, count in sorted(counted.items()):
            kinds[(key[3], key[4])] = kinds.get((key[3], key[4]), 0) + 1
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
    if line_percent < args.line_target:
        failures.append("line coverage %.2f%% is below %.0f%%" % (line_percent, args.line_target))
    if branch_percent < args.branch_target:
        failures.append("branch coverage %.2f%% is below %.0f%%" % (branch_percent, args.branch_target))
    for entry in entries:
        if not any(entry["file"] == row["file"] for row in per_file):
            failures.append("exclusions.txt:%d: %s has no coverage points" % (entry["line"], entry["file"]))

    # Test plan cover points
    labels, described, properties = cover_plan(args.cover_source)
    names = [label for label, _ in labels]
    if not labels:
        failures.append("no cover property found in %s" % args.cover_source)
    if properties != len(labels):
        failures.append("%d cover properties in %s, %d of them labelled c_*" % (properties, args.cover_source,
                                                                           len(labels)))
    if args.plan_table and len(described) != len(labels):
        failures.append("%d cover points in %s, %d with a description" % (len(labels), args.cover_source,
                                                                         len(described)))
    if len(set(names)) != len(names):
        failures.append("a cover point label appears twice in %s" % args.cover_source)
    descriptions = {label: description for label, _, description in described}
    modules = sorted(set(module for _, module in labels))
    users = user_points(points)
    cover_file = os.path.relpath(args.cover_source)
    folder = os.path.join(os.path.dirname(args.merged), "tests")
    per_test = {label: [] for label in names}
    for test in tests:
        path = os.path.join(folder, test, "coverage.dat")
        if not os.path.isfile(path):
            continue
        for (point_file, label), count in user_points(read_points(path)).items():
            if point_file == cover_file and label in per_test and count > 0:
                per_test[label].append(test)
    plan_rows = []
    for label, module in labels:
        if (cover_file, label) not in users:
            failures.append("cover point %s missing from the coverage data" % label)
            count = "missing"
        else:
            count = users[(cover_file, label)]
            if count == 0:
                failures.append("cover point %s never hit" % label)
        plan_rows.append((label, unit_of(module, modules), descriptions.get(label, "-"), count, per_test[label]))
    checker_rows = sorted((point_file, label, count) for (point_file, label), count in users.items()
                          if point_file != cover_file)
    plan_hit = sum(1 for row in plan_rows if isinstance(row[3], int) and row[3] > 0)
    points_total = len(plan_rows)
    points_hit = plan_hit

    # Stimulus cover points
    log_points, log_tests = {}, {}
    if args.log_cover:
        log_points, log_tests, log_problems = read_log_cover(args.log_cover)
        if not log_points:
            failures.append("no log cover point in %s" % args.log_cover)
        for problem in log_problems:
            failures.append("log cover: %s" % problem)
        for name, (count, _, _) in log_points.items():
            if count == 0:
                failures.append("log cover point %s never hit" % name)
        points_total += len(log_points)
        points_hit += sum(1 for count, _, _ in log_points.values() if count > 0)

    # -------------------------------------------------------------------------
    # Text
    # -------------------------------------------------------------------------
    sections = []

    def section(title):
        sections.append(title)
        if len(sections) > 1:
            out.append("")
        out.append("%d. %s" % (len(sections), title))
        out.append("")

    out.append("%s coverage report (make %s)" % (args.title, args.target))
    out.append("")
    section("Run")
    out.append("Tests run with coverage on: %d, passed %d, failed %d." % (len(tests), len(passed), len(failed)))
    for text in results:
        note = " (known issue, does not fail the run)" if not text.startswith("PASS ") and \
            test_name(text) in known else ""
        out.append("  " + text + note)

    section("Method")
    out.append("The testbench is built with Verilator --coverage-line --coverage-user. Each test writes")
    out.append("its own .dat file, verilator_coverage --write merges them, and verilator_coverage")
    out.append("--annotate --annotate-all --annotate-points annotates the sources. Only the files of")
    out.append("%s that match %s are counted, never dv/." % (args.file_list, args.rtl_pattern))
    out.append("")
    out.append("Lines: a source line counts when the annotation prints a hit count in front of it,")
    out.append("which it does for every line inside a statement block, branch arm or case item")
    out.append("that Verilator instruments. The line is covered when the prefix is ' ' (all attached")
    out.append("points hit) or '~' (some hit), and uncovered when it is '%' (no attached point hit).")
    out.append("Continuous assignments without a ?: carry no point and do not count.")
    out.append("")
    out.append("Branches: every point of the merged .dat in an RTL file whose comment is not 'block'")
    out.append("is one branch arm: if and else arms (type branch), ?: arms (cond_then, cond_else),")
    out.append("case items (type line, comment case), and the arms that Verilator records as line")
    out.append("points (comment if, else, elsif). An arm is identified by file, line, column and")
    out.append("comment, its counts are summed over all instances, and it is covered when the sum")
    out.append("is above zero. Arms counted by kind:")
    for (kind, comment), count in sorted(kinds.items()):
        out.append("  type=%-6s comment=%-9s %5d" % (kind, comment, count))
    out.append("")
    out.append("Exclusions remove annotated lines and branch arms whose line lies in an excluded range.")
    out.append("For reference, verilator_coverage's own summary over every annotated file, dv/ included:")
    with open(args.annotate_summary, encoding="utf-8") as handle:
        for text in handle:
            if "lines with all attached points covered" in text:
                out.append("  " + text.strip())

    section("Line and branch coverage per file")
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
    out.append("Files of %s without any coverage point (no procedural block or ?: instrumented):" % args.file_list)
    for name in no_points:
        with open(name, encoding="utf-8") as handle:
            procedural = re.search(r"\balways\b", handle.read()) is not None
        note = "has an always block, so no instance of it is in the top-level build" if procedural else \
            "continuous assignments and instances only"
        out.append("  %-28s %s" % (name, note))
    if not no_points:
        out.append("  none")

    section("Exclusions (%s)" % args.exclusions)
    out.append("Each entry gives its lines now, the annotated lines it removes and how many of them were hit.")
    out.append("A hit on an excluded line is listed for review and does not change the verdict.")
    out.append("")
    for entry in entries:
        out.append("  %s %d-%d (%d lines, %d hit): %s" % (entry["file"], entry["first"], entry["last"],
                                                       entry.get("lines", 0), entry["covered"], entry["reason"]))
    if not entries:
        out.append("  none")

    section("Test plan cover points (%s)" % args.cover_source)
    if len(modules) > 1:
        out.append("%-34s %-9s %10s %6s  %s" % ("Cover point", "Unit", "Hits", "Tests", "First tests that hit it"))
        for label, unit, _, count, tested in plan_rows:
            out.append("%-34s %-9s %10s %6d  %s" % (label, unit, count, len(tested), " ".join(tested[:4]) or "-"))
    else:
        out.append("%-34s %10s %6s  %s" % ("Cover point", "Hits", "Tests", "First tests that hit it"))
        for label, _, _, count, tested in plan_rows:
            out.append("%-34s %10s %6d  %s" % (label, count, len(tested), " ".join(tested[:4]) or "-"))
    out.append("Cover points hit: %d of %d." % (plan_hit, len(plan_rows)))

    if args.log_cover:
        section("Stimulus cover points from the logs (%s)" % args.log_cover_script)
        out.append("%-26s %10s %6s  %s" % ("Cover point", "Hits", "Tests", "Meaning"))
        for name, (count, test_count, description) in log_points.items():
            out.append("%-26s %10d %6d  %s" % (name, count, test_count, description))
            out.append("%-26s %10s %6s  tests: %s" % ("", "", "", " ".join(log_tests.get(name, "-").split(",")[:4])))

    section("Cover properties of the bound checkers (information, not part of the verdict)")
    for point_file, label, count in checker_rows:
        out.append("  %-44s %-28s %10d" % (point_file, label, count))
    if not checker_rows:
        out.append("  none")

    section("Uncovered lines")
    out.extend("  " + text for text in uncovered_lines)
    if not uncovered_lines:
        out.append("  none")

    section("Uncovered branch arms")
    out.extend("  " + text for text in uncovered_arms)
    if not uncovered_arms:
        out.append("  none")

    section("Verdict")
    out.append("Line coverage %.2f%% (target %.0f%%), branch coverage %.2f%% (target %.0f%%), "
               "cover points hit %d of %d." % (line_percent, args.line_target, branch_percent, args.branch_target,
                                               points_hit, points_total))
    for failure in failures:
        out.append("FAIL " + failure)
    out.append("coverage: %s" % ("PASS" if not failures else "FAIL"))

    with open(args.report, "w", encoding="utf-8") as handle:
        handle.write("\n".join(out) + "\n")

    if args.plan_table:
        rows = [(label, unit or "-", description, str(count), str(len(tested)))
                for label, unit, description, count, tested in plan_rows]
        table = rst_table(("Cover point", "Unit", "Description", "Hits", "Tests"), rows)
        with open(args.plan_table, "w", encoding="utf-8") as handle:
            handle.write("\n".join(table) + "\n")

    print("line coverage %.2f%%, branch coverage %.2f%%, cover points %d of %d" % (
        line_percent, branch_percent, points_hit, points_total))
    for failure in failures:
        print("FAIL " + failure)
    print("coverage: %s" % ("PASS" if not failures else "FAIL"))
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
