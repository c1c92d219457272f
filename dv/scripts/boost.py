#!/usr/bin/env python3
# =============================================================================
# boost.py : boosted ensemble fitted on synthetic collider events
# =============================================================================
"""Fit a gradient-boosted ensemble with NumPy and write it as block tables.

Signal events hold a heavy resonance that decays to two jets or to two leptons,
on top of QCD-like jets. Background events hold QCD-like jets only, with a few
soft fake leptons. Every event has a hard-scatter vertex whose tracks sit close
to it in z0 among pileup tracks spread over the whole z0 range, and the
resonance gives harder and more numerous hard-scatter tracks. The track
entries come from track_eval.py with the track parameters that the ensemble
file carries. The ensemble is fitted with the logistic loss on the
features of section 7 in key units before rounding. A node splits on one entry
(wa = 1) or on one of a few fixed pairs of entries with small integer weights,
at an integer threshold T, and goes right when the float sum is at least
T - 1/2, which is the block's compare wherever the keys are exact. Leaves are
rounded to integer score units. A separate sample of events that the fit did
not use is written as object and track words for the testbench.
"""

import argparse
import math
import sys

import numpy as np

import features
import gen_ensemble
import track_eval

SCALE = 256.0          # score units per unit of log-odds
FIT_TREES = 64
FIT_DEPTH = 5
LEARNING_RATE = 0.3
L2 = 5.0
MIN_HESSIAN = 2.0
CANDIDATES = 48
TRAIN_EVENTS = 24000
SIGNAL_SHARE = 0.4
MASS = 1200.0          # resonance mass in pT LSB

# Oblique candidates as (fa, wa, fb, wb): sums and differences of the leading
# pT and eta keys, the scalar sums against single objects, and a delta-R-like
# mix of the delta-eta and delta-phi of the leading jet pair
PAIR_CANDIDATES = [
    (0, 1, 4, 1), (0, 1, 4, -1), (0, 1, 4, 2), (0, 2, 4, -1),
    (16, 1, 20, 1), (24, 1, 28, 1), (0, 1, 16, 1), (0, 1, 24, 1),
    (1, 1, 5, -1), (1, 1, 5, 1), (17, 1, 21, -1), (25, 1, 29, -1),
    (52, 1, 0, -2), (44, 1, 52, -1), (53, 1, 46, 1), (56, 5, 57, 2),
    (131, 1, 133, -1), (131, 2, 133, -1), (134, 1, 138, 1), (134, 1, 137, -1),
    (130, 2, 132, -1), (129, 1, 131, -1),
]

# Track selection and association of the fitted ensemble
TRACK_PARAMS = track_eval.TrackParams(4, 4, 256, [256, 435, 614], [15, 20, 30, 45])
PILEUP = 10.0          # mean number of pileup tracks
Z_SPREAD = 400.0       # sigma of the vertex position, in z0 codes
TRACK_SPREAD = 5.0     # sigma of hard-scatter tracks about the vertex
NO_TRACKS = 0.03       # share of events without tracks

# A node that every event passes to the right
PASS_THROUGH = gen_ensemble.Node(0, 0, 0, 0, gen_ensemble.ALWAYS_RIGHT, 1)

SLOT_FIRST = {1: 0, 2: 16, 3: 32, 4: 40}
SLOT_COUNT = {1: 16, 2: 16, 3: 8, 4: 8}


# =============================================================================
# Synthetic events
# =============================================================================

def object_word(kind, pt, eta, phi, quality):
    pt = int(min(max(round(pt), 0), 65535))
    eta = int(min(max(round(eta * 256.0), -2048), 2047))
    phi = int(round((phi % (2.0 * math.pi)) / features.PHI_LSB)) % 4096
    return (1 << 63) | (kind << 60) | (pt << 44) | ((eta & 0xFFF) << 32) | (phi << 20) | (quality & 0xFFFFF)


def qcd_jets(rng, count):
    pt = 25.0 * rng.random(count) ** (-1.0 / 2.2)
    eta = rng.normal(0.0, 1.8, count).clip(-4.7, 4.7)
    phi = rng.uniform(0.0, 2.0 * math.pi, count)
    if count >= 2:
        phi[1] = phi[0] + math.pi + rng.normal(0.0, 0.3)
    return [(p, e, f) for p, e, f in zip(pt, eta, phi)]


def decay(rng, mass):
    """Two massless daughters of a resonance, as (pT, eta, phi) in the lab."""
    pt = rng.exponential(40.0)
    rapidity = rng.normal(0.0, 1.0)
    azimuth = rng.uniform(0.0, 2.0 * math.pi)
    transverse_mass = math.hypot(mass, pt)
    energy = transverse_mass * math.cosh(rapidity)
    momentum = np.array([pt * math.cos(azimuth), pt * math.sin(azimuth), transverse_mass * math.sinh(rapidity)])
    beta = momentum / energy
    gamma = energy / mass
    cos_theta = rng.uniform(-1.0, 1.0)
    sin_theta = math.sqrt(1.0 - cos_theta ** 2)
    angle = rng.uniform(0.0, 2.0 * math.pi)
    direction = np.array([sin_theta * math.cos(angle), sin_theta * math.sin(angle), cos_theta])
    out = []
    for sign in (1.0, -1.0):
        p = sign * direction * mass / 2.0
        e = mass / 2.0
        along = np.dot(beta, p)
        beta2 = np.dot(beta, beta)
        p_lab = p + ((gamma - 1.0) * along / beta2 + gamma * e) * beta
        pt_lab = math.hypot(p_lab[0], p_lab[1])
        out.append((pt_lab, math.asinh(p_lab[2] / max(pt_lab, 1e-9)), math.atan2(p_lab[1], p_lab[0])))
    return out


def make_tracks(rng, signal, daughters, leptons):
    """The 28 track words: hard-scatter tracks about the vertex, with a track
    for each charged lepton daughter, and pileup tracks anywhere in z0. A few
    events have no track at all, as when the track lanes are lost."""
    if rng.random() < NO_TRACKS:
        return [0] * track_eval.TRACKS
    vertex = float(np.clip(rng.normal(0.0, Z_SPREAD), -1900.0, 1900.0))
    hard = []
    if leptons:
        hard.extend(daughters)
    count = (4 + int(rng.poisson(5.0))) if signal else (2 + int(rng.poisson(3.0)))
    for _ in range(count):
        eta = daughters[int(rng.integers(0, 2))][1] + rng.normal(0.0, 0.3) if signal else rng.normal(0.0, 1.2)
        hard.append((rng.exponential(35.0 if signal else 12.0), eta, rng.uniform(0.0, 2.0 * math.pi)))
    words = []
    for pt, eta, phi in hard:
        z0 = int(np.clip(round(rng.normal(vertex, TRACK_SPREAD)), -2048, 2047))
        words.append(track_word(pt, eta, phi, z0, int(rng.integers(4, 8)), int(rng.integers(0, 4)), rng))
    for _ in range(int(rng.poisson(PILEUP))):
        words.append(track_word(rng.exponential(6.0), rng.uniform(-2.5, 2.5), rng.uniform(0.0, 2.0 * math.pi),
                                int(rng.integers(-2048, 2048)), int(rng.integers(2, 8)), int(rng.integers(0, 8)), rng))
    words = words[:track_eval.TRACKS] + [0] * max(0, track_eval.TRACKS - len(words))
    return [words[t] for t in rng.permutation(track_eval.TRACKS)]


def track_word(pt, eta, phi, z0, stubs, chi2, rng):
    pt = int(min(max(round(pt), 0), 65535))
    eta = int(min(max(round(eta * 256.0), -2048), 2047))
    phi = int(round((phi % (2.0 * math.pi)) / features.PHI_LSB)) % 4096
    return track_eval.track_word(True, pt, eta, phi, z0, stubs, chi2, rng.random() < 0.5)


def make_event(rng, signal):
    objects = {1: [], 2: [], 3: [], 4: []}
    channel = 0
    daughters = [(0.0, 0.0, 0.0), (0.0, 0.0, 0.0)]
    if signal:
        channel = rng.integers(0, 3)
        daughters = decay(rng, rng.normal(MASS, 30.0))
        objects[(1, 2, 3)[channel]].extend(daughters)
        objects[1].extend(qcd_jets(rng, int(rng.poisson(1.5))))
    else:
        objects[1].extend(qcd_jets(rng, 2 + int(rng.poisson(2.0))))
    for kind, rate, scale in ((2, 0.4, 15.0), (3, 0.1, 10.0), (4, 0.3, 20.0)):
        for _ in range(int(rng.poisson(rate))):
            objects[kind].append((5.0 + rng.exponential(scale), rng.normal(0.0, 1.2), rng.uniform(0, 2 * math.pi)))

    words = [0] * features.SLOTS
    for kind, items in objects.items():
        slots = rng.permutation(SLOT_COUNT[kind])[:len(items)]
        for slot, (pt, eta, phi) in zip(slots, items):
            quality = int(rng.integers(0, 1 << 20))
            words[SLOT_FIRST[kind] + int(slot)] = object_word(kind, pt, eta, phi, quality)

    # Energy sums from the objects
    jets = objects[1]
    every = [o for items in objects.values() for o in items]
    mht_x = -sum(p * math.cos(f) for p, _, f in jets)
    mht_y = -sum(p * math.sin(f) for p, _, f in jets)
    sums = [
        (sum(p for p, _, _ in every) + rng.exponential(30.0), 0.0),
        (sum(p for p, _, _ in jets if p > 30.0), 0.0),
        (rng.exponential(20.0), rng.uniform(0.0, 2.0 * math.pi)),
        (math.hypot(mht_x, mht_y), math.atan2(mht_y, mht_x)),
        (sum(p for p, _, _ in objects[2]), 0.0),
        (sum(p for p, e, _ in jets if abs(e) > 3.0), 0.0),
    ]
    for k, (value, phi) in enumerate(sums):
        words[48 + k] = object_word(5, value, 0.0, phi, 0)
    return words + make_tracks(rng, signal, daughters, signal and channel != 0)


def make_events(rng, count, signal_share):
    """Object words (events, 56), track words (events, 28) and labels."""
    labels = rng.random(count) < signal_share
    rows = np.array([make_event(rng, bool(s)) for s in labels], dtype=np.uint64)
    return rows[:, :features.SLOTS], rows[:, features.SLOTS:], labels


# =============================================================================
# Boosting
# =============================================================================

def candidates(x):
    """Split candidates: every entry alone and the pairs of PAIR_CANDIDATES, as
    (fa, fb, wa, wb), their sums in key units (NaN where a used entry is
    invalid), integer thresholds and the float splits T - 1/2."""
    fields = [(f, 0, 1, 0) for f in range(features.FEATURES)]
    fields += [(fa, fb, wa, wb) for fa, wa, fb, wb in PAIR_CANDIDATES]
    sums, thresholds, splits = [], [], []
    for fa, fb, wa, wb in fields:
        column = wa * x[:, fa] + (wb * x[:, fb] if wb else 0.0)
        values = column[~np.isnan(column)]
        sums.append(column)
        if values.size == 0 or values.min() == values.max():
            thresholds.append(np.zeros(0, dtype=np.int64))
            splits.append(np.zeros(0))
            continue
        quantiles = np.quantile(values, np.linspace(0.02, 0.98, CANDIDATES))
        key = np.unique(np.ceil(quantiles + 0.5)).astype(np.int64)
        key = key[(key - 0.5 > values.min()) & (key >= gen_ensemble.SUM_MIN) & (key <= gen_ensemble.SUM_MAX)]
        thresholds.append(key)
        splits.append(key - 0.5)
    return fields, sums, thresholds, splits


def fit(x, labels):
    fields, sums, thresholds, splits = candidates(x)
    events = x.shape[0]
    bins = np.zeros((events, len(fields)), dtype=np.int64)
    width = CANDIDATES + 2
    for c, column in enumerate(sums):
        # Bins 0..k by the splits at or below the value, bin width-1 for invalid
        bins[:, c] = np.where(np.isnan(column), width - 1,
                              np.searchsorted(splits[c], np.nan_to_num(column), side="right"))
    prior = labels.mean()
    base = math.log(prior / (1.0 - prior))
    score = np.full(events, round(base * SCALE) / SCALE)
    trees = []
    for _ in range(FIT_TREES):
        p = 1.0 / (1.0 + np.exp(-score))
        grad = p - labels
        hess = np.maximum(p * (1.0 - p), 1e-6)
        node = np.zeros(events, dtype=np.int64)
        nodes = []
        for level in range(FIT_DEPTH):
            count = 1 << level
            best = [(0.0, None)] * count
            g_node = np.bincount(node, grad, count)
            h_node = np.bincount(node, hess, count)
            parent = g_node ** 2 / (h_node + L2)
            for c in range(len(fields)):
                k = len(thresholds[c])
                if k == 0:
                    continue
                index = node * width + bins[:, c]
                g = np.bincount(index, grad, count * width).reshape(count, width)
                h = np.bincount(index, hess, count * width).reshape(count, width)
                g_left = np.cumsum(g[:, :k], axis=1)
                h_left = np.cumsum(h[:, :k], axis=1)
                for missing_left in (False, True):
                    gl = g_left + (g[:, -1:] if missing_left else 0.0)
                    hl = h_left + (h[:, -1:] if missing_left else 0.0)
                    gr = g_node[:, None] - gl
                    hr = h_node[:, None] - hl
                    gain = gl ** 2 / (hl + L2) + gr ** 2 / (hr + L2) - parent[:, None]
                    gain = np.where((hl >= MIN_HESSIAN) & (hr >= MIN_HESSIAN), gain, 0.0)
                    j = np.argmax(gain, axis=1)
                    for n in range(count):
                        if gain[n, j[n]] > best[n][0]:
                            best[n] = (gain[n, j[n]], (c, int(thresholds[c][j[n]]), missing_left))
            go_right = np.ones(events, dtype=bool)
            for n in range(count):
                choice = best[n][1]
                if choice is None:
                    # Pass-through node, every event goes right
                    nodes.append(PASS_THROUGH)
                    continue
                c, threshold, missing_left = choice
                fa, fb, wa, wb = fields[c]
                nodes.append(gen_ensemble.Node(fa, fb, wa, wb, threshold, 0 if missing_left else 1))
                here = node == n
                column = sums[c][here]
                go_right[here] = np.where(np.isnan(column), not missing_left, column >= threshold - 0.5)
            node = 2 * node + go_right
        leaves_count = 1 << FIT_DEPTH
        g_leaf = np.bincount(node, grad, leaves_count)
        h_leaf = np.bincount(node, hess, leaves_count)
        leaves = np.round(-LEARNING_RATE * g_leaf / (h_leaf + L2) * SCALE).clip(-32768, 32767).astype(int)
        score = score + leaves[node] / SCALE
        trees.append((nodes, leaves.tolist()))
    return round(base * SCALE), trees


# =============================================================================
# Tables
# =============================================================================

def pad(nodes, leaves):
    """A depth-5 tree as the block's full depth-6 tree."""
    full = list(nodes) + [PASS_THROUGH] * 32
    full_leaves = [leaves[n // 2] for n in range(64)]
    return full, full_leaves


def cut(index, threshold, op_less=False, feature=True):
    return threshold & 0xFFFFFF, gen_ensemble.cut_word(index, int(feature), int(op_less))


def tables(base, trees):
    words = []
    zero_tree = ([PASS_THROUGH] * 63, [0] * 64)
    for lane in range(gen_ensemble.LANES):
        for t in range(gen_ensemble.TREES):
            g = lane * gen_ensemble.TREES + t
            nodes, leaves = pad(*trees[g]) if g < len(trees) else zero_tree
            words.extend(gen_ensemble.tree_words(lane, t, nodes, leaves))
        words.append((gen_ensemble.class_word(lane), 0))
    for c in range(4):
        words.append((gen_ensemble.BASE_SCORE0 + c, (base if c == 0 else 0) & 0xFFFFFF))

    # Menu: BDT working points, a jet and a lepton threshold, pair masses, a rare veto
    mass_cut = int(features.quantize(58, (0.7 * MASS) ** 2))
    menu_cuts = [
        cut(0, 2 * int(SCALE), feature=False),
        cut(0, 0, feature=False),
        cut(0, -int(SCALE), feature=False),
        cut(0, 150),
        cut(53, 120),
        cut(58, mass_cut),
        cut(58 + 3 * 6, mass_cut),
        cut(58 + 3 * 7, mass_cut),
        cut(52, 3000),
        cut(40, 6),
        cut(131, 150),
        cut(130, 12),
    ]
    for j in range(gen_ensemble.CUTS):
        threshold, config = menu_cuts[j] if j < len(menu_cuts) else (0, 0)
        words.append((gen_ensemble.CUT0 + 2 * j, threshold))
        words.append((gen_ensemble.CUT0 + 2 * j + 1, config))
    triggers = {0: ([0], 0, 1), 1: ([1, 3], 0, 1), 2: ([2], 0, 10), 3: ([5, 6, 7], 1, 1),
                4: ([4], 0, 3), 5: ([8, 9], 0, 1), 6: ([10, 11], 0, 2)}
    for i in range(gen_ensemble.TRIGGERS):
        members, mode, prescale = triggers.get(i, ([], 0, 1))
        mask = sum(1 << j for j in members)
        words.append((gen_ensemble.TRIG0 + 4 * i, mask & 0xFFFFFFFF))
        words.append((gen_ensemble.TRIG0 + 4 * i + 1, mask >> 32))
        words.append((gen_ensemble.TRIG0 + 4 * i + 2, mode))
        words.append((gen_ensemble.PRESCALE0 + i, prescale))
    for i, value in enumerate(TRACK_PARAMS.words()):
        words.append((gen_ensemble.TRACK_PARAM0 + i, value))
    return words, 1 << 5, 0b1011111


# =============================================================================
# Main
# =============================================================================

def build(ensemble_path, events_path, seed, events):
    """Fit on one sample and write the ensemble and a separate test sample."""
    train_rng = np.random.default_rng([seed, 1])
    test_rng = np.random.default_rng([seed, 2])
    train_words, train_tracks, train_labels = make_events(train_rng, TRAIN_EVENTS, 0.5)
    x = features.unit_features(train_words, np.full(TRAIN_EVENTS, 0xFFF), True, train_tracks, TRACK_PARAMS)
    base, trees = fit(x, train_labels.astype(np.float64))
    words, veto, accept = tables(base, trees)
    test_words, test_tracks, test_labels = make_events(test_rng, events, SIGNAL_SHARE)
    with open(ensemble_path, "w", encoding="ascii") as out:
        out.write("# Gravina-BDT ensemble, fitted by boost.py\n")
        oblique = sum(1 for nodes, _ in trees for node in nodes if node.wb != 0)
        track = sum(1 for nodes, _ in trees for node in nodes
                    if node.fa >= features.TRACK0 or (node.wb != 0 and node.fb >= features.TRACK0))
        out.write(f"# seed {seed}, {len(trees)} trees of depth {FIT_DEPTH}, {TRAIN_EVENTS} training events, "
                  f"{oblique} two-feature nodes, {track} nodes on track entries\n")
        out.write(f"veto_mask 0x{veto:016x}\n")
        out.write(f"accept_mask 0x{accept:016x}\n")
        for word, value in words:
            out.write(f"0x{word:05x} 0x{value:08x}\n")
    with open(events_path, "w", encoding="ascii") as out:
        out.write("# Gravina-BDT object and track words, written by boost.py, not used by the fit\n")
        for row, tracks, label in zip(test_words, test_tracks, test_labels):
            out.write(f"# {'signal' if label else 'background'}\n")
            out.write(" ".join(f"{int(w):016x}" for w in list(row) + list(tracks)) + "\n")
    return test_labels


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=108)
    parser.add_argument("--events", type=int, default=2000)
    parser.add_argument("--ensemble", required=True)
    parser.add_argument("--objects", required=True)
    args = parser.parse_args(argv)
    build(args.ensemble, args.objects, args.seed, args.events)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
