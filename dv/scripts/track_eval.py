#!/usr/bin/env python3
# =============================================================================
# track_eval.py : float64 track selection, vertex and track entries
# =============================================================================
"""Primary vertex and the track entries 128 to 143 of events in float64.

The tracks are the 28 track words of the aligned read, track t being word
t mod 7 of track lane 8 + t // 7, and a track of a lane that is not good is
not usable. The selection, the z0 histogram, the windows with their offsets,
the arg-max and the association follow the interface specification
(sections 7.8 and 7.9). Every quantity is an integer well inside the 53-bit
mantissa, so float64 holds it exactly.

With --check, the evaluation is compared with the C++ reference model's
vertex on random events, through the model's DPI-C entry built as a shared
library.
"""

import argparse
import ctypes
import os
import shutil
import subprocess
import sys

import numpy as np

TRACKS = 28
TRACK_WORDS = 7
TRACK_LANE0 = 8
TRACK_TYPE = 6
BINS = 64
BIN_CODES = 64
Z0_OFFSET = 2048
REGIONS = 4
ENTRIES = 16
KEY_MAX = 65535

# Table words of the track parameters
PARAM_WORD0 = 0xC300
PARAM_WORDS = 8

# Entries of the group, counted from 128
ZPV, PEAK, ASSOC_COUNT, ASSOC_PT, USABLE_COUNT, USABLE_PT, LEAD0, LEAD1 = 0, 1, 2, 3, 4, 5, 6, 10
LEAD_PT, LEAD_ETA, LEAD_PHI, LEAD_DZ = 0, 1, 2, 3


# =============================================================================
# Track parameters
# =============================================================================

class TrackParams:
    """Selection and association of one bank."""

    def __init__(self, min_stubs, max_chi2, weight_clip, eta_bound, assoc_window):
        self.min_stubs = int(min_stubs) & 7
        self.max_chi2 = int(max_chi2) & 7
        self.weight_clip = int(weight_clip) & 0x3FF
        self.eta_bound = [int(b) & 0xFFF for b in eta_bound]
        self.assoc_window = [int(w) & 0xFFF for w in assoc_window]
        if len(self.eta_bound) != REGIONS - 1 or len(self.assoc_window) != REGIONS:
            raise ValueError("three eta bounds and four association windows")

    @classmethod
    def from_words(cls, words):
        """From the eight words at 0xC300, as a list or a dict of table words.
        Returns None when a dict holds none of them."""
        if isinstance(words, dict):
            if not any(PARAM_WORD0 + i in words for i in range(PARAM_WORDS)):
                return None
            words = [words.get(PARAM_WORD0 + i, 0) for i in range(PARAM_WORDS)]
        select = words[0]
        return cls(select & 7, (select >> 4) & 7, (select >> 16) & 0x3FF,
                   [w & 0xFFF for w in words[1:4]], [w & 0xFFF for w in words[4:8]])

    def words(self):
        select = self.min_stubs | (self.max_chi2 << 4) | (self.weight_clip << 16)
        return [select] + list(self.eta_bound) + list(self.assoc_window)

    def __repr__(self):
        return (f"TrackParams(stubs >= {self.min_stubs}, chi2 <= {self.max_chi2}, clip {self.weight_clip}, "
                f"eta bounds {self.eta_bound}, windows {self.assoc_window})")


# =============================================================================
# Track words
# =============================================================================

def track_word(present, pt, eta, phi, z0, stubs, chi2, negative=False, kind=TRACK_TYPE):
    """A track word of the lane format."""
    quality = (int(z0) & 0xFFF) | ((int(stubs) & 7) << 12) | ((int(chi2) & 7) << 15) | (int(negative) << 18)
    return ((int(present) << 63) | ((int(kind) & 7) << 60) | ((int(pt) & 0xFFFF) << 44)
            | ((int(eta) & 0xFFF) << 32) | ((int(phi) & 0xFFF) << 20) | quality)


def signed12(values):
    return np.where(values >= 2048, values - 4096, values)


def decode(tracks, lane_good):
    """Fields of every track as float64 arrays (events, 28). lane_good holds
    one bit per lane, lanes 8 to 11 for the track lanes."""
    words = np.asarray(tracks, dtype=np.uint64)
    if words.ndim != 2 or words.shape[1] != TRACKS:
        raise ValueError("tracks must be (events, 28)")
    lanes = TRACK_LANE0 + np.arange(TRACKS) // TRACK_WORDS
    good = ((np.asarray(lane_good, dtype=np.int64)[:, None] >> lanes[None, :]) & 1) == 1

    def field(shift, bits):
        return ((words >> np.uint64(shift)) & np.uint64((1 << bits) - 1)).astype(np.int64)

    return dict(
        present=field(63, 1) == 1,
        kind=field(60, 3),
        good=good,
        pt=field(44, 16).astype(np.float64),
        eta=signed12(field(32, 12)).astype(np.float64),
        phi=field(20, 12).astype(np.float64),
        z0=signed12(field(0, 12)).astype(np.float64),
        stubs=field(12, 3),
        chi2=field(15, 3),
    )


# =============================================================================
# Vertex
# =============================================================================

def evaluate(tracks, lane_good, params):
    """Vertex and track entries of every event.

    Returns a dict of (events,) arrays: exists, z_pv, peak, window, offset,
    assoc_count, assoc_pt, usable_count, usable_pt, lead (events, 2) track
    numbers or -1, and the per-track arrays usable, bin, region and assoc."""
    t = decode(tracks, lane_good)
    events = t["pt"].shape[0]
    rows = np.arange(events)

    # Selection
    usable = (t["present"] & (t["kind"] == TRACK_TYPE) & t["good"]
              & (t["stubs"] >= params.min_stubs) & (t["chi2"] <= params.max_chi2))
    weight = np.where(usable, np.minimum(t["pt"], float(params.weight_clip)), 0.0)
    bins = np.floor((t["z0"] + Z0_OFFSET) / BIN_CODES).astype(np.int64)

    # Histogram, with an empty bin on either side of the z0 range
    padded = np.zeros((events, BINS + 2))
    for k in range(TRACKS):
        padded[rows, bins[:, k] + 1] += weight[:, k]
    lower, middle, upper = padded[:, :-2], padded[:, 1:-1], padded[:, 2:]
    window_sum = lower + middle + upper
    offset = np.where((middle >= lower) & (middle >= upper), 0, np.where(lower >= upper, -1, 1))

    # Arg-max, the lowest window on a tie
    window = np.argmax(window_sum, axis=1)
    peak = window_sum[rows, window]
    exists = peak > 0
    chosen = offset[rows, window]
    z_pv = np.where(exists, -Z0_OFFSET + BIN_CODES * (window + chosen) + BIN_CODES // 2, 0).astype(np.float64)
    peak = np.where(exists, peak, 0.0)

    # Eta regions, the first bound that the magnitude is below
    magnitude = np.abs(t["eta"])
    bound = params.eta_bound
    region = np.where(magnitude < bound[0], 0,
                      np.where(magnitude < bound[1], 1, np.where(magnitude < bound[2], 2, 3)))
    limit = np.asarray(params.assoc_window, dtype=np.float64)[region]
    distance = np.abs(t["z0"] - z_pv[:, None])
    assoc = usable & exists[:, None] & (distance <= limit)

    # Leading usable tracks: pT down, then track number up
    rank = np.where(usable, t["pt"] * 32.0 + (31 - np.arange(TRACKS))[None, :], -1.0)
    order = np.argsort(-rank, axis=1, kind="stable")[:, :2]
    usable_count = usable.sum(axis=1)
    lead = np.where(np.arange(2)[None, :] < usable_count[:, None], order, -1)

    return dict(
        exists=exists, z_pv=z_pv, peak=peak, window=window, offset=np.where(exists, chosen, 0),
        assoc_count=assoc.sum(axis=1), assoc_pt=np.where(assoc, t["pt"], 0.0).sum(axis=1),
        usable_count=usable_count, usable_pt=np.where(usable, t["pt"], 0.0).sum(axis=1),
        lead=lead, usable=usable, bin=bins, region=region, assoc=assoc, distance=distance,
        bin_sum=padded[:, 1:-1], window_sum=window_sum, fields=t)


def entries(result, physical=False):
    """The 16 entries of the track group as float64 (events, 16), NaN where
    invalid. In key units, sums saturate at 65535 as the keys do. With
    physical, z0 and dz are in mm, eta in eta units and phi in radians, and
    the sums do not saturate."""
    exists = result["exists"]
    events = exists.shape[0]
    rows = np.arange(events)
    t = result["fields"]
    any_usable = result["usable_count"] > 0
    out = np.full((events, ENTRIES), np.nan)

    def put(entry, valid, value):
        out[:, entry] = np.where(valid, value, np.nan)

    def total(value):
        return value if physical else np.minimum(value, KEY_MAX)

    z_scale, eta_scale, phi_scale = (0.1, 1.0 / 256.0, 2.0 * np.pi / 4096.0) if physical else (1.0, 1.0, 1.0)
    z_offset = 0.0 if physical else Z0_OFFSET
    eta_offset = 0.0 if physical else 2048.0
    put(ZPV, exists, result["z_pv"] * z_scale + z_offset)
    put(PEAK, exists, total(result["peak"]))
    put(ASSOC_COUNT, exists, result["assoc_count"].astype(np.float64))
    put(ASSOC_PT, exists, total(result["assoc_pt"]))
    put(USABLE_COUNT, any_usable, result["usable_count"].astype(np.float64))
    put(USABLE_PT, any_usable, total(result["usable_pt"]))
    for i, first in enumerate((LEAD0, LEAD1)):
        track = result["lead"][:, i]
        valid = track >= 0
        pick = np.maximum(track, 0)
        put(first + LEAD_PT, valid, t["pt"][rows, pick])
        put(first + LEAD_ETA, valid, t["eta"][rows, pick] * eta_scale + eta_offset)
        put(first + LEAD_PHI, valid, t["phi"][rows, pick] * phi_scale)
        put(first + LEAD_DZ, valid & exists, result["distance"][rows, pick] * z_scale)
    return out


def features(tracks, lane_good, params, physical=False):
    """Track entries of events, or NaN everywhere without parameters."""
    events = np.asarray(tracks).shape[0]
    if params is None:
        return np.full((events, ENTRIES), np.nan)
    return entries(evaluate(tracks, lane_good, params), physical)


# =============================================================================
# Check against the reference model
# =============================================================================

class ModelVertex:
    """The C++ model's vertex through its DPI-C entry."""

    SOURCES = ["gv_model_vertex.cpp", "gv_model_vertex_dpi.cpp"]

    def __init__(self, build_dir):
        root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
        model = os.path.join(root, "top", "model")
        verilator_root = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"], capture_output=True,
                                        text=True, check=True).stdout.strip()
        include = os.path.join(verilator_root, "include")
        os.makedirs(build_dir, exist_ok=True)
        library = os.path.join(build_dir, "gv_model_vertex.so")
        compiler = shutil.which("g++") or "c++"
        subprocess.run([compiler, "-O2", "-std=c++17", "-shared", "-fPIC", f"-I{include}",
                        f"-I{os.path.join(include, 'vltstd')}", f"-I{model}", "-o", library]
                       + [os.path.join(model, source) for source in self.SOURCES], check=True)
        self.entry = ctypes.CDLL(library).gv_vertex_eval_dpi
        self.entry.restype = None

    def __call__(self, words, good_bits, params):
        tracks = (ctypes.c_uint32 * (2 * TRACKS))()
        for t, word in enumerate(words):
            tracks[2 * t] = int(word) & 0xFFFFFFFF
            tracks[2 * t + 1] = int(word) >> 32
        good = (ctypes.c_uint32 * 1)(int(good_bits) >> TRACK_LANE0 & 0xF)

        # track_params_t: windows from bit 0, bounds from 48, clip 84, chi2 94, stubs 97
        packed = 0
        for r, value in enumerate(params.assoc_window):
            packed |= value << (12 * r)
        for r, value in enumerate(params.eta_bound):
            packed |= value << (48 + 12 * r)
        packed |= params.weight_clip << 84 | params.max_chi2 << 94 | params.min_stubs << 97
        vector = (ctypes.c_uint32 * 4)(*[(packed >> (32 * i)) & 0xFFFFFFFF for i in range(4)])
        feat = (ctypes.c_uint32 * 9)()
        vertex = (ctypes.c_uint32 * 2)()
        self.entry(tracks, good, vector, feat, vertex)
        bits = sum(int(feat[i]) << (32 * i) for i in range(9))
        keys = [(bits >> (17 * i)) & 0xFFFF for i in range(ENTRIES)]
        valid = [(bits >> (17 * i + 16)) & 1 == 1 for i in range(ENTRIES)]
        summary = int(vertex[0]) | (int(vertex[1]) << 32)
        z_pv = (summary >> 22) & 0xFFF
        return dict(keys=keys, valid=valid, assoc_count=summary & 0x1F, peak=(summary >> 5) & 0x1FFFF,
                    z_pv=z_pv - 4096 if z_pv >= 2048 else z_pv)


def random_params(rng):
    """Parameters as the tests draw them, limits included now and then."""
    stubs = int(rng.integers(0, 8)) if rng.random() < 0.2 else int(rng.integers(2, 6))
    chi2 = int(rng.integers(0, 8)) if rng.random() < 0.2 else int(rng.integers(3, 8))
    clip = int(rng.choice([0, 1, 1023, int(rng.integers(2, 1023))], p=[0.05, 0.05, 0.1, 0.8]))
    bounds = np.sort(rng.integers(0, 1200, 3))
    if rng.random() < 0.2:
        bounds = rng.integers(0, 4096, 3)
    windows = rng.integers(0, 100, 4)
    if rng.random() < 0.1:
        windows[int(rng.integers(0, 4))] = 4095
    return TrackParams(stubs, chi2, clip, bounds.tolist(), windows.tolist())


def random_tracks(rng, count):
    """Track words of a hard-scatter cluster among pileup, with clusters in
    the end bins, ties and unusable words now and then."""
    words = np.zeros((count, TRACKS), dtype=np.uint64)
    good = np.full(count, 0xFFF, dtype=np.int64)
    for e in range(count):
        vertex = int(rng.integers(-2048, 2048))
        if rng.random() < 0.1:
            vertex = int(rng.choice([-2048, -2000, 2000, 2047]))
        tracks = int(rng.integers(0, TRACKS + 1))
        for t in rng.permutation(TRACKS)[:tracks]:
            hard = rng.random() < 0.5
            z0 = int(np.clip(round(rng.normal(vertex, 6.0)), -2048, 2047)) if hard else int(rng.integers(-2048, 2048))
            pt = int(rng.choice([0, int(rng.exponential(80.0)), int(rng.integers(900, 1100)),
                                 int(rng.integers(0, 65536))], p=[0.05, 0.8, 0.1, 0.05]))
            if rng.random() < 0.15:
                pt = 100
            eta = int(rng.integers(-2048, 2048)) if rng.random() < 0.2 else int(rng.integers(-700, 700))
            words[e, t] = track_word(rng.random() < 0.93, min(pt, 65535), eta, int(rng.integers(0, 4096)), z0,
                                     int(rng.integers(0, 8)), int(rng.integers(0, 8)), rng.random() < 0.5,
                                     TRACK_TYPE if rng.random() < 0.95 else int(rng.integers(0, 8)))
        if rng.random() < 0.15:
            good[e] &= ~(1 << (TRACK_LANE0 + int(rng.integers(0, 4))))
    return words, good


def key_entries(values):
    """Keys and valid bits from the entries in key units."""
    valid = ~np.isnan(values)
    return np.where(valid, values, 0).astype(np.int64), valid


# Worked examples of the interface specification (section 7.8): pT and z0 of
# the usable tracks, then z_PV, peak and associated count
EXAMPLES = [
    ([(50, 20)], 32, 50, 1),
    ([(100, z) for z in range(522, 532)] + [(5, 389)], 544, 1005, 10),
    ([(300, 2045), (300, 2046), (300, 2047)], 2016, 600, 3),
    ([(80, -500), (80, 700)], -480, 80, 1),
]


def check_examples():
    params = TrackParams(0, 7, 200, [256, 512, 1024], [40, 40, 40, 40])
    ok = True
    for tracks, z_pv, peak, assoc in EXAMPLES:
        words = np.zeros((1, TRACKS), dtype=np.uint64)
        for t, (pt, z0) in enumerate(tracks):
            words[0, t] = track_word(True, pt, 0, 0, z0, 4, 0)
        result = evaluate(words, np.array([0xFFF]), params)
        seen = (int(result["z_pv"][0]), int(result["peak"][0]), int(result["assoc_count"][0]))
        if seen != (z_pv, peak, assoc):
            print(f"worked example {tracks[:2]}...: z_PV, peak, associated {seen}, the datasheet gives "
                  f"{(z_pv, peak, assoc)}")
            ok = False
    print(f"worked examples: {'all equal' if ok else 'differ'}")
    return ok


def check(events, seed, build_dir):
    if not check_examples():
        return False
    model = ModelVertex(build_dir)
    rng = np.random.default_rng(seed)
    failures = 0
    counts = dict(vertex=0, offset_minus=0, offset_zero=0, offset_plus=0, first_bin=0, last_bin=0, none=0)
    done = 0
    while done < events:
        params = random_params(rng)
        batch = min(500, events - done)
        words, good = random_tracks(rng, batch)
        result = evaluate(words, good, params)
        keys, valid = key_entries(entries(result))
        for e in range(batch):
            seen = model(words[e], good[e], params)
            z_pv, peak = int(result["z_pv"][e]), int(result["peak"][e])
            same = (seen["z_pv"] == z_pv and seen["peak"] == peak
                    and seen["assoc_count"] == int(result["assoc_count"][e])
                    and seen["valid"] == valid[e].tolist() and seen["keys"] == keys[e].tolist())
            if not same:
                failures += 1
                if failures <= 5:
                    print(f"event {done + e} {params}: NumPy z_PV {z_pv} peak {peak} keys {keys[e].tolist()} "
                          f"valid {valid[e].astype(int).tolist()}; model {seen}")
            if result["exists"][e]:
                counts["vertex"] += 1
                counts[("offset_minus", "offset_zero", "offset_plus")[int(result["offset"][e]) + 1]] += 1
                bin_pv = (z_pv + Z0_OFFSET) // BIN_CODES
                counts["first_bin"] += bin_pv == 0
                counts["last_bin"] += bin_pv == BINS - 1
            else:
                counts["none"] += 1
        done += batch
    print(f"vertex check: {events - failures} of {events} events equal to the model; "
          + ", ".join(f"{name} {value}" for name, value in counts.items()))
    return failures == 0 and min(counts.values()) > 0


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--check", action="store_true", help="compare with the C++ model on random events")
    parser.add_argument("--events", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--build", default=os.path.join("build", "track_eval"))
    args = parser.parse_args(argv)
    if not args.check:
        parser.error("give --check")
    ok = check(args.events, args.seed, args.build)
    print("TEST PASSED" if ok else "TEST FAILED")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
