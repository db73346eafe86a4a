# =============================================================================
# recipes_regs.py
# Scenario builder of the register header test
# =============================================================================

import pathlib
import sys

from gen_vtx_cases import LATENCY, LINK_TRACKS, RELEASE_EDGES, RESET_CYCLES, TRACK_LINKS, Skip, bin_z0, track
from recipes_vtx import empty_links, random_event_links

HERE = pathlib.Path(__file__).resolve().parent
REPOSITORY = HERE.parent.parent
SOURCE = HERE / "regs_header.c"
INCLUDE = REPOSITORY / "sw"

sys.path.insert(0, str(HERE / "model"))
sys.path.insert(1, str(HERE.parent / "model"))

from fu_regs_program import check_with_model, run_header_program  # noqa: E402
from fu_vtx_model import VtxModel  # noqa: E402


# -----------------------------------------------------------------------------
# Events
# -----------------------------------------------------------------------------
def error_events(s, event_id, bins, pts):
    """The event block that an EVENTS line asks for; returns the last close."""
    rng = s.rng
    s.next_id = (event_id - 3) & 0xFFFF

    # capacity, range, a replaced header and a saturated bin
    links = random_event_links(s, occupancy=4, quality=15)
    victims = rng.sample(range(TRACK_LINKS), 4)
    links[victims[0]] = [track(rng.randint(10, 300), rng.randint(-400, 400), rng=rng)
                         for _ in range(LINK_TRACKS + 2)]
    links[victims[1]].append(track(5, 0, reserved=1 << rng.randrange(13), rng=rng))
    links[victims[3]] = [track(65535, bin_z0(rng.randint(10, 240), rng, offset=1))] * 3
    extra = {victims[2]: s.frame(s.next_id, [], last=False)}
    s.event(links, extra=extra)

    # an empty event, then a close discarded for spacing
    s.event(empty_links())
    s.event(random_event_links(s, occupancy=3, quality=15), gap=30, accepted=False)
    s.expect_discarded = 1

    # the event that the LAST registers show, with words past capacity that
    # carry no weight and an out-of-range word
    links = empty_links()
    for bin_index, pt in zip(bins, pts):
        links[rng.randrange(TRACK_LINKS)].append(track(pt, bin_z0(bin_index, rng), 15, rng=rng))
    spare = rng.choice([link for link in range(TRACK_LINKS) if not links[link]])
    links[spare] = [track(1, rng.randint(-400, 400), rng=rng) for _ in range(LINK_TRACKS + 2)]
    links[rng.randrange(TRACK_LINKS)].append(track(7, 0, reserved=1, rng=rng))
    _, close = s.event(links, event_id=event_id)
    return close


# -----------------------------------------------------------------------------
# Recipe
# -----------------------------------------------------------------------------
def recipe_regs_header(s):
    """The transfers of regs_header.c three cycles apart from the first cycle after reset."""
    if TRACK_LINKS != 18:
        raise Skip("regs_header.c is written for TRACK_LINKS 18, TRACK_LINKS is %d" % TRACK_LINKS)
    s.apb_cursor = RESET_CYCLES + RELEASE_EDGES + 2
    expectations = {}
    for line in run_header_program(SOURCE, INCLUDE):
        tokens = line.split()
        text = " ".join(tokens)
        kind = tokens[0]
        if kind == "EVENTS":
            event_id, bin0, pt0, bin1, pt1 = int(tokens[1], 16), *map(int, tokens[2:])
            s.last_close = s.apb_cursor
            close = error_events(s, event_id, (bin0, bin1), (pt0, pt1))
            s.apb_cursor = close + LATENCY + 6
        elif kind == "W" and len(tokens) in (4, 5):
            error = len(tokens) == 5
            if error and tokens[4] != "ERR":
                raise SystemExit("error: regs_header line not understood: %s" % text)
            cycle = s.write_next(int(tokens[1], 16), int(tokens[2], 16), int(tokens[3], 16))
            expectations[cycle] = (text, int(error), None)
        elif kind == "R" and len(tokens) == 3:
            cycle = s.read_next(int(tokens[1], 16))
            error = tokens[2] == "ERR"
            expectations[cycle] = (text, int(error), None if error else int(tokens[2], 16))
        else:
            raise SystemExit("error: regs_header line not understood: %s" % text)
    if s.last_close is None:
        raise SystemExit("error: regs_header asked for no events")
    end = max(max(cycle for cycle, *_ in s.apb), s.last_close + LATENCY + 8) + 2
    check_with_model(VtxModel(), s, expectations, end, RESET_CYCLES)


RECIPES = {
    "regs_header": recipe_regs_header,
}
