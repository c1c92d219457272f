#!/usr/bin/env python3
# =============================================================================
# gen_ensemble.py : random tree ensembles as table-window word files
# =============================================================================
"""Write a random ensemble as (table word address, value) lines.

The output starts with comment lines, then the veto and accept masks, then one
line per table word: a hex word address (byte address divided by 4) and a hex
value. Lane blocks start at word 0x10000 and the model-wide tables at 0xC000.
The recipes whose names begin with trk_ draw about half of their node and cut
features from the track entries 128 to 143 and a few from the never-valid
indices above them, and also write the track parameters (words 0xC300 to
0xC307). The other recipes use entries 0 to 127 only and leave the track
parameters to the testbench.
"""

import argparse
import sys
from collections import namedtuple

import numpy as np

import features
import track_eval

LANES = 32
TREES = 8
LEVELS = 6
NODES = 63
CLASSES = 4
CUTS = 64
TRIGGERS = 64
FEATURES = 144
INDICES = 256
TRACK0 = 128
PAIR_END = 128
RAW_FEATURES = 56

# Table window words
LANE_BLOCK0 = 0x10000
LANE_WORDS = 2048
TREE_WORDS = 128
LEAF_ROW0 = 1024
CLASS_WORD = 1280
BASE_SCORE0 = 0xC000
CUT0 = 0xC040
TRIG0 = 0xC100
PRESCALE0 = 0xC200
TRACK_PARAM0 = track_eval.PARAM_WORD0

# Node words and the limits of the weighted sum
SPLIT_MASK = 0xFFFFFFFF
CUT_MASK = 0x3FF
THRESHOLD_MASK = 0x81FFFFFF
WEIGHT_MIN = -128
WEIGHT_MAX = 127
SUM_MIN = -16776960
SUM_MAX = 16645890
ALWAYS_LEFT = 16777215
ALWAYS_RIGHT = -16777216

Node = namedtuple("Node", "fa fb wa wb threshold dflt")

# Entries that are invalid in a good share of the testbench's events (the
# second muon and the taus, the energy sums, and pairs built on them)
OFTEN_INVALID = list(range(28, 40)) + list(range(44, 52)) + list(range(77, 83))

# The same for the track recipes: the second leading track, the entries that
# need a vertex, and the never-valid entries and indices
OFTEN_INVALID_TRACK = OFTEN_INVALID + list(range(137, 144)) + [150, 200, 255]

# Upper ends of the object count thresholds (entries 40 to 43), for the
# standard input and for the 96 objects of the 12-lane input
COUNTS_STD = (13, 8, 6, 5)
COUNTS_DENSE = (25, 19, 12, 12)

# Recipes: depth range, class split, leaf spread, base scores, node kind
# (axis: release 1.0 nodes mapped as wa = 1, wb = 0; oblique: two-feature
# nodes; hybrid: an even share of both), pairwise share of the features, the
# share of nodes drawn from the corner list, and the count thresholds. The
# in12_ recipes are for the 12-lane input.
RECIPES = {
    "mix_uniform": dict(depths=(1, 6), classes="uniform", leaf_sigma=400, base_sigma=20000),
    "mix_class0": dict(depths=(1, 6), classes="class0", leaf_sigma=400, base_sigma=20000),
    "mix_skewed": dict(depths=(1, 6), classes="skewed", leaf_sigma=400, base_sigma=20000),
    "deep_uniform": dict(depths=(6, 6), classes="uniform", leaf_sigma=800, base_sigma=20000),
    "shallow_skewed": dict(depths=(1, 2), classes="skewed", leaf_sigma=2000, base_sigma=100000),
    "saturate": dict(depths=(1, 6), classes="skewed", leaf_sigma=None, base_sigma=None),
    "pair_uniform": dict(depths=(1, 6), classes="uniform", leaf_sigma=400, base_sigma=20000, pair_share=0.5),
    "pair_deep": dict(depths=(6, 6), classes="skewed", leaf_sigma=800, base_sigma=20000, pair_share=0.35),
    "pair_shallow": dict(depths=(1, 3), classes="skewed", leaf_sigma=2000, base_sigma=100000, pair_share=0.6),
    "obl_uniform": dict(depths=(1, 6), classes="uniform", leaf_sigma=400, base_sigma=20000, nodes="oblique"),
    "obl_class0": dict(depths=(1, 6), classes="class0", leaf_sigma=400, base_sigma=20000, nodes="oblique"),
    "obl_deep": dict(depths=(6, 6), classes="skewed", leaf_sigma=800, base_sigma=20000, nodes="oblique",
                     pair_share=0.35),
    "obl_shallow": dict(depths=(1, 3), classes="skewed", leaf_sigma=2000, base_sigma=100000, nodes="oblique"),
    "obl_pair": dict(depths=(1, 6), classes="uniform", leaf_sigma=400, base_sigma=20000, nodes="oblique",
                     pair_share=0.5),
    "obl_corner": dict(depths=(3, 6), classes="skewed", leaf_sigma=800, base_sigma=20000, nodes="oblique",
                       corner_share=0.4),
    "obl_saturate": dict(depths=(1, 6), classes="skewed", leaf_sigma=None, base_sigma=None, nodes="oblique"),
    "hybrid_uniform": dict(depths=(1, 6), classes="uniform", leaf_sigma=400, base_sigma=20000, nodes="hybrid"),
    "hybrid_class0": dict(depths=(1, 6), classes="class0", leaf_sigma=400, base_sigma=20000, nodes="hybrid"),
    "hybrid_deep": dict(depths=(6, 6), classes="uniform", leaf_sigma=800, base_sigma=20000, nodes="hybrid",
                        corner_share=0.1),
    "hybrid_pair": dict(depths=(1, 6), classes="skewed", leaf_sigma=400, base_sigma=20000, nodes="hybrid",
                        pair_share=0.5),
    "trk_uniform": dict(depths=(1, 6), classes="uniform", leaf_sigma=400, base_sigma=20000, track_share=0.5),
    "trk_class0": dict(depths=(1, 6), classes="class0", leaf_sigma=400, base_sigma=20000, track_share=0.5),
    "trk_shallow": dict(depths=(1, 3), classes="skewed", leaf_sigma=2000, base_sigma=100000, track_share=0.6),
    "trk_oblique": dict(depths=(1, 6), classes="uniform", leaf_sigma=400, base_sigma=20000, nodes="oblique",
                        track_share=0.5),
    "trk_hybrid": dict(depths=(1, 6), classes="skewed", leaf_sigma=400, base_sigma=20000, nodes="hybrid",
                       track_share=0.5),
    "trk_deep": dict(depths=(6, 6), classes="uniform", leaf_sigma=800, base_sigma=20000, nodes="hybrid",
                     track_share=0.45, corner_share=0.1),
    "trk_pair": dict(depths=(1, 6), classes="uniform", leaf_sigma=400, base_sigma=20000, nodes="hybrid",
                     pair_share=0.4, track_share=0.4),
    "in12_uniform": dict(depths=(1, 6), classes="uniform", leaf_sigma=400, base_sigma=20000, counts=COUNTS_DENSE),
    "in12_pair": dict(depths=(1, 6), classes="skewed", leaf_sigma=400, base_sigma=20000, nodes="hybrid",
                      pair_share=0.5, counts=COUNTS_DENSE),
    "in12_oblique": dict(depths=(1, 6), classes="uniform", leaf_sigma=400, base_sigma=20000, nodes="oblique",
                         counts=COUNTS_DENSE),
    "in12_deep": dict(depths=(6, 6), classes="skewed", leaf_sigma=800, base_sigma=20000, nodes="hybrid",
                      pair_share=0.35, corner_share=0.1, counts=COUNTS_DENSE),
    "in12_track": dict(depths=(1, 6), classes="uniform", leaf_sigma=400, base_sigma=20000, nodes="hybrid",
                       track_share=0.4, counts=COUNTS_DENSE),
    "in12_probe": dict(depths=(1, 6), classes="uniform", leaf_sigma=400, base_sigma=20000, counts=COUNTS_DENSE,
                       probe=True),
}

# Feature cuts of a probe ensemble, whose trigger bit i is cut i alone, so
# that the raw bits of a record show the object counts at and below their
# limits in the 12-lane input, the fields of the ten leading objects, the
# leading sums and six energy sums
PROBE_COUNTS = ((40, (32, 31, 16, 1)), (41, (24, 23, 12, 1)), (42, (16, 15, 8, 1)), (43, (16, 15, 8, 1)))


def probe_cuts(rng, counts):
    cuts = []
    for feature, thresholds in PROBE_COUNTS:
        cuts.extend((feature, threshold, 0) for threshold in thresholds)
    for feature in list(range(40)) + [52, 53] + list(range(44, 50)):
        if rng.random() < 0.5:
            threshold = sample_key(rng, feature, counts) & 0xFFFF
        else:
            threshold = int(rng.integers(0, 4096 if feature % 4 in (1, 2) and feature < 40 else 65536))
        cuts.append((feature, threshold, int(rng.integers(0, 2))))
    return cuts

CLASS_SPLITS = {
    "class0": [1.0, 0.0, 0.0, 0.0],
    "uniform": [0.25, 0.25, 0.25, 0.25],
    "skewed": [0.7, 0.2, 0.08, 0.02],
}


# =============================================================================
# Feature key distributions of the testbench's generated events
# =============================================================================

def sample_pt(rng, rank=0):
    """pT of a leading object of the given rank within its type."""
    draws = []
    for _ in range(max(1, 4 - rank)):
        pick = rng.integers(0, 100)
        if pick < 8:
            draws.append(rng.integers(0, 16))
        elif pick < 83:
            draws.append(min(65535, int(rng.exponential(150.0))))
        elif pick < 96:
            draws.append(rng.integers(0, 4001))
        else:
            draws.append(rng.integers(60000, 65536))
    return int(max(draws))


def sample_track_key(rng, feature):
    """A key drawn near the values that a track entry takes in the
    testbench's events: a vertex of a few hard tracks among pileup."""
    entry = feature - TRACK0
    if entry == track_eval.ZPV:
        if rng.random() < 0.1:
            return int(rng.choice([32, 96, 4000, 4064]))
        return int(rng.integers(248, 3849))
    if entry == track_eval.PEAK:
        return min(28644, int(rng.exponential(250.0)))
    if entry in (track_eval.ASSOC_COUNT, track_eval.USABLE_COUNT):
        return int(rng.integers(0, 15 if entry == track_eval.ASSOC_COUNT else 26))
    if entry in (track_eval.ASSOC_PT, track_eval.USABLE_PT):
        return min(65535, int(rng.exponential(400.0 if entry == track_eval.ASSOC_PT else 700.0)))
    if entry >= 14:
        return int(rng.integers(0, 65536))
    field = (entry - track_eval.LEAD0) % 4
    if field == track_eval.LEAD_PT:
        return int(rng.integers(900, 1200)) if rng.random() < 0.1 else min(65535, int(rng.exponential(120.0)))
    if field == track_eval.LEAD_ETA:
        return int(rng.integers(-640, 641)) + 2048
    if field == track_eval.LEAD_PHI:
        return int(rng.integers(0, 4096))
    return int(rng.integers(0, 40)) if rng.random() < 0.5 else int(rng.integers(0, 4065))


def sample_key(rng, feature, counts=COUNTS_STD):
    """A key drawn near the values that the feature takes."""
    if feature >= TRACK0:
        return sample_track_key(rng, feature) if feature < FEATURES else int(rng.integers(0, 65536))
    if feature < 40:
        obj, field = divmod(feature, 4)
        rank = obj if obj < 4 else (obj - 4) % 2
        if field == 0:
            return sample_pt(rng, rank)
        if field == 1:
            return int(rng.integers(-1300, 1301)) + 2048
        if field == 2:
            return int(rng.integers(0, 4096))
        return int(rng.integers(0, 65536))
    if feature < 44:
        return int(rng.integers(0, counts[feature - 40]))
    if feature < 52:
        return min(65535, int(rng.exponential(400.0)))
    if feature == 52:
        return int(rng.integers(0, 1500)) if rng.random() < 0.9 else int(rng.integers(0, 65536))
    if feature == 53:
        return int(rng.integers(0, 800))
    if feature < 56:
        return int(rng.integers(0, 4096))
    return int(rng.integers(0, 65536))


def sample_pair_key(rng, feature):
    """A delta-eta, delta-phi or mass code near the values of the generated pairs."""
    kind = (feature - RAW_FEATURES) % 3
    if kind == 0:
        return int(abs(rng.integers(-1300, 1301) - rng.integers(-1300, 1301)))
    if kind == 1:
        return int(rng.integers(0, 2049))
    return int(features.mass_code(2.0 ** rng.uniform(-4.0, 34.0)))


def sample_threshold(rng, feature, pair_keys=False, counts=COUNTS_STD):
    pick = rng.random()
    if pick < 0.03:
        return 0
    if pick < 0.05:
        return 0xFFFF
    if pair_keys and RAW_FEATURES <= feature < PAIR_END:
        return sample_pair_key(rng, feature)
    return sample_key(rng, feature, counts) & 0xFFFF


def sample_feature(rng, pair_share=None, track_share=None):
    """A feature index, pairwise with the given share (15% by default). With a
    track share, that share are track entries, one in twenty of them an
    index of a never-valid entry."""
    if track_share is not None and rng.random() < track_share:
        if rng.random() < 0.05:
            return int(rng.integers(FEATURES - 2, INDICES))
        return int(rng.integers(TRACK0, FEATURES - 2))
    if pair_share is None:
        raw = rng.random() < 0.85
    else:
        raw = rng.random() >= pair_share
    if raw:
        return int(rng.integers(0, RAW_FEATURES))
    return int(rng.integers(RAW_FEATURES, PAIR_END))


def recipe_feature(rng, recipe):
    return sample_feature(rng, recipe.get("pair_share"), recipe.get("track_share"))


def index_range(recipe):
    """Indices of the padding nodes: the track recipes reach every index."""
    return INDICES if "track_share" in recipe else PAIR_END


def sample_any_key(rng, feature, pair_keys, counts=COUNTS_STD):
    if pair_keys and RAW_FEATURES <= feature < PAIR_END:
        return sample_pair_key(rng, feature)
    return sample_key(rng, feature, counts) & 0xFFFF


def sample_weight(rng):
    """A nonzero weight: mostly small, with both limits and +-1 among them."""
    pick = rng.random()
    if pick < 0.06:
        return WEIGHT_MIN
    if pick < 0.12:
        return WEIGHT_MAX
    if pick < 0.3:
        return int(rng.choice([-1, 1]))
    if pick < 0.38:
        return int(rng.choice([w for w in range(WEIGHT_MIN, WEIGHT_MAX + 1) if w != 0]))
    return int(rng.choice([w for w in range(-8, 9) if w != 0]))


def junk(rng, mask, rate=0.1):
    """Random bits outside the field mask, which the block must ignore."""
    if rng.random() < rate:
        return int(rng.integers(0, 1 << 32)) & ~mask & 0xFFFFFFFF
    return 0


# =============================================================================
# Nodes
# =============================================================================

def axis_node(rng, recipe):
    """A release 1.0 node on one feature, as wa = 1, wb = 0, fb = 0."""
    feature = recipe_feature(rng, recipe)
    dflt = int(rng.integers(0, 2))
    counts = recipe.get("counts", COUNTS_STD)
    return Node(feature, 0, 1, 0, sample_threshold(rng, feature, "pair_share" in recipe, counts), dflt)


def oblique_node(rng, recipe):
    """A split on two features, its threshold a sum that the events take."""
    pair_keys = "pair_share" in recipe
    fa, fb = recipe_feature(rng, recipe), recipe_feature(rng, recipe)
    wa, wb = sample_weight(rng), sample_weight(rng)
    form = rng.random()
    if form < 0.12:
        wb, fb = 0, int(rng.choice(often_invalid(recipe)))
    elif form < 0.17:
        wa = 0
    dflt = int(rng.integers(0, 2))
    pick = rng.random()
    if pick < 0.02:
        threshold = ALWAYS_LEFT
    elif pick < 0.04:
        threshold = ALWAYS_RIGHT
    elif pick < 0.05:
        threshold = SUM_MAX
    elif pick < 0.06:
        threshold = SUM_MIN
    else:
        counts = recipe.get("counts", COUNTS_STD)
        threshold = (wa * sample_any_key(rng, fa, pair_keys, counts) +
                     wb * sample_any_key(rng, fb, pair_keys, counts))
    return Node(fa, fb, wa, wb, threshold, dflt)


def corner_node(rng, recipe):
    """A node from the corners of section 8.1: weight and sum limits, the
    always-left and always-right thresholds, used and unused invalid entries."""
    fa, fb = recipe_feature(rng, recipe), recipe_feature(rng, recipe)
    rare = int(rng.choice(often_invalid(recipe)))
    dflt = int(rng.integers(0, 2))
    limit = [WEIGHT_MIN, WEIGHT_MAX]
    counts = recipe.get("counts", COUNTS_STD)
    pick = int(rng.integers(0, 9))
    if pick == 0:
        return Node(fa, fb, WEIGHT_MAX, WEIGHT_MAX, int(rng.choice([SUM_MAX, SUM_MAX + 1, ALWAYS_LEFT])), dflt)
    if pick == 1:
        return Node(fa, fb, WEIGHT_MIN, WEIGHT_MIN, int(rng.choice([SUM_MIN, SUM_MIN + 1, ALWAYS_RIGHT])), dflt)
    if pick == 2:
        return Node(fa, fb, int(rng.choice(limit)), int(rng.choice(limit)),
                    int(rng.choice([ALWAYS_LEFT, ALWAYS_RIGHT])), dflt)
    if pick == 3:
        # Used entry that is often invalid, so the default is taken
        wa = int(rng.choice(limit))
        return Node(rare, fb, wa, 0, wa * sample_any_key(rng, rare, True, counts), dflt)
    if pick == 4:
        # Weight 0 on an entry that is often invalid
        wa = sample_weight(rng)
        return Node(fa, rare, wa, 0, wa * sample_any_key(rng, fa, True, counts), dflt)
    if pick == 5:
        return Node(rare, fb, 0, 0, int(rng.choice([0, 1, -1])), dflt)
    if pick == 6:
        # The same entry on both inputs with opposite weights sums to zero
        w = sample_weight(rng)
        return Node(fa, fa, w, -w if w != WEIGHT_MIN else WEIGHT_MAX, int(rng.choice([0, 1])), dflt)
    if pick == 7:
        wa, wb = int(rng.choice(limit)), int(rng.choice(limit))
        threshold = wa * sample_any_key(rng, fa, True, counts) + wb * sample_any_key(rng, fb, True, counts)
        return Node(fa, fb, wa, wb, threshold, dflt)
    return Node(fa, fb, 0, int(rng.choice(limit)), int(rng.choice(limit)) * sample_any_key(rng, fb, True, counts),
                dflt)


def often_invalid(recipe):
    return OFTEN_INVALID_TRACK if "track_share" in recipe else OFTEN_INVALID


def pad_node(rng, recipe):
    """A node that always goes right, below the depth of a shallow tree. An
    axis node on an entry that can be invalid takes its right default."""
    count = index_range(recipe)
    if recipe.get("nodes", "axis") == "axis":
        return Node(int(rng.integers(0, count)), 0, 1, 0, 0, 1)
    threshold = ALWAYS_RIGHT if rng.random() < 0.5 else int(rng.integers(ALWAYS_RIGHT, 1))
    return Node(int(rng.integers(0, count)), int(rng.integers(0, count)), 0, 0, threshold,
                int(rng.integers(0, 2)))


def make_node(rng, recipe):
    kind = recipe.get("nodes", "axis")
    if kind == "hybrid":
        kind = "axis" if rng.random() < 0.5 else "oblique"
    if kind == "axis":
        return axis_node(rng, recipe)
    if rng.random() < recipe.get("corner_share", 0.0):
        return corner_node(rng, recipe)
    return oblique_node(rng, recipe)


def node_words(node):
    """Split word and threshold word of a node."""
    split = (node.fa & 0xFF) | ((node.fb & 0xFF) << 8) | ((node.wa & 0xFF) << 16) | ((node.wb & 0xFF) << 24)
    return split, (node.threshold & 0x1FFFFFF) | (node.dflt << 31)


def cut_word(index, source, op):
    """Cut word: 7:0 index, 8 src (1 feature), 9 op (1 less than)."""
    return (index & 0xFF) | ((source & 1) << 8) | ((op & 1) << 9)


def track_params(rng):
    """Track selection and association near the generator's tracks: hard
    tracks have 4 to 7 stubs and chi2 class 0 to 3, pileup 2 to 7 and 0 to 7."""
    clip = int(rng.choice([1023, int(rng.integers(20, 60)), int(rng.integers(100, 600))], p=[0.15, 0.15, 0.7]))
    bound = int(rng.integers(150, 350))
    bounds = []
    for _ in range(3):
        bounds.append(bound)
        bound += int(rng.integers(100, 300))
    if rng.random() < 0.15:
        bounds.reverse()
    windows = [int(rng.integers(8, 60)) for _ in range(4)]
    return track_eval.TrackParams(int(rng.integers(2, 6)), int(rng.integers(3, 8)), clip, bounds, windows)


def split_word(lane, tree, heap):
    return LANE_BLOCK0 + LANE_WORDS * lane + TREE_WORDS * tree + 2 * heap


def leaf_row_word(lane, tree, row):
    return LANE_BLOCK0 + LANE_WORDS * lane + LEAF_ROW0 + 32 * tree + row


def class_word(lane):
    return LANE_BLOCK0 + LANE_WORDS * lane + CLASS_WORD


def tree_words(lane, tree, nodes, leaves, rng=None):
    """Table words of one full tree, with junk in unused bits when rng is given."""
    words = []
    for heap, node in enumerate(nodes):
        split, threshold = node_words(node)
        if rng is not None:
            split |= junk(rng, SPLIT_MASK)
            threshold |= junk(rng, THRESHOLD_MASK)
        words.append((split_word(lane, tree, heap), split))
        words.append((split_word(lane, tree, heap) + 1, threshold))
    for row in range(32):
        value = (leaves[2 * row] & 0xFFFF) | ((leaves[2 * row + 1] & 0xFFFF) << 16)
        words.append((leaf_row_word(lane, tree, row), value))
    return words


# =============================================================================
# Ensemble
# =============================================================================

def leaf_value(rng, recipe):
    if recipe["leaf_sigma"] is None:
        magnitude = int(rng.integers(20000, 32768))
        return magnitude if rng.random() < 0.5 else -magnitude
    if rng.random() < 0.05:
        return int(rng.integers(-32768, 32768))
    return int(np.clip(round(rng.normal(0.0, recipe["leaf_sigma"])), -32768, 32767))


def make_tree(rng, recipe, depth):
    """Heap-ordered nodes (63) and leaves (64) of one padded tree."""
    nodes = []
    for level in range(LEVELS):
        for _ in range(1 << level):
            nodes.append(make_node(rng, recipe) if level < depth else pad_node(rng, recipe))
    real = [leaf_value(rng, recipe) for _ in range(1 << depth)]
    repeat = 1 << (LEVELS - depth)
    leaves = [real[i // repeat] for i in range(64)]
    return nodes, leaves


def generate(recipe_name, seed):
    recipe = RECIPES[recipe_name]
    rng = np.random.default_rng(seed)
    words = []
    split = CLASS_SPLITS[recipe["classes"]]
    leaf_mean = np.zeros(CLASSES)
    leaf_var = np.zeros(CLASSES)
    trees_per_class = np.zeros(CLASSES, dtype=int)

    # Lane blocks
    for lane in range(LANES):
        classes = []
        for tree in range(TREES):
            depth = int(rng.integers(recipe["depths"][0], recipe["depths"][1] + 1))
            nodes, leaves = make_tree(rng, recipe, depth)
            words.extend(tree_words(lane, tree, nodes, leaves, rng))
            cls = int(rng.choice(CLASSES, p=split))
            classes.append(cls)
            leaf_mean[cls] += np.mean(leaves)
            leaf_var[cls] += np.var(leaves)
            trees_per_class[cls] += 1
        class_bits = sum(c << (2 * t) for t, c in enumerate(classes))
        words.append((class_word(lane), class_bits | junk(rng, 0xFFFF)))

    # Base scores
    base = []
    for c in range(CLASSES):
        if recipe["base_sigma"] is None:
            value = [8200000, -8200000, 8388000, -8388000][c]
        else:
            value = int(round(rng.normal(0.0, recipe["base_sigma"])))
        base.append(value)
        words.append((BASE_SCORE0 + c, (value & 0xFFFFFF) | junk(rng, 0xFFFFFF)))

    # Cuts near the score and key distributions
    probe = probe_cuts(rng, recipe["counts"]) if recipe.get("probe") else None
    for j in range(CUTS):
        if probe is not None:
            index, threshold, op = probe[j]
            words.append((CUT0 + 2 * j, threshold))
            words.append((CUT0 + 2 * j + 1, cut_word(index, 1, op)))
            continue
        if rng.random() < 0.5:
            cls = int(rng.choice(CLASSES, p=[0.55, 0.15, 0.15, 0.15]))
            spread = max(1.0, float(np.sqrt(leaf_var[cls])))
            centre = base[cls] + leaf_mean[cls]
            threshold = int(np.clip(round(rng.normal(centre, 1.5 * spread)), -8388608, 8388607))
            if rng.random() < 0.05:
                threshold = int(rng.choice([-8388608, 8388607, 0]))
            index = cls | (int(rng.integers(0, 32)) << 2)
            source = 0
        else:
            index = recipe_feature(rng, recipe)
            threshold = sample_threshold(rng, index, "pair_share" in recipe, recipe.get("counts", COUNTS_STD))
            source = 1
        op = int(rng.integers(0, 2))
        words.append((CUT0 + 2 * j, (threshold & 0xFFFFFF) | junk(rng, 0xFFFFFF)))
        words.append((CUT0 + 2 * j + 1, cut_word(index, source, op) | junk(rng, CUT_MASK)))

    # Trigger masks and modes, some never firing. The two veto bits take three
    # cuts in AND mode so that they stay rare.
    order = rng.permutation(TRIGGERS).tolist()
    empty = set(order[:6])
    vetoes = order[6:8]
    if probe is not None:
        empty = set()
        vetoes = []
    for i in range(TRIGGERS):
        mask = 0
        if probe is not None:
            mask = 1 << i
        elif i not in empty:
            size = 3 if i in vetoes else int(rng.integers(1, 4))
            for j in rng.choice(CUTS, size=size, replace=False):
                mask |= 1 << int(j)
        mode = 0 if i in vetoes else int(rng.integers(0, 2))
        words.append((TRIG0 + 4 * i, mask & 0xFFFFFFFF))
        words.append((TRIG0 + 4 * i + 1, mask >> 32))
        words.append((TRIG0 + 4 * i + 2, mode | junk(rng, 0x1)))

    # Prescales, 0 and 1 included
    for i in range(TRIGGERS):
        pick = rng.random()
        if pick < 0.4:
            prescale = 1
        elif pick < 0.5:
            prescale = 0
        elif pick < 0.8:
            prescale = int(rng.integers(2, 11))
        elif pick < 0.95:
            prescale = int(rng.integers(11, 1001))
        else:
            prescale = 65535
        words.append((PRESCALE0 + i, prescale | junk(rng, 0xFFFF)))

    # Track parameters, last so that the other recipes draw as before
    if "track_share" in recipe:
        params = track_params(rng)
        for i, value in enumerate(params.words()):
            words.append((TRACK_PARAM0 + i, value | junk(rng, 0x03FF0077 if i == 0 else 0xFFF)))

    veto = 0
    for i in vetoes:
        veto |= 1 << int(i)
    accept = 0
    for i in rng.choice(TRIGGERS, size=8, replace=False):
        accept |= 1 << int(i)
    return words, veto, accept, trees_per_class


def write(path, recipe_name, seed):
    words, veto, accept, trees_per_class = generate(recipe_name, seed)
    with open(path, "w", encoding="ascii") as out:
        out.write("# Gravina-BDT ensemble\n")
        out.write(f"# recipe {recipe_name} seed {seed}\n")
        out.write("# trees per class " + " ".join(str(int(n)) for n in trees_per_class) + "\n")
        out.write(f"veto_mask 0x{veto:016x}\n")
        out.write(f"accept_mask 0x{accept:016x}\n")
        for word, value in words:
            out.write(f"0x{word:05x} 0x{value:08x}\n")


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--recipe", choices=sorted(RECIPES), default="mix_uniform")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    write(args.out, args.recipe, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
