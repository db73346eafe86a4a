#!/usr/bin/env python3
# =============================================================================
# fu_vtx_check.py
# Compares a vertex finder simulation log with the model
# =============================================================================

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(1, os.path.join(HERE, "..", "..", "model"))

from fu_log_check import (BIT, HEX16, LogChecker, LogReader, check, event_result,  # noqa: E402
                          parse_apb, parse_bit, parse_common, replay_lines)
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


class VertexLogReader(LogReader):
    word_kinds = ("IN", "OUT")

    def __init__(self):
        LogReader.__init__(self)
        self.reset_at_zero = False

    def parse_fields(self, kind, fields):
        if kind in ("RESET", "IRQ"):
            return parse_bit(fields)
        if kind in ("IN", "OUT"):
            if len(fields) != 3 or not fields[0].isdigit() or not HEX16.match(fields[1]) or fields[2] not in BIT:
                return None
            return int(fields[0]), int(fields[1], 16), int(fields[2])
        if kind == "APB":
            return parse_apb(fields, setup=True)
        return parse_common(kind, fields)

    def new_cycle(self):
        return Cycle()

    def store_word(self, entry, kind, value, cycle):
        link, tdata, tlast = value
        table = entry.words if kind == "IN" else entry.outputs
        problem = None
        if link in table:
            problem = "second %s word of link %d in cycle %d" % (kind, link, cycle)
        table[link] = (tdata, tlast)
        return problem

    def note_line(self, number, cycle, kind):
        if kind == "RESET" and cycle == 0:
            self.reset_at_zero = True

    def finish(self):
        LogReader.finish(self)
        if not self.reset_at_zero:
            self.errors.append("no RESET line at cycle 0")


# -----------------------------------------------------------------------------
# Replay
# -----------------------------------------------------------------------------

def flag_text(flags):
    names = [FLAG_NAMES[bit] for bit in range(len(FLAG_NAMES)) if (flags >> bit) & 1]
    return "|".join(names) if names else "none"


def register_name(address):
    return REGISTER_NAMES.get(address, "%04x" % address)


class Checker(LogChecker):
    def __init__(self, cycles, config):
        LogChecker.__init__(self, Sizes(), SIZE_KEYS, config)
        self.model = VtxModel(self.sizes)
        self.cycles = cycles
        self.apb_checked = 0
        self.words_checked = 0
        self.reset = 0
        self.irq = None
        self.irq_failed = False
        self.next_cycle = 0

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
        completion = cycle + 1
        if expect is None:
            self.fail(None, "apb cycle %d: %s decided while the logic is in reset" % (completion, name))
            return
        self.apb_checked += 1
        if active_release is not None and setup >= active_release and completion != setup + 2:
            self.fail(None, "apb cycle %d: %s set up in cycle %d took %d wait states, expected 1"
                      % (completion, name, setup, completion - setup - 1))
        if error != expect.error:
            self.fail(None, "apb cycle %d: %s data %08x strobes %x pslverr %d, expected %d%s"
                      % (completion, name, data, strobes, error, expect.error,
                         " (%s)" % expect.note if expect.note else ""))
            return
        if write:
            return
        expected = 0 if expect.error else expect.data
        if data != expected:
            self.fail(None, "apb cycle %d: %s returned %08x, expected %08x" % (completion, name, data, expected))

    def check_cycle(self, cycle, entry):
        model = self.model
        if entry.reset is not None:
            self.reset = entry.reset
        if entry.irq is not None:
            self.irq = entry.irq
        apb = None
        if entry.apb is not None:
            write, address, data, strobes, _, _ = entry.apb
            apb = (write, address, data, strobes)
        outputs, expected_irq, expect = model.step(cycle, self.reset, entry.words, apb)
        if cycle == 0:
            return
        self.compare_outputs(cycle, entry.outputs, outputs)
        if self.irq is None:
            self.fail(None, "no IRQ line at cycle 1")
            self.irq = expected_irq
        if self.irq != expected_irq:
            if not self.irq_failed:
                self.fail(None, "irq cycle %d: seen %d, expected %d" % (cycle, self.irq, expected_irq))
            self.irq_failed = True
        else:
            self.irq_failed = False
        if entry.apb is not None:
            self.check_apb(cycle, entry.apb, expect, model.release)

    def run_until(self, last):
        """Replays every cycle up to last that is not replayed yet, and forgets them.

        A transfer is logged in the cycle it completes and replayed in its first
        access cycle, the one before, so cycle last + 1 must be read whole.
        """
        while self.next_cycle <= last:
            entry = self.cycles.pop(self.next_cycle, None) or Cycle()
            completing = self.cycles.get(self.next_cycle + 1)
            if completing is not None and completing.apb is not None:
                if entry.apb is not None:
                    self.fail(None, "apb cycle %d: transfer completes one cycle after another transfer"
                              % (self.next_cycle + 1))
                else:
                    entry.apb = completing.apb
                completing.apb = None
            self.check_cycle(self.next_cycle, entry)
            self.next_cycle += 1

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
            if event_result(lines, "event %04x C=%d" % (record.event_id, record.close), result, problems):
                passed += 1
            else:
                failed += 1
        return lines, passed, failed, emitted

    def summary_lines(self):
        return ["check: %d output words, %d APB transfers compared" % (self.words_checked, self.apb_checked)]


def check_lines(handle):
    return replay_lines(handle, VertexLogReader(), Checker)


def signed10(value):
    value &= 0x3FF
    return value - 1024 if value & 0x200 else value


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def main(argv=None):
    parser = argparse.ArgumentParser(description="Check a vertex finder simulation log against the model")
    parser.add_argument("log", help="simulation log, or - to read it from standard input")
    parser.add_argument("--expect-emitted", type=int, default=None,
                        help="number of emitted events the scenario intends")
    parser.add_argument("--expect-discarded", type=int, default=None,
                        help="number of closes discarded for spacing the scenario intends")
    parser.add_argument("--report", default=None)
    args = parser.parse_args(argv)

    def closing_checks(checker, emitted):
        problems = []
        discarded = sum(1 for record in checker.model.events if record.fate == "discarded")
        if args.expect_emitted is not None and emitted != args.expect_emitted:
            problems.append("scenario intends %d emitted events, the model emitted %d" % (args.expect_emitted, emitted))
        if args.expect_discarded is not None and discarded != args.expect_discarded:
            problems.append("scenario intends %d discarded closes, the model discarded %d"
                            % (args.expect_discarded, discarded))
        if emitted == 0 and checker.apb_checked == 0:
            problems.append("nothing was compared")
        return problems

    return check(args.log, args.report, check_lines, closing_checks, GLOBAL_REPORT_LIMIT)


if __name__ == "__main__":
    sys.exit(main())
