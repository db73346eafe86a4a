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
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property\b", re.MULTILINE)
COVER_DESCRIPTION = re.compile(r"^\s*//\s*(.+?)\s*\n\s*(c_\w+)\s*:\s*cover\s+property\b", re.MULTILINE)
COVER_MODULE = re.compile(r"^module\s+(\w+)", re.MULTILINE)


def read_text(path):
    with open(path, encoding="utf-8") as handle:
        return handle.read()


def percent(covered, total):
    return 100.0 * covered / total if total else 100.0


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
def read_points(path):
    """{(file, line, column, type, comment): count} of a .dat file, summed over instances."""
    points = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                raise ValueError("%s:%d: unparsed line" % (path, number))
            fields = dict(item.partition("\x02")[::2] for item in match.group(1).split("\x01")[1:])
            missing = [key for key in "flto" if key not in fields] + ([] if "h" in fields else ["h"])
            if missing:
                raise ValueError("%s:%d: point without field %s" % (path, number, missing[0]))
            key = (fields["f"], int(fields["l"]), int(fields.get("n", "0")), fields["t"], fields["o"])
            points[key] = points.get(key, 0) + int(match.group(2))
    return points


def user_points(points):
    result = {}
    for (name, _, _, kind, label), count in points.items():
        if kind == "user":
            result[(name, label)] = result.get((name, label), 0) + count
    return result


def annotated_lines(folder, rtl_file, source):
    """{line: covered} of the lines that carry a count, or None without annotation, and problems."""
    path = os.path.join(folder, os.path.basename(rtl_file))
    if not os.path.isfile(path):
        return None, []
    annotation = read_text(path).split("\n")
    if "// verilator_coverage annotation" not in annotation[0]:
        return None, ["%s: annotation without its title line" % path]
    lines = {}
    number = 0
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
            return lines, ["%s:%d: annotation does not match the source" % (rtl_file, number)]
    return lines, []


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path, sources):
    """Entries 'file | anchor line text | first-last | reason'.

    The anchor must match exactly one line of the file (leading and trailing
    blanks ignored), and first-last counts lines from the anchor, so an entry
    follows the RTL when lines above it move and fails when its text changes.
    """
    entries, problems = [], []
    for number, text in enumerate(read_text(path).split("\n"), 1):
        if text.startswith("#") or not text.strip():
            continue
        parts = [part.strip() for part in text.split(" | ")]
        where = "exclusions.txt:%d: " % number
        if len(parts) != 4:
            problems.append(where + "expected 4 fields separated by ' | '")
            continue
        name, anchor, span, reason = parts
        match = re.match(r"^(\d+)-(\d+)$", span)
        if name not in sources:
            problems.append(where + "%s is not an RTL file of the list" % name)
        elif not match or int(match.group(1)) > int(match.group(2)):
            problems.append(where + "bad line range %s" % span)
        elif len(reason.split()) < 6 or not reason.endswith("."):
            problems.append(where + "the reason is missing or not a sentence")
        else:
            source = sources[name]
            found = [index + 1 for index, line in enumerate(source) if line.strip() == anchor]
            if len(found) != 1:
                problems.append(where + "'%s' matches %d lines of %s, not one" % (anchor, len(found), name))
                continue
            first, last = found[0] + int(match.group(1)), found[0] + int(match.group(2))
            if last > len(source):
                problems.append(where + "range runs past the end of %s" % name)
            elif anchor.startswith("function ") and source[last - 1].strip() != "endfunction":
                problems.append(where + "line %d of %s is not the endfunction of %s" % (last, name, anchor))
            else:
                entries.append({"file": name, "first": first, "last": last, "reason": reason, "line": number,
                                "lines": 0, "covered": 0})
    return entries, problems


def excluded(entries, name, line):
    return any(entry["file"] == name and entry["first"] <= line <= entry["last"] for entry in entries)


# -----------------------------------------------------------------------------
# Cover points
# -----------------------------------------------------------------------------
def cover_plan(path):
    """(label, module, description) of every labelled cover property, and the count of cover properties."""
    text = read_text(path)
    modules = [(match.start(), match.group(1)) for match in COVER_MODULE.finditer(text)]

    def owner(position):
        names = [name for start, name in modules if start < position]
        return names[-1] if names else "-"

    descriptions = {match.group(2): match.group(1) for match in COVER_DESCRIPTION.finditer(text)}
    labels = [(match.group(1), owner(match.start()), descriptions.get(match.group(1)))
              for match in COVER_LABEL.finditer(text)]
    return labels, len(re.findall(r"\bcover\s+property\b", text))


def unit_of(module, modules):
    """Unit column of a cover point, shown when the cover file holds several modules."""
    if len(modules) < 2:
        return None
    prefix = os.path.commonprefix(sorted(modules))
    prefix = prefix[:prefix.rfind("_") + 1]
    return module[len(prefix):].replace("_cover", "") or module


def read_log_cover(path):
    points, tests, problems = {}, {}, []
    for text in read_text(path).splitlines():
        parts = text.split(" ", 4)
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
    body = [" ".join(text.ljust(width) for text, width in zip(row, widths)).rstrip() for row in [header] + rows]
    return [rule, body[0], rule] + body[1:] + [rule]


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description="Coverage report of a block's RTL")
    for option in ("title", "target", "merged", "annotate", "exclusions", "file-list", "cover-source", "results",
                   "tests", "report"):
        parser.add_argument("--" + option, required=True)
    parser.add_argument("--rtl-pattern", required=True, help="files of the list that are counted")
    parser.add_argument("--line-target", type=float, required=True)
    parser.add_argument("--branch-target", type=float, required=True)
    parser.add_argument("--log-cover", help="stimulus cover points counted from the logs")
    parser.add_argument("--known-issues", help="tests whose failure does not fail the run")
    parser.add_argument("--plan-table", help="write the cover point table as reStructuredText here")
    args = parser.parse_args(argv)

    failures = []
    listed = [text.strip() for text in read_text(args.file_list).splitlines()
              if text.strip() and not re.match(r"^\s*(#|//|[-+])", text)]
    rtl_files = [name for name in listed if fnmatch.fnmatch(name, args.rtl_pattern)]
    if not rtl_files:
        failures.append("no file of %s matches %s" % (args.file_list, args.rtl_pattern))
    sources = {name: read_text(name).split("\n") for name in rtl_files}

    # Tests
    tests = [text for text in read_text(args.tests).splitlines() if text.strip()]
    results = [text for text in read_text(args.results).splitlines() if text.strip()]
    known = set()
    if args.known_issues and os.path.isfile(args.known_issues):
        known = {text.split()[0] for text in read_text(args.known_issues).splitlines()
                 if text.strip() and not text.lstrip().startswith("#")}
    failed = [text for text in results if not text.startswith("PASS ")]
    if len(results) != len(tests):
        failures.append("%d tests listed, %d results" % (len(tests), len(results)))
    waived = {text for text in failed if len(text.split()) > 1 and text.split()[1].rstrip(":") in known}
    failures.extend("test failed: %s" % text for text in failed if text not in waived)

    try:
        points = read_points(args.merged)
    except (OSError, ValueError) as error:
        print("error: %s" % error)
        print("coverage: FAIL")
        return 1

    # Lines and branch arms
    entries, problems = read_exclusions(args.exclusions, sources)
    failures.extend(problems)
    arms = {key: count for key, count in points.items()
            if key[0] in sources and key[3] in ("line", "branch") and key[4] != "block"}
    rows, no_points, uncovered_lines, uncovered_arms = [], [], [], []
    for name in rtl_files:
        lines, problems = annotated_lines(args.annotate, name, sources[name])
        failures.extend(problems)
        if lines is None:
            no_points.append(name)
            continue
        counted = {line: hit for line, hit in lines.items() if not excluded(entries, name, line)}
        for entry in entries:
            if entry["file"] == name:
                spanned = [line for line in lines if entry["first"] <= line <= entry["last"]]
                entry["lines"] = len(spanned)
                entry["covered"] = sum(1 for line in spanned if lines[line])
                if not spanned:
                    failures.append("exclusions.txt:%d: the range holds no annotated line" % entry["line"])
        uncovered_lines += ["%s:%d: %s" % (name, line, sources[name][line - 1].strip())
                            for line, hit in sorted(counted.items()) if not hit]
        mine = {key: count for key, count in arms.items() if key[0] == name}
        kept = {key: count for key, count in mine.items() if not excluded(entries, name, key[1])}
        uncovered_arms += ["%s:%d col %d: %s %s" % key for key, count in sorted(kept.items()) if count == 0]
        rows.append((name, sum(counted.values()), len(counted), sum(1 for count in kept.values() if count > 0),
                     len(kept), len(lines) - len(counted), len(mine) - len(kept)))
    failures += ["%s has branch points but no annotated source" % name for name in no_points
                 if any(key[0] == name for key in arms)]
    total = ["Total"] + [sum(row[index] for row in rows) for index in range(1, 7)]
    line_percent, branch_percent = percent(total[1], total[2]), percent(total[3], total[4])
    if total[2] == 0 or total[4] == 0:
        failures.append("no line or branch point of the RTL was found")
    if line_percent < args.line_target:
        failures.append("line coverage %.2f%% is below %.0f%%" % (line_percent, args.line_target))
    if branch_percent < args.branch_target:
        failures.append("branch coverage %.2f%% is below %.0f%%" % (branch_percent, args.branch_target))
    failures += ["exclusions.txt:%d: %s has no coverage points" % (entry["line"], entry["file"])
                 for entry in entries if entry["file"] not in [row[0] for row in rows]]

    # Test plan cover points
    labels, properties = cover_plan(args.cover_source)
    names = [label for label, _, _ in labels]
    if not labels:
        failures.append("no cover property found in %s" % args.cover_source)
    if properties != len(labels):
        failures.append("%d cover properties in %s, %d of them labelled c_*" % (properties, args.cover_source,
                                                                           len(labels)))
    described = sum(1 for _, _, description in labels if description is not None)
    if args.plan_table and described != len(labels):
        failures.append("%d cover points in %s, %d with a description" % (len(labels), args.cover_source,
                                                                         described))
    if len(set(names)) != len(names):
        failures.append("a cover point label appears twice in %s" % args.cover_source)
    modules = sorted(set(module for _, module, _ in labels))
    users = user_points(points)
    cover_file = os.path.relpath(args.cover_source)
    per_test = {label: [] for label in names}
    for test in tests:
        path = os.path.join(os.path.dirname(args.merged), "tests", test, "coverage.dat")
        if os.path.isfile(path):
            for (point_file, label), count in user_points(read_points(path)).items():
                if point_file == cover_file and label in per_test and count > 0:
                    per_test[label].append(test)
    plan_rows = []
    for label, module, description in labels:
        count = users.get((cover_file, label), "missing")
        if count == "missing":
            failures.append("cover point %s missing from the coverage data" % label)
        elif count == 0:
            failures.append("cover point %s never hit" % label)
        plan_rows.append((label, unit_of(module, modules), description or "-", count, per_test[label]))
    plan_hit = sum(1 for row in plan_rows if row[3] != "missing" and row[3] > 0)
    points_hit, points_total = plan_hit, len(plan_rows)

    # Stimulus cover points
    if args.log_cover:
        log_points, log_tests, log_problems = read_log_cover(args.log_cover)
        if not log_points:
            failures.append("no log cover point in %s" % args.log_cover)
        failures.extend("log cover: %s" % problem for problem in log_problems)
        failures.extend("log cover point %s never hit" % name for name, point in log_points.items() if point[0] == 0)
        points_total += len(log_points)
        points_hit += sum(1 for count, _, _ in log_points.values() if count > 0)

    # Text
    out = ["%s coverage report (make %s)" % (args.title, args.target)]
    sections = []

    def section(title):
        sections.append(title)
        out.extend(["", "%d. %s" % (len(sections), title), ""])

    section("Run")
    out.append("Tests run with coverage on: %d, passed %d, failed %d." % (len(tests), len(results) - len(failed),
                                                                         len(failed)))
    out += ["  " + text + (" (known issue, does not fail the run)" if text in waived else "") for text in results]

    section("Line and branch coverage per file")
    out.append("Only the files of %s that match %s are counted. Lines and branch arms follow the method" % (
        args.file_list, args.rtl_pattern))
    out.append("of the block's test plan. Exclusions remove lines and arms inside an excluded range.")
    out.append("")
    out.append("%-28s %17s %8s %17s %8s %5s %5s" % ("File", "Lines hit/total", "Lines %", "Branches hit/total",
                                                    "Br. %", "Excl.", "Excl."))
    out.append("%-28s %17s %8s %17s %8s %5s %5s" % ("", "", "", "", "", "lines", "arms"))
    for row in rows + [total]:
        out.append("%-28s %8d/%-8d %8.2f %8d/%-8d %8.2f %5d %5d" % (
            row[0], row[1], row[2], percent(row[1], row[2]), row[3], row[4], percent(row[3], row[4]), row[5],
            row[6]))
    out.append("")
    out.append("Files of %s without any coverage point: %s" % (args.file_list, " ".join(no_points) or "none"))

    section("Exclusions (%s)" % args.exclusions)
    out.append("Each entry gives its lines now, the annotated lines it removes and how many of them were hit.")
    out.append("A hit on an excluded line is listed for review and does not change the verdict.")
    out.append("")
    out += ["  %s %d-%d (%d lines, %d hit): %s" % (entry["file"], entry["first"], entry["last"], entry["lines"],
                                                  entry["covered"], entry["reason"]) for entry in entries]
    out += [] if entries else ["  none"]

    section("Test plan cover points (%s)" % args.cover_source)
    unit_format = "%-9s " if len(modules) > 1 else ""
    head = ("Cover point", "Unit", "Hits", "Tests", "First tests that hit it")
    row_format = "%-34s " + unit_format + "%10s %6s  %s"
    out.append(row_format % (head if unit_format else head[:1] + head[2:]))
    for label, unit, _, count, tested in plan_rows:
        fields = (label, unit, count, len(tested), " ".join(tested[:4]) or "-")
        out.append(row_format % (fields if unit_format else fields[:1] + fields[2:]))
    out.append("Cover points hit: %d of %d." % (plan_hit, len(plan_rows)))

    if args.log_cover:
        section("Stimulus cover points from the logs")
        out.append("%-26s %10s %6s  %s" % ("Cover point", "Hits", "Tests", "Meaning"))
        for name, (count, test_count, description) in log_points.items():
            out.append("%-26s %10d %6d  %s" % (name, count, test_count, description))
            out.append("%-26s %10s %6s  tests: %s" % ("", "", "", " ".join(log_tests.get(name, "-").split(",")[:4])))

    section("Cover properties of the bound checkers (information, not part of the verdict)")
    checker_rows = sorted((name, label, count) for (name, label), count in users.items() if name != cover_file)
    out += ["  %-44s %-28s %10d" % row for row in checker_rows] or ["  none"]

    section("Uncovered lines")
    out += ["  " + text for text in uncovered_lines] or ["  none"]

    section("Uncovered branch arms")
    out += ["  " + text for text in uncovered_arms] or ["  none"]

    section("Verdict")
    summary = ("Line coverage %.2f%% (target %.0f%%), branch coverage %.2f%% (target %.0f%%), "
               "cover points hit %d of %d." % (line_percent, args.line_target, branch_percent, args.branch_target,
                                               points_hit, points_total))
    verdict = ["FAIL " + failure for failure in failures] + ["coverage: %s" % ("FAIL" if failures else "PASS")]
    out += [summary] + verdict
    with open(args.report, "w", encoding="utf-8") as handle:
        handle.write("\n".join(out) + "\n")

    if args.plan_table:
        table = rst_table(("Cover point", "Unit", "Description", "Hits", "Tests"),
                          [(label, unit or "-", description, str(count), str(len(tested)))
                           for label, unit, description, count, tested in plan_rows])
        with open(args.plan_table, "w", encoding="utf-8") as handle:
            handle.write("\n".join(table) + "\n")

    print("line coverage %.2f%%, branch coverage %.2f%%, cover points %d of %d" % (
        line_percent, branch_percent, points_hit, points_total))
    print("\n".join(verdict))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
