# =============================================================================
# recipes_errors.py
# Error, contract, drop rule and reset test recipes
# =============================================================================

from gen_cases import (ADDRESS_CONTROL, ADDRESS_IRQ_ENABLE, CANDIDATES, CONTROL_ENABLE, EM, EVENT_INTERVAL,
                       HADRONIC, KEPT_NEUTRALS, MODE_BARREL, MUONS, OBJECT_LINKS, STICKY_ALL, TRACKS, Event,
                       bank_writes, clamp, cluster, encode_event, grid_tracks, header_word, muon, object_word,
                       primary_vertex, random_content, skip_at_these_sizes, track, vertex_word)

LATENCY = 296
MODE_ENDCAP = 1
MODE_FORWARD = 2
ADDRESS_STICKY = 0x0008
ADDRESS_DROP_COUNT = 0x0014
ADDRESS_DISCARD_COUNT = 0x0018
LINKS = ("track", "hadronic", "em", "muon", "vertex")
CAPACITY = {"track": TRACKS, "hadronic": HADRONIC, "em": EM, "muon": MUONS, "vertex": 1}
COUNT_POSITION = {"track": 0, "hadronic": 1, "em": 2, "muon": 3}
RESERVED_LOW = {"track": 50, "hadronic": 37, "em": 36, "muon": 37, "vertex": 27}
RESERVED_HIGH = 62
MODERATE_COUNTS = tuple(min(count, capacity) for count, capacity in zip((12, 8, 6, 2), (TRACKS, HADRONIC, EM, MUONS)))


# -----------------------------------------------------------------------------
# Events with fixed placement and sink windows
# -----------------------------------------------------------------------------
class PlacedEvent(Event):
    """An event that can fix a link's words and hold the sink low."""

    def __init__(self, event_id, gap=EVENT_INTERVAL):
        super().__init__(event_id, gap)
        self.fixed = {}
        self.ready_low = []
        self.closes = True

    def lines(self):
        out = super().lines()
        extra = [f"FIX {link} {offset}" for link, offset in self.fixed.items()]
        extra += [f"READY_LOW {offset} {length}" for offset, length in self.ready_low]
        return out[:1] + extra + out[1:]


def new_event(builder, gap=EVENT_INTERVAL):
    event = PlacedEvent(builder.next_id, gap)
    builder.next_id = (builder.next_id + 1) & 0xFFFF
    builder.events.append(event)
    return event


def add(builder, content, gap=EVENT_INTERVAL, mode=MODE_BARREL):
    event = new_event(builder, gap)
    return encode_event(builder.rng, event, content, builder.banks[builder.active_bank], mode)


def count_closes(builder):
    builder.expected_closes = sum(1 for event in builder.events if event.closes)


def fix_early(event, link):
    """Places the link's words first in the event's window."""
    event.fixed[link] = -(event.gap - event.quiet - len(event.words[link]))


def apb_write(event, offset, address, data, strobe=0xF):
    event.apb.append((offset, f"W {address:04x} {data:08x} {strobe:x}"))


def apb_read(event, offset, address):
    event.apb.append((offset, f"R {address:04x}"))


def set_vertex_words(builder, event, words, mode=MODE_BARREL):
    header = header_word(builder.rng, event.event_id, mode, vertex=True)
    event.set_frame("vertex", [header] + list(words))


# Neutral spots between the first two rows of grid tracks and below the first,
# then between the second and third rows and above the third
NEUTRAL_SPOTS = [(-120 + 60 * (index % 5), -90 - 60 * (index // 5)) for index in range(10)]
NEUTRAL_SPOTS += [(-120 + 60 * (index % 5), -30 + 60 * (index // 5)) for index in range(10)]


def charged_count(count):
    """Candidates that charged_only places for count, fewer than count only in a reduced build."""
    return min(count, TRACKS + min(HADRONIC + EM, len(NEUTRAL_SPOTS), KEPT_NEUTRALS))


def emitted_count(count):
    """Candidates that an event of charged_only(count) emits."""
    return min(charged_count(count), CANDIDATES)


def charged_only(rng, count, z0=None):
    """Tracks on a grid in the core, so the event has charged_count(count) candidates.

    Past TRACKS candidates the rest are hard neutrals between grid tracks, beyond
    the link cut of every track and inside the PUPPI cone of at least two of them.
    """
    z0 = rng.randint(-100, 100) if z0 is None else z0
    tracks = min(count, TRACKS)
    pts = [rng.randint(300, 3000) for _ in range(tracks)]
    content = {"vertex": primary_vertex(z0), "track": grid_tracks(tracks, z0, pts), "hadronic": [], "em": [],
               "muon": []}
    for index in range(charged_count(count) - tracks):
        link = "hadronic" if index < HADRONIC else "em"
        content[link].append(cluster(rng.randint(3000, 6000), *NEUTRAL_SPOTS[index]))
    return content


def small_content(rng):
    return random_content(rng, (3, 2, 2, 1))


def reserved_bit(rng, link):
    return 1 << rng.randint(RESERVED_LOW[link], RESERVED_HIGH)


def spoil(rng, link, thing):
    """Makes an object word out of range in one of the ways the link allows."""
    kinds = ["reserved", "eta", "phi"] + (["z0"] if link == "track" else [])
    kind = rng.choice(kinds)
    if kind == "reserved":
        thing["reserved"] = reserved_bit(rng, link)
    elif kind == "eta":
        thing.pop("eta", None)
        thing["raw_eta"] = -512
    elif kind == "phi":
        thing.pop("phi", None)
        thing["raw_phi"] = -512
    else:
        thing["z0"] = -512
    return thing


# -----------------------------------------------------------------------------
# Capacity
# -----------------------------------------------------------------------------
def capacity_recipe(link):
    def recipe(builder):
        rng = builder.rng
        limit = CAPACITY[link]
        plans = [(0, None), (1, None), (6, None), (1, "inside"), (2, "extra"), (1, "extra_only"), (0, None)]
        for _ in range(builder.parameter("rounds", 2)):
            for extra, bad in plans:
                if link == "vertex":
                    vertex_capacity_event(builder, extra, bad)
                    continue
                counts = list(MODERATE_COUNTS)
                counts[COUNT_POSITION[link]] = limit + extra
                content = random_content(rng, counts)
                things = content[link]
                if bad == "inside":
                    spoil(rng, link, things[rng.randrange(limit)])
                elif bad in ("extra", "extra_only"):
                    spoil(rng, link, things[limit])
                add(builder, content)
        count_closes(builder)
    return recipe


def vertex_capacity_event(builder, extra, bad):
    rng = builder.rng
    content = random_content(rng, MODERATE_COUNTS)
    good = content["vertex"][0]
    far = {"z0": (clamp(good["z0"][0] + 200, (-511, 511)), good["z0"][1]), "valid": (1, 1)}
    event = add(builder, content)
    words = [vertex_word(good)]
    if bad == "inside":
        # first word out of range, so the next one is the kept word
        words = [vertex_word(good) | reserved_bit(rng, "vertex"), vertex_word(far)]
    elif bad == "extra":
        words = [vertex_word(good), vertex_word(far) | reserved_bit(rng, "vertex"), vertex_word(far)]
    elif bad == "extra_only":
        invalid = {"z0": good["z0"], "valid": (0, 0)}
        words = [vertex_word(invalid), vertex_word(good)]
    else:
        words += [vertex_word(far)] * extra
    set_vertex_words(builder, event, words)


# -----------------------------------------------------------------------------
# Fields out of range
# -----------------------------------------------------------------------------
def recipe_range_fields(builder):
    """Offsets map raw -512 to an in-span local value, so only the raw check rejects it."""
    rng = builder.rng
    for bank in builder.banks:
        bank["offsets"] = {link: (300, 312) for link in OBJECT_LINKS}
        bank["eta_core"], bank["eta_margin"] = 300, 300
    for variant in range(builder.parameter("events", 12)):
        z0 = -500 if variant % 3 == 0 else rng.randint(-100, 100)
        content = random_content(rng, MODERATE_COUNTS)
        content["vertex"] = primary_vertex(z0)
        for link in OBJECT_LINKS:
            for thing in content[link]:
                thing["eta"] = clamp(thing["eta"], (-200, 200))
                thing["phi"] = clamp(thing["phi"], (-150, 150))
                if link == "track":
                    thing["z0"] = clamp(z0 + rng.randint(-10, 10), (-511, 511))
        anchor = dict(content["track"][0])
        for link in OBJECT_LINKS:
            things = content[link]
            for _ in range(rng.randint(1, 3)):
                bad = {"pt": rng.randint(400, 3000), "eta": anchor["eta"] + 1, "phi": anchor["phi"] - 1,
                       "z0": z0, "quality": 15, "em_flag": 0}
                spoil(rng, link, bad)
                if variant % 3 == 0 and link == "track" and rng.random() < 0.5:
                    bad.pop("reserved", None)
                    bad["z0"] = -512
                things.insert(rng.randint(0, len(things)), bad)
            # edge values that are in range and must be kept
            edge = {"pt": rng.randint(10, 200), "raw_eta": rng.choice((-511, 211)), "phi": anchor["phi"],
                    "z0": rng.choice((-511, 511)), "quality": 15, "em_flag": 1, "charge": 1}
            things.insert(rng.randint(0, len(things)), edge)
            # local eta at or past 512 lies outside the clamped span
            outside = {"pt": rng.randint(100, 2000), "raw_eta": rng.randint(212, 511), "phi": anchor["phi"],
                       "z0": z0, "quality": 15}
            things.insert(rng.randint(0, len(things)), outside)
            del things[CAPACITY[link] + 3:]
        event = add(builder, content)
        vertex = content["vertex"][0]
        word = vertex_word(vertex)
        if variant % 4 == 1:
            # bits 15:11 are neither a field nor reserved
            word |= rng.randint(1, 31) << 11
        elif variant % 4 == 3:
            word |= reserved_bit(rng, "vertex")
        set_vertex_words(builder, event, [word])
    count_closes(builder)


def recipe_range_span(builder):
    rng = builder.rng
    offsets = {"track": (-60, 100), "hadronic": (50, -100), "em": (0, 0), "muon": (20, 30)}
    for bank in builder.banks:
        bank["offsets"] = dict(offsets)
    eta_edges = (-241, -240, -239, -201, -200, 199, 200, 238, 239, 240)
    phi_edges = (-201, -200, -199, -161, -160, 159, 160, 198, 199, 200)
    for _ in range(builder.parameter("events", 10)):
        z0 = rng.randint(-100, 100)
        content = {"vertex": primary_vertex(z0), "track": [], "hadronic": [], "em": [], "muon": []}
        for link in OBJECT_LINKS:
            spots = [(eta, rng.randint(-150, 150)) for eta in rng.sample(eta_edges, 4)]
            spots += [(rng.randint(-190, 190), phi) for phi in rng.sample(phi_edges, 4)]
            spots.append((rng.choice(eta_edges), rng.choice(phi_edges)))
            rng.shuffle(spots)
            spots = spots[:CAPACITY[link] - 1]
            for eta, phi in spots:
                pt = rng.randint(100, 2000)
                if link == "track":
                    content[link].append(track(pt, eta, phi, z0))
                elif link == "muon":
                    content[link].append(muon(eta, phi))
                else:
                    content[link].append(cluster(pt, eta, phi))
        # core objects after the edges show any shift in numbering
        for index in range(3):
            eta, phi = rng.randint(-150, 150), rng.randint(-120, 120)
            content["track"].append(track(rng.randint(50, 500), eta, phi, z0))
            content["hadronic"].append(cluster(rng.randint(300, 900), eta + 2, phi + 1))
        # references inside the core near edge clusters
        for thing in content["hadronic"][:4]:
            content["track"].append(track(rng.randint(100, 400), clamp(thing["eta"], (-195, 195)),
                                          clamp(thing["phi"], (-155, 155)), z0))
        add(builder, content)
    count_closes(builder)


# -----------------------------------------------------------------------------
# Framing
# -----------------------------------------------------------------------------
def silent_recipe(link):
    def recipe(builder):
        rng = builder.rng
        for index in range(builder.parameter("events", 10)):
            event = add(builder, random_content(rng, (TRACKS, HADRONIC, EM, MUONS)))
            if index in (3, 7):
                event.set_frame(link, [])
                event.closes = False
        count_closes(builder)
    return recipe


def lost_tlast_recipe(link):
    def recipe(builder):
        rng = builder.rng
        for index in range(builder.parameter("events", 10)):
            event = add(builder, random_content(rng, (TRACKS, HADRONIC, EM, MUONS)))
            if index == 3:
                words = [word for word, _ in event.words[link]]
                event.set_frame(link, words, last=False)
                event.closes = False
            elif index == 6:
                event.set_frame(link, [event.words[link][0][0]], last=False)
                event.closes = False
        count_closes(builder)
    return recipe


def recipe_id_mismatch(builder):
    rng = builder.rng
    plans = [None, ("track", 7), None, ("em", -3), None, ("vertex", 0x8000), None, ("muon", 1),
             None, ("hadronic", -1), None, ("vertex", -200), None, ("track", 0x7FFF), None, None]
    previous = None
    for plan in plans:
        event = add(builder, random_content(rng, (TRACKS, HADRONIC, EM, MUONS)))
        if previous is not None:
            # the odd link's next header arrives first, so it replaces the
            # odd pending frame before any other link completes a frame
            fix_early(event, previous)
        previous = None
        if plan is not None:
            link, delta = plan
            first = event.words[link][0][0]
            event.words[link][0][0] = first & ~0xFFFF | (event.event_id + delta) & 0xFFFF
            event.closes = False
            previous = link
    count_closes(builder)


def recipe_header_while_pending(builder):
    rng = builder.rng
    plans = [None, ("twice", "track"), None, ("empty", "hadronic"), None, ("twice", "vertex"), None,
             ("at_close", "em", 1), None, ("at_close", "muon", 0), None, ("twice", "muon"), None,
             ("at_close", "vertex", 1), None, ("empty", "track"), None]
    carry = None
    for plan in plans:
        content = random_content(rng, (20, 12, 10, 3))
        event = add(builder, content)
        if carry is not None:
            # the rest of a frame whose header came in the previous close cycle
            link, words = carry
            event.set_frame(link, words)
            carry = None
        if plan is None:
            continue
        kind, link = plan[0], plan[1]
        others = [other for other in LINKS if other != link]
        if kind in ("twice", "empty"):
            # a second frame with the same ID replaces the pending one
            replacement = encode_event(rng, PlacedEvent(event.event_id), random_content(rng, (8, 6, 5, 2)),
                                       builder.banks[builder.active_bank])
            first = [word for word, _ in event.words[link]]
            second = [word for word, _ in replacement.words[link]]
            if kind == "empty":
                second = second[:1]
            event.set_frame(link, first)
            event.words[link] += [[word, 0] for word in second]
            event.words[link][-1][1] = 1
            event.closing = others
        else:
            # the next event's header arrives in the cycle that would close
            # this event, replaces the pending frame, and no close happens
            event.closes = False
            next_id = builder.next_id
            header = header_word(rng, next_id, 0, vertex=link == "vertex")
            with_last = plan[2]
            event.words[link].append([header, 0 if not with_last else 1])
            event.fixed[link] = 0
            event.closing = [rng.choice(others)]
            words = []
            if not with_last and link == "vertex":
                words = [vertex_word(primary_vertex(rng.randint(-50, 50))[0])]
            elif not with_last:
                thing = {"pt": 300, "eta": 10, "phi": 10, "z0": 0, "quality": 15}
                words = [object_word(link, thing, builder.banks[builder.active_bank]["offsets"][link])]
            carry = (link, words)
    count_closes(builder)


# -----------------------------------------------------------------------------
# Close spacing
# -----------------------------------------------------------------------------
def recipe_close_spacing(builder):
    rng = builder.rng
    full = (TRACKS, HADRONIC, EM, MUONS)
    # (gap, small content): C differences from the last accepted close decide
    plans = [(63, False), (62, True), (5, True), (63, False), (20, True), (20, True), (22, True), (5, True),
             (63, False), (62, True), (200, False), (63, False), (40, True), (23, True), (63, False),
             (30, True), (40, True), (63, False), (63, False)]
    for index, (gap, small) in enumerate(plans):
        content = small_content(rng) if small else random_content(rng, full)
        event = add(builder, content, gap)
        if index == 12:
            # this event is discarded: reads sampling at C + 3 and C + 4
            apb_read(event, 2, ADDRESS_DISCARD_COUNT)
        if index == 15:
            apb_read(event, 3, ADDRESS_DISCARD_COUNT)
        if index == 17:
            apb_read(event, -10, ADDRESS_STICKY)
    count_closes(builder)


# -----------------------------------------------------------------------------
# Datapath saturation
# -----------------------------------------------------------------------------
def recipe_no_vertex(builder):
    rng = builder.rng
    builder.banks[0]["modes"][MODE_ENDCAP]["vertex_select"] = 1
    plans = [(MODE_BARREL, "none"), (MODE_BARREL, "invalid"), (MODE_BARREL, "second"), (MODE_BARREL, "normal"),
             (MODE_ENDCAP, "none"), (MODE_ENDCAP, "first"), (MODE_ENDCAP, "invalid"), (MODE_ENDCAP, "second"),
             (MODE_FORWARD, "none"), (MODE_FORWARD, "invalid"), (MODE_FORWARD, "normal"), (MODE_BARREL, "none")]
    for mode, kind in plans:
        content = random_content(rng, (TRACKS, HADRONIC, EM, MUONS))
        for item in content["track"]:
            item["z0"] = rng.randint(-480, 480)
        z = (rng.randint(-300, 300), rng.randint(-300, 300))
        event = new_event(builder)
        encode_event(rng, event, content, builder.banks[0], mode)
        words = {"none": [], "invalid": [{"z0": z, "valid": (0, 0)}], "second": [{"z0": z, "valid": (0, 1)}],
                 "first": [{"z0": z, "valid": (1, 0)}], "normal": [{"z0": z, "valid": (1, 1)}]}[kind]
        set_vertex_words(builder, event, [vertex_word(vertex) for vertex in words], mode)
    count_closes(builder)


def recipe_puppi_saturate(builder):
    """Unlinked references of pT at least 255 LSB within dR2 32 of a neutral."""
    # A term is at most 255^2 * 2^15 >> 11 = 1,040,400, so a sum past
    # 16,777,215 takes 17 references: tracks, or kept neutrals in forward mode.
    if max(TRACKS, min(KEPT_NEUTRALS, 30) - 1) < 17:
        skip_at_these_sizes("PUPPI_SATURATE needs 17 references of one neutral, more than the tracks or "
                            "other kept neutrals of an event")
    rng = builder.rng
    for mode in builder.banks[0]["modes"]:
        mode["cluster_cut"] = 0
    near = [(de, dp) for de in range(-5, 6) for dp in range(-5, 6) if 0 < de * de + dp * dp < 32]
    plans = [("tracks", 17, 300), ("tracks", 16, 256), ("tracks", 30, 65535), ("tracks", 16, 255),
             ("two", 20, 400), ("forward", 18, 400), ("forward", 16, 400), ("tracks", 17, 254)]
    for kind, count, pt in plans:
        z0 = rng.randint(-100, 100)
        content = {"vertex": primary_vertex(z0), "track": [], "hadronic": [], "em": [], "muon": []}
        mode = MODE_BARREL
        if kind in ("tracks", "two"):
            centre = (rng.randint(-100, 100), rng.randint(-100, 100))
            content["hadronic"].append(cluster(rng.randint(1000, 8000), *centre))
            for de, dp in rng.sample(near, count):
                content["track"].append(track(pt, centre[0] + de, centre[1] + dp, z0))
            if kind == "two":
                content["em"].append(cluster(1500, centre[0] + 120, centre[1] - 80))
                content["track"].append(track(300, centre[0] + 125, centre[1] - 80, z0))
        else:
            mode = MODE_FORWARD
            spots = [(de, dp) for de in range(-2, 3) for dp in range(-2, 3)]
            for index, (de, dp) in enumerate(rng.sample(spots, count)):
                link = "hadronic" if index % 2 == 0 else "em"
                content[link].append(cluster(pt + index, 40 + de, -30 + dp))
        event = new_event(builder)
        encode_event(rng, event, content, builder.banks[0], mode)
    count_closes(builder)


def recipe_cluster_sum_saturate(builder):
    """Five tracks of pT 65,535 on one cluster of raw 65,535 with gain 307."""
    rng = builder.rng
    bank = builder.banks[0]
    bank["gain"][0 * 16 + 0 * 8 + 7] = 307
    bank["gain"][0 * 16 + 1 * 8 + 7] = 307
    bank["gain"][1 * 16 + 0 * 8 + 7] = 1023
    for mode in bank["modes"]:
        mode["resolution_hadronic"] = 0
        mode["resolution_em"] = 0
    plans = [("hadronic", 5, 0, MODE_BARREL), ("hadronic", 4, 0, MODE_BARREL), ("hadronic", 1, 0, MODE_BARREL),
             ("em", 5, 0, MODE_BARREL), ("hadronic", 5, 2, MODE_BARREL), ("hadronic", 5, 0, MODE_ENDCAP),
             ("hadronic", 3, 0, MODE_ENDCAP), ("hadronic", 4, 0, MODE_ENDCAP), ("hadronic", 6, 0, MODE_BARREL)]
    for link, count, pileup, mode in plans:
        z0 = rng.randint(-100, 100)
        content = {"vertex": primary_vertex(z0), "track": [], "hadronic": [], "em": [], "muon": []}
        centre = (rng.randint(-150, 150), rng.randint(-120, 120))
        content[link].append(cluster(65535, *centre))
        for index in range(count):
            track_z0 = z0 + 300 if index < pileup else z0
            content["track"].append(track(65535, centre[0] + index - 2, centre[1] + 1, clamp(track_z0,
                                                                                           (-511, 511))))
        content["hadronic"].append(cluster(rng.randint(100, 900), 180 if centre[0] < 0 else -180, 0))
        event = new_event(builder)
        encode_event(rng, event, content, bank, mode)
    count_closes(builder)


# -----------------------------------------------------------------------------
# Output sink
# -----------------------------------------------------------------------------
def hold_event(event, count, length, start=0):
    """Holds tready low for length cycles once the event's header is presented."""
    count = min(count, CANDIDATES)
    first = LATENCY - count + (1 if count else 0) + start
    event.ready_low.append((first, length))


def recipe_sink_short_stalls(builder):
    rng = builder.rng
    for bank in builder.banks:
        bank["slack"] = builder.parameter("slack", 16)
    builder.sink = "RANDOM {} {} {}".format(builder.parameter("stall_percent", 40),
                                            builder.parameter("stall_length", 3),
                                            builder.parameter("stall_budget", 6))
    for index in range(builder.parameter("events", 60)):
        draw = rng.random()
        counts = (0, 0, 0, 0) if draw < 0.3 else (TRACKS, HADRONIC, EM, MUONS) if draw < 0.6 else \
            (rng.randint(0, TRACKS), rng.randint(0, HADRONIC), rng.randint(0, EM), rng.randint(0, MUONS))
        add(builder, random_content(rng, counts))
    count_closes(builder)


def recipe_sink_slack_edges(builder):
    """Stalls of SLACK and SLACK + 1 cycles, and the drop edge of the next event."""
    rng = builder.rng
    slack = builder.parameter("slack", 10)
    for bank in builder.banks:
        bank["slack"] = slack
    pairs = [(32, 32), (5, 0), (0, 0), (32, 0), (1, 20)]
    for count_a, count_b in pairs:
        count_a, count_b = emitted_count(count_a), emitted_count(count_b)
        edge = 62 - count_b + slack
        for length in sorted({slack, slack + 1, edge, edge + 1}):
            if length == 0:
                continue
            first = add(builder, charged_only(rng, count_a), 500)
            first.quiet = 300
            apb_write(first, -100, ADDRESS_STICKY, STICKY_ALL)
            hold_event(first, count_a, length)
            add(builder, charged_only(rng, count_b))
    add(builder, charged_only(rng, 3), 500)
    count_closes(builder)


def recipe_sink_long_stalls(builder):
    rng = builder.rng
    slack = builder.parameter("slack", 16)
    for bank in builder.banks:
        bank["slack"] = slack
    for length in (64, 100, 130, 190, 63 + slack):
        count = emitted_count(rng.choice((0, 7, 32)))
        held = add(builder, charged_only(rng, count), 500)
        held.quiet = 300
        hold_event(held, count, length)
        for _ in range(5):
            add(builder, charged_only(rng, rng.choice((0, 1, 16, 32))))
    add(builder, charged_only(rng, 3), 500)
    count_closes(builder)


def recipe_sink_stall_mix(builder):
    """A 400 cycle stall with SLACK 63 over empty and full events."""
    rng = builder.rng
    for bank in builder.banks:
        bank["slack"] = builder.parameter("slack", 63)
    length = builder.parameter("length", 400)
    for round_number in range(2):
        for index in range(14):
            count = 0 if (index + round_number) % 2 else 32
            content = charged_only(rng, count) if index % 3 else random_content(rng, (TRACKS, HADRONIC, EM,
                                                                                      MUONS))
            if count == 0 and index % 3 == 0:
                content = {"vertex": []}
            event = add(builder, content, 400 if index == 0 else EVENT_INTERVAL)
            if index == 0:
                event.quiet = 200
            if index == 3:
                # the hold starts on this event's header presentation or its
                # first candidate, whatever the content
                event.ready_low.append((LATENCY - 40, length))
    count_closes(builder)


def recipe_sink_stall_forever(builder):
    """tready held low across enough events to saturate the drops field, then released."""
    rng = builder.rng
    for bank in builder.banks:
        bank["slack"] = builder.parameter("slack", 16)
    events = builder.parameter("events", 280)
    held = add(builder, charged_only(rng, 10))
    hold_event(held, charged_count(10), events * EVENT_INTERVAL + 200)
    for index in range(events):
        count = rng.choice((0, 4, 32))
        add(builder, charged_only(rng, count))
    for _ in range(8):
        add(builder, charged_only(rng, rng.choice((0, 4, 32))), 1000 if _ == 0 else EVENT_INTERVAL)
    builder.drain = 1500
    count_closes(builder)


def recipe_sink_stall_before_gap(builder):
    rng = builder.rng
    slack = builder.parameter("slack", 16)
    for bank in builder.banks:
        bank["slack"] = slack
    for count, length in ((12, slack + 10), (0, slack + 14), (32, slack + 24), (3, 200)):
        for _ in range(4):
            add(builder, charged_only(rng, rng.choice((0, 10, 32))))
        last = add(builder, charged_only(rng, count))
        hold_event(last, charged_count(count), length)
        gap = add(builder, charged_only(rng, 5), 700)
        gap.quiet = 500
        apb_read(gap, -200, ADDRESS_STICKY)
        apb_read(gap, -198, ADDRESS_DROP_COUNT)
        apb_write(gap, -190, ADDRESS_STICKY, STICKY_ALL)
    count_closes(builder)


# -----------------------------------------------------------------------------
# Enable with open and pending frames
# -----------------------------------------------------------------------------
def recipe_enable_mid_frame(builder):
    rng = builder.rng
    full = (TRACKS, HADRONIC, EM, MUONS)
    for round_number in range(builder.parameter("rounds", 2)):
        add(builder, random_content(rng, full))
        middle = add(builder, random_content(rng, (20, 5, 4, 2)), 50)
        middle.closes = False
        apb_write(middle, -45, ADDRESS_CONTROL, 0)
        # the enable write completes at the edge that ends cycle close - 7
        apb_write(middle, -8, ADDRESS_CONTROL, CONTROL_ENABLE)
        middle.fixed["track"] = 3
        middle.fixed["vertex"] = -20
        middle.fixed["hadronic"] = -7 + len(middle.words["hadronic"]) - 1
        if round_number == 0:
            middle.fixed["em"] = -12
        else:
            # a complete frame that starts after the enable is pending for
            # the next event's header to replace
            middle.fixed["em"] = -6 + len(middle.words["em"]) - 1
        middle.fixed["muon"] = -6
        # closes 62 cycles after the last accepted close, because the
        # spacing counts across the period with the enable bit clear
        early = add(builder, small_content(rng), 12)
        early.quiet = 4
        add(builder, random_content(rng, full))
    # frames tracked while disabled, then an enable between events
    add(builder, random_content(rng, full))
    disabled = add(builder, random_content(rng, full))
    disabled.quiet = 10
    apb_write(disabled, -55, ADDRESS_CONTROL, 0)
    disabled.closes = False
    replaced = add(builder, random_content(rng, full))
    replaced.closes = False
    apb_write(replaced, 5, ADDRESS_CONTROL, CONTROL_ENABLE)
    after = add(builder, random_content(rng, full), 60)
    after.quiet = 10
    add(builder, random_content(rng, full))
    count_closes(builder)


# -----------------------------------------------------------------------------
# Reset under traffic
# -----------------------------------------------------------------------------
def reconfigure(builder, event, offset, first):
    """Register writes after a reset. The first access is already under way."""
    if first == "read_control":
        apb_read(event, offset, ADDRESS_CONTROL)
    elif first == "write_irq":
        apb_write(event, offset, ADDRESS_IRQ_ENABLE, STICKY_ALL)
    else:
        apb_read(event, offset, 0x4000 + 0x1000 + 4 * 17)
    for bank_number, bank in enumerate(builder.banks):
        for address, data in bank_writes(bank_number, bank):
            if address & 0x3FFF < 0x400:
                apb_write(event, offset, address, data)
    apb_read(event, offset, ADDRESS_STICKY)
    apb_read(event, offset, ADDRESS_CONTROL)
    apb_write(event, offset, ADDRESS_IRQ_ENABLE, STICKY_ALL)
    apb_write(event, offset, ADDRESS_CONTROL, CONTROL_ENABLE)


def recipe_reset_mid_traffic(builder):
    """Resets mid-frame on each link while an earlier event is mid-emission.

    reset_at is the first cycle in reset, two cycles after the first edge that
    samples rst_n low.
    """
    rng = builder.rng
    full = (TRACKS, HADRONIC, EM, MUONS)
    reset_at = -30
    plans = [("track", 4, "read_control", "header"), ("hadronic", 1, "write_irq", "object"),
             ("em", 2, "read_table", "header"), ("muon", 8, "read_control", "object"),
             ("vertex", 3, "write_irq", "header")]
    for number, (link, length, first_access, probe) in enumerate(plans):
        for index in range(5):
            content = charged_only(rng, 32) if index == 0 else random_content(rng, full)
            event = add(builder, content, 420 if index == 0 and number else EVENT_INTERVAL)
            if index == 0 and number:
                event.quiet = 330
        victim = add(builder, random_content(rng, full))
        victim.closes = False
        words = len(victim.words[link])
        victim.fixed[link] = reset_at + (words - 1) // 2
        release = reset_at + length
        victim.add_reset_state(reset_at, release)
        # the earlier event's words are held when the reset comes, and tready
        # rises in the first cycle after the reset ends
        victim.ready_low.append((reset_at - 8, length + 10))
        probe_link = OBJECT_LINKS[(OBJECT_LINKS.index(link) + 1) % 4 if link != "vertex" else 0]
        probe_words = [victim.words[probe_link][0][0]] + [word for word, _ in victim.words[probe_link][1:3]]
        victim.set_frame(probe_link, probe_words)
        if probe == "header":
            # header in the first working cycle, objects after it
            victim.fixed[probe_link] = release + 2 + len(probe_words) - 1
        else:
            # header in the last ignored cycle, an object word in the first working one
            victim.fixed[probe_link] = release + 1 + len(probe_words) - 1
        # every other link ends its frame before the reset
        for other in LINKS:
            if other not in (link, probe_link):
                victim.fixed[other] = reset_at - 1
        access_start = reset_at - 1 if first_access == "write_irq" else reset_at + length // 2
        reconfigure(builder, victim, access_start, first_access)
    after = add(builder, random_content(rng, full), 420)
    after.quiet = 330
    for _ in range(3):
        add(builder, random_content(rng, full))
    count_closes(builder)


def recipe_reset_near_close(builder):
    """The first cycle in reset at the close edge and in the cycles around it."""
    rng = builder.rng
    full = (TRACKS, HADRONIC, EM, MUONS)
    for number, reset_at in enumerate((0, 1, 2, 3, 4, -1)):
        event = add(builder, random_content(rng, full), 420 if number else EVENT_INTERVAL)
        if number:
            event.quiet = 330
        add(builder, random_content(rng, full))
        victim = add(builder, random_content(rng, full))
        victim.closes = reset_at > 0
        victim.add_reset_state(reset_at, reset_at + 2)
        reconfigure(builder, victim, reset_at + 1, "read_control")
    after = add(builder, random_content(rng, full), 420)
    after.quiet = 330
    add(builder, random_content(rng, full))
    count_closes(builder)


# Rounds of reset_alone: edge A against the close of P, rst_n low edges, the
# point of cycle A at which rst_n falls in percent (0 is just after edge A - 1),
# a READY_LOW window against A, and the APB case
RESET_ALONE_ROUNDS = (
    # the last word of P presented in cycle A with tready high
    (LATENCY, 4, 37, None, None),
    # the last word presented in cycle A + 1 is still transferred
    (LATENCY - 1, 3, 99, None, None),
    # the last word due in cycle A + 2 is cut
    (LATENCY - 2, 5, 50, None, None),
    # the sink holds tready low from before A to after the release
    (LATENCY - 2, 6, 1, (-4, 12), None),
    # tready low up to edge A and high at A + 1, so the held word goes then
    (LATENCY - 2, 2, 64, (-4, 5), None),
    # a register write completing with edge A + 1, then one under way
    (200, 4, 13, None, "register_before"),
    # a table write completing with edge A + 1, then one under way
    (220, 3, 88, None, "table_before"),
    # an access whose setup cycle is cycle A
    (240, 5, 0, None, "access_at_a"),
    # pulses that one edge samples low
    (250, 1, 73, None, "access_at_a"),
    (LATENCY - 1, 1, 25, None, None),
)
RESET_ALONE_GAIN = 0x8000 + 0x400


def recipe_reset_alone(builder):
    """Resets of the block alone in mid-traffic, rst_n falling at chosen points of a cycle.

    Each round sends events P to P + 4 and a victim V, 63 cycles apart. Edge A,
    the first that samples rst_n low, is placed against the close of P, whose
    last output word is presented in cycle C_P + LATENCY while the sink is
    ready. The block is then programmed again after the release.
    """
    rng = builder.rng
    full = (TRACKS, HADRONIC, EM, MUONS)
    before = 5
    for number, (assert_at, edges, percent, ready_low, access) in enumerate(RESET_ALONE_ROUNDS):
        events = []
        for index in range(before):
            content = charged_only(rng, 32) if index == 0 else random_content(rng, full)
            event = add(builder, content, 420 if index == 0 and number else EVENT_INTERVAL)
            if index == 0 and number:
                event.quiet = 330
            events.append(event)
        victim = add(builder, random_content(rng, full))
        victim.closes = False
        # A close at edge A + 1 is taken, then lost with the reset
        for index, event in enumerate(events):
            event.closes = EVENT_INTERVAL * index <= assert_at + 1
        # offsets from the victim's close
        first = assert_at - EVENT_INTERVAL * before
        release = first + edges
        victim.add_reset(first, release, percent)
        if ready_low is not None:
            victim.ready_low.append((first + ready_low[0], ready_low[1]))
        entry = 4 * (number % 64)
        reads = []
        if access == "register_before":
            apb_write(victim, first - 1, ADDRESS_IRQ_ENABLE, 0x155)
            apb_write(victim, first, RESET_ALONE_GAIN + entry, 0x2A5)
            reads = [ADDRESS_IRQ_ENABLE, RESET_ALONE_GAIN + entry]
        elif access == "table_before":
            apb_write(victim, first - 1, RESET_ALONE_GAIN + entry, 0x1AB)
            apb_write(victim, first, ADDRESS_IRQ_ENABLE, 0x0F0)
            reads = [RESET_ALONE_GAIN + entry, ADDRESS_IRQ_ENABLE]
        elif access == "access_at_a":
            apb_write(victim, first, ADDRESS_IRQ_ENABLE, 0x0F0)
            reads = [ADDRESS_IRQ_ENABLE]
        for address in reads:
            apb_read(victim, release + 1, address)
        reconfigure(builder, victim, release + 1, "read_control")
    after = add(builder, random_content(rng, full), 420)
    after.quiet = 330
    for _ in range(3):
        add(builder, random_content(rng, full))
    count_closes(builder)


# -----------------------------------------------------------------------------
# Registry
# -----------------------------------------------------------------------------
RECIPES = {
    "range_fields": recipe_range_fields,
    "range_span": recipe_range_span,
    "id_mismatch": recipe_id_mismatch,
    "header_while_pending": recipe_header_while_pending,
    "close_spacing": recipe_close_spacing,
    "no_vertex": recipe_no_vertex,
    "puppi_saturate": recipe_puppi_saturate,
    "cluster_sum_saturate": recipe_cluster_sum_saturate,
    "sink_short_stalls": recipe_sink_short_stalls,
    "sink_slack_edges": recipe_sink_slack_edges,
    "sink_long_stalls": recipe_sink_long_stalls,
    "sink_stall_mix": recipe_sink_stall_mix,
    "sink_stall_forever": recipe_sink_stall_forever,
    "sink_stall_before_gap": recipe_sink_stall_before_gap,
    "enable_mid_frame": recipe_enable_mid_frame,
    "reset_mid_traffic": recipe_reset_mid_traffic,
    "reset_near_close": recipe_reset_near_close,
    "reset_alone": recipe_reset_alone,
}
for _link in LINKS:
    RECIPES[f"capacity_{_link}"] = capacity_recipe(_link)
    RECIPES[f"silent_{_link}"] = silent_recipe(_link)
    RECIPES[f"lost_tlast_{_link}"] = lost_tlast_recipe(_link)
