# =============================================================================
# features.py : float and key feature vectors of lane object words
# =============================================================================
"""Feature vectors of events given as the object words of the aligned read (56,
or 96 for the 12-lane input) and, for the track group, its 28 track words and
the bank's track parameters. The slot map follows from the number of words.

float_features() gives the physical quantities in float64 (pT and sums in LSB,
eta in eta units, phi and delta-phi in radians, delta-eta in eta units, mass
squared in pT LSB squared, z0 and dz in mm), with NaN for an invalid entry. key_features() gives
the 16-bit keys of the interface specification (section 7.1), with the mass code
rounded from the exact mass squared. unit_features() gives the same entries in
key units before any rounding: the keys themselves, with the mass code before
rounding. The sums of entries 52 and 53 saturate at 65535 there, as section
7.3 defines them. The track entries come from track_eval.py, and without track
words or parameters they are all invalid.
"""

import math

import numpy as np

import track_eval

FEATURES = 144
INDICES = 256
TRACK0 = 128
SLOTS = 56
SLOTS_DENSE = 96
OBJ_WORDS = 7
DENSE_WORDS = 8
TRACK_LANES = 4
TRACK_LANE0 = 8
LEAD = 10
KEEP = (4, 2, 2, 2)
PHI_LSB = 2.0 * math.pi / 4096.0
ETA_LSB = 1.0 / 256.0


class SlotMap:
    """Slot map of one input: the port lane and type of every slot, the
    leading-object selection per type and the first sum slot."""

    def __init__(self, lane_words, counts):
        self.lane_words = lane_words
        self.slots = sum(counts)
        self.slot_type = np.repeat(np.arange(1, 6), counts)
        first = np.concatenate([[0], np.cumsum(counts)])
        self.blocks = [(int(first[t]), counts[t], KEEP[t]) for t in range(4)]
        self.sum0 = int(first[4])
        object_lane = np.arange(self.slots) // lane_words
        self.lane = np.where(object_lane < TRACK_LANE0, object_lane, object_lane + TRACK_LANES)


# Standard input: slot 7 * lane + word. 12-lane input: slot 8 * k + word of
# object lane k, whose lanes 8 to 11 are port lanes 12 to 15.
SLOT_MAPS = {SLOTS: SlotMap(OBJ_WORDS, (16, 16, 8, 8, 8)),
             SLOTS_DENSE: SlotMap(DENSE_WORDS, (32, 24, 16, 16, 8))}
SLOT_TYPE = SLOT_MAPS[SLOTS].slot_type
TYPE_BLOCKS = SLOT_MAPS[SLOTS].blocks


def slot_map(words):
    slots = np.asarray(words).shape[1]
    if slots not in SLOT_MAPS:
        raise ValueError(f"features: events of {slots} object words, not 56 or 96")
    return SLOT_MAPS[slots]

# Pair table as leading-object numbers (j0-j3 0-3, e0 e1 4 5, m0 m1 6 7, t0 t1 8 9)
PAIRS = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3), (4, 5), (6, 7), (8, 9),
         (0, 4), (0, 5), (1, 4), (1, 5), (0, 6), (0, 7), (1, 6), (1, 7), (0, 8),
         (1, 8), (4, 6), (4, 7), (5, 6), (4, 8), (6, 8)]


TRACK_KINDS = ["z0", "peak", "count", "pt", "count", "pt"] + ["pt", "eta", "phi", "dz"] * 2 + ["none"] * 2


def kind(feature):
    """Physical kind of a feature entry. Indices 142 to 255 select an entry
    that is never valid."""
    if feature >= TRACK0:
        return TRACK_KINDS[feature - TRACK0] if feature < FEATURES else "none"
    if feature < 40:
        return ("pt", "eta", "phi", "quality")[feature % 4]
    if feature < 44:
        return "count"
    if feature < 54:
        return "pt"
    if feature < 56:
        return "phi"
    return ("deta", "dphi", "mass")[(feature - 56) % 3]


KINDS = [kind(f) for f in range(INDICES)]


# =============================================================================
# Mass-squared code
# =============================================================================

def mass_code(m2):
    """Code of section 7.6, rounded to 9 mantissa bits, ties away from zero."""
    m2 = np.asarray(m2, dtype=np.float64)
    fraction, exponent = np.frexp(np.where(m2 > 0, m2, 1.0))
    mantissa = np.floor((2.0 * fraction - 1.0) * 512.0 + 0.5).astype(np.int64)
    exponent = exponent.astype(np.int64) - 1 + 64
    carry = mantissa == 512
    mantissa = np.where(carry, 0, mantissa)
    exponent = np.where(carry, exponent + 1, exponent)
    code = (np.clip(exponent, 1, 127) << 9) | mantissa
    return np.where(m2 > 0, code, 0)


def unrounded_code(m2):
    """Mass code before rounding, linear in m2 within each binade, so that
    mass_code(m2) is this value rounded to the nearest integer (ties up)."""
    m2 = np.asarray(m2, dtype=np.float64)
    fraction, exponent = np.frexp(np.where(m2 > 0, m2, 1.0))
    code = 512.0 * (exponent.astype(np.float64) - 1.0 + 64.0) + (2.0 * fraction - 1.0) * 512.0
    return np.where(m2 > 0, code, 0.0)


def mass_value(code):
    """Value of a mass code, zero for exponent 0."""
    code = np.asarray(code, dtype=np.int64)
    exponent = code >> 9
    value = (512.0 + (code & 511)) / 512.0 * np.exp2(exponent.astype(np.float64) - 64.0)
    return np.where(exponent > 0, value, 0.0)


# =============================================================================
# Thresholds
# =============================================================================

# Every key but the mass code is an exact multiple of its LSB, so the float
# threshold of key t sits half an LSB below t, where no value can lie. The
# mass threshold T sits where exact rounding moves from code T - 1 to T. A
# code with exponent 0 and a nonzero mantissa is never written, so such a
# threshold lies between zero and the smallest nonzero code.

LSB = {"eta": ETA_LSB, "phi": PHI_LSB, "dphi": PHI_LSB, "deta": ETA_LSB, "z0": 0.1, "dz": 0.1}
OFFSET = {"eta": 2048, "z0": 2048}


def mass_threshold(key):
    key = np.asarray(key, dtype=np.int64)
    lower = mass_value(np.maximum(key - 1, 0))
    boundary = (lower + mass_value(key)) / 2.0
    tiny = (key & 511) * 2.0 ** -80
    return np.where(key == 0, -1.0, np.where(key >> 9 == 0, tiny, boundary))


def dequantize(feature, key):
    """Float threshold of a key threshold, so that key < t matches x < value."""
    key = np.asarray(key, dtype=np.int64)
    kind_name = KINDS[feature]
    if kind_name == "mass":
        return mass_threshold(key)
    return (key - OFFSET.get(kind_name, 0) - 0.5) * LSB.get(kind_name, 1.0)


def quantize(feature, value):
    """Smallest key whose float threshold is at least value, within 0 to 65535."""
    value = np.asarray(value, dtype=np.float64)
    kind_name = KINDS[feature]
    if kind_name == "mass":
        tiny = np.ceil(np.clip(value, -1.0, 511.0 * 2.0 ** -80) * 2.0 ** 80)
        key = np.where(value <= 511.0 * 2.0 ** -80, tiny, mass_code(value))
    else:
        key = np.ceil(value / LSB.get(kind_name, 1.0) + 0.5) + OFFSET.get(kind_name, 0)
    key = np.clip(key, 0, 65535).astype(np.int64)
    for _ in range(2):
        key = np.where((dequantize(feature, key) < value) & (key < 65535), key + 1, key)
        key = np.where((key > 0) & (dequantize(feature, np.maximum(key - 1, 0)) >= value), key - 1, key)
    return key


# =============================================================================
# Objects
# =============================================================================

def decode(words, lane_good):
    """Valid bits and integer fields of every slot.

    words is an (events, 56) or (events, 96) uint64 array, lane_good an
    (events,) mask of good lanes, one bit per port lane."""
    words = np.asarray(words, dtype=np.uint64)
    slots = slot_map(words)
    good = ((np.asarray(lane_good, dtype=np.int64)[:, None] >> slots.lane[None, :]) & 1) == 1
    present = ((words >> np.uint64(63)) & np.uint64(1)) == 1
    types = ((words >> np.uint64(60)) & np.uint64(7)).astype(np.int64)
    valid = good & present & (types == slots.slot_type[None, :])
    pt = ((words >> np.uint64(44)) & np.uint64(0xFFFF)).astype(np.int64)
    eta = ((words >> np.uint64(32)) & np.uint64(0xFFF)).astype(np.int64)
    eta = np.where(eta >= 2048, eta - 4096, eta)
    phi = ((words >> np.uint64(20)) & np.uint64(0xFFF)).astype(np.int64)
    quality = (words & np.uint64(0xFFFF)).astype(np.int64)
    zero = ~valid
    return dict(valid=valid, pt=np.where(zero, 0, pt), eta=np.where(zero, 0, eta),
                phi=np.where(zero, 0, phi), quality=np.where(zero, 0, quality), map=slots)


def leading(objects):
    """Leading objects (events, 10) per field and the counts (events, 4)."""
    valid, pt = objects["valid"], objects["pt"]
    events = valid.shape[0]
    rows = np.arange(events)[:, None]
    picks, counts = [], []
    for first, count, keep in objects["map"].blocks:
        slots = np.arange(first, first + count)
        # Valid first, then pT down, then slot up
        rank = (valid[:, slots].astype(np.int64) << 23) | (pt[:, slots] << 7) | (127 - slots)[None, :]
        order = np.argsort(-rank, axis=1, kind="stable")[:, :keep]
        picks.append(first + order)
        counts.append(valid[:, slots].sum(axis=1))
    slot = np.concatenate(picks, axis=1)
    lead = {name: objects[name][rows, slot] for name in ("valid", "pt", "eta", "phi", "quality")}
    return lead, np.stack(counts, axis=1)


# =============================================================================
# Feature vectors
# =============================================================================

def pair_quantities(lead):
    """Delta-eta, wrapped delta-phi and mass squared of the 24 pairs, in float."""
    a = np.array([p[0] for p in PAIRS])
    b = np.array([p[1] for p in PAIRS])
    eta = lead["eta"] * ETA_LSB
    phi = lead["phi"] * PHI_LSB
    pt = lead["pt"].astype(np.float64)
    deta = np.abs(eta[:, a] - eta[:, b])
    dphi = np.abs(phi[:, a] - phi[:, b])
    dphi = np.where(dphi > math.pi, 2.0 * math.pi - dphi, dphi)
    m2 = 4.0 * pt[:, a] * pt[:, b] * (np.sinh(deta / 2.0) ** 2 + np.sin(dphi / 2.0) ** 2)
    valid = lead["valid"][:, a] & lead["valid"][:, b]
    return deta, dphi, m2, valid


def float_features(words, lane_good, pairwise=True, tracks=None, params=None):
    """(events, 144) float64 features, NaN where the entry is invalid."""
    objects = decode(words, lane_good)
    lead, counts = leading(objects)
    events = counts.shape[0]
    x = np.full((events, FEATURES), np.nan)
    lv = lead["valid"]
    x[:, 0:40:4] = np.where(lv, lead["pt"], np.nan)
    x[:, 1:40:4] = np.where(lv, lead["eta"] * ETA_LSB, np.nan)
    x[:, 2:40:4] = np.where(lv, lead["phi"] * PHI_LSB, np.nan)
    x[:, 3:40:4] = np.where(lv, lead["quality"], np.nan)
    x[:, 40:44] = counts
    sum0 = objects["map"].sum0
    sums = np.arange(sum0, sum0 + 8)
    x[:, 44:52] = np.where(objects["valid"][:, sums], objects["pt"][:, sums], np.nan)
    x[:, 52] = np.where(lv[:, 0:4], lead["pt"][:, 0:4], 0).sum(axis=1)
    x[:, 53] = np.where(lv[:, 4:8], lead["pt"][:, 4:8], 0).sum(axis=1)
    for entry, slot in ((54, sum0 + 2), (55, sum0 + 3)):
        x[:, entry] = np.where(objects["valid"][:, slot], objects["phi"][:, slot] * PHI_LSB, np.nan)
    if pairwise:
        deta, dphi, m2, valid = pair_quantities(lead)
        x[:, 56:TRACK0:3] = np.where(valid, deta, np.nan)
        x[:, 57:TRACK0:3] = np.where(valid, dphi, np.nan)
        x[:, 58:TRACK0:3] = np.where(valid, m2, np.nan)
    x[:, TRACK0:] = track_entries(tracks, lane_good, params, physical=True)
    return x


def track_entries(tracks, lane_good, params, physical=False):
    """Entries 128 to 143, invalid without track words or parameters."""
    events = np.asarray(lane_good).shape[0]
    if tracks is None or params is None:
        return np.full((events, FEATURES - TRACK0), np.nan)
    return track_eval.features(tracks, lane_good, params, physical)


def key_features(words, lane_good, pairwise=True, tracks=None, params=None):
    """(events, 144) keys and valid bits of section 7, the mass code rounded
    from the exact mass squared."""
    objects = decode(words, lane_good)
    lead, counts = leading(objects)
    events = counts.shape[0]
    keys = np.zeros((events, FEATURES), dtype=np.int64)
    valid = np.zeros((events, FEATURES), dtype=bool)
    lv = lead["valid"]
    for field, values in enumerate((lead["pt"], lead["eta"] + 2048, lead["phi"], lead["quality"])):
        keys[:, field:40:4] = values
        valid[:, field:40:4] = lv
    keys[:, 40:44] = counts
    valid[:, 40:44] = True
    sum0 = objects["map"].sum0
    sums = np.arange(sum0, sum0 + 8)
    keys[:, 44:52] = objects["pt"][:, sums]
    valid[:, 44:52] = objects["valid"][:, sums]
    keys[:, 52] = np.minimum(np.where(lv[:, 0:4], lead["pt"][:, 0:4], 0).sum(axis=1), 65535)
    keys[:, 53] = np.minimum(np.where(lv[:, 4:8], lead["pt"][:, 4:8], 0).sum(axis=1), 65535)
    valid[:, 52:54] = True
    for entry, slot in ((54, sum0 + 2), (55, sum0 + 3)):
        keys[:, entry] = objects["phi"][:, slot]
        valid[:, entry] = objects["valid"][:, slot]
    if pairwise:
        a = np.array([p[0] for p in PAIRS])
        b = np.array([p[1] for p in PAIRS])
        dphi = (lead["phi"][:, a] - lead["phi"][:, b]) % 4096
        dphi = np.where(dphi > 2048, 4096 - dphi, dphi)
        _, _, m2, pair_valid = pair_quantities(lead)
        keys[:, 56:TRACK0:3] = np.abs(lead["eta"][:, a] - lead["eta"][:, b])
        keys[:, 57:TRACK0:3] = dphi
        keys[:, 58:TRACK0:3] = mass_code(m2)
        for offset in range(3):
            valid[:, 56 + offset:TRACK0:3] = pair_valid
    group = track_entries(tracks, lane_good, params)
    valid[:, TRACK0:] = ~np.isnan(group)
    keys[:, TRACK0:] = np.nan_to_num(group).astype(np.int64)
    keys = np.where(valid, keys, 0)
    return keys, valid


def unit_features(words, lane_good, pairwise=True, tracks=None, params=None):
    """(events, 144) float64 features in key units before rounding, NaN where
    the entry is invalid."""
    objects = decode(words, lane_good)
    lead, counts = leading(objects)
    events = counts.shape[0]
    x = np.full((events, FEATURES), np.nan)
    lv = lead["valid"]
    for field, values in enumerate((lead["pt"], lead["eta"] + 2048, lead["phi"], lead["quality"])):
        x[:, field:40:4] = np.where(lv, values, np.nan)
    x[:, 40:44] = counts
    sum0 = objects["map"].sum0
    sums = np.arange(sum0, sum0 + 8)
    x[:, 44:52] = np.where(objects["valid"][:, sums], objects["pt"][:, sums], np.nan)
    x[:, 52] = np.minimum(np.where(lv[:, 0:4], lead["pt"][:, 0:4], 0).sum(axis=1), 65535)
    x[:, 53] = np.minimum(np.where(lv[:, 4:8], lead["pt"][:, 4:8], 0).sum(axis=1), 65535)
    for entry, slot in ((54, sum0 + 2), (55, sum0 + 3)):
        x[:, entry] = np.where(objects["valid"][:, slot], objects["phi"][:, slot], np.nan)
    if pairwise:
        a = np.array([p[0] for p in PAIRS])
        b = np.array([p[1] for p in PAIRS])
        dphi = (lead["phi"][:, a] - lead["phi"][:, b]) % 4096
        dphi = np.where(dphi > 2048, 4096 - dphi, dphi)
        _, _, m2, valid = pair_quantities(lead)
        x[:, 56:TRACK0:3] = np.where(valid, np.abs(lead["eta"][:, a] - lead["eta"][:, b]), np.nan)
        x[:, 57:TRACK0:3] = np.where(valid, dphi, np.nan)
        x[:, 58:TRACK0:3] = np.where(valid, unrounded_code(m2), np.nan)
    x[:, TRACK0:] = track_entries(tracks, lane_good, params)
    return x
