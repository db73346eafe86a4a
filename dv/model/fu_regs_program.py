# =============================================================================
# fu_regs_program.py
# Register header programs built, run and replayed on a model
# =============================================================================

import pathlib
import subprocess
import tempfile

REPORT_LIMIT = 40


def run_header_program(source, include, defines=()):
    """Builds a register header program with gcc and runs it; returns its non-blank lines."""
    with tempfile.TemporaryDirectory() as folder:
        program = pathlib.Path(folder) / "regs_header"
        build = subprocess.run(["gcc", "-O2", "-std=c99", "-Wall", "-Wextra", "-Werror", "-I%s" % include,
                                *defines, str(source), "-o", str(program)], capture_output=True, text=True)
        if build.returncode != 0:
            raise SystemExit("error: regs_header.c does not build:\n" + build.stderr)
        run = subprocess.run([str(program)], capture_output=True, text=True)
        if run.returncode != 0:
            raise SystemExit("error: regs_header failed with status %d:\n%s" % (run.returncode, run.stderr))
    lines = [line for line in run.stdout.splitlines() if line.strip()]
    if not lines:
        raise SystemExit("error: regs_header printed no transfers")
    return lines


def check_with_model(model, s, expectations, end, reset_cycles):
    """Replays the scenario s on the model up to cycle end and compares each header expectation.

    expectations maps the cycle of a transfer to (line, error, read data or
    None). The simulation then compares the RTL with the model on the same
    transfers, so a header value that the model does not return fails here.
    """
    words = {}
    for link, beats in s.beats.items():
        for cycle, data, last in beats:
            words.setdefault(cycle, {})[link] = (data, last)
    transfers = {cycle: (kind == "W", address, data, strobes) for cycle, kind, address, data, strobes in s.apb}
    mismatches = []
    for cycle in range(end):
        rst_n = 0 if cycle < reset_cycles else 1
        _, _, expect = model.step(cycle, rst_n, words.get(cycle, {}), transfers.get(cycle))
        if cycle not in expectations:
            continue
        text, error, data = expectations[cycle]
        if expect is None:
            mismatches.append("cycle %d: %s: the transfer cannot complete" % (cycle, text))
            continue
        seen_data = 0 if expect.error or expect.write else expect.data
        if expect.error != error or (data is not None and seen_data != data):
            given = "PSLVERR" if expect.error else "OKAY" if expect.write else "%08x" % seen_data
            mismatches.append("cycle %d: %s: the datasheet gives %s%s" % (
                cycle, text, given, " (%s)" % expect.note if expect.note else ""))
    if mismatches:
        more = len(mismatches) - REPORT_LIMIT
        raise SystemExit("error: the register header disagrees with the datasheet model\n"
                         + "\n".join(mismatches[:REPORT_LIMIT]) + ("\n... %d more" % more if more > 0 else ""))
