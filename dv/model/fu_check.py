#!/usr/bin/env python3
# =============================================================================
# fu_check.py
# Compares a simulation log with the reference model
# =============================================================================

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from fu_log_check import (BIT, HEX16, LogChecker, LogReader, check, crash_text, event_result,  # noqa: E402
                          parse_apb, parse_bit, parse_common)
from fu_model import FLAG_NAMES, HEADER_FLAG_MASK, LINKS, FuModel, Sizes  # noqa: E402

SIZE_KEYS = {"TRACKS": "tracks", "HADRONIC": "hadronic", "EM": "em", "MUONS": "muons",
             "PAIR_UNITS": "pair_units", "LINK_LANES": "link_lanes", "CANDIDATES": "candidates"}

GLOBAL_REPORT_LIMIT = 50


# -----------------------------------------------------------------------------
# Log parsing
# -----------------------------------------------------------------------------

class Cycle:
    def __init__(self):
        self.reset = None
        self.words = {}
        self.apb = None
        self.ready = None
        self.out = None
        self.present = None
        self.irq = None


class CorrelatorLogReader(LogReader):
    word_kinds = ("IN",)

    def __init__(self):
        LogReader.__init__(self)
        self.first_kind = None

    def parse_fields(self, kind, fields):
        if kind in ("RESET", "READY", "IRQ"):
            return parse_bit(fields)
        if kind == "IN":
            if len(fields) != 3 or fields[0] not in LINKS or not HEX16.match(fields[1]) or fields[2] not in BIT:
                return None
            return fields[0], int(fields[1], 16), int(fields[2])
        if kind == "APB":
            return parse_apb(fields, setup=False)
        if kind == "OUT":
            if len(fields) != 2 or not HEX16.match(fields[0]) or fields[1] not in BIT:
                return None
            return int(fields[0], 16), int(fields[1])
        if kind == "PRESENT":
            if len(fields) != 1 or not HEX16.match(fields[0]):
                return None
            return int(fields[0], 16)
        return parse_common(kind, fields)

    def new_cycle(self):
        return Cycle()

    def store_word(self, entry, kind, value, cycle):
        link, tdata, tlast = value
        problem = None
        if link in entry.words:
            problem = "second %s word in cycle %d" % (link, cycle)
        entry.words[link] = (tdata, tlast)
        return problem

    def note_line(self, number, cycle, kind):
        if self.first_kind is None:
            self.first_kind = kind
            if kind != "RESET":
                self.errors.append("line %d: first line is %s, not RESET" % (number, kind))


# -----------------------------------------------------------------------------
# Replay
# -----------------------------------------------------------------------------

class Checker(LogChecker):
    def __init__(self, cycles, config, end):
        LogChecker.__init__(self, Sizes(), SIZE_KEYS, config)
        self.model = FuModel(self.sizes)
        self.cycles = cycles
        self.end = end
        self.unexpected_open = False
        self.observed = []

    def out_mismatch(self, cycle, observed, expected):
        model = self.model
        if expected is not None:
            data, last, record = expected
            if observed is None:
                self.fail(record, "cycle %d: no handshake, expected %016x tlast %d" % (cycle, data, last))
            elif observed != (data, last):
                self.fail(record, "cycle %d: seen %016x tlast %d, expected %016x tlast %d"
                          % (cycle, observed[0], observed[1], data, last))
            return
        if observed is None:
            return
        data, last = observed
        if model.current is not None:
            self.fail(model.current, "cycle %d: handshake %016x tlast %d while the model holds the word"
                      % (cycle, data, last))
            return
        if not self.unexpected_open:
            kind = "header id %04x" % (data & 0xFFFF) if data >> 63 else "candidate word"
            self.fail(None, "out cycle %d: unexpected %s %016x" % (cycle, kind, data))
        self.unexpected_open = not last

    def collect(self, cycle, observed):
        if observed is None:
            return
        data, last = observed
        if data >> 63:
            self.observed.append([data & 0xFFFF, cycle, None])
        if last and self.observed and self.observed[-1][2] is None:
            self.observed[-1][2] = cycle

    def seen_latency(self, record):
        for event_id, _, last in self.observed:
            if event_id == record.event_id and last is not None and last > record.close:
                return "seen latency %d" % (last - record.close)
        return "no event with this ID seen"

    def run(self):
        model = self.model
        cycles = self.cycles
        self.sample_transfers()
        order = sorted(cycles)
        if order and cycles[order[0]].reset != 0:
            self.fail(None, "log: rst_n is not asserted at the first edge")
        observed_irq = 0
        irq_mismatch = False
        index = 0
        cycle = None
        while True:
            candidates = []
            if index < len(order):
                candidates.append(order[index])
            if cycle is not None:
                wake = model.next_wake(cycle)
                if wake is not None:
                    candidates.append(wake)
            if not candidates:
                break
            cycle = min(candidates)
            if self.end is not None and cycle > self.end:
                break
            entry = cycles.get(cycle)
            if entry is not None:
                index += 1
            else:
                entry = Cycle()

            if entry.reset is not None:
                model.set_rst_n(cycle, entry.reset)
            if entry.ready is not None:
                model.tready = entry.ready
            if entry.irq is not None:
                observed_irq = entry.irq

            expected_irq = model.irq_value(cycle)
            if observed_irq != expected_irq:
                if not irq_mismatch:
                    self.fail(None, "irq cycle %d: seen %d, expected %d" % (cycle, observed_irq, expected_irq))
                irq_mismatch = True
            else:
                irq_mismatch = False

            apb = None
            if entry.apb is not None:
                write, address, data, strobes, _ = entry.apb
                apb = (write, address, data, strobes)
            handshake, _, present, expect = model.edge(cycle, entry.words, apb)

            self.out_mismatch(cycle, entry.out, handshake)
            self.collect(cycle, entry.out)

            if present != entry.present:
                record = model.current
                if present is None:
                    self.fail(record, "cycle %d: PRESENT %016x not expected" % (cycle, entry.present))
                elif entry.present is None:
                    self.fail(record, "cycle %d: no PRESENT, expected %016x" % (cycle, present))
                else:
                    self.fail(record, "cycle %d: PRESENT %016x, expected %016x" % (cycle, entry.present, present))

            if entry.apb is not None:
                self.check_apb(cycle, entry.apb, expect)

    def sample_transfers(self):
        """Move each transfer to the edge before its completion, where it is decided."""
        for cycle in sorted(self.cycles):
            entry = self.cycles[cycle]
            if entry.apb is None:
                continue
            sample = self.cycles.setdefault(cycle - 1, Cycle())
            if sample.apb is not None:
                self.fail(None, "apb cycle %d: transfer completes one cycle after another transfer" % cycle)
                continue
            sample.apb = entry.apb
            entry.apb = None

    def check_apb(self, cycle, seen, expect):
        write, address, data, strobes, error = seen
        name = "%s %04x" % ("W" if write else "R", address)
        if expect is None:
            self.fail(None, "apb cycle %d: %s completes with edge %d, where the logic is in reset"
                      % (cycle, name, cycle + 1))
            return
        if error != expect.error:
            self.fail(None, "apb cycle %d: %s pslverr %d, expected %d" % (cycle, name, error, expect.error))
            return
        if write:
            return
        if (data ^ expect.data) & ~expect.dont_care & 0xFFFFFFFF:
            self.fail(None, "apb cycle %d: %s read %08x, expected %08x (don't care %08x)"
                      % (cycle, name, data, expect.data, expect.dont_care))
            return
        if expect.observe is not None:
            expect.observe(data)

    def event_lines(self):
        lines = []
        passed = 0
        failed = 0
        emitted = 0
        for record in self.model.events:
            problems = list(self.failures.get(id(record), []))
            if record.fate == "emitted":
                emitted += 1
                latency = "latency %d" % (record.end - record.close)
                result = "emitted"
            elif record.fate == "dropped":
                latency = "latency -"
                result = "dropped at output in cycle %d" % record.end
            elif record.fate == "discarded":
                latency = "latency -"
                result = "discarded at close"
            elif record.fate == "reset":
                latency = "latency -"
                result = "lost in reset at cycle %d" % record.end
            elif record.fate == "unpredictable":
                latency = "latency -"
                result = "cannot be modelled"
                problems.append(record.error)
            else:
                latency = "latency -"
                result = "still in flight at END"
                problems.append("event did not complete before END")
            if problems and record.fate in ("emitted", "pending", "dropped"):
                latency = "%s, %s" % (latency.replace("latency", "expected latency"), self.seen_latency(record))
            head = "event %04x C=%d %s" % (record.event_id, record.close, latency)
            if event_result(lines, head, result, problems):
                passed += 1
            else:
                failed += 1
        return lines, passed, failed, emitted


def replay(handle):
    """Reads the whole log, then replays it."""
    reader = CorrelatorLogReader()
    reader.read(handle)
    end = reader.end
    if end is None and reader.cycles:
        end = max(reader.cycles)
    checker = Checker(reader.cycles, reader.config, end)
    try:
        checker.run()
    except Exception as error:  # a model crash is a failure, never a pass
        reader.errors.append(crash_text(error))
    return checker, reader.config, reader.errors


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def reached(checker, bit):
    """True when an emitted event carries the flag bit in the model's result."""
    return any(record.fate == "emitted" and record.result is not None and record.result.flags >> bit & 1
               for record in checker.model.events)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check a Fusilier-PF simulation log against the model")
    parser.add_argument("log", help="simulation log, or - to read it from standard input")
    parser.add_argument("--expect-events", type=int, default=None,
                        help="number of event closes the test expects (0 allows a log without events)")
    parser.add_argument("--reaches", nargs="+", default=[], choices=FLAG_NAMES[:HEADER_FLAG_MASK.bit_length()],
                        metavar="FLAG", help="header flags that at least one emitted event must carry")
    parser.add_argument("--report", default=None)
    args = parser.parse_args(argv)

    def closing_checks(checker, emitted):
        if args.expect_events is not None:
            if len(checker.model.events) != args.expect_events:
                return ["expected %d events, the model saw %d closes"
                        % (args.expect_events, len(checker.model.events))]
        elif emitted == 0:
            return ["no event was emitted and compared"]
        return ["no emitted event carries %s, which the test must reach" % name
                for name in args.reaches if not reached(checker, FLAG_NAMES.index(name))]

    return check(args.log, args.report, replay, closing_checks, GLOBAL_REPORT_LIMIT)


if __name__ == "__main__":
    sys.exit(main())
