# =============================================================================
# float_model.py
# Floating-point PUPPI weight beside the integer model
# =============================================================================
#
# Which neutrals exist, which references each one sees and their pT come from
# the integer model (fu_model.compute_event), so only the weight arithmetic
# differs: exact 1/d, exact log2, no index rounding and the smooth function f
# that the logistic table was generated from.

import contextlib
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import fu_model  # noqa: E402

PT_CLIP          = 255
DR2_MINIMUM      = 32
RECIPROCAL_ONE   = 1 << 20
RECIPROCAL_SHIFT = 11
INDEX_MAXIMUM    = 255

# Integer steps that the hybrid model can take one at a time, in pipeline order
INDEX_NEAREST = "index_nearest"
STEPS = ("reciprocal_bucket", "reciprocal_round", "term_floor", "sum_saturate", "log2_table", INDEX_NEAREST,
         "table_round")

# Index floored instead of rounded to nearest, an alternative for study
INDEX_FLOOR = "index_floor"


# -----------------------------------------------------------------------------
# Smooth logistic function of the table index
# -----------------------------------------------------------------------------
class Logistic:
    """f(i) = 255 / (1 + exp(-(i - centre) / width)) over the continuous index i."""

    def __init__(self, centre, width):
        self.centre = float(centre)
        self.width = float(width)

    def __call__(self, index):
        return 255.0 / (1.0 + np.exp(-(np.asarray(index, dtype=float) - self.centre) / self.width))

    def table(self):
        """The 256 LOGISTIC entries of one mode, f rounded to integers."""
        return [int(value) for value in np.clip(np.floor(self(np.arange(256)) + 0.5), 0, 255)]


# -----------------------------------------------------------------------------
# Set membership from the integer model
# -----------------------------------------------------------------------------
@contextlib.contextmanager
def captured_puppi_inputs():
    """Records the arguments and results of every fu_model.puppi_weights call."""
    calls = []
    original = fu_model.puppi_weights

    def recorder(neutrals, references, cone, base, shift, logistic):
        results = original(neutrals, references, cone, base, shift, logistic)
        calls.append({"neutrals": list(neutrals), "references": list(references), "cone": cone, "base": base,
                      "shift": shift, "results": results})
        return results

    fu_model.puppi_weights = recorder
    try:
        yield calls
    finally:
        fu_model.puppi_weights = original


def integer_event(event_id, mode, frames, config, sizes=None):
    """compute_event of the integer model plus the PUPPI inputs it used."""
    with captured_puppi_inputs() as calls:
        result = fu_model.compute_event(event_id, mode, frames, config, sizes or fu_model.Sizes())
    if mode == fu_model.RESERVED:
        return result, None
    if len(calls) != 1:
        raise RuntimeError("compute_event called puppi_weights %d times" % len(calls))
    return result, calls[0]


# -----------------------------------------------------------------------------
# Weight arithmetic, exact or with chosen integer steps
# -----------------------------------------------------------------------------
def pair_distances(neutral, references, cone):
    """dR2 of one neutral to each reference it pairs with, and the clipped reference pT."""
    identity, eta, phi = neutral
    distances = []
    pts = []
    for reference_identity, reference_pt, reference_eta, reference_phi in references:
        if reference_identity is not None and reference_identity == identity:
            continue
        distance = fu_model.delta_r2(eta, phi, reference_eta, reference_phi)
        if distance > cone:
            continue
        distances.append(distance)
        pts.append(min(reference_pt, PT_CLIP))
    return np.array(distances, dtype=np.int64), np.array(pts, dtype=np.int64)


def reciprocal(distances, integer_steps):
    """2^20 / max(dR2, 32), exact or through the bucket table."""
    d = np.maximum(distances, DR2_MINIMUM)
    if "reciprocal_bucket" not in integer_steps:
        value = RECIPROCAL_ONE / d.astype(float)
    else:
        exponent = np.floor(np.log2(d)).astype(np.int64)
        shift = exponent - 5
        low = (32 + ((d >> shift) & 31)) << shift
        centre = low + ((1 << shift) - 1) / 2.0
        value = RECIPROCAL_ONE / centre
    if "reciprocal_round" in integer_steps:
        value = np.floor(value + 0.5)
    return value


def neutral_sum(distances, pts, integer_steps):
    if distances.size == 0:
        return 0.0
    terms = pts.astype(float) ** 2 * reciprocal(distances, integer_steps) / (1 << RECIPROCAL_SHIFT)
    if "term_floor" in integer_steps:
        terms = np.floor(terms)
    total = float(terms.sum())
    if "sum_saturate" in integer_steps:
        total = min(total, float(fu_model.PUPPI_SUM_MAX))
    return total


def log2_scaled(total, integer_steps):
    """64 * log2(sum), exact or through the mantissa table (None for a zero sum)."""
    if total <= 0:
        return None
    if "log2_table" not in integer_steps:
        return 64.0 * np.log2(total)
    value = int(np.floor(total))
    if value == 0:
        return None
    return float(fu_model.log2_fixed(value))


def table_index(total, base, shift, integer_steps):
    scaled = log2_scaled(total, integer_steps)
    if scaled is None:
        return 0.0
    excess = scaled - base
    if excess < 0:
        return 0.0
    if INDEX_FLOOR in integer_steps:
        return float(min(int(np.floor(excess)) >> shift, INDEX_MAXIMUM))
    if INDEX_NEAREST in integer_steps:
        return float(min((int(np.floor(excess)) + ((1 << shift) >> 1)) >> shift, INDEX_MAXIMUM))
    return min(excess / (1 << shift), float(INDEX_MAXIMUM))


def weight(total, base, shift, function, integer_steps=(), table_function=None):
    """Weight of one sum. With table_round the entry comes from table_function (default f) rounded."""
    index = table_index(total, base, shift, integer_steps)
    if "table_round" in integer_steps:
        value = float((table_function or function)(index))
        return float(min(max(np.floor(value + 0.5), 0), 255))
    return float(function(index))


def event_weights(call, function, integer_steps=(), table_function=None):
    """Per kept neutral: number, sum, index, weight and pair count with the given integer steps."""
    if "pairs" not in call:
        call["pairs"] = [pair_distances(neutral, call["references"], call["cone"]) for neutral in call["neutrals"]]
    rows = []
    for neutral, (distances, pts) in zip(call["neutrals"], call["pairs"]):
        total = neutral_sum(distances, pts, integer_steps)
        index = table_index(total, call["base"], call["shift"], integer_steps)
        rows.append({"number": neutral[0], "sum": total, "index": index,
                     "weight": weight(total, call["base"], call["shift"], function, integer_steps, table_function),
                     "pairs": int(distances.size), "clamped": int(np.sum(distances < DR2_MINIMUM)),
                     "coincident": int(np.sum(distances == 0))})
    return rows
