# =============================================================================
# recipes_jet_regs.py
# Scenario builder of the jet register header test
# =============================================================================

import pathlib
import subprocess
import sys
import tempfile

from gen_jet_cases import RELEASE_EDGES, RESET_CYCLES

HERE = pathlib.Path(__file__).resolve().parent
REPOSITORY = HERE.parent.parent
SOURCE = HERE / "regs_header.c"
INCLUDE = REPOSITORY / "sw"

sys.path.insert(0, str(HERE / "model"))
sys.path.insert(1, str(HERE.parent / "model"))


# -----------------------------------------------------------------------------
# Header program
# -----------------------------------------------------------------------------
def header_program(regions, kept):
    """Builds regs_header.c for the build's sizes and runs it; returns its lines."""
    with tempfile.TemporaryDirectory() as folder:
        program = pathlib.Path(folder) / "regs_header"
        build = subprocess.run(["gcc", "-O2", "-std=c99", "-Wall", "-Wextra", "-Werror", "-I%s" % INCLUDE,
                                "-DREGIONS=%du" % regions, "-DKEPT=%du" % kept, str(SOURCE), "-o", str(program)],
                               capture_output=True, text=True)
        if build.returncode != 0:
            raise SystemExit("error: regs_header.c does not build:\n" + build.stderr)
        run = subprocess.run([str(program)], capture_output=True, text=True)
        if run.returncode != 0:
            raise SystemExit("error: regs_header failed with status %d:\n%s" % (run.returncode, run.stderr))
    lines = [line.split() for line in run.stdout.splitlines() if line.strip()]
    if not lines:
        raise SystemExit("error: regs_header printed no transfers")
    return lines


def hex_field(tokens, index, limit):
    """A hexadecimal token no greater than limit, or None."""
    try:
        value = int(tokens[index], 16)
    except ValueError:
        return None
    return value if 0 <= value <= limit else None


def parse_line(tokens):
    """(write, address, data, strobes, error, expected) of one line, or None when not understood."""
    kind = tokens[0]
    if kind == "W" and len(tokens) in (4, 5):
        if len(tokens) == 5 and tokens[4] != "ERR":
            return None
        fields = (hex_field(tokens, 1, 0xFFFF), hex_field(tokens, 2, 0xFFFFFFFF), hex_field(tokens, 3, 0xF))
        if None in fields:
            return None
        return (True, *fields, int(len(tokens) == 5), None)
    if kind == "R" and len(tokens) == 3:
        address = hex_field(tokens, 1, 0xFFFF)
        if address is None:
            return None
        if tokens[2] == "ERR":
            return False, address, 0, 0, 1, None
        expected = hex_field(tokens, 2, 0xFFFFFFFF)
        if expected is None:
            return None
        return False, address, 0, 0, 0, expected
    return None


# -----------------------------------------------------------------------------
# Model replay
# -----------------------------------------------------------------------------
def check_with_model(s, expectations):
    """Replays the transfers on the model and compares each header expectation.

    The simulation then compares the RTL with the model on the same
    transfers, so a header value that the model does not return fails here.
    """
    from fu_jet_model import JetModel, Sizes

    model = JetModel(Sizes(regions=s.regions, kept=s.kept))
    transfers = {cycle: (kind == "W", address, data, strobes) for cycle, kind, address, data, strobes in s.apb}
    mismatches = []
    for cycle in range(max(transfers) + 2):
        rst_n = 0 if cycle < RESET_CYCLES else 1
        _, _, expect = model.step(cycle, rst_n, {}, transfers.get(cycle))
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
        more = "\n... %d more" % (len(mismatches) - 40) if len(mismatches) > 40 else ""
        raise SystemExit("error: the register header disagrees with the datasheet model\n"
                         + "\n".join(mismatches[:40]) + more)


# -----------------------------------------------------------------------------
# Recipe
# -----------------------------------------------------------------------------
def recipe_regs_header(s):
    """The transfers of regs_header.c three cycles apart from the first cycle after reset."""
    s.apb_cursor = RESET_CYCLES + RELEASE_EDGES + 2
    expectations = {}
    for tokens in header_program(s.regions, s.kept):
        text = " ".join(tokens)
        parsed = parse_line(tokens)
        if parsed is None:
            raise SystemExit("error: regs_header line not understood: %s" % text)
        write, address, data, strobes, error, expected = parsed
        cycle = s.write_next(address, data, strobes) if write else s.read_next(address)
        expectations[cycle] = (text, error, expected)
    check_with_model(s, expectations)


RECIPES = {
    "regs_header": recipe_regs_header,
}
