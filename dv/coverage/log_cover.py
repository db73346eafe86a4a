#!/usr/bin/env python3
# =============================================================================
# log_cover.py
# Stimulus cover points counted from simulation logs
# =============================================================================
#
# Usage: log_cover.py --output <file> <sim.log> ...
# Each log is replayed through the reference model, as dv/model/fu_check.py
# does, with counters wrapped around the model's functions. A point counts
# what the model computed for the events that the block closed, so it says
# which input situations the suite drove, not what the block did with them.

import argparse
import contextlib
import io
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import fu_model  # noqa: E402
import fu_check  # noqa: E402

# -----------------------------------------------------------------------------
# Cover points
# -----------------------------------------------------------------------------
POINTS = {
    "phi_wrap_high":           "converted phi of an object reached +720 or more and was wrapped down",
    "phi_wrap_low":            "converted phi of an object fell below -720 and was wrapped up",
    "overlap_object":          "a kept object lies in the overlap margin",
    "link_dr2_zero":           "a track and a cluster at dR2 = 0 in linking",
    "link_equal_dr2_tie":      "a track with two clusters at its minimum dR2 within the cut",
    "link_delta_clamped":      "a linking dEta or dPhi beyond +-127, clamped",
    "muon_contention":         "two muons take one track in barrel mode",
    "track_sum_over_raw":      "linked track pT sum exceeds the raw pT of its cluster",
    "cluster_sum_saturated":   "a cluster track sum saturated at 262,143",
    "quality_cut_removed":     "a track removed by QUALITY_MIN",
    "vertex_fallback":         "the selected vertex is invalid and the other vertex is used",
    "puppi_dr2_zero":          "a PUPPI pair at dR2 = 0 inside the cone",
    "puppi_dr2_below_32":      "a PUPPI pair at 0 < dR2 < 32, clamped to 32",
    "forward_reference_limit": "a forward event with more than 30 neutrals, references limited",
}

counts = {name: 0 for name in POINTS}
tests = {name: set() for name in POINTS}
current_test = [None]
in_puppi = [False]


def hit(name, amount=1):
    counts[name] += amount
    if amount:
        tests[name].add(current_test[0])


# -----------------------------------------------------------------------------
# Model hooks
# -----------------------------------------------------------------------------
original_wrap_phi = fu_model.wrap_phi
original_delta_r2 = fu_model.delta_r2
original_link_event = fu_model.link_event
original_cluster_track_sums = fu_model.cluster_track_sums
original_puppi_weights = fu_model.puppi_weights
original_compute_event = fu_model.compute_event


def wrap_phi(value):
    if value >= 720:
        hit("phi_wrap_high")
    elif value < -720:
        hit("phi_wrap_low")
    return original_wrap_phi(value)


def delta_r2(eta_a, phi_a, eta_b, phi_b):
    distance = original_delta_r2(eta_a, phi_a, eta_b, phi_b)
    if in_puppi[0]:
        if distance == 0:
            hit("puppi_dr2_zero")
        elif distance < 32:
            hit("puppi_dr2_below_32")
    return distance


def link_event(tracks, clusters, muons, cluster_cut, muon_cut):
    for _, track_eta, track_phi in tracks:
        distances = []
        for _, eta, phi, _ in clusters:
            if abs(track_eta - eta) > 127 or abs(track_phi - phi) > 127:
                hit("link_delta_clamped")
            distance = original_delta_r2(track_eta, track_phi, eta, phi)
            if distance <= cluster_cut:
                distances.append(distance)
        if distances:
            if min(distances) == 0:
                hit("link_dr2_zero")
            if distances.count(min(distances)) > 1:
                hit("link_equal_dr2_tie")
    result = original_link_event(tracks, clusters, muons, cluster_cut, muon_cut)
    claimed = {}
    for muon_index, muon_eta, muon_phi in muons:
        best = None
        for track_index, track_eta, track_phi in tracks:
            distance = original_delta_r2(track_eta, track_phi, muon_eta, muon_phi)
            if distance <= muon_cut and (best is None or (distance, track_index) < best):
                best = (distance, track_index)
        if best is not None:
            claimed[best[1]] = claimed.get(best[1], 0) + 1
    if any(number > 1 for number in claimed.values()):
        hit("muon_contention")
    return result


def cluster_track_sums(tracks, links):
    sums = original_cluster_track_sums(tracks, links)
    if any(value == fu_model.TRACK_SUM_MAX for value in sums.values()):
        hit("cluster_sum_saturated")
    cluster_sums_seen.append(sums)
    return sums


def puppi_weights(neutrals, references, cone, base, shift, logistic):
    in_puppi[0] = True
    try:
        return original_puppi_weights(neutrals, references, cone, base, shift, logistic)
    finally:
        in_puppi[0] = False


cluster_sums_seen = []


def compute_event(event_id, mode, frames, config, sizes, bank=0, carried_flags=0):
    del cluster_sums_seen[:]
    result = original_compute_event(event_id, mode, frames, config, sizes, bank, carried_flags)
    if mode == fu_model.RESERVED:
        return result
    used = fu_model.MODE_LINKS[mode]
    kept = {}
    with wrap_counting_off():
        for link in fu_model.LINKS:
            kept[link], _ = fu_model.build_frame(link, frames.get(link, []), config, sizes.capacity(link))
    for link in used:
        if any(isinstance(obj, fu_model.Object) and obj.overlap for obj in kept[link]):
            hit("overlap_object")
    mode_config = config.modes[mode]
    if "track" in used and any(track.quality < mode_config.quality_min for track in kept["track"]):
        hit("quality_cut_removed")
    if kept["vertex"]:
        vertex = kept["vertex"][0]
        select = mode_config.vertex_select
        if not vertex.valid[select] and vertex.valid[1 - select]:
            hit("vertex_fallback")
    raw = {obj.index: obj.pt for obj in kept["hadronic"]}
    if "em" in used:
        raw.update({fu_model.EM_BASE + obj.index: obj.pt for obj in kept["em"]})
    for sums in cluster_sums_seen:
        if any(value > raw.get(index, 0) for index, value in sums.items()):
            hit("track_sum_over_raw")
    if mode == fu_model.FORWARD and len(result.neutrals or []) > fu_model.FORWARD_REFERENCE_LIMIT:
        hit("forward_reference_limit")
    return result


@contextlib.contextmanager
def wrap_counting_off():
    fu_model.wrap_phi = original_wrap_phi
    try:
        yield
    finally:
        fu_model.wrap_phi = wrap_phi


fu_model.wrap_phi = wrap_phi
fu_model.delta_r2 = delta_r2
fu_model.link_event = link_event
fu_model.cluster_track_sums = cluster_track_sums
fu_model.puppi_weights = puppi_weights
fu_model.compute_event = compute_event


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description="Count stimulus cover points over simulation logs")
    parser.add_argument("--output", required=True)
    parser.add_argument("logs", nargs="+")
    args = parser.parse_args(argv)

    problems = []
    for path in args.logs:
        current_test[0] = os.path.basename(os.path.dirname(os.path.abspath(path)))
        if not os.path.isfile(path):
            problems.append("%s: log missing" % current_test[0])
            continue
        with contextlib.redirect_stdout(io.StringIO()) as captured:
            status = fu_check.main([path])
        if status != 0 and "model crashed" in captured.getvalue():
            problems.append("%s: model crashed during replay" % current_test[0])

    with open(args.output, "w") as handle:
        handle.write("# log cover points: name count tests description\n")
        for name, description in POINTS.items():
            handle.write("POINT %s %d %d %s\n" % (name, counts[name], len(tests[name]), description))
            handle.write("TESTS %s %s\n" % (name, ",".join(sorted(tests[name])) or "-"))
        for problem in problems:
            handle.write("PROBLEM %s\n" % problem)
    return 0


if __name__ == "__main__":
    sys.exit(main())
