# =============================================================================
# recipes_jet_control.py
# Scenario builders of the jet engine control and register tests
# =============================================================================

from gen_jet_cases import (ACTIVE_OFFSET, ASSERT_EDGES, CANDIDATE_PT_MIN, CAPACITY, COMMIT, CONE_R2, CONFIG_ID,
                           CONTROL, DISCARD_COUNT, ENABLE, EVENT_COUNT, EVENT_INTERVAL, HALF_CYCLE, HT_ETA_MAX,
                           HT_JET_PT_MIN, IRQ_ENABLE, LAST_EVENT, LAST_HT, LAST_MET, LATENCY, PHI_STEPS, PT_MAX,
                           REGION_ENABLE, REGION_FLAG_MASK, REGION_OFFSET, REGION_SLOTS, RELEASE_EDGES, RESET_CYCLES,
                           SEED_EXAMINE, SEED_PT_MIN, STATUS, STATUS_REGISTERS, STICKY, STICKY_ALL, TRANSFER,
                           TYPE_MASK, candidate_pt, header, region_offset)
from recipes_jet import (Layout, apply_config, far_regions, full_region, limit_event, occupancy_event, physics_event,
                         stage)
from recipes_jet_errors import local_word, out_of_range_word, sorted_words

STAGING = (TYPE_MASK, CANDIDATE_PT_MIN, SEED_PT_MIN, CONE_R2, HT_JET_PT_MIN, HT_ETA_MAX, REGION_ENABLE,
           REGION_FLAG_MASK)


def readable(s):
    """Every mapped register address at this size."""
    addresses = list(STATUS_REGISTERS) + list(STAGING) + [address + ACTIVE_OFFSET for address in STAGING]
    for region in range(s.regions):
        addresses += [REGION_OFFSET + 4 * region, REGION_OFFSET + ACTIVE_OFFSET + 4 * region]
    return addresses


def manual_frame(s, region, event_id, words, first, last=True, count=None, flags=0):
    """A frame in a burst from first. Returns the cycle of each word, header first."""
    count = len(words) if count is None else count
    cycles = []
    entries = [header(event_id, count, flags, s.rng)] + list(words)
    for offset, word in enumerate(entries):
        s.put(region, first + offset, word, int(last and offset == len(entries) - 1))
        cycles.append(first + offset)
    return cycles


def next_event(s, gap=EVENT_INTERVAL):
    """The ID and close cycle that the next s.event call will use."""
    previous = s.last_close if s.last_close is not None else s.apb_cursor
    return s.next_id, previous + gap


def spacing_accepts(s, close):
    """Whether a close in cycle close is accepted by the spacing rule, after the accepted closes planned so far.

    The first close after a reset is never discarded.
    """
    since = max([reset[0] for reset in s.resets if reset[0] <= close], default=0)
    previous = [planned for planned, _ in s.frames if since <= planned < close]
    return not previous or close - max(previous) >= EVENT_INTERVAL


def header_cycle(s, region, first, last):
    """Cycle of the first header word on a region link in first..last, or None."""
    for cycle, data, _ in s.beats[region]:
        if first <= cycle <= last and data >> 63:
            return cycle
    return None


# -----------------------------------------------------------------------------
# Plan review cases
# -----------------------------------------------------------------------------
def recipe_review_j1(s):
    """A region disabled by COMMIT after full frames in every bank, then quiet, then sending while disabled."""
    rng = s.rng
    s.configure()
    for round_index, victim in enumerate((s.regions - 1, 0)):
        # full frames of the victim in every bank
        for _ in range(5):
            words = physics_event(s, jets=rng.randint(0, 3), pileup=s.regions, limit=10)[0]
            words[victim] = full_region(s, low=100, high=3000)
            s.event(words)
        mask = s.all_regions ^ (1 << victim)
        words = physics_event(s, jets=1, limit=10)[0]
        words[victim] = full_region(s, low=100, high=3000)
        if round_index == 0:
            apply_config(s, {REGION_ENABLE: mask}, words)
        else:
            # COMMIT in the last cycle whose edge still applies it at this accept
            _, close = next_event(s)
            stage(s, s.last_close + 6, {REGION_ENABLE: mask}, commit=False)
            s.write(close + 2, CONTROL, ENABLE | COMMIT)
            s.event(words)
            s.enabled.discard(victim)
        s.read(s.last_close + 5, ACTIVE_OFFSET + REGION_ENABLE)
        # the victim sends nothing for more events than there are banks
        for index in range(6):
            kind = ("empty", "light", "medium")[index % 3]
            words, flags = occupancy_event(s, kind)
            words[victim] = None
            s.event(words, flags=flags)
        # the victim sends frames with the event's ID while disabled
        for _ in range(3):
            words = physics_event(s, limit=10)[0]
            words[victim] = full_region(s, low=100, high=3000)
            s.event(words)
        words = physics_event(s, limit=10)[0]
        words[victim] = full_region(s)
        apply_config(s, {REGION_ENABLE: s.all_regions}, words)
        for _ in range(3):
            words = physics_event(s, limit=10)[0]
            words[victim] = full_region(s, low=1, high=500)
            s.event(words)


def recipe_review_j3(s):
    """REGION_ENABLE set and cleared by a COMMIT at the accept edge, the region's next header in C + 1 to C + 3."""
    rng = s.rng
    s.configure()
    victim = s.parameter("victim", rng.randrange(s.regions)) % s.regions
    rounds = [("disable", 1), ("enable", 1), ("disable", 2), ("enable", 2), ("disable", 3), ("enable", 3),
              ("disable", 1), ("enable", -5)]
    enabled = True
    for direction, header_offset in rounds:
        if (direction == "enable") == enabled:
            continue
        others = [region for region in range(s.regions) if region != victim]
        words = physics_event(s, limit=8)[0]
        s.event(words, closing={rng.choice(others)})
        # the commit applies with the accept edge of event k
        mask = s.all_regions if direction == "enable" else s.all_regions ^ (1 << victim)
        stage(s, s.last_close + 6, {REGION_ENABLE: mask}, commit=False)
        s.write(s.last_close + EVENT_INTERVAL - 10, CONTROL, ENABLE | COMMIT)
        words = physics_event(s, limit=8)[0]
        _, close = next_event(s)
        if header_offset < 0:
            # the victim, disabled, opens its frame of event k + 1 before the close of event k
            words[victim] = None
        s.event(words, closing={rng.choice(others)})
        # event k + 1: the victim's header in C + header_offset, its frame open across the accept edge
        next_id = s.next_id
        victim_words = sorted_words(s, rng.randint(2, s.kept + 2), low=30, high=2000)
        manual_frame(s, victim, next_id, victim_words, close + header_offset)
        words = physics_event(s, limit=8)[0]
        words[victim] = None
        s.event(words, closing={rng.choice(others)}, start=close + 1)
        enabled = direction == "enable"
        s.enabled = set(range(s.regions)) if enabled else set(others)
        s.read(s.last_close + 5, STICKY)
        s.event(physics_event(s, limit=8)[0], closing={rng.choice(others)})


def recipe_review_j5(s):
    """A COMMIT of an all-zero REGION_ENABLE during traffic, then re-enabled through an idle commit."""
    s.configure()
    for _ in range(3):
        s.event(physics_event(s)[0])
    apply_config(s, {REGION_ENABLE: 0}, physics_event(s)[0])
    s.enabled = set()
    # traffic goes on and nothing closes
    for index in range(s.parameter("quiet_events", 5)):
        _, close = s.event(physics_event(s, limit=10)[0], accepted=False)
        s.read_free(close + 5, (EVENT_COUNT, DISCARD_COUNT, STATUS, STICKY, LAST_EVENT)[index % 5])
    # a commit while enabled stays pending, as no close is accepted
    cycle = stage(s, s.last_close + 6, {REGION_ENABLE: s.all_regions})
    s.read_free(cycle, STATUS)
    _, close = s.event(physics_event(s, limit=10)[0], accepted=False)
    s.read_free(close + 4, ACTIVE_OFFSET + REGION_ENABLE)
    # ENABLE cleared: the commit applies once the block is idle
    clear = s.write_free(close + 10, CONTROL, 0)
    for offset in (3, 6, 9):
        s.read_free(clear + offset, STATUS)
    s.read_free(clear + 12, ACTIVE_OFFSET + REGION_ENABLE)
    enable = s.write_free(clear + 16, CONTROL, ENABLE)
    s.enabled = set(range(s.regions))
    s.last_close = enable + 2
    for _ in range(4):
        _, close = s.event(physics_event(s)[0])
    s.read(close + LATENCY + 2, EVENT_COUNT)


# -----------------------------------------------------------------------------
# Configuration at event boundaries
# -----------------------------------------------------------------------------
def boundary_words(s, name, rng):
    """Candidates whose result depends on the field being changed."""
    layout = Layout(s)
    sites = far_regions(s)
    for region in rng.sample(sites, min(4, len(sites))):
        if name == "cone_r2":
            layout.add_local(region, 900, 0, 0)
            for distance in (15, 30, 60, 90):
                if layout.room(region):
                    layout.add_local(region, rng.randint(25, 500), distance, rng.randint(-5, 5))
        elif name == "offset":
            for _ in range(min(3, s.kept)):
                layout.add_local(region, rng.randint(20, 900), rng.randint(-400, 400), rng.randint(-400, 400))
        else:
            for _ in range(min(4, s.kept)):
                pt = rng.choice((10, 100, 149, 150, 151, 399, 400, 401, 599, 600, 900))
                layout.add_local(region, pt, rng.randint(-150, 150), rng.randint(-150, 150), rng.randrange(5))
    return layout.words()


def recipe_config_boundaries(s):
    """A COMMIT taking effect with the edges ending C - 1 to C + 3, the next frames from C + 1 on."""
    rng = s.rng
    s.configure()
    keep = [region for region in range(s.regions) if region not in (1, 2)]
    changes = {
        "type_mask": {TYPE_MASK: (0x1F, 0x05)},
        "candidate_pt_min": {CANDIDATE_PT_MIN: (0, 150)},
        "seed_pt_min": {SEED_PT_MIN: (20, 400)},
        "cone_r2": {CONE_R2: (8403, 1000)},
        "ht": {HT_JET_PT_MIN: (120, 600), HT_ETA_MAX: (0x800, 200)},
        "region_flag_mask": {REGION_FLAG_MASK: (0x017, 0x1E8)},
        "region_enable": {REGION_ENABLE: (s.all_regions, s.all_regions ^ 0x6)},
        "offset": {REGION_OFFSET + 4 * region: (region_offset(s.eta_offsets[region], s.phi_offsets[region]),
                                                region_offset(s.eta_offsets[region] + 100,
                                                              (s.phi_offsets[region] + 37) % PHI_STEPS))
                   for region in range(s.regions)},
    }
    names = s.case.get("fields", " ".join(changes)).split()
    offsets = [int(offset) for offset in s.case.get("offsets", "-1 0 1 2 3").split()]
    for name in names:
        for round_index, offset in enumerate(offsets):
            fields = {address: values[(round_index + 1) % 2] for address, values in changes[name].items()}
            flags = {region: rng.getrandbits(9) if name == "region_flag_mask" else 0 for region in range(s.regions)}
            _, close = s.event(boundary_words(s, name, rng), closing={rng.choice(keep)})
            stage(s, close + 6, fields, commit=False)
            next_close = close + EVENT_INTERVAL
            s.write_free(next_close + offset, CONTROL, ENABLE | COMMIT)
            s.event(boundary_words(s, name, rng), closing={rng.choice(keep)}, flags=flags)
            # event k + 1: every header in C + 1, candidates from C + 2, the closer's last word on its close
            next_id = s.new_id()
            following = next_close + EVENT_INTERVAL
            closer = rng.choice(keep)
            for region, words in enumerate(boundary_words(s, name, rng)):
                if region == closer and not words:
                    words = [local_word(s, 5)]
                entries = [header(next_id, len(words), flags[region], rng)] + words
                for offset_index, word in enumerate(entries):
                    last = offset_index == len(entries) - 1
                    s.put(region, following if last and region == closer else next_close + 1 + offset_index, word,
                          int(last))
            s.emitted += 1
            s.frames.append((following, next_id))
            s.last_close = following
            s.read_free(next_close + 4, STATUS)
            s.event(boundary_words(s, name, rng), closing={rng.choice(keep)})
            s.read_free(s.last_close + 5, ACTIVE_OFFSET + next(iter(fields)))


# -----------------------------------------------------------------------------
# ENABLE
# -----------------------------------------------------------------------------
def recipe_enable_edges(s):
    """ENABLE cleared around closes and set again while the links are quiet or frames are open."""
    s.configure()
    for _ in range(s.parameter("rounds", 2)):
        for offset in (-2, -1, 0, 1, 3):
            _, close = s.event(physics_event(s, limit=10)[0])
            next_close = close + EVENT_INTERVAL
            s.write(next_close + offset, CONTROL, 0)
            s.event(physics_event(s, limit=10)[0], accepted=offset >= 0)
            s.read_free(next_close + offset + 4, STATUS)
            # set again while the links are quiet, then more events
            s.write_free(s.last_close + 10, CONTROL, ENABLE)
            s.last_close += 12
            s.event(physics_event(s, limit=10)[0])
        # set while frames are open: they are discarded
        _, close = s.event(physics_event(s, limit=10)[0])
        s.write(close + 3, CONTROL, 0)
        enable_edge = s.write(close + 30, CONTROL, ENABLE)
        event_id, open_close = s.event(physics_event(s, limit=10)[0], accepted=False)
        # the event still closes when every enabled link's header comes after the enable edge
        headers = [header_cycle(s, region, close + 1, open_close) for region in sorted(s.enabled)]
        if all(cycle is not None and cycle > enable_edge for cycle in headers) and spacing_accepts(s, open_close):
            s.accept(open_close, event_id)
        s.event(physics_event(s, limit=10)[0])
    # no close of this test comes early enough to be discarded for spacing
    s.expect_discarded = 0


def recipe_enable_set_edge(s):
    """ENABLE set with the edge ending cycle E, with flag-raising words in E and older-ID discards due at E + 1."""
    rng = s.rng
    s.configure()
    s.need(s.regions >= 6, "needs six region links")
    rounds = s.case.get("rounds", "words:0 older:-1 words:-1 words:1 older:-2 older:0 words:0 older:-1").split()
    for item in rounds:
        variant, shift = item.split(":")
        shift = int(shift)
        _, close = s.event(physics_event(s, limit=8)[0])
        s.write(close + 5, CONTROL, 0)
        enable_edge = close + 60
        when = enable_edge + shift
        stale_id = s.next_id
        if variant == "words":
            # open frames on regions 0 and 2, a pending frame on region 1
            for region in (0, 1, 2):
                s.put(region, close + 8, header(stale_id, 3, 0, rng), 0)
                for index in range(3):
                    s.put(region, close + 9 + index, local_word(s, 300 - index), int(region == 1 and index == 2))
            s.put(3, close + 7, header(stale_id, CAPACITY, 0, rng), 0)
            for index in range(CAPACITY):
                s.put(3, close + 8 + index, local_word(s, 500 - index), 0)
            # in cycle E: lost tlast, replaced, out of range, past capacity, a count mismatch, a faulty header
            s.put(0, when, header(stale_id, 0, 0, rng), 0)
            s.put(1, when, header(stale_id, 0, 0, rng), rng.getrandbits(1))
            s.put(2, when, out_of_range_word(s, 77, rng.choice(("reserved", "type", "eta", "phi"))), 0)
            s.put(3, when, local_word(s, 600), 1)
            s.put(4, when, header(stale_id, 5, 1 << rng.choice((0, 1, 2, 4)), rng), 1)
            s.put(5, when - 2, header(stale_id, 1, 0, rng), 0)
            s.put(5, when - 1, local_word(s, 50), 0)
            s.put(5, when, local_word(s, 80), 1)
        else:
            # region 0 pending with an older ID, regions 1 and 2 end newer frames in cycle when
            s.put(0, close + 8, header((stale_id - 1) & 0xFFFF, 1, 0, rng), 0)
            s.put(0, close + 9, local_word(s, 100), 1)
            for region in (1, 2):
                s.put(region, when - 3, header(stale_id, 2, 0, rng), 0)
                s.put(region, when - 2, local_word(s, 200), 0)
                s.put(region, when, local_word(s, 150), 1)
        s.write(enable_edge, CONTROL, ENABLE)
        s.read(enable_edge + 4, STICKY)
        s.last_close = close
        _, next_close = s.event(physics_event(s, limit=6)[0], gap=EVENT_INTERVAL + 14, start=max(when, enable_edge) + 1)
        s.read(next_close + LATENCY + 2, STICKY)
        s.write(next_close + LATENCY + 5, STICKY, STICKY_ALL)
        s.last_close = next_close + 8
    s.event(physics_event(s, limit=6)[0])


# -----------------------------------------------------------------------------
# Commit rules
# -----------------------------------------------------------------------------
def distinct_config(s):
    rng = s.rng
    return {
        TYPE_MASK:        rng.choice((0x1F, 0x1D, 0x0F)),
        CANDIDATE_PT_MIN: rng.choice((0, 4, 30)),
        SEED_PT_MIN:      rng.choice((20, 60, 200)),
        CONE_R2:          rng.choice((8403, 3000, 16129, 900)),
        HT_JET_PT_MIN:    rng.choice((120, 40, 400)),
        HT_ETA_MAX:       rng.choice((0x800, 500, 100)),
        REGION_FLAG_MASK: rng.choice((0x017, 0x1FF, 0x000)),
    }


def recipe_commit_absorbed(s):
    """A second COMMIT, or a staging write, taking effect with the accept or idle edge that applies a commit."""
    rng = s.rng
    s.configure(distinct_config(s))
    for item in s.case.get("accept_writes", "commit:3 commit:2 commit:4 staging:3 staging:2 staging:4").split():
        kind, offset = item.split(":")
        offset = int(offset)
        _, close = s.event(physics_event(s, limit=10)[0])
        stage(s, close + 8, distinct_config(s))
        next_close = close + EVENT_INTERVAL
        if kind == "commit":
            s.write_free(next_close + offset, CONTROL, ENABLE | COMMIT)
        else:
            s.write_free(next_close + offset, CONE_R2, rng.randint(1, 16129))
        s.read_free(next_close + offset + 3, STATUS)
        s.read_free(next_close + offset + 6, CONTROL)
        s.write_free(next_close + offset + 9, SEED_PT_MIN, rng.choice((50, 300)))
        s.read_free(next_close + offset + 12, ACTIVE_OFFSET + CONE_R2)
        s.event(physics_event(s, limit=10)[0])
        s.event(physics_event(s, limit=10)[0], gap=EVENT_INTERVAL + 20)
    # idle edge X, the first with ENABLE clear in X - 3 to X and nothing in flight
    for offset in [int(item) for item in s.case.get("idle_offsets", "0 -1 1 0").split()]:
        _, close = s.event(physics_event(s, limit=10)[0])
        stage(s, close + 8, distinct_config(s))
        clear = s.write_free(close + LATENCY + 6, CONTROL, 0)
        idle_edge = clear + 4
        s.write(idle_edge + offset, CONTROL, COMMIT)
        s.read(idle_edge + offset + 3, STATUS)
        s.write(idle_edge + offset + 6, CONE_R2, rng.randint(1, 16129))
        s.read(idle_edge + offset + 9, ACTIVE_OFFSET + SEED_PT_MIN)
        s.read(idle_edge + offset + 12, CONTROL)
        s.write(idle_edge + offset + 15, CONTROL, ENABLE)
        s.last_close = idle_edge + offset + 19
    s.event(physics_event(s, limit=10)[0])


def recipe_idle_commit(s):
    """Commits while idle, while disabled with an event in flight, and at event boundaries."""
    s.configure(distinct_config(s), enable=False)
    s.write_next(CONTROL, ENABLE)
    s.apb_cursor += 4
    _, close = s.event(physics_event(s, limit=12)[0])
    s.write(close + 1, CONTROL, 0)
    cycle = stage(s, close + 5, distinct_config(s))
    for offset in range(0, LATENCY + 8, 6):
        s.read_free(cycle + offset, STATUS)
    s.read_free(cycle + LATENCY + 12, ACTIVE_OFFSET + CONE_R2)
    enable = s.write_free(cycle + LATENCY + 16, CONTROL, ENABLE)
    s.last_close = enable + 4
    for _ in range(4):
        _, close = s.event(physics_event(s, limit=12)[0])
        stage(s, close + 5, distinct_config(s))
    s.event(physics_event(s, limit=12)[0])


# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
def drop_frames_in_reset(s, cycle):
    """Drops the expected frames of events whose result frame has not ended by cycle A + 1, A = cycle."""
    kept_frames = []
    for close, event_id in s.frames:
        if close + LATENCY >= cycle + ASSERT_EDGES:
            s.emitted -= 1
        else:
            kept_frames.append((close, event_id))
    s.frames = kept_frames


def reset_window(s, cycle, length, fall=HALF_CYCLE, rise=HALF_CYCLE):
    """A reset whose rst_n falls in cycle A = cycle. Region words from A + 2 on are removed, as are transfers around it.

    The logic still takes the words and transfers sampled with the edges up
    to A + 1, and loses them with the events in flight. Returns R, the edge
    that first samples rst_n high. Expected frames of events whose result
    frame has not ended by cycle A + 1 are dropped.
    """
    release = s.reset(cycle, length, fall, rise)
    for region, beats in s.beats.items():
        s.beats[region] = [beat for beat in beats if beat[0] < cycle + ASSERT_EDGES]
    # A transfer whose access cycle is A + 1 or later is left waiting in
    # reset, and would delay the ones planned after it
    s.apb = [entry for entry in s.apb if not cycle < entry[0] <= release + RELEASE_EDGES]
    drop_frames_in_reset(s, cycle)
    return release


def recipe_reset_mid_traffic(s):
    """Resets at several points of an event, then frames, an APB access and ENABLE in the first cycles after each."""
    rng = s.rng
    s.configure()
    offsets = [int(offset) for offset in s.case.get("offsets", "-30 0 1 2 3 4 60 193 194 195 196 197").split()]
    for index, offset in enumerate(offsets):
        s.event(physics_event(s, limit=10)[0])
        _, close = s.event(physics_event(s, limit=10)[0])
        reset_cycle = close + offset
        release = reset_window(s, reset_cycle, rng.randint(1, 6))
        first = release + RELEASE_EDGES
        # A frame whose header is on the ports in the first cycle after reset,
        # and candidate words that the links discard until their next header.
        # ENABLE is clear after reset and set at the earliest with the edge
        # ending this cycle, so the enable rule discards these frames.
        for region in rng.sample(range(s.regions), min(3, s.regions)):
            manual_frame(s, region, rng.randrange(65536), sorted_words(s, rng.randint(0, 3)), first)
        for region in range(s.regions):
            if not s.beats[region] or s.beats[region][-1][0] < first:
                s.put(region, first, local_word(s, 40), rng.getrandbits(1))
                break
        # An access sampled in the first cycle or under way across the release
        # is either the ENABLE write itself or a transfer just ahead of it.
        access = first - (index % 3)
        if index % 2 == 0:
            enable_edge = first
            s.write(access, CONTROL, ENABLE)
        else:
            if index % 4 == 1:
                s.write(access, IRQ_ENABLE, rng.getrandbits(8))
            else:
                s.read(access, rng.choice(readable(s)))
            enable_edge = s.write(first + TRANSFER, CONTROL, ENABLE)
        s.write(enable_edge + TRANSFER, IRQ_ENABLE, STICKY_ALL)
        s.read(enable_edge + 2 * TRANSFER, STATUS)
        post_close = event_after_enable(s, enable_edge)
        # the next events come after this one's output, before the next reset
        s.last_close = post_close + LATENCY - 2 * EVENT_INTERVAL + 40
    s.event(physics_event(s, limit=10)[0])
    s.event(physics_event(s, limit=10)[0])


def event_after_enable(s, enable_edge):
    """An event whose headers come from the cycle after the enable edge on every link that is free by then.

    Returns its close, which the first close after a reset never discards for
    spacing.
    """
    rng = s.rng
    event_id = s.new_id()
    post_close = enable_edge + EVENT_INTERVAL
    words = physics_event(s, limit=10)[0]
    closer = rng.randrange(s.regions)
    for region in range(s.regions):
        start = max([enable_edge + 1] + [cycle + 1 for cycle, _, _ in s.beats[region]])
        frame = s.frame(event_id, words[region])
        if len(frame) == 1 and region != closer:
            s.put(region, start, frame[0][0], 1)
        else:
            s.place(region, frame, start, post_close, closing=region == closer, anchored=True)
    s.accept(post_close, event_id)
    s.read(post_close + LATENCY + 2, EVENT_COUNT)
    return post_close


# Rounds of the reset of the jet engine alone: the points of the cycles at
# which rst_n falls and rises, the edges that sample it low, the access cycle
# of an APB transfer from A or None, and A from the last accepted close
RESET_ALONE_ROUNDS = (
    (1, 9, 3, None, 200),
    (2, 7, 1, 1, 120),
    (3, 2, 4, 1, 195),
    (4, 6, 2, 2, 194),
    (6, 4, 5, 0, 90),
    (7, 3, 1, None, 196),
    (8, 1, 3, 2, 201),
    (9, 8, 2, 1, 150),
    (5, 5, 2, 0, 205),
)
RESET_ALONE_TAIL = 4


def recipe_reset_alone(s):
    """Resets of the jet engine alone while every region link keeps presenting frames and holds its words in reset."""
    rng = s.rng
    s.hold = True
    s.configure()
    for index, (fall, rise, length, access, gap) in enumerate(RESET_ALONE_ROUNDS):
        _, close = s.event(physics_event(s, limit=10)[0])
        first = close + gap
        # Every link presents words from before A to A + RESET_ALONE_TAIL: a
        # frame whose tlast is at A on one link, at A + 1 on the next and
        # from A - 2 to A + 3 on the others, and behind it the next frame.
        cut_id = s.new_id()
        next_id = s.new_id()
        ends = {}
        for region in range(s.regions):
            if region == index % s.regions:
                ends[region] = first
            elif region == (index + 1) % s.regions:
                ends[region] = first + 1
            else:
                ends[region] = first + rng.randint(-2, 3)
        for region in range(s.regions):
            end = ends[region]
            count = max(rng.randint(0, 3), end - first)
            manual_frame(s, region, cut_id, sorted_words(s, count), end - count)
            tail = first + RESET_ALONE_TAIL - end - 1
            if tail >= 0:
                manual_frame(s, region, next_id, sorted_words(s, tail), end + 1)
        release = s.reset(first, length, fall, rise)
        # Words of A and A + 1 are transferred with the edges ending those
        # cycles, and every word presented from A + 2 is held to R + 2.
        for region in range(s.regions):
            s.expect_handshake(region, first, True)
            s.expect_handshake(region, first + 1, True)
            for cycle in range(first + ASSERT_EDGES, release + RELEASE_EDGES):
                s.expect_handshake(region, cycle, False)
            s.expect_handshake(region, release + RELEASE_EDGES, True)
        drop_frames_in_reset(s, first)
        # A transfer in its access phase as rst_n falls: sampled at edge A it
        # completes in A + 1, and one whose access cycle is later is held in
        # reset and completes in R + 3.
        if access is not None:
            if index % 2 == 0:
                s.read(first + access, rng.choice(readable(s)))
            else:
                s.write(first + access, IRQ_ENABLE, rng.getrandbits(8))
        # The held words leave back to back from R + 2, and ENABLE is set once
        # the last of them has gone.
        enable_edge = s.write(release + RELEASE_EDGES + RESET_ALONE_TAIL + 2, CONTROL, ENABLE)
        s.write(enable_edge + TRANSFER, IRQ_ENABLE, STICKY_ALL)
        s.read(enable_edge + 2 * TRANSFER, STATUS)
        post_close = event_after_enable(s, enable_edge)
        s.last_close = post_close + LATENCY - EVENT_INTERVAL + 10
    s.event(physics_event(s, limit=10)[0])
    s.event(physics_event(s, limit=10)[0])


def recipe_apb_after_reset(s):
    """Transfers whose access cycle is one of the cycles just before and after a reset ends."""
    rng = s.rng
    # After the initial reset the logic works from edge RESET_CYCLES + 2, so
    # a read under way in RESET_CYCLES + 1 completes in RESET_CYCLES + 3.
    s.read(RESET_CYCLES + 1, STATUS)
    s.write(RESET_CYCLES + 5, IRQ_ENABLE, 0x15)
    s.read(RESET_CYCLES + 8, IRQ_ENABLE)
    s.write(RESET_CYCLES + 11, CONTROL, ENABLE)
    s.apb_cursor = RESET_CYCLES + 16
    s.geometry()
    for index, access in enumerate((0, 1, 2, 3, 4, 1, 2, 0)):
        _, close = s.event(physics_event(s, limit=8)[0])
        release = reset_window(s, close + LATENCY + 4 + rng.randint(0, 10), rng.randint(1, 4))
        address = rng.choice(readable(s)) if index % 2 == 0 else rng.choice((IRQ_ENABLE, SEED_PT_MIN, CONTROL))
        if index % 2 == 0:
            s.read(release + access, address)
        else:
            s.write(release + access, address, rng.getrandbits(32) & 0x1E | 1)
        s.read(release + max(access, RELEASE_EDGES) + TRANSFER, address)
        s.write(release + 12, IRQ_ENABLE, STICKY_ALL)
        s.write(release + 15, CONTROL, ENABLE)
        s.last_close = release + 18
    s.event(physics_event(s, limit=8)[0])


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
def recipe_registers(s):
    """Reset values, access rules and PSLVERR of every register."""
    rng = s.rng
    s.apb_cursor = RESET_CYCLES + RELEASE_EDGES + 2
    for address in readable(s):
        s.read_next(address)
    unmapped = [0x001, 0x002, 0x003, 0x01C, 0x02C, 0x030, 0x03C, 0x041, 0x060, 0x07C, 0x100, 0x13C, 0x160, 0x17C,
                0x200, 0x4000, 0xFFFC, REGION_OFFSET + 4 * s.regions + 1]
    unmapped += [REGION_OFFSET + 4 * region for region in range(s.regions, REGION_SLOTS)]
    unmapped += [REGION_OFFSET + ACTIVE_OFFSET + 4 * region for region in range(s.regions, REGION_SLOTS)]
    for address in unmapped:
        s.read_next(address)
        s.write_next(address, 0xFFFFFFFF)
    # read-only registers ignore writes
    for address in (STATUS, EVENT_COUNT, DISCARD_COUNT, CONFIG_ID, LAST_EVENT, LAST_MET, LAST_HT):
        s.write_next(address, 0xFFFFFFFF)
        s.read_next(address)
    for address in [address + ACTIVE_OFFSET for address in STAGING] + [REGION_OFFSET + ACTIVE_OFFSET]:
        s.write_next(address, 0xFFFFFFFF)
        s.read_next(address)
    # staging registers and IRQ_ENABLE with every strobe pattern
    for address in (TYPE_MASK, CANDIDATE_PT_MIN, SEED_PT_MIN, HT_JET_PT_MIN, HT_ETA_MAX, REGION_ENABLE,
                    REGION_FLAG_MASK, IRQ_ENABLE, REGION_OFFSET + 4 * (s.regions - 1)):
        for strobes in (0xF, 0x1, 0x2, 0x4, 0x8, 0x0, 0x5, 0xA):
            value = rng.getrandbits(32)
            if address >= REGION_OFFSET:
                value = value & ~(0x7FF << 16) | rng.randint(0, 1439) << 16
            s.write_next(address, value, strobes)
            s.read_next(address)
    # CONE_R2 range: byte 0 or 1 strobed and outside 1 to 16,129 fails
    for value, strobes in ((8403, 0xF), (0, 0xF), (1, 0xF), (16129, 0xF), (16130, 0xF), (0x3FFF, 0xF),
                           (0xC064, 0xF), (0x0000, 0x1), (0x0000, 0x2), (0x00FF, 0x1), (0x3F00, 0x2),
                           (0xFFFF0000, 0xC), (0, 0x0), (0x3F01, 0x3), (2, 0xF), (0x1234, 0x2)):
        s.write_next(CONE_R2, value, strobes)
        s.read_next(CONE_R2)
    # PHI_OFFSET range: byte 2 or 3 strobed and above 1,439 fails
    region = rng.randrange(s.regions)
    for phi, eta, strobes in ((1439, 0x800, 0xF), (1440, 5, 0xF), (0x7FF, 0, 0xF), (0, 0xFFF, 0xF),
                              (0x5A0, 0x123, 0x3), (0x700, 0, 0x8), (0x0A0, 0, 0x4), (0x5FF, 0, 0x4),
                              (0x59F, 0x7FF, 0xC), (100, 0x801, 0x1)):
        s.write_next(REGION_OFFSET + 4 * region, eta | phi << 16 | 0xF800F000, strobes)
        s.read_next(REGION_OFFSET + 4 * region)
    # CONTROL and STICKY strobes
    s.write_next(CONTROL, 0x3, 0xE)
    s.read_next(CONTROL)
    s.write_next(STICKY, 0xFFFFFFFF)
    s.read_next(STICKY)
    # a commit while idle applies at once, then ACTIVE follows
    s.write_next(CONTROL, COMMIT)
    s.read_next(STATUS)
    for address in STAGING:
        s.read_next(address + ACTIVE_OFFSET)
    s.read_next(REGION_OFFSET + ACTIVE_OFFSET + 4 * region)
    # a commit pending while enabled: staging writes fail, whatever their strobes, until a close
    s.write_next(REGION_ENABLE, s.all_regions)
    s.write_next(TYPE_MASK, 0x1F)
    s.write_next(CANDIDATE_PT_MIN, 0)
    s.write_next(CONE_R2, 8403)
    for offset_region in range(s.regions):
        s.write_next(REGION_OFFSET + 4 * offset_region, 0)
    s.write_next(CONTROL, COMMIT)
    s.write_next(CONTROL, ENABLE)
    s.apb_cursor += 4
    s.write_next(SEED_PT_MIN, 40)
    s.write_next(CONTROL, ENABLE | COMMIT)
    s.read_next(CONTROL)
    s.read_next(STATUS)
    for address in STAGING + (REGION_OFFSET,):
        s.write_next(address, 0x2, rng.choice((0xF, 0x0, 0x1)))
        s.read_next(address)
    s.write_next(CONTROL, ENABLE | COMMIT)
    s.write_next(CONTROL, ENABLE, 0x0)
    s.read_next(CONTROL)
    s.last_close = s.apb_cursor
    s.apb_cursor += 200
    s.geometry()
    s.eta_offsets = [0] * s.regions
    s.phi_offsets = [0] * s.regions
    _, close = s.event(physics_event(s, limit=6)[0])
    for offset in range(1, 8):
        s.read(close + TRANSFER * offset, STATUS if offset % 2 else CONTROL)
    s.write(close + 24, SEED_PT_MIN, 60)
    s.read(close + 27, SEED_PT_MIN)
    s.read(close + 30, ACTIVE_OFFSET + SEED_PT_MIN)
    for offset in range(LATENCY - 4, LATENCY + 6, TRANSFER):
        s.read(close + offset, rng.choice((STATUS, EVENT_COUNT, LAST_EVENT, LAST_MET, LAST_HT)))
    s.apb_cursor = close + LATENCY + 10
    for address in readable(s):
        s.read_next(address)


# -----------------------------------------------------------------------------
# Sticky bits and interrupt
# -----------------------------------------------------------------------------
def sticky_event(s, bit):
    """An event that sets one sticky bit at a known edge. Returns the cycle of that edge."""
    rng = s.rng
    victim = rng.randrange(s.regions)
    words = physics_event(s, jets=1, pileup=s.regions, limit=6)[0]
    words[victim] = None
    event_id, _ = next_event(s)
    first = s.last_close + 4
    frame = sorted_words(s, rng.randint(3, 6), low=30, high=900)
    count = None
    flags = 0
    if bit == 0:
        frame = sorted_words(s, CAPACITY + 1, low=30, high=900)
        position = CAPACITY
    elif bit == 1:
        position = rng.randrange(len(frame))
        frame[position] = out_of_range_word(s, candidate_pt(frame[position]), "reserved")
    elif bit == 2:
        count = len(frame) + 1
        position = len(frame) - 1
    elif bit == 4:
        position = rng.randrange(1, len(frame))
        frame[position] = local_word(s, candidate_pt(frame[position - 1]) + 7)
    else:
        flags = 1 << rng.choice((0, 1, 2, 4))
        position = -1
    cycles = manual_frame(s, victim, event_id, frame, first, count=count, flags=flags)
    s.event(words)
    return cycles[position + 1] + 2


def recipe_sticky_irq(s):
    """Each sticky bit set and cleared, interrupt masks, and a clear and a set with one edge."""
    rng = s.rng
    s.configure(irq=False)
    s.write(s.apb_cursor, IRQ_ENABLE, 0x01)
    s.apb_cursor += TRANSFER
    s.event(physics_event(s, limit=4)[0])
    bits = [0, 1, 2, 4, 5, 3, 7] + ([6] if s.regions * s.kept > SEED_EXAMINE else [])
    for round_index in range(s.parameter("rounds", 2)):
        for bit in bits:
            if bit in (0, 1, 2, 4, 5):
                edge = sticky_event(s, bit)
            elif bit == 3:
                s.event(physics_event(s, limit=4)[0])
                _, close = s.event(physics_event(s, limit=4)[0], gap=40, accepted=False)
                edge = close + 4
                s.event(physics_event(s, limit=4)[0], gap=30)
            elif bit == 7:
                layout = Layout(s)
                for region in range(min(2, s.regions)):
                    layout.add_local(region, PT_MAX, 0, 0)
                    if s.kept > 1:
                        layout.add_local(region, PT_MAX, 2, 2)
                _, close = s.event(layout.words())
                edge = close + LATENCY
            else:
                _, close = s.event(limit_event(s, 4, min(60, s.regions * s.kept * 7 // 8)).words())
                edge = close + LATENCY
            # round 0 clears with the set edge itself, round 1 one edge before and after
            shift = 0 if round_index == 0 else rng.choice((-1, 1))
            s.write_free(edge + shift, STICKY, rng.choice((STICKY_ALL, 1 << bit)), rng.choice((0x1, 0xF)))
            s.read_free(edge + 3, STICKY)
            s.write_free(edge + 6, IRQ_ENABLE, 1 << bit | rng.getrandbits(8))
            s.read_free(edge + 9, STICKY)
            s.write_free(edge + 12, STICKY, rng.choice((0x00, 1 << bit, STICKY_ALL ^ (1 << bit))))
            s.read_free(edge + 15, STICKY)
            s.write_free(edge + 18, STICKY, STICKY_ALL, rng.choice((0x1, 0x0)))
            s.last_close = max(s.last_close, edge + 20)
    s.write_free(s.last_close + 2, IRQ_ENABLE, 0)
    s.event(physics_event(s, limit=4)[0])


# -----------------------------------------------------------------------------
# Status edges
# -----------------------------------------------------------------------------
def recipe_status_edges(s):
    """STATUS, counters and LAST registers read in each cycle around the accept and output edges."""
    s.configure()
    for offset in (2, 3, 4, 5, LATENCY - 1, LATENCY, LATENCY + 1, LATENCY + 2):
        for address in (STATUS, EVENT_COUNT, LAST_EVENT, LAST_MET, LAST_HT):
            _, close = s.event(physics_event(s, limit=6)[0])
            s.read(close + offset, address)
            s.read(close + offset + TRANSFER, address)
            s.last_close = close + LATENCY + 6
    # DISCARD_COUNT around the edge ending C + 4 of a discarded close
    for offset in (3, 4, 5):
        s.event(physics_event(s, limit=4)[0])
        _, close = s.event(physics_event(s, limit=4)[0], gap=40, accepted=False)
        s.read(close + offset, DISCARD_COUNT)
        s.event(physics_event(s, limit=4)[0], gap=40)
    s.expect_discarded = 3
    # IDLE follows ENABLE clear in X - 3 to X and nothing in flight
    _, close = s.event(physics_event(s, limit=6)[0])
    base = close + LATENCY
    s.write(base + 4, CONTROL, 0)
    s.read(base + 7, STATUS)
    s.write(base + 10, CONTROL, ENABLE)
    s.write(base + 13, CONTROL, 0)
    for offset in range(17, 27, TRANSFER):
        s.read(base + offset, STATUS)
    s.write(base + 29, CONTROL, ENABLE)
    for offset in range(32, 41, TRANSFER):
        s.read(base + offset, STATUS)
    s.last_close = base + 42
    s.event(physics_event(s, limit=6)[0])


# -----------------------------------------------------------------------------
# Random traffic
# -----------------------------------------------------------------------------
def mix_closer(s, words, extra):
    """The region whose last word closes the event, drawn as s.event draws it.

    A closer with a whole frame of the event's ID ahead of its own could
    close the event early, so a closer with extra words gives way to the
    next region without.
    """
    sending = [region for region in range(s.regions) if words[region] is not None]
    closer, = s.closer(words)
    others = [region for region in sending if region not in extra]
    if closer in extra and others:
        closer = min(others, key=lambda region: (region - closer) % s.regions)
    return {closer}


def recipe_random_mix(s):
    """Random traffic with input errors, missing frames, short gaps, commits and register reads."""
    rng = s.rng
    s.configure(distinct_config(s))
    error_rate = s.parameter("error_percent", 20) / 100
    commit_rate = s.parameter("commit_percent", 15) / 100
    discarded = 0
    for index in range(s.parameter("events", 60)):
        words, flags = physics_event(s, limit=rng.choice((8, 16, CAPACITY)))
        extra = {}
        counts = {}
        if rng.random() < error_rate:
            region = rng.randrange(s.regions)
            kind = rng.choice(("range", "capacity", "count", "order", "replaced", "lost", "outside", "flag"))
            frame = words[region]
            if kind == "range":
                frame.insert(rng.randrange(len(frame) + 1), out_of_range_word(s, 1, rng.choice(
                    ("reserved", "type", "eta", "phi"))))
                frame.sort(key=lambda word: -candidate_pt(word))
            elif kind == "capacity":
                words[region] = sorted_words(s, CAPACITY + rng.randint(1, 3))
            elif kind == "count":
                counts[region] = (len(frame) + rng.randint(1, 5)) % 64
            elif kind == "order" and frame:
                frame[-1] = local_word(s, candidate_pt(frame[0]) + 1)
            elif kind == "replaced":
                extra[region] = s.frame(s.next_id, sorted_words(s, rng.randint(0, 4)))
            elif kind == "lost":
                extra[region] = s.frame(s.next_id, sorted_words(s, rng.randint(1, 4)), last=False)
            elif kind == "flag":
                flags[region] = 1 << rng.randrange(9)
            else:
                extra[region] = [(local_word(s, 1234), 1)]
            if len(extra.get(region, [])) + len(words[region]) > 55:
                del words[region][:len(extra[region]) + 2]
        draw = rng.random()
        if draw < 0.05 and index > 0:
            # a short gap is discarded for spacing unless no close was accepted in the last 63 cycles
            gap = rng.randint(max(len(words_list or []) for words_list in words) + 16, 62)
            closing = mix_closer(s, words, extra)
            accepted = spacing_accepts(s, next_event(s, gap)[1])
            s.event(words, extra=extra, counts=counts, flags=flags, gap=gap, closing=closing, accepted=accepted)
            discarded += int(not accepted)
            continue
        if draw < 0.08:
            # the missing frame is never one with words placed ahead of it
            missing = rng.randrange(s.regions)
            words[missing if missing not in extra else (missing + 1) % s.regions] = None
            s.event(words, extra=extra, counts=counts, flags=flags, closing=mix_closer(s, words, extra), accepted=False)
            continue
        gap = EVENT_INTERVAL if draw < 0.7 else rng.randint(64, 110)
        _, close = s.event(words, extra=extra, counts=counts, flags=flags, gap=gap, closing=mix_closer(s, words, extra))
        if rng.random() < commit_rate:
            fields = dict(rng.sample(sorted(distinct_config(s).items()), rng.randint(1, 3)))
            stage(s, close + rng.randint(4, 20), fields)
        elif rng.random() < 0.3:
            s.read_free(close + rng.randint(4, 40), rng.choice(readable(s)))
    s.expect_discarded = discarded


RECIPES = {
    "review_j1": recipe_review_j1,
    "review_j3": recipe_review_j3,
    "review_j5": recipe_review_j5,
    "config_boundaries": recipe_config_boundaries,
    "enable_edges": recipe_enable_edges,
    "enable_set_edge": recipe_enable_set_edge,
    "commit_absorbed": recipe_commit_absorbed,
    "idle_commit": recipe_idle_commit,
    "reset_mid_traffic": recipe_reset_mid_traffic,
    "reset_alone": recipe_reset_alone,
    "apb_after_reset": recipe_apb_after_reset,
    "registers": recipe_registers,
    "sticky_irq": recipe_sticky_irq,
    "status_edges": recipe_status_edges,
    "random_mix": recipe_random_mix,
}
