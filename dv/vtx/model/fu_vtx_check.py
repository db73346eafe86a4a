#!/usr/bin/env python3
# =============================================================================
# fu_vtx_check.py
# Compares a vertex finder simulation log with the model
# =============================================================================

import argparse
import os
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, here)
sys.path.insert(0, os.path.join(here, "..", "..", "model"))

from fu_log_check import (BIT, HEX16, LogChecker, check, event_result, parse_apb, parse_bit,  # noqa: E402
                          parse_common)
from fu_log_check import parse_log as parse_any_log  # noqa: E402
from fu_vtx_model import FLAG_NAMES, REGISTER_NAMES, Sizes, VtxModel  # noqa: E402

SIZE_KEYS = {"TRACK_LINKS": "track_links", "LINK_TRACKS": "link_tracks", "OUTPUT_LINKS": "output_links"}

GLOBAL_REPORT_LIMIT = 60


# -----------------------------------------------------------------------------
# Log parsing
# -----------------------------------------------------------------------------

class Cycle:
    def __init__(self):
        self.reset = None
        self.words = {}
        self.outputs = {}
        self.apb = None
        self.irq = None


def parse_fields(kind, fields):
    if kind in ("RESET", "IRQ"):
        return parse_bit(fields)
    if kind in ("IN", "OUT"):
        if len(fields) != 3 or not fields[0].isdigit() or not HEX16.match(fields[1]) or fields[2] not in BIT:
            return None
        return int(fields[0]), int(fields[1], 16), int(fields[2])
    if kind == "APB":
        return parse_apb(fields, setup=True)
    return parse_common(kind, fields)


def store_word(entry, kind, value, cycle):
    link, tdata, tlast = value
    table = entry.words if kind == "IN" else entry.outputs
    problem = None
    if link in table:
        problem = "second %s word of link %d in cycle %d" % (kind, link, cycle)
    table[link] = (tdata, tlast)
    return problem


def parse_log(path):
    """Per-cycle contents of a log, its CONFIG settings, END cycle and parse errors."""
    cycles, config, end, errors = parse_any_log(path, parse_fields, Cycle, ("IN", "OUT"), store_word,
                                                reset_first=False)
    if 0 not in cycles or cycles[0].reset is None:
        errors.append("no RESET line at cycle 0")
    return cycles, config, end, errors


# -----------------------------------------------------------------------------
# Replay
# -----------------------------------------------------------------------------

def flag_text(flags):
    names = [FLAG_NAMES[bit] for bit in range(len(FLAG_NAMES)) if (flags >> bit) & 1]
    return "|".join(names) if names else "none"


def register_name(address):
    return REGISTER_NAMES.get(address, "%04x" % address)


class Checker(LogChecker):
    def __init__(self, cycles, config, end):
        LogChecker.__init__(self, Sizes(), SIZE_KEYS, config)
        self.model = VtxModel(self.sizes)
        self.cycles = cycles
        self.end = end
        self.apb_checked = 0
        self.words_checked = 0

    def compare_outputs(self, cycle, seen, expected):
        for link in range(self.sizes.output_links):
            want = expected.get(link)
            got = seen.get(link)
            if want is None and got is None:
                continue
            if want is None:
                self.fail(None, "cycle %d: output link %d word %016x tlast %d, none expected"
                          % (cycle, link, got[0], got[1]))
                continue
            data, last, record = want
            self.words_checked += 1
            if got is None:
                self.fail(record, "cycle %d: output link %d has no word, expected %016x tlast %d"
                          % (cycle, link, data, last))
            elif got != (data, last):
                self.fail(record, "cycle %d: output link %d seen %016x tlast %d, expected %016x tlast %d%s"
                          % (cycle, link, got[0], got[1], data, last, self.explain(got[0], data, last)))
        for link in seen:
            if link >= self.sizes.output_links:
                self.fail(None, "cycle %d: word on output link %d beyond OUTPUT_LINKS" % (cycle, link))

    @staticmethod
    def explain(seen, expected, last):
        if last:
            return " (vertex z0_0 %d valid0 %d z0_1 %d valid1 %d, expected z0_0 %d valid0 %d z0_1 %d valid1 %d)" % (
                signed10(seen), (seen >> 10) & 1, signed10(seen >> 16), (seen >> 26) & 1,
                signed10(expected), (expected >> 10) & 1, signed10(expected >> 16), (expected >> 26) & 1)
        return " (header id %04x mode %d flags %s sum0 %d sum1 %d, expected id %04x mode %d flags %s sum0 %d sum1 %d)" % (
            seen & 0xFFFF, (seen >> 16) & 3, flag_text((seen >> 18) & 0x3F), (seen >> 24) & 0x7FFFF,
            (seen >> 43) & 0x7FFFF, expected & 0xFFFF, (expected >> 16) & 3, flag_text((expected >> 18) & 0x3F),
            (expected >> 24) & 0x7FFFF, (expected >> 43) & 0x7FFFF)

    def check_apb(self, cycle, seen, expect, active_release):
        write, address, data, strobes, error, setup = seen
        name = "%s %s" % ("write" if write else "read", register_name(address))
        if expect is None:
            self.fail(None, "apb cycle %d: %s completed while the logic is in reset" % (cycle, name))
            return
        self.apb_checked += 1
        if active_release is not None and setup >= active_release and cycle != setup + 1:
            self.fail(None, "apb cycle %d: %s set up in cycle %d took %d wait states"
                      % (cycle, name, setup, cycle - setup - 1))
        if error != expect.error:
            self.fail(None, "apb cycle %d: %s data %08x strobes %x pslverr %d, expected %d%s"
                      % (cycle, name, data, strobes, error, expect.error,
                         " (%s)" % expect.note if expect.note else ""))
            return
        if write:
            return
        expected = 0 if expect.error else expect.data
        if data != expected:
            self.fail(None, "apb cycle %d: %s returned %08x, expected %08x" % (cycle, name, data, expected))

    def run(self):
        model = self.model
        cycles = self.cycles
        reset = 0
        irq = None
        irq_failed = False
        last = self.end if self.end is not None else (max(cycles) if cycles else 0)
        for cycle in range(last + 1):
            entry = cycles.get(cycle) or Cycle()
            if entry.reset is not None:
                reset = entry.reset
            if entry.irq is not None:
                irq = entry.irq
            apb = None
            if entry.apb is not None:
                write, address, data, strobes, _, _ = entry.apb
                apb = (write, address, data, strobes)
            outputs, expected_irq, expect = model.step(cycle, reset, entry.words, apb)
            if cycle == 0:
                continue
            self.compare_outputs(cycle, entry.outputs, outputs)
            if irq is None:
                self.fail(None, "no IRQ line at cycle 1")
                irq = expected_irq
            if irq != expected_irq:
                if not irq_failed:
                    self.fail(None, "irq cycle %d: seen %d, expected %d" % (cycle, irq, expected_irq))
                irq_failed = True
            else:
                irq_failed = False
            if entry.apb is not None:
                self.check_apb(cycle, entry.apb, expect, model.release)

    def event_lines(self):
        lines = []
        passed = failed = emitted = 0
        for record in self.model.events:
            problems = list(self.failures.get(id(record), []))
            if record.fate == "emitted":
                emitted += 1
                result = "emitted flags %s" % flag_text(record.flags)
            elif record.fate == "discarded":
                result = "discarded for spacing"
            elif record.fate == "reset":
                result = "lost in reset"
            else:
                result = "still in flight at END"
                problems.append("event did not complete before END")
            head = "event %04x C=%d" % (record.event_id, record.close)
            if event_result(lines, head, result, problems):
                passed += 1
            else:
                failed += 1
        return lines, passed, failed, emitted

    def summary_lines(self):
        return ["check: %d output words, %d APB transfers compared" % (self.words_checked, self.apb_checked)]


def signed10(value):
    value &= 0x3FF
    return value - 1024 if value & 0x200 else value


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def main(argv=None):
    parser = argparse.ArgumentParser(description="Check a vertex finder simulation log against the model")
    parser.add_argument("log")
    parser.add_argument("--expect-emitted", type=int, default=None,
                        help="number of emitted events the scenario intends")
    parser.add_argument("--expect-discarded", type=int, default=None,
                        help="number of closes discarded for spacing the scenario intends")
    parser.add_argument("--report", default=None)
    args = parser.parse_args(argv)

    def closing_checks(checker, emitted):
        others = []
        discarded = sum(1 for record in checker.model.events if record.fate == "discarded")
        if args.expect_emitted is not None and emitted != args.expect_emitted:
            others.append("scenario intends %d emitted events, the model emitted %d" % (args.expect_emitted,
                                                                                       emitted))
        if args.expect_discarded is not None and discarded != args.expect_discarded:
            others.append("scenario intends %d discarded closes, the model discarded %d"
                          % (args.expect_discarded, discarded))
        if emitted == 0 and checker.apb_checked == 0:
            others.append("nothing was compared")
        return others

    return check(args.log, args.report, parse_log, Checker, closing_checks, GLOBAL_REPORT_LIMIT)


if __name__ == "__main__":
    sys.exit(main())
