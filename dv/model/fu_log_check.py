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
def parse_log(path, parse_fields, new_cycle, word_kinds, store_word, reset_first):
    """Per-cycle contents of a log, its CONFIG settings, END cycle and parse errors.

    parse_fields(kind, fields) gives a line's value or None. Lines of
    word_kinds go to store_word(entry, kind, value, cycle), which returns an
    error text for a second word in one cycle, and every other kind sets the
    entry attribute of its lower-case name once per cycle. With reset_first,
    the first line after the CONFIG lines must be RESET.
    """
    cycles = {}
    config = {}
    errors = []
    end = None
    first_kind = None
    previous = -1
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.rstrip("\n")
            tokens = text.split()
            if end is not None:
                errors.append("line %d: text after END: %r" % (number, text))
                continue
            if len(tokens) < 2 or not tokens[0].isdigit():
                errors.append("line %d: unparsed: %r" % (number, text))
                continue
            cycle = int(tokens[0])
            kind = tokens[1]
            value = parse_fields(kind, tokens[2:])
            if value is None:
                errors.append("line %d: unparsed: %r" % (number, text))
                continue
            if cycle < previous:
                errors.append("line %d: cycle %d out of order" % (number, cycle))
                continue
            previous = cycle
            if kind == "CONFIG":
                config.update(value)
                continue
            if reset_first and first_kind is None:
                first_kind = kind
                if kind != "RESET":
                    errors.append("line %d: first line is %s, not RESET" % (number, kind))
            if kind == "END":
                end = cycle
                continue
            entry = cycles.setdefault(cycle, new_cycle())
            if kind in word_kinds:
                problem = store_word(entry, kind, value, cycle)
                if problem:
                    errors.append("line %d: %s" % (number, problem))
                continue
            attribute = kind.lower()
            if getattr(entry, attribute) is not None:
                errors.append("line %d: second %s line in cycle %d" % (number, kind, cycle))
            setattr(entry, attribute, value)
    if end is None:
        errors.append("no END line")
    return cycles, config, end, errors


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


def check(log, report, parse, make_checker, closing_checks, limit):
    """Replays a log and reports it, returning the exit status.

    make_checker(cycles, config, end) gives an object with run(),
    event_lines() and summary_lines(). closing_checks(checker, emitted) gives
    the failures of the test's expectations. A model crash is a failure,
    never a pass.
    """
    lines = []
    try:
        cycles, config, end, errors = parse(log)
    except OSError as error:
        print("check: cannot read %s: %s" % (log, error))
        print("check: 0 passed, 1 failed")
        return 1

    checker = make_checker(cycles, config, end)
    try:
        checker.run()
    except Exception as error:
        errors.append("model crashed: %r" % (error,))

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
