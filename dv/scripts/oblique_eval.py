#!/usr/bin/env python3
# =============================================================================
# oblique_eval.py : float64 evaluation of oblique tree ensembles
# =============================================================================
"""Evaluate an ensemble file in float64 on the unrounded features.

A node goes right when wa * xa + wb * xb >= threshold - 1/2, with xa and xb in
key units before any rounding (features.unit_features). A feature of weight 0
is not used, and a used NaN takes the default direction. For integer keys this
is exactly the block's compare, so the float walk departs from the fixed-point
one only through the mass code. Indices 144 to 255 select an entry that is
never valid, so the feature arrays are widened to 256 columns of NaN.

With --check, axis-only ensembles (every node wa = 1, wb = 0) are also written
as an ONNX TreeEnsemble on the physical features of features.float_features,
and onnxruntime must give exactly the scores of the NumPy walk.
"""

import argparse
import sys

import numpy as np

import features
import gen_ensemble
import track_eval

LANES = 32
TREES = 8
NODES = 63
LEAVES = 64
CLASSES = 4
CHUNK = 4096


def widen(x):
    """Features (events, 144) as (events, 256), NaN above entry 143."""
    if x.shape[1] >= features.INDICES:
        return x
    out = np.full((x.shape[0], features.INDICES), np.nan)
    out[:, :x.shape[1]] = x
    return out


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) & 1 else value


# =============================================================================
# Ensemble tables
# =============================================================================

def read_words(path):
    """Table words, veto mask and accept mask of an ensemble file."""
    words = {}
    veto = accept = 0
    with open(path, encoding="ascii") as source:
        for line in source:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if len(fields) != 2:
                raise SystemExit(f"{path}: cannot parse '{line.strip()}'")
            if fields[0] == "veto_mask":
                veto = int(fields[1], 0)
            elif fields[0] == "accept_mask":
                accept = int(fields[1], 0)
            else:
                words[int(fields[0], 0)] = int(fields[1], 0)
    if not words:
        raise SystemExit(f"{path}: no table words")
    return words, veto, accept


class Tables:
    """Fields of one ensemble, as the block reads them from its table words."""

    def __init__(self, words, veto=0, accept=0, tree_lanes=LANES, multiclass=True):
        self.veto, self.accept = veto, accept
        word = lambda w: words.get(w, 0)  # noqa: E731

        trees = tree_lanes * TREES
        shape = (trees, NODES)
        self.fa, self.fb = np.zeros(shape, dtype=np.int64), np.zeros(shape, dtype=np.int64)
        self.wa, self.wb = np.zeros(shape, dtype=np.int64), np.zeros(shape, dtype=np.int64)
        self.threshold, self.dflt = np.zeros(shape, dtype=np.int64), np.zeros(shape, dtype=np.int64)
        self.leaf = np.zeros((trees, LEAVES), dtype=np.int64)
        self.cls = np.zeros(trees, dtype=np.int64)
        for lane in range(tree_lanes):
            class_bits = word(gen_ensemble.class_word(lane)) if multiclass else 0
            for t in range(TREES):
                g = lane * TREES + t
                for h in range(NODES):
                    split = word(gen_ensemble.split_word(lane, t, h))
                    limit = word(gen_ensemble.split_word(lane, t, h) + 1)
                    self.fa[g, h] = split & 0xFF
                    self.fb[g, h] = (split >> 8) & 0xFF
                    self.wa[g, h] = signed((split >> 16) & 0xFF, 8)
                    self.wb[g, h] = signed((split >> 24) & 0xFF, 8)
                    self.threshold[g, h] = signed(limit & 0x1FFFFFF, 25)
                    self.dflt[g, h] = (limit >> 31) & 1
                for row in range(32):
                    value = word(gen_ensemble.leaf_row_word(lane, t, row))
                    for half in range(2):
                        self.leaf[g, 2 * row + half] = signed((value >> (16 * half)) & 0xFFFF, 16)
                self.cls[g] = (class_bits >> (2 * t)) & 3

        self.multiclass = multiclass
        self.base = np.zeros(CLASSES)
        for c in range(CLASSES if multiclass else 1):
            self.base[c] = signed(word(gen_ensemble.BASE_SCORE0 + c) & 0xFFFFFF, 24)
        self.cuts = []
        for j in range(gen_ensemble.CUTS):
            threshold = word(gen_ensemble.CUT0 + 2 * j) & 0xFFFFFF
            config = word(gen_ensemble.CUT0 + 2 * j + 1)
            index, source, op_less = config & 0xFF, (config >> 8) & 1, (config >> 9) & 1
            if source:
                limit = float(features.dequantize(index, threshold & 0xFFFF))
            else:
                limit = float(signed(threshold, 24))
                index &= 3
            self.cuts.append((source, index, op_less, limit))
        self.masks = []
        for i in range(gen_ensemble.TRIGGERS):
            base = gen_ensemble.TRIG0 + 4 * i
            self.masks.append((word(base) | (word(base + 1) << 32), word(base + 2) & 1))
        self.prescale = [word(gen_ensemble.PRESCALE0 + i) & 0xFFFF for i in range(gen_ensemble.TRIGGERS)]
        self.track_params = track_eval.TrackParams.from_words(words)

    @classmethod
    def load(cls, path, tree_lanes=LANES, multiclass=True):
        words, veto, accept = read_words(path)
        return cls(words, veto, accept, tree_lanes, multiclass)

    @property
    def trees(self):
        return self.fa.shape[0]

    def axis_only(self):
        return bool(np.all(self.wa == 1) and np.all(self.wb == 0))

    def uses_tracks(self):
        """True when a used node input or a feature cut reads entries 128 to 143."""
        track = lambda f: (f >= features.TRACK0) & (f < features.FEATURES)  # noqa: E731
        nodes = np.any((track(self.fa) & (self.wa != 0)) | (track(self.fb) & (self.wb != 0)))
        cuts = any(source and features.TRACK0 <= index < features.FEATURES for source, index, _, _ in self.cuts)
        return bool(nodes or cuts)

    def node_kinds(self):
        """Counts of nodes with two used entries, with one used entry other
        than an axis node, and of axis nodes (wa = 1, wb = 0)."""
        used = (self.wa != 0).astype(int) + (self.wb != 0)
        axis = (self.wa == 1) & (self.wb == 0)
        return int(np.sum(used == 2)), int(np.sum((used == 1) & ~axis)), int(np.sum(axis))


# =============================================================================
# Float64 walk
# =============================================================================

def walk(tables, x):
    """Leaf of every tree for every event, and per level the heap index, the
    margin wa * xa + wb * xb - threshold (NaN where a used entry is invalid)
    and the direction. x is (events, 144), NaN where invalid."""
    x = widen(x)
    events = x.shape[0]
    trees = tables.trees
    rows = np.arange(events)[:, None]
    cols = np.arange(trees)[None, :]
    n = np.zeros((events, trees), dtype=np.int64)
    heaps, margins = [], []
    for level in range(6):
        h = (1 << level) - 1 + n
        wa, wb = tables.wa[cols, h], tables.wb[cols, h]
        xa, xb = x[rows, tables.fa[cols, h]], x[rows, tables.fb[cols, h]]
        term_a = np.where(wa != 0, wa * xa, 0.0)
        term_b = np.where(wb != 0, wb * xb, 0.0)
        margin = term_a + term_b - tables.threshold[cols, h]
        right = np.where(np.isnan(margin), tables.dflt[cols, h] == 1, margin >= -0.5)
        heaps.append(h)
        margins.append(margin)
        n = 2 * n + right.astype(np.int64)
    return n, heaps, margins


def leaves_of(tables, x):
    """Leaf indices only, in chunks to bound the memory of the walk."""
    out = np.zeros((x.shape[0], tables.trees), dtype=np.int64)
    for first in range(0, x.shape[0], CHUNK):
        out[first:first + CHUNK] = walk(tables, x[first:first + CHUNK])[0]
    return out


def scores_of(tables, leaves):
    values = tables.leaf[np.arange(tables.trees)[None, :], leaves]
    out = np.tile(tables.base, (leaves.shape[0], 1))
    for c in range(CLASSES):
        out[:, c] += values[:, tables.cls == c].sum(axis=1)
    if not tables.multiclass:
        out[:, 1:] = 0.0
    return out


def scores(tables, x):
    return scores_of(tables, leaves_of(tables, x))


def key_values(keys, valid):
    """Keys as floats with NaN where invalid, for the same walk."""
    return np.where(valid, keys.astype(np.float64), np.nan)


# =============================================================================
# ONNX graph of an axis-only ensemble
# =============================================================================

def axis_splits(tables):
    """Float split of every node of an axis-only ensemble on the physical
    features: key >= T is x >= split. T <= 0 passes every valid key, and T
    above 65535 none."""
    if not tables.axis_only():
        raise SystemExit("oblique_eval: the ONNX graph needs an axis-only ensemble")
    split = np.zeros(tables.fa.shape)
    key = np.clip(tables.threshold, 0, 65535)
    for f in range(features.INDICES):
        where = tables.fa == f
        split[where] = features.dequantize(f, key[where])
    return np.where(tables.threshold > 65535, np.inf, split)


def onnx_model(feature, split, dflt, leaf, cls, base):
    """TreeEnsemble (ai.onnx.ml opset 5) of every tree, plus the base scores."""
    import onnx
    from onnx import TensorProto, helper, numpy_helper

    trees = feature.shape[0]
    heap = np.arange(NODES)
    level = np.floor(np.log2(heap + 1)).astype(np.int64)
    position = heap - ((1 << level) - 1)
    last = level == 5
    child = (1 << (level + 1)) - 1 + 2 * position
    true_ids = np.where(last, 2 * position, child)
    false_ids = np.where(last, 2 * position + 1, child + 1)
    offsets = (np.arange(trees) * NODES)[:, None]
    leaf_offsets = (np.arange(trees) * LEAVES)[:, None]
    true_ids = np.where(last[None, :], leaf_offsets + true_ids, offsets + true_ids)
    false_ids = np.where(last[None, :], leaf_offsets + false_ids, offsets + false_ids)
    node = helper.make_node(
        "TreeEnsemble", ["features"], ["sums"], domain="ai.onnx.ml",
        n_targets=CLASSES, aggregate_function=1, post_transform=0,
        tree_roots=(np.arange(trees) * NODES).tolist(),
        nodes_featureids=feature.ravel().tolist(),
        nodes_modes=numpy_helper.from_array(np.ones(trees * NODES, dtype=np.uint8)),
        nodes_splits=numpy_helper.from_array(split.ravel().astype(np.float64)),
        nodes_truenodeids=true_ids.ravel().tolist(),
        nodes_trueleafs=np.tile(last, trees).astype(np.int64).tolist(),
        nodes_falsenodeids=false_ids.ravel().tolist(),
        nodes_falseleafs=np.tile(last, trees).astype(np.int64).tolist(),
        # BRANCH_LT takes the true branch to the left, so a left default tracks true
        nodes_missing_value_tracks_true=(1 - dflt).ravel().tolist(),
        leaf_targetids=np.repeat(cls, LEAVES).tolist(),
        leaf_weights=numpy_helper.from_array(leaf.ravel().astype(np.float64)))
    base_tensor = helper.make_tensor("base", TensorProto.DOUBLE, [CLASSES], list(base))
    add = helper.make_node("Add", ["sums", "base"], ["scores"])
    graph = helper.make_graph(
        [node, add], "gravina_ensemble",
        [helper.make_tensor_value_info("features", TensorProto.DOUBLE, [None, features.INDICES])],
        [helper.make_tensor_value_info("scores", TensorProto.DOUBLE, [None, CLASSES])],
        initializer=[base_tensor])
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 21),
                                                    helper.make_opsetid("ai.onnx.ml", 5)])
    onnx.checker.check_model(model)
    return model


def tables_model(tables):
    return onnx_model(tables.fa, axis_splits(tables), tables.dflt, tables.leaf, tables.cls, tables.base)


def session(model):
    import onnxruntime
    options = onnxruntime.SessionOptions()
    options.intra_op_num_threads = 1
    options.inter_op_num_threads = 1
    return onnxruntime.InferenceSession(model.SerializeToString(), options,
                                        providers=["CPUExecutionProvider"])


def check_float64():
    """The operator must keep double splits and leaves: a split and a leaf that
    differ from float32 values by 2^-40 must survive."""
    feature = np.zeros((1, NODES), dtype=np.int64)
    split = np.full((1, NODES), 1.0 + 2.0 ** -40)
    leaf = np.zeros((1, LEAVES))
    leaf[0, 0] = 2.0 ** -40
    run = session(onnx_model(feature, split, np.zeros((1, NODES), dtype=np.int64), leaf,
                             np.zeros(1, dtype=np.int64), [1.0, 0.0, 0.0, 0.0]))
    inputs = np.zeros((3, features.INDICES))
    inputs[:, 0] = [1.0 + 2.0 ** -41, 1.0 + 2.0 ** -40, np.nan]
    out = run.run(None, {"features": inputs})[0]
    if out.dtype != np.float64:
        raise SystemExit(f"oblique_eval: onnxruntime returned {out.dtype}, not float64")
    expected = np.array([1.0 + 2.0 ** -40, 1.0, 1.0 + 2.0 ** -40])
    if not np.array_equal(out[:, 0], expected):
        raise SystemExit(f"oblique_eval: the tree ensemble is not evaluated in float64: {out[:, 0]}")
    print("float64 check: TreeEnsemble opset 5 keeps a 2^-40 split and leaf, output float64")


def compare_onnx(tables, words, lane_good, pairwise=True, tracks=None):
    """onnxruntime on the physical features against the NumPy walk on the unit
    features of the same events. Returns the number of events whose scores
    differ."""
    params = tables.track_params
    x = widen(features.float_features(words, lane_good, pairwise, tracks, params))
    expected = session(tables_model(tables)).run(None, {"features": x})[0]
    if expected.dtype != np.float64:
        raise SystemExit(f"oblique_eval: onnxruntime returned {expected.dtype}")
    seen = scores(tables, features.unit_features(words, lane_good, pairwise, tracks, params))
    if not tables.multiclass:
        expected[:, 1:] = 0.0
    return int(np.count_nonzero(np.any(seen != expected, axis=1)))


# =============================================================================
# Check events
# =============================================================================

def random_events(rng, count, empty_share=0.02, bad_lane_share=0.1):
    """Object words drawn like the testbench's physics traffic: present
    objects by type, mostly soft pT with a hard tail, a few wrong types, some
    bad lanes and some events with no valid object."""
    present_rate = np.array([0.0, 0.75, 0.45, 0.4, 0.35, 0.9])
    slot_type = features.SLOT_TYPE
    present = rng.random((count, features.SLOTS)) < present_rate[slot_type][None, :]
    word_type = np.where(rng.random((count, features.SLOTS)) < 0.04,
                         rng.integers(0, 8, (count, features.SLOTS)), slot_type[None, :])
    pick = rng.integers(0, 100, (count, features.SLOTS))
    soft = np.minimum(65535, rng.exponential(np.where(slot_type == 5, 400.0, 150.0), (count, features.SLOTS)))
    pt = np.select([pick < 8, pick < 83, pick < 96],
                   [rng.integers(0, 16, pick.shape), soft.astype(np.int64), rng.integers(0, 4001, pick.shape)],
                   rng.integers(60000, 65536, pick.shape))
    eta = np.where(rng.random(pick.shape) < 0.05, rng.integers(-2048, 2048, pick.shape),
                   rng.integers(-1300, 1301, pick.shape))
    phi = rng.integers(0, 4096, pick.shape)
    quality = rng.integers(0, 1 << 20, pick.shape)
    words = ((present.astype(np.uint64) << np.uint64(63)) | (word_type.astype(np.uint64) << np.uint64(60))
             | (pt.astype(np.uint64) << np.uint64(44)) | ((eta & 0xFFF).astype(np.uint64) << np.uint64(32))
             | (phi.astype(np.uint64) << np.uint64(20)) | quality.astype(np.uint64))
    good = np.full(count, 0xFF, dtype=np.int64)
    bad = rng.random((count, 8)) < bad_lane_share / 8.0
    good &= ~(bad.astype(np.int64) << np.arange(8)[None, :]).sum(axis=1)
    good = np.where(rng.random(count) < empty_share, 0, good)
    return words, good


def check(recipes, seeds, events):
    """NumPy walk against onnxruntime on axis-only ensembles."""
    check_float64()
    rng = np.random.default_rng(4242)
    total = failed = 0
    for recipe in recipes:
        for seed in seeds:
            words, veto, accept, _ = gen_ensemble.generate(recipe, seed)
            tables = Tables(dict(words), veto, accept)
            if not tables.axis_only():
                raise SystemExit(f"oblique_eval: recipe {recipe} is not axis-only")
            for pairwise in (True, False):
                event_words, good = random_events(rng, events)
                tracks, track_good = track_eval.random_tracks(rng, events)
                good |= track_good & 0xF00
                differ = compare_onnx(tables, event_words, good, pairwise, tracks)
                total += events
                failed += differ
                print(f"{recipe} seed {seed} {'pairwise' if pairwise else 'no pairwise'}: "
                      f"{events - differ} of {events} events with equal scores")
    print(f"onnx check: {total - failed} of {total} events equal")
    return failed == 0


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--check", action="store_true",
                        help="compare the walk with onnxruntime on axis-only ensembles")
    parser.add_argument("--events", type=int, default=5000)
    parser.add_argument("--ensemble", help="ensemble file to evaluate")
    parser.add_argument("--objects", help="object words, 56 hex words a line, for --ensemble")
    args = parser.parse_args(argv)
    if args.check:
        recipes = [r for r, recipe in gen_ensemble.RECIPES.items() if recipe.get("nodes", "axis") == "axis"]
        ok = check(recipes, (1, 2), args.events)
        print("TEST PASSED" if ok else "TEST FAILED")
        return 0 if ok else 1
    if not args.ensemble or not args.objects:
        parser.error("give --check, or --ensemble and --objects")
    tables = Tables.load(args.ensemble)
    rows = []
    with open(args.objects, encoding="ascii") as source:
        for line in source:
            if line.strip() and not line.startswith("#"):
                rows.append([int(w, 16) for w in line.split()])
    words = np.array(rows, dtype=np.uint64)
    result = scores(tables, features.unit_features(words, np.full(len(rows), 0xFF)))
    for row in result:
        print(" ".join(f"{value:.17g}" for value in row))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
