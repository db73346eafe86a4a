# =============================================================================
# recipes_mutants.py
# Directed tests for surviving mutants
# =============================================================================

from gen_cases import (ADDRESS_CONTROL, CONTROL_ENABLE, CONTROL_SWAP, EM, HADRONIC, MUONS, OBJECT_LINKS, TRACKS,
                       cluster, muon, primary_vertex, track)

# -----------------------------------------------------------------------------
# Region geometry per bank
# -----------------------------------------------------------------------------
# Every core and margin differs from the others, so a field read from the
# wrong register or bank moves a span or core edge.
GEOMETRY = (
    {"eta_core": 190, "eta_margin": 30, "phi_core": 150, "phi_margin": 20},
    {"eta_core": 180, "eta_margin": 45, "phi_core": 140, "phi_margin": 25},
)
CAPACITY = {"track": TRACKS, "hadronic": HADRONIC, "em": EM, "muon": MUONS}


def edge_values(core, margin, other_core, other_margin):
    """Local values on and next to the core and span edges, and the edges a swapped field gives."""
    span = core + margin
    edges = {span, core, core + other_margin, other_core + margin, other_core + other_margin}
    values = set()
    for edge in edges:
        for value in (edge - 1, edge):
            values.update((value, -value - 1))
    return sorted(value for value in values if -512 <= value <= 511)


def recipe_geometry_margins(builder):
    """Objects on the eta and phi core and span edges of both banks, with a swap between them."""
    rng = builder.rng
    for bank, geometry in zip(builder.banks, GEOMETRY):
        bank.update(geometry)
        bank["offsets"] = {link: (0, 0) for link in OBJECT_LINKS}
    per_bank = builder.parameter("events_per_bank", 8)

    def make_event(bank_number):
        geometry = GEOMETRY[bank_number]
        other = GEOMETRY[bank_number ^ 1]
        eta_values = edge_values(geometry["eta_core"], geometry["eta_margin"], geometry["phi_core"],
                                 geometry["phi_margin"])
        eta_values += edge_values(other["eta_core"], other["eta_margin"], other["phi_core"], other["phi_margin"])
        phi_values = edge_values(geometry["phi_core"], geometry["phi_margin"], geometry["eta_core"],
                                 geometry["eta_margin"])
        phi_values += edge_values(other["phi_core"], other["phi_margin"], other["eta_core"], other["eta_margin"])
        z0 = rng.randint(-100, 100)
        content = {"vertex": primary_vertex(z0), "track": [], "hadronic": [], "em": [], "muon": []}
        for link in OBJECT_LINKS:
            spots = [(eta, rng.randint(-100, 100)) for eta in rng.sample(eta_values, 4)]
            spots += [(rng.randint(-150, 150), phi) for phi in rng.sample(phi_values, 6)]
            spots.append((rng.choice(eta_values), rng.choice(phi_values)))
            rng.shuffle(spots)
            for eta, phi in spots[:CAPACITY[link] - 3]:
                pt = rng.randint(100, 2000)
                if link == "track":
                    content[link].append(track(pt, eta, phi, z0))
                elif link == "muon":
                    content[link].append(muon(eta, phi))
                else:
                    content[link].append(cluster(pt, eta, phi))
        # core pairs after the edges show any shift in numbering
        for _ in range(3):
            eta, phi = rng.randint(-120, 120), rng.randint(-100, 100)
            content["track"].append(track(rng.randint(50, 500), eta, phi, z0))
            content["hadronic"].append(cluster(rng.randint(300, 900), eta + 2, phi + 1))
        return content

    for _ in range(per_bank):
        builder.add(make_event(0))
    # The swap is requested while no frame is open, then applies at the close
    # of this event, so the next event is the first of bank 1.
    swap_gap = 150
    event = builder.add(make_event(0), swap_gap)
    event.quiet = 30
    event.apb.append((-(swap_gap - 3), f"W {ADDRESS_CONTROL:04x} {CONTROL_ENABLE | CONTROL_SWAP:08x} 1"))
    builder.active_bank = 1
    for _ in range(per_bank):
        builder.add(make_event(1))


RECIPES = {
    "geometry_margins": recipe_geometry_margins,
}
