# =============================================================================
# recipes_jet_regs.py
# Scenario builder of the jet register header test
# =============================================================================

import pathlib
import sys

from gen_jet_cases import LATENCY, RELEASE_EDGES, RESET_CYCLES, candidate

HERE = pathlib.Path(__file__).resolve().parent
REPOSITORY = HERE.parent.parent
SOURCE = HERE / "regs_header.c"
INCLUDE = REPOSITORY / "sw"

sys.path.insert(0, str(HERE / "model"))
sys.path.insert(1, str(HERE.parent / "model"))

from fu_jet_model import JetModel, Sizes  # noqa: E402
from fu_regs_program import check_with_model, run_header_program  # noqa: E402


# -----------------------------------------------------------------------------
# Header program
# -----------------------------------------------------------------------------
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
# Events
# -----------------------------------------------------------------------------
def parse_event(tokens, regions):
    """(event ID, [(region, pt, eta, phi, reserved)]) of an EVENT line, or None when not understood."""
    if len(tokens) < 3:
        return None
    event_id = hex_field(tokens, 1, 0xFFFF)
    try:
        count = int(tokens[2])
        numbers = [int(token) for token in tokens[3:]]
    except ValueError:
        return None
    if event_id is None or count < 1 or len(numbers) != 5 * count:
        return None
    words = [tuple(numbers[5 * index:5 * index + 5]) for index in range(count)]
    for region, pt, eta, phi, reserved in words:
        if not (0 <= region < regions and 0 <= pt <= 0xFFFF and -511 <= eta <= 511 and -511 <= phi <= 511
                and 0 <= reserved < 1 << 10):
            return None
    return event_id, words


def header_event(s, event_id, words):
    """One accepted event with a frame on every region, closing 63 cycles after
    the next transfer slot. The transfers after it follow its output."""
    frames = [[] for _ in range(s.regions)]
    for region, pt, eta, phi, reserved in words:
        frames[region].append(candidate(pt, eta, phi, kind=0, rng=s.rng, reserved=reserved))
    s.last_close = s.apb_cursor
    _, close = s.event(frames, event_id=event_id)
    s.apb_cursor = close + LATENCY + 6


# -----------------------------------------------------------------------------
# Recipe
# -----------------------------------------------------------------------------
def recipe_regs_header(s):
    """The transfers of regs_header.c three cycles apart from the first cycle
    after reset, and the events of its EVENT lines."""
    s.apb_cursor = RESET_CYCLES + RELEASE_EDGES + 2
    expectations = {}
    events = 0
    defines = ("-DREGIONS=%du" % s.regions, "-DKEPT=%du" % s.kept)
    for line in run_header_program(SOURCE, INCLUDE, defines):
        tokens = line.split()
        text = " ".join(tokens)
        if tokens[0] == "EVENT":
            event = parse_event(tokens, s.regions)
            if event is None:
                raise SystemExit("error: regs_header line not understood: %s" % text)
            header_event(s, *event)
            events += 1
            continue
        parsed = parse_line(tokens)
        if parsed is None:
            raise SystemExit("error: regs_header line not understood: %s" % text)
        write, address, data, strobes, error, expected = parsed
        cycle = s.write_next(address, data, strobes) if write else s.read_next(address)
        expectations[cycle] = (text, error, expected)
    if events == 0:
        raise SystemExit("error: regs_header asked for no events")
    check_with_model(JetModel(Sizes(regions=s.regions, kept=s.kept)), s, expectations,
                     max(cycle for cycle, *_ in s.apb) + 2, RESET_CYCLES)


RECIPES = {
    "regs_header": recipe_regs_header,
}
