# =============================================================================
# vtx_float_model.py
# Floating-point vertex centroid beside the bit-exact model
# =============================================================================
#
# The histogram, the peaks and the two vertices come from the bit-exact model
# (fu_vtx_model), so only the centroid arithmetic differs: the real-number
# weighted centre of the window's bins in place of the reciprocal table,
# the multiply and the rounding.

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import fu_vtx_model  # noqa: E402

BIN_CENTRE_SCALE  = 4.0
BIN_CENTRE_OFFSET = -510.5
TOLERANCE_LSB     = 1.0


def bin_centres(count=fu_vtx_model.BINS):
    return BIN_CENTRE_SCALE * np.arange(count) + BIN_CENTRE_OFFSET


def float_centroid(histogram, position, width):
    """sum(h(b) * c(b)) / S(p) over the window's bins, in z0 LSB."""
    bins = np.asarray(histogram[position:position + width], dtype=float)
    centres = bin_centres()[position:position + width]
    return float(np.dot(bins, centres) / bins.sum())


def configuration(settings):
    config = fu_vtx_model.Config()
    config.registers[fu_vtx_model.TRACK_SELECT] = settings.quality_min | settings.pt_min << 16
    config.registers[fu_vtx_model.PT_CAP] = settings.pt_cap
    config.registers[fu_vtx_model.WINDOW] = settings.window
    config.registers[fu_vtx_model.VERTEX_MIN_SUM] = settings.vertex_min_sum
    return config


def event_histogram(event, config):
    """Global histogram of an event by the model's selection, weight and saturation."""
    histogram = [0] * fu_vtx_model.BINS
    saturated = False
    for link, words in enumerate(event.links):
        frame = fu_vtx_model.Frame(link, event.event_id, 0)
        for word in words:
            weight = fu_vtx_model.track_weight(word, config)
            if weight is not None:
                frame.add(fu_vtx_model.track_bin(word), weight)
        saturated |= frame.saturated
        for index, value in enumerate(frame.histogram):
            histogram[index] += value
    return histogram, saturated


def event_vertices(event, config):
    """Vertices of an event as dictionaries with the model's integer and the float centroid."""
    histogram, saturated = event_histogram(event, config)
    result = fu_vtx_model.find_vertices(histogram, config.window, config.vertex_min_sum)
    vertices = []
    for index in range(2):
        if not result.valid[index]:
            continue
        position = result.position[index]
        vertices.append({
            "index": index,
            "position": position,
            "sum": result.sums[index],
            "model_z0": result.z0[index],
            "float_z0": float_centroid(histogram, position, config.window),
        })
    return vertices, result, saturated


def within_tolerance(integer_z0, float_z0):
    return abs(integer_z0 - float_z0) <= TOLERANCE_LSB
