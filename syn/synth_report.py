#!/usr/bin/env python3
# =============================================================================
# synth_report.py
# Cell and flip-flop counts per unit from Yosys statistics
# =============================================================================
import argparse
import gzip
import json
import re
import sys

CELL_LIMIT = 120000
FLIP_FLOP_LIMIT = 25000


def sequential_cells(liberty_path):
    opener = gzip.open if liberty_path.endswith(".gz") else open
    flops, latches, cell = set(), set(), None
    with opener(liberty_path, "rt") as liberty:
        for line in liberty:
            match = re.match(r"\s*cell\s*\(\s*\"?([\w]+)\"?\s*\)", line)
            if match:
                cell = match.group(1)
            elif cell and re.match(r"\s*ff\s*\(", line):
                flops.add(cell)
            elif cell and re.match(r"\s*latch\s*\(", line):
                latches.add(cell)
    return flops, latches


def clean(name):
    return name[1:] if name.startswith("\\") else name


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stat", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--seq-lib", required=True)
    parser.add_argument("--macro", action="append", default=[])
    parser.add_argument("--out", required=True)
    parser.add_argument("--cell-limit", type=int, default=CELL_LIMIT)
    parser.add_argument("--flop-limit", type=int, default=FLIP_FLOP_LIMIT)
    parser.add_argument("--target", default="synth", help="make target named in the report")
    parser.add_argument("--informational", action="store_true",
                        help="report the limits without judging them (run with unit boundaries kept)")
    arguments = parser.parse_args()

    flops, latches = sequential_cells(arguments.seq_lib)
    macros = set(arguments.macro)
    # Yosys logs Liberty reading ahead of the JSON text
    with open(arguments.stat) as handle:
        text = handle.read()
    statistics = json.loads(text[text.index("\n{") + 1:] if not text.startswith("{") else text)
    modules = {clean(name): data for name, data in statistics["modules"].items()}
    if arguments.top not in modules:
        sys.exit(f"synth_report: top {arguments.top} missing from {arguments.stat}")

    # Own counts of each module, then totals through the hierarchy
    own, children = {}, {}
    for name, data in modules.items():
        counts = {"cells": 0, "flip_flops": 0, "latches": 0, "macros": 0}
        children[name] = {}
        for cell_type, number in data["num_cells_by_type"].items():
            cell_type = clean(cell_type)
            if cell_type in modules:
                children[name][cell_type] = number
            elif cell_type in macros:
                counts["macros"] += number
            elif cell_type.startswith("$"):
                sys.exit(f"synth_report: unmapped cell {cell_type} in {name}")
            else:
                counts["cells"] += number
                counts["flip_flops"] += number if cell_type in flops else 0
                counts["latches"] += number if cell_type in latches else 0
        own[name] = counts

    def total(name):
        counts = dict(own[name])
        for child, number in children[name].items():
            for key, value in total(child).items():
                counts[key] += number * value
        return counts

    def macro_types(name, factor, found):
        for cell_type, number in modules[name]["num_cells_by_type"].items():
            cell_type = clean(cell_type)
            if cell_type in macros:
                found[cell_type] = found.get(cell_type, 0) + factor * number
            elif cell_type in modules:
                macro_types(cell_type, factor * number, found)
        return found

    def scaled(counts, number):
        return {key: number * value for key, value in counts.items()}

    def natural(name):
        return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", name)]

    # Elaboration names a unit module after its instance path (fu_in$fu_top.u_in,
    # fu_vtx_hist$fu_vtx_top.g_hist[3].u_hist), so each instance has a row.
    rows, by_module = [], {}
    for child, number in sorted(children[arguments.top].items(), key=lambda item: natural(item[0])):
        module, _, path = child.partition("$")
        instance = path.split(".", 1)[-1] if path else "-"
        counts = scaled(total(child), number)
        rows.append((module, instance, number, counts))
        by_module.setdefault(module, []).append((number, counts))
    for module, entries in sorted(by_module.items()):
        if len(entries) > 1:
            summed = {key: sum(counts[key] for _, counts in entries) for key in entries[0][1]}
            rows.append((module, "all", sum(number for number, _ in entries), summed))
    rows.append(("(top level)", "-", 1, own[arguments.top]))
    design = total(arguments.top)

    lines = [
        "# Synthesis of %s on ASAP7 RVT, slow corner (make %s)" % (arguments.top, arguments.target),
        "# Cells are standard cells, macros excluded. Flip-flops are counted in the cells.",
        "",
        "%-20s %-20s %9s %9s %11s %8s %7s" % (
            "unit", "instance", "instances", "cells", "flip_flops", "latches", "macros"),
    ]
    for module, instance, number, counts in rows:
        lines.append("%-20s %-20s %9d %9d %11d %8d %7d" % (
            module, instance, number, counts["cells"], counts["flip_flops"], counts["latches"],
            counts["macros"]))
    lines.append("%-20s %-20s %9s %9d %11d %8d %7d" % (
        "total", "-", "-", design["cells"], design["flip_flops"], design["latches"],
        design["macros"]))
    lines += ["", "%-41s %9s" % ("macro", "instances")]
    for name, number in sorted(macro_types(arguments.top, 1, {}).items()):
        lines.append("%-41s %9d" % (name, number))

    checks = [("cells", design["cells"], arguments.cell_limit),
              ("flip_flops", design["flip_flops"], arguments.flop_limit)]
    lines += ["", "%-16s %9s %2s %9s %s" % ("check", "value", "", "limit", "result")]
    failed = False
    for name, value, limit in checks:
        result = "PASS" if value < limit else "FAIL"
        if arguments.informational:
            result = "not judged, unit boundaries kept"
        failed |= result == "FAIL"
        lines.append("%-16s %9d %2s %9d %s" % (name, value, "<", limit, result))

    with open(arguments.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
