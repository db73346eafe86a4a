# =============================================================================
# fu_stream_report.py
# Check totals and report ending of the throughput streams
# =============================================================================

import os
import re
import sys

CHECK_LINE = re.compile(r"^check: (\d+) passed, (\d+) failed$")
EVENT_LINE = re.compile(r"^event ([0-9a-f]{4}) C=(\d+) (pass|FAIL)")


def read_check(folder, problems):
    """Totals of check.out and the verdict of every event by its C."""
    totals = None
    verdicts = {}
    failures = []
    try:
        with open(os.path.join(folder, "check.out")) as handle:
            for line in handle:
                text = line.strip()
                match = CHECK_LINE.match(text)
                if match:
                    totals = (int(match.group(1)), int(match.group(2)))
                    continue
                match = EVENT_LINE.match(text)
                if match:
                    verdicts[int(match.group(2))] = match.group(3) == "pass"
                if text.startswith("FAIL "):
                    failures.append(text[len("FAIL "):])
                elif " FAIL " in text:
                    failures.append(text)
    except OSError:
        pass
    if totals is None:
        problems.append("no bit-exact check result")
    elif totals[1]:
        problems.append("%d failures in the bit-exact check, see check.out" % totals[1])
        problems += failures[:20]
    return totals, verdicts


def latency_problems(values, target, problems):
    """One latency value of at most target cycles, values counting the events of each latency."""
    if len(values) != 1:
        problems.append("latency takes %d values" % len(values))
    elif max(values) > target:
        problems.append("latency %d exceeds %d cycles" % (max(values), target))


def finish_report(folder, lines, seconds, problems):
    """Run times, problems and verdict after lines, written to report.txt and standard output; the exit status."""
    if seconds:
        lines.append("")
        lines.append("Run time in seconds:")
        lines += ["  %s" % item.replace("=", " ") for item in seconds]
    if problems:
        lines.append("")
        lines += ["FAIL %s" % problem for problem in problems[:100]]
        if len(problems) > 100:
            lines.append("FAIL ... %d more" % (len(problems) - 100))
    lines.append("")
    lines.append("throughput: %s" % ("target met" if not problems else "FAILED"))
    text = "\n".join(lines) + "\n"
    with open(os.path.join(folder, "report.txt"), "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 0 if not problems else 1
