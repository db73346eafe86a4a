# =============================================================================
# fu_block_check.py
# Log replay shared by the vertex finder and jet engine checkers
# =============================================================================

import argparse

from fu_block_model import RESET_RELEASE_EDGES
from fu_log_check import BIT, HEX16, LogChecker, LogReader, check, event_result, parse_apb, parse_bit, parse_common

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


def parse_word(fields):
    """Link, tdata and tlast of an IN or OUT line, or None."""
    if len(fields) != 3 or not fields[0].isdigit() or not HEX16.match(fields[1]) or fields[2] not in BIT:
        return None
    return int(fields[0]), int(fields[1], 16), int(fields[2])


class BlockLogReader(LogReader):
    """RESET, IRQ, IN, OUT and APB lines of a block's log, with a RESET line due at cycle 0.

    A block whose OUT lines differ gives parse_out(fields).
    """

    word_kinds = ("IN", "OUT")

    def __init__(self):
        LogReader.__init__(self)
        self.reset_at_zero = False

    def parse_out(self, fields):
        return parse_word(fields)

    def parse_fields(self, kind, fields):
        if kind in ("RESET", "IRQ"):
            return parse_bit(fields)
        if kind == "IN":
            return parse_word(fields)
        if kind == "OUT":
            return self.parse_out(fields)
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

def flag_text(names, flags):
    text = [names[bit] for bit in range(len(names)) if (flags >> bit) & 1]
    return "|".join(text) if text else "none"


class BlockChecker(LogChecker):
    """Replay of a block's log on its model, cycle by cycle.

    The block gives the model, register_name(address), flag_text(flags),
    compare_outputs(cycle, entry, expected), emitted_text(record) and, where
    it checks input words before the model takes them, check_inputs(cycle,
    entry). apb_taken names the cycle in which a transfer is taken.
    """

    apb_taken = "taken"

    def __init__(self, cycles, config, sizes, size_keys):
        LogChecker.__init__(self, sizes, size_keys, config)
        self.cycles = cycles
        self.apb_checked = 0
        self.words_checked = 0
        self.reset = 0
        self.first_reset = None
        self.irq = None
        self.irq_failed = False
        self.next_cycle = 0
        self.reset_cycles = set()

    def check_inputs(self, cycle, entry):
        pass

    def active(self, cycle):
        """The logic is out of reset in cycle, the one after the last stepped at most."""
        if cycle == self.next_cycle + 1:
            return self.model.active_next()
        return cycle not in self.reset_cycles

    def completion_cycle(self, first_access, last):
        """Cycle up to last in which a transfer completes, or None.

        The transfer completes in the first cycle out of reset after a cycle
        out of reset that samples it, from its first access cycle on.
        """
        for cycle in range(first_access + 1, last + 1):
            if self.active(cycle - 1) and self.active(cycle):
                return cycle
        return None

    def check_apb(self, cycle, seen, expect):
        write, address, data, strobes, error, setup = seen
        name = "%s %s" % ("write" if write else "read", self.register_name(address))
        completion = cycle + 1
        if expect is None:
            self.fail(None, "apb cycle %d: %s %s while the logic is in reset" % (completion, name, self.apb_taken))
            return
        self.apb_checked += 1
        expected_completion = self.completion_cycle(setup + 1, completion)
        if expected_completion is None:
            self.fail(None, "apb cycle %d: %s set up in cycle %d completed in a cycle in reset"
                      % (completion, name, setup))
        elif expected_completion != completion:
            self.fail(None, "apb cycle %d: %s set up in cycle %d took %d wait states, expected completion in cycle %d"
                      % (completion, name, setup, completion - setup - 1, expected_completion))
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
            if self.reset == 0 and self.first_reset is None:
                self.first_reset = cycle
        if entry.irq is not None:
            self.irq = entry.irq
        apb = None
        if entry.apb is not None:
            write, address, data, strobes, _, _ = entry.apb
            apb = (write, address, data, strobes)
        self.check_inputs(cycle, entry)
        outputs, expected_irq, expect = model.step(cycle, self.reset, entry.words, apb)
        if not model.active_logic(cycle):
            self.reset_cycles.add(cycle)
        # At power-on the flops are unknown until the first reset has passed
        # both synchronizer stages. The outputs are defined from the second
        # cycle after the first one that ends with rst_n low.
        if self.first_reset is None or cycle < self.first_reset + RESET_RELEASE_EDGES:
            return
        self.compare_outputs(cycle, entry, outputs)
        if self.irq is None:
            self.fail(None, "no IRQ line at cycle %d, the first with defined outputs" % cycle)
            self.irq = expected_irq
        if self.irq != expected_irq:
            if not self.irq_failed:
                self.fail(None, "irq cycle %d: seen %d, expected %d" % (cycle, self.irq, expected_irq))
            self.irq_failed = True
        else:
            self.irq_failed = False
        if entry.apb is not None:
            self.check_apb(cycle, entry.apb, expect)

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
                result = self.emitted_text(record)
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


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def main(description, check_lines, argv=None):
    parser = argparse.ArgumentParser(description=description)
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
