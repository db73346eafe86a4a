# =============================================================================
# recipes_jet_edges.py
# Scenario builders of the jet engine edge-timing tests
# =============================================================================

from gen_jet_cases import (COMMIT, CONTROL, ENABLE, EVENT_INTERVAL, LATENCY, LAST_MET, PHI_STEPS, PT_MAX, REGION_ENABLE,
                           STICKY, STICKY_ALL, header)
from recipes_jet import Layout, apply_config, physics_event, stage
from recipes_jet_control import next_event
from recipes_jet_errors import local_word, out_of_range_word, sorted_words


# -----------------------------------------------------------------------------
# Frames spanning an accept edge
# -----------------------------------------------------------------------------
def spanning_words(s, variant, close):
    """(cycle, word, last) of a disabled region's frame that spans the accept edge of the close in cycle close.

    The word on the ports in close + 1 reaches the store stage in the cycle
    after the accept edge, in which the store moves the frame to the new
    fill bank.
    """
    rng = s.rng
    before = {"pending": 4, "gap": 3, "full": s.kept + 2, "range": 3, "written": 3, "empty": 0}[variant]
    after = {"pending": 0, "gap": 2, "full": 3, "range": 3, "written": 3, "empty": 3}[variant]
    first = close - before - (3 if variant == "gap" else 1)
    pts = sorted((rng.randint(30, 2000) for _ in range(before + after)), reverse=True)
    words = [local_word(s, pt) for pt in pts]
    plan = [(first, header((s.next_id + 1) & 0xFFFF, len(words), 0, rng))]
    plan += [(first + 1 + index, words[index]) for index in range(before)]
    if variant == "gap":
        later = [close + 3, close + 5]
    elif variant == "empty":
        later = [close + 2, close + 3, close + 4]
    else:
        later = [close + 1 + index for index in range(after)]
    if variant == "range":
        words[before] = out_of_range_word(s, pts[before], rng.choice(("reserved", "type", "eta", "phi")))
    plan += [(cycle, words[before + index]) for index, cycle in enumerate(later)]
    return [(cycle, word, int(index == len(plan) - 1)) for index, (cycle, word) in enumerate(plan)]


def recipe_store_carry(s):
    """A disabled region's frame open or pending across the accept edge whose commit enables the region."""
    rng = s.rng
    s.need(s.regions >= 3, "needs three region links")
    s.configure()
    victim = s.parameter("victim", rng.randrange(s.regions)) % s.regions
    others = [region for region in range(s.regions) if region != victim]
    s.event(physics_event(s, limit=8)[0])
    variants = s.case.get("variants", "pending gap full range written empty pending gap").split()
    for variant in variants:
        apply_config(s, {REGION_ENABLE: s.all_regions ^ (1 << victim)}, physics_event(s, limit=8)[0])
        # the COMMIT pends from here and applies at the accept edge of event k
        stage(s, s.last_close + 6, {REGION_ENABLE: s.all_regions}, commit=False)
        s.write_free(s.last_close + EVENT_INTERVAL - 10, CONTROL, ENABLE | COMMIT)
        _, close = next_event(s)
        for cycle, word, last in spanning_words(s, variant, close):
            s.put(victim, cycle, word, last)
        words = physics_event(s, limit=8)[0]
        words[victim] = None
        s.event(words, closing={rng.choice(others)})
        s.enabled = set(range(s.regions))
        # event k + 1 takes the victim's frame, kept before and after the edge
        words = physics_event(s, limit=8)[0]
        words[victim] = None
        s.event(words, closing={rng.choice(others)}, start=close + 1)
        s.read_free(s.last_close + 5, STICKY)


# -----------------------------------------------------------------------------
# Framing discards at the accept edge
# -----------------------------------------------------------------------------
def recipe_framing_at_accept(s):
    """Framing discards with the edges ending C + 2 to C + 5, on either side of the accept edge C + 3."""
    rng = s.rng
    s.need(s.regions >= 4, "needs four region links")
    s.configure()
    s.event(physics_event(s, limit=8)[0])
    rounds = s.case.get("rounds", "lost:2 lost:3 lost:4 replaced:2 replaced:3 older:1 older:2 older:3").split()
    for item in rounds:
        variant, offset = item.split(":")
        offset = int(offset)
        first, second, closer, next_closer = rng.sample(range(s.regions), 4)
        _, close = s.event(physics_event(s, limit=8)[0], closing={closer})
        next_id = s.next_id
        if variant == "lost":
            # a header without tlast in C + 1, lost to the real header in C + offset
            s.put(first, close + 1, header(next_id, 2, 0, rng), 0)
            frame = [header(next_id, 2, 0, rng)] + sorted_words(s, 2, 40, 900)
        elif variant == "replaced":
            # a complete frame in C + 1, replaced by the real header in C + offset
            s.put(first, close + 1, header(next_id, 0, 0, rng), 1)
            frame = [header(next_id, 2, 0, rng)] + sorted_words(s, 2, 40, 900)
        else:
            # a frame of the closed event's ID pending beside a newer one, both ending in C + offset
            s.put(first, close + offset, header((next_id - 1) & 0xFFFF, 0, 0, rng), 1)
            s.put(second, close + offset, header(next_id, 0, 0, rng), 1)
            frame = [header(next_id, 1, 0, rng)] + sorted_words(s, 1, 40, 900)
            offset += 4
        for index, word in enumerate(frame):
            s.put(first, close + offset + index, word, int(index == len(frame) - 1))
        words = physics_event(s, limit=8)[0]
        words[first] = None
        if variant == "older":
            words[second] = None
        _, next_close = s.event(words, closing={next_closer})
        s.read_free(close + 8, STICKY)
        s.write_free(close + 11, STICKY, STICKY_ALL)
        s.read_free(next_close + LATENCY + 2, STICKY)
    s.event(physics_event(s, limit=8)[0])


# -----------------------------------------------------------------------------
# Angles at the quadrant edges
# -----------------------------------------------------------------------------
def add_beside(s, layout, pt, eta_g, phi_g, later_eta, later_phi):
    """Adds a candidate away from the regions that reach a later one, while another region reaches it.

    At KEPT 1 a region holds one kept candidate, so the later candidate
    needs a region of its own.
    """
    later = [region for region in range(s.regions) if layout.reaches(region, later_eta, later_phi)]
    choices = [region for region in range(s.regions)
               if layout.room(region) and layout.reaches(region, eta_g, phi_g) and region not in later]
    if not choices:
        return layout.add_any(pt, eta_g, phi_g)
    return layout.add(s.rng.choice(choices), pt, eta_g, phi_g)


def recipe_angle_edges(s):
    """MET and MHT pointing just beside each axis, an angle of 1,440 turned to 0 among them."""
    rng = s.rng
    s.need(s.regions >= 4, "needs four regions to cover every phi")
    s.configure()
    for axis in (0, 360, 720, 1080):
        # the vector sums point away from the candidates
        opposite = (axis + PHI_STEPS // 2) % PHI_STEPS
        for side in (-1, 1):
            for big, small in ((1000, 120), (5000, 1), (PT_MAX, 400), (300, 20)):
                layout = Layout(s)
                small_phi = (opposite - side) % PHI_STEPS
                if s.kept == 1:
                    add_beside(s, layout, big, 0, opposite, 300, small_phi)
                else:
                    layout.add_any(big, 0, opposite)
                layout.add_any(small, 300, small_phi)
                _, close = s.event(layout.words())
                s.read_free(close + LATENCY + 2, LAST_MET)
    # lone candidates on the axes
    for phi in (0, 360, 720, 1080):
        layout = Layout(s)
        layout.add_any(rng.randint(20, 4000), rng.randint(-300, 300), phi)
        s.event(layout.words())


RECIPES = {
    "store_carry": recipe_store_carry,
    "framing_at_accept": recipe_framing_at_accept,
    "angle_edges": recipe_angle_edges,
}
