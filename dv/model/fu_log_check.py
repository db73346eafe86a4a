#!/usr/bin/env python3
# =============================================================================
# fu_log_check.py
# Log parsing and report shared by the model checkers
# =============================================================================

import re
import sys

HEX16 = re.compile(r"^[0-9a-fA-F]{16}$")
HEX8  = re.compile(r"^[0-9a-fA-F]{8}$")
HEX4  = re.compile(r"^[0-9a-fA-F]{4}$")
HEX1  = re.compile(r"^[0-9a-fA-F]$")
BIT   = ("0", "1")


# -----------------------------------------------------------------------------
# Log fields
# -----------------------------------------------------------------------------
def parse_bit(fields):
    if len(fields) != 1 or fields[0] not in BIT:
        return None
    return int(fields[0])


def parse_apb(fields, setup):
    """Direction, address, data, strobes, pslverr and, with setup, the setup cycle."""
    count = 6 if setup else 5
    if (len(fields) != count or fields[0] not in ("W", "R") or not HEX4.match(fields[1])
            or not HEX8.match(fields[2]) or not HEX1.match(fields[3]) or fields[4] not in BIT
            or (setup and not fields[5].isdigit())):
        return None
    value = (fields[0] == "W", int(fields[1], 16), int(fields[2], 16), int(fields[3], 16), int(fields[4]))
    return value + (int(fields[5]),) if setup else value


def parse_common(kind, fields):
    """END and CONFIG lines, which every log writes alike."""
    if kind == "END":
        return True if not fields else None
    if kind == "CONFIG":
        settings = {}
        for token in fields:
            if "=" not in token:
                return None
            key, value = token.split("=", 1)
            settings[key] = value
        return settings
    return None


# -----------------------------------------------------------------------------
# Log parsing
# -----------------------------------------------------------------------------
def decode_line(number, line):
    """A log line read as bytes, as text and None, or as None and the error naming the line."""
    try:
        return line.decode("utf-8"), None
    except UnicodeDecodeError:
        return None, "line %d: not UTF-8 text: %r" % (number, line.rstrip(b"\n"))


class LogReader:
    """Per-cycle contents of a log, fed line by line, with its CONFIG settings, END cycle and parse errors.

    A block's reader gives parse_fields(kind, fields), which returns a line's
    value or None, and new_cycle(). Lines of word_kinds go to
    store_word(entry, kind, value, cycle), which returns an error text for a
    second word in one cycle, and every other kind sets the entry attribute of
    its lower-case name once per cycle. note_line(number, cycle, kind) sees
    every line that is neither CONFIG nor rejected, END included, before it is
    stored.
    """

    word_kinds = ()

    def __init__(self):
        self.cycles = {}
        self.config = {}
        self.errors = []
        self.end = None
        self.previous = -1
        self.number = 0

    def parse_fields(self, kind, fields):
        raise NotImplementedError

    def new_cycle(self):
        raise NotImplementedError

    def store_word(self, entry, kind, value, cycle):
        raise NotImplementedError

    def note_line(self, number, cycle, kind):
        pass

    def feed(self, line):
        self.number += 1
        number = self.number
        if isinstance(line, bytes):
            line, problem = decode_line(number, line)
            if problem:
                self.errors.append(problem)
                return
        text = line.rstrip("\n")
        tokens = text.split()
        if self.end is not None:
            self.errors.append("line %d: text after END: %r" % (number, text))
            return
        if len(tokens) < 2 or not tokens[0].isdigit():
            self.errors.append("line %d: unparsed: %r" % (number, text))
            return
        cycle = int(tokens[0])
        kind = tokens[1]
        value = self.parse_fields(kind, tokens[2:])
        if value is None:
            self.errors.append("line %d: unparsed: %r" % (number, text))
            return
        if cycle < self.previous:
            self.errors.append("line %d: cycle %d out of order" % (number, cycle))
            return
        self.previous = cycle
        if kind == "CONFIG":
            self.config.update(value)
            return
        self.note_line(number, cycle, kind)
        if kind == "END":
            self.end = cycle
            return
        entry = self.cycles.setdefault(cycle, self.new_cycle())
        if kind in self.word_kinds:
            problem = self.store_word(entry, kind, value, cycle)
            if problem:
                self.errors.append("line %d: %s" % (number, problem))
            return
        attribute = kind.lower()
        if getattr(entry, attribute) is not None:
            self.errors.append("line %d: second %s line in cycle %d" % (number, kind, cycle))
        setattr(entry, attribute, value)

    def finish(self):
        if self.end is None:
            self.errors.append("no END line")

    def read(self, handle):
        for line in handle:
            self.feed(line)
        self.finish()

    def last_cycle(self):
        return self.end if self.end is not None else max(self.previous, 0)


# -----------------------------------------------------------------------------
# Replay
# -----------------------------------------------------------------------------
class LogChecker:
    """Failures of one replay, kept per event record or for the whole log."""

    def __init__(self, sizes, size_keys, config):
        for key, name in size_keys.items():
            if key in config:
                setattr(sizes, name, int(config[key]))
        self.sizes = sizes
        self.failures = {}
        self.global_failures = []

    def fail(self, record, message):
        if record is None:
            self.global_failures.append(message)
        else:
            self.failures.setdefault(id(record), []).append(message)

    def summary_lines(self):
        return []


def crash_text(error):
    return "model crashed: %r" % (error,)


def replay_lines(handle, reader, make_checker):
    """Reads a log and replays each cycle once every line of it is read, so a log can be checked as it grows.

    reader is a fresh LogReader of the block and make_checker(cycles, config)
    builds its LogChecker. Gives the checker, the CONFIG settings and the
    parse errors, a model crash among them.
    """
    checker = None
    crash = None
    for line in handle:
        reader.feed(line)
        if crash is not None or reader.previous < 2:
            continue
        if checker is None:
            checker = make_checker(reader.cycles, reader.config)
        try:
            checker.run_until(reader.previous - 2)
        except Exception as error:  # a model crash is a failure, never a pass
            crash = error
    reader.finish()
    if checker is None:
        checker = make_checker(reader.cycles, reader.config)
    if crash is None:
        try:
            checker.run_until(reader.last_cycle())
        except Exception as error:  # a model crash is a failure, never a pass
            crash = error
    if crash is not None:
        reader.errors.append(crash_text(crash))
    return checker, reader.config, reader.errors


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def event_result(lines, head, result, problems):
    """One event's report lines, at most four problems shown. True when it passed."""
    if problems:
        lines.append("%s FAIL %s: %s" % (head, result, problems[0]))
        for problem in problems[1:4]:
            lines.append("    %s" % problem)
        if len(problems) > 4:
            lines.append("    ... %d more" % (len(problems) - 4))
        return False
    lines.append("%s pass %s" % (head, result))
    return True


def check(log, report, replay, closing_checks, limit):
    """Replays a log, or standard input for -, and reports it, returning the exit status.

    The log is read as bytes and LogReader decodes each line, so a line that
    is not UTF-8 fails with its line number. replay(handle) reads the log and
    gives a LogChecker with event_lines(), the CONFIG settings and the parse
    errors, a model crash among them.
    closing_checks(checker, emitted) gives the failures of the test's
    expectations. A model crash is a failure, never a pass.
    """
    lines = []
    try:
        if log == "-":
            checker, config, errors = replay(sys.stdin.buffer)
        else:
            with open(log, "rb") as handle:
                checker, config, errors = replay(handle)
    except OSError as error:
        print("check: cannot read %s: %s" % (log, error))
        print("check: 0 passed, 1 failed")
        return 1

    if config:
        lines.append("config %s" % " ".join("%s=%s" % item for item in sorted(config.items())))
    event_report, passed, failed, emitted = checker.event_lines()
    lines.extend(event_report)

    others = errors + checker.global_failures
    others.extend(closing_checks(checker, emitted))
    for message in others[:limit]:
        lines.append("FAIL %s" % message)
    if len(others) > limit:
        lines.append("FAIL ... %d more" % (len(others) - limit))
    failed += len(others)
    lines.extend(checker.summary_lines())
    lines.append("check: %d passed, %d failed" % (passed, failed))

    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    if report:
        with open(report, "w") as handle:
            handle.write(text)
    return 0 if failed == 0 else 1
