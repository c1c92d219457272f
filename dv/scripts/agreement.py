#!/usr/bin/env python3
# =============================================================================
# agreement.py : fixed-point accepts against a float64 ensemble evaluation
# =============================================================================
"""Compare the accept bits of top-level runs with a float64 evaluation.

Each ensemble is run through the top-level testbench, which dumps the object
words of every event and the accept seen at the decision port. The ensemble is
written as an ONNX graph with the ai.onnx.ml TreeEnsemble operator (opset 5,
double thresholds, leaves and output), evaluated with onnxruntime on float64
features computed with NumPy from the same objects, and the menu, prescales,
veto and accept masks are applied in float. Every event whose float accept
differs from the port is printed with its nearest threshold margin.
"""

import argparse
import math
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import features  # noqa: E402
import gen_ensemble  # noqa: E402

TARGET = 0.998
LANES = 32
TREES = 8
NODES = 63
LEAVES = 64
CLASSES = 4

# Ensembles of the agreement run: name, recipe, seed, share of the events
RUNS = [
    ("mix_uniform", "mix_uniform", 101, 1.0),
    ("mix_skewed", "mix_skewed", 102, 1.0),
    ("mix_class0", "mix_class0", 109, 1.0),
    ("deep_uniform", "deep_uniform", 104, 1.0),
    ("shallow_skewed", "shallow_skewed", 105, 1.0),
    ("pair_uniform", "pair_uniform", 106, 1.0),
    ("pair_deep", "pair_deep", 107, 1.0),
    ("boost", None, 108, 1.5),
]

SCALES = {"quick": 600, "full": 13000}


# =============================================================================
# Ensemble tables
# =============================================================================

class Tables:
    """Fields of one ensemble file, as the block reads them."""

    def __init__(self, path, tree_lanes=LANES, multiclass=True):
        words = {}
        self.veto = self.accept = 0
        with open(path, encoding="ascii") as source:
            for line in source:
                fields = line.split()
                if not fields or fields[0].startswith("#"):
                    continue
                if len(fields) != 2:
                    raise SystemExit(f"agreement: {path}: cannot parse '{line.strip()}'")
                if fields[0] == "veto_mask":
                    self.veto = int(fields[1], 0)
                elif fields[0] == "accept_mask":
                    self.accept = int(fields[1], 0)
                else:
                    words[int(fields[0], 0)] = int(fields[1], 0)
        if not words:
            raise SystemExit(f"agreement: {path}: no table words")
        word = lambda w: words.get(w, 0)  # noqa: E731

        trees = tree_lanes * TREES
        self.dflt = np.zeros((trees, NODES), dtype=np.int64)
        self.feature = np.zeros((trees, NODES), dtype=np.int64)
        self.threshold = np.zeros((trees, NODES), dtype=np.int64)
        self.leaf = np.zeros((trees, LEAVES), dtype=np.int64)
        self.cls = np.zeros(trees, dtype=np.int64)
        for lane in range(tree_lanes):
            block = lane * gen_ensemble.LANE_WORDS
            class_word = word(block + gen_ensemble.CLASS_WORD) if multiclass else 0
            for t in range(TREES):
                g = lane * TREES + t
                for h in range(NODES):
                    value = word(block + 64 * t + h)
                    self.dflt[g, h] = (value >> 23) & 1
                    self.feature[g, h] = (value >> 16) & 0x7F
                    self.threshold[g, h] = value & 0xFFFF
                for row in range(32):
                    value = word(block + gen_ensemble.LEAF_ROW0 + 32 * t + row)
                    for half in range(2):
                        leaf = (value >> (16 * half)) & 0xFFFF
                        self.leaf[g, 2 * row + half] = leaf - 0x10000 if leaf & 0x8000 else leaf
                self.cls[g] = (class_word >> (2 * t)) & 3
        self.split = np.zeros((trees, NODES))
        for f in range(features.FEATURES):
            where = self.feature == f
            self.split[where] = features.dequantize(f, self.threshold[where])

        self.base = np.zeros(CLASSES)
        for c in range(CLASSES if multiclass else 1):
            self.base[c] = signed(word(gen_ensemble.BASE_SCORE0 + c) & 0xFFFFFF, 24)
        self.multiclass = multiclass
        self.cuts = []
        for j in range(gen_ensemble.CUTS):
            threshold = word(gen_ensemble.CUT0 + 2 * j) & 0xFFFFFF
            config = word(gen_ensemble.CUT0 + 2 * j + 1)
            index, source, op_less = config & 0x7F, (config >> 7) & 1, (config >> 8) & 1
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


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) & 1 else value


# =============================================================================
# ONNX graph and float64 evaluation
# =============================================================================

def onnx_model(tables):
    """TreeEnsemble (ai.onnx.ml opset 5) of every tree, plus the base scores."""
    from onnx import TensorProto, helper, numpy_helper

    trees = tables.feature.shape[0]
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
        nodes_featureids=tables.feature.ravel().tolist(),
        nodes_modes=numpy_helper.from_array(np.ones(trees * NODES, dtype=np.uint8)),
        nodes_splits=numpy_helper.from_array(tables.split.ravel().astype(np.float64)),
        nodes_truenodeids=true_ids.ravel().tolist(),
        nodes_trueleafs=np.tile(last, trees).astype(np.int64).tolist(),
        nodes_falsenodeids=false_ids.ravel().tolist(),
        nodes_falseleafs=np.tile(last, trees).astype(np.int64).tolist(),
        # BRANCH_LT takes the true branch to the left, so a left default tracks true
        nodes_missing_value_tracks_true=(1 - tables.dflt).ravel().tolist(),
        leaf_targetids=np.repeat(tables.cls, LEAVES).tolist(),
        leaf_weights=numpy_helper.from_array(tables.leaf.ravel().astype(np.float64)))
    base = helper.make_tensor("base", TensorProto.DOUBLE, [CLASSES], tables.base.tolist())
    add = helper.make_node("Add", ["sums", "base"], ["scores"])
    graph = helper.make_graph(
        [node, add], "gravina_ensemble",
        [helper.make_tensor_value_info("features", TensorProto.DOUBLE, [None, features.FEATURES])],
        [helper.make_tensor_value_info("scores", TensorProto.DOUBLE, [None, CLASSES])],
        initializer=[base])
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 21),
                                                    helper.make_opsetid("ai.onnx.ml", 5)])
    import onnx
    onnx.checker.check_model(model)
    return model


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
    tables = Tables.__new__(Tables)
    tables.feature = np.zeros((1, NODES), dtype=np.int64)
    tables.dflt = np.zeros((1, NODES), dtype=np.int64)
    tables.split = np.full((1, NODES), 1.0 + 2.0 ** -40)
    tables.leaf = np.zeros((1, LEAVES))
    tables.leaf[0, 0] = 2.0 ** -40
    tables.cls = np.zeros(1, dtype=np.int64)
    tables.base = np.array([1.0, 0.0, 0.0, 0.0])
    run = session(onnx_model(tables))
    inputs = np.zeros((3, features.FEATURES))
    inputs[:, 0] = [1.0 + 2.0 ** -41, 1.0 + 2.0 ** -40, np.nan]
    out = run.run(None, {"features": inputs})[0]
    if out.dtype != np.float64:
        raise SystemExit(f"agreement: onnxruntime returned {out.dtype}, not float64")
    expected = np.array([1.0 + 2.0 ** -40, 1.0, 1.0 + 2.0 ** -40])
    if not np.array_equal(out[:, 0], expected):
        raise SystemExit(f"agreement: the tree ensemble is not evaluated in float64: {out[:, 0]}")
    print("float64 check: TreeEnsemble opset 5 keeps a 2^-40 split and leaf, output float64")


def traverse(tables, values, valid, splits):
    """Leaf index of every tree for every event, and the nodes visited."""
    events = values.shape[0]
    trees = tables.feature.shape[0]
    rows = np.arange(events)[:, None]
    cols = np.arange(trees)[None, :]
    n = np.zeros((events, trees), dtype=np.int64)
    path = []
    for level in range(6):
        h = (1 << level) - 1 + n
        f = tables.feature[cols, h]
        x = values[rows, f]
        ok = valid[rows, f]
        right = np.where(ok, ~(x < splits[cols, h]), tables.dflt[cols, h] == 1)
        path.append(h)
        n = 2 * n + right.astype(np.int64)
    return n, path


def scores_of(tables, leaves):
    trees = tables.feature.shape[0]
    values = tables.leaf[np.arange(trees)[None, :], leaves]
    out = np.tile(tables.base, (leaves.shape[0], 1))
    for c in range(CLASSES):
        out[:, c] += values[:, tables.cls == c].sum(axis=1)
    if not tables.multiclass:
        out[:, 1:] = 0.0
    return out


# =============================================================================
# Menu and final decision in float
# =============================================================================

def menu(tables, x, scores):
    events = x.shape[0]
    cuts = np.zeros((events, len(tables.cuts)), dtype=bool)
    for j, (source, index, op_less, limit) in enumerate(tables.cuts):
        value = x[:, index] if source else scores[:, index]
        with np.errstate(invalid="ignore"):
            passed = value < limit if op_less else value >= limit
        cuts[:, j] = passed & ~np.isnan(value)
    raw = np.zeros((events, len(tables.masks)), dtype=bool)
    for i, (mask, mode_or) in enumerate(tables.masks):
        members = [j for j in range(len(tables.cuts)) if mask >> j & 1]
        if not members:
            continue
        chosen = cuts[:, members]
        raw[:, i] = chosen.any(axis=1) if mode_or else chosen.all(axis=1)
    return cuts, raw


def final(tables, raw, run_first):
    events = raw.shape[0]
    vetoed = np.zeros(events, dtype=bool)
    for i in range(raw.shape[1]):
        if tables.veto >> i & 1:
            vetoed |= raw[:, i]
    accept_bits = [i for i in range(raw.shape[1]) if tables.accept >> i & 1]
    counters = {i: 0 for i in accept_bits}
    accept = np.zeros(events, dtype=bool)
    for e in range(events):
        if run_first[e]:
            for i in counters:
                counters[i] = 0
        passed = False
        for i in accept_bits:
            if not raw[e, i] or tables.prescale[i] == 0:
                continue
            if counters[i] + 1 >= tables.prescale[i]:
                counters[i] = 0
                passed = True
            else:
                counters[i] += 1
        accept[e] = passed and not vetoed[e]
    return accept


# =============================================================================
# Harness runs and dumps
# =============================================================================

def read_dump(path):
    pairwise = multiclass = None
    tree_lanes = LANES
    port, first, good, words = [], [], [], []
    with open(path, encoding="ascii") as source:
        for line in source:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if fields[0] == "build":
                options = dict(zip(fields[1::2], fields[2::2]))
                tree_lanes = int(options["tree_lanes"])
                pairwise = options["pairwise"] == "1"
                multiclass = options["multiclass"] == "1"
            elif fields[0] == "event":
                if len(fields) != 6 + features.SLOTS:
                    raise SystemExit(f"agreement: {path}: short event line")
                port.append(fields[3] == "1")
                good.append(int(fields[4], 16))
                first.append(fields[5] == "1")
                words.append([int(w, 16) for w in fields[6:]])
            elif fields[0] != "ensemble":
                raise SystemExit(f"agreement: {path}: cannot parse '{line.strip()}'")
    if pairwise is None:
        raise SystemExit(f"agreement: {path}: no build line")
    return dict(port=np.array(port, dtype=bool), run_first=np.array(first, dtype=bool),
                good=np.array(good, dtype=np.int64), words=np.array(words, dtype=np.uint64),
                pairwise=pairwise, multiclass=multiclass, tree_lanes=tree_lanes)


def run_harness(harness, out, name, ensemble, seed, events, objects):
    dump = os.path.join(out, name + ".dump")
    log = os.path.join(out, name + ".log")
    cmd = [harness, "+test=physics", f"+events={events}", f"+seed={seed}",
           f"+ensemble={ensemble}", f"+dump={dump}", "+verilator+rand+reset+2"]
    if objects:
        cmd.append(f"+objects={objects}")
    if os.path.exists(dump):
        os.remove(dump)
    with open(log, "w") as stream:
        code = subprocess.call(cmd, stdout=stream, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    with open(log, errors="replace") as stream:
        lines = [line.strip() for line in stream if line.strip()]
    if code != 0 or not any(line == "TEST PASSED" for line in lines):
        raise SystemExit(f"agreement: top-level run {name} failed, see {log}")
    if not os.path.exists(dump):
        raise SystemExit(f"agreement: top-level run {name} wrote no dump")
    return dump


# =============================================================================
# Comparison
# =============================================================================

def nearest_margin(tables, x, keys, valid_keys, scores, event):
    """Smallest distance between a feature and a node threshold on the float or
    the key path, or between a feature or score and a cut threshold."""
    one_x = x[event:event + 1]
    valid_x = ~np.isnan(one_x)
    _, float_path = traverse(tables, np.nan_to_num(one_x), valid_x, tables.split)
    _, key_path = traverse(tables, keys[event:event + 1], valid_keys[event:event + 1], tables.threshold)
    best = None
    for path in (float_path, key_path):
        for level, heaps in enumerate(path):
            for tree, h in enumerate(heaps[0]):
                f = tables.feature[tree, h]
                if not valid_x[0, f]:
                    continue
                value, limit = one_x[0, f], tables.split[tree, h]
                distance = abs(value - limit)
                relative = distance / max(abs(value), abs(limit), 1e-300)
                if best is None or relative < best[0]:
                    lane, slot = divmod(tree, TREES)
                    best = (relative, f"node lane {lane} tree {slot} level {level} feature {f} "
                            f"({features.KINDS[f]}) value {value:.17g} threshold {limit:.17g} "
                            f"distance {distance:.3g}")
    for j, (source, index, _, limit) in enumerate(tables.cuts):
        value = one_x[0, index] if source else scores[event, index]
        if math.isnan(value):
            continue
        distance = abs(value - limit)
        relative = distance / max(abs(value), abs(limit), 1e-300)
        if best is None or relative < best[0]:
            what = f"feature {index} ({features.KINDS[index]})" if source else f"score {index}"
            best = (relative, f"cut {j} on {what} value {value:.17g} threshold {limit:.17g} "
                    f"distance {distance:.3g}")
    if best is None:
        return "no valid feature or cut"
    return f"{best[1]} (relative {best[0]:.3g})"


def compare(name, ensemble, dump_path, out):
    dump = read_dump(dump_path)
    count = len(dump["port"])
    if count == 0:
        raise SystemExit(f"agreement: {name}: the dump holds no event")
    tables = Tables(ensemble, dump["tree_lanes"], dump["multiclass"])
    model = onnx_model(tables)
    with open(os.path.join(out, name + ".onnx"), "wb") as stream:
        stream.write(model.SerializeToString())
    x = features.float_features(dump["words"], dump["good"], dump["pairwise"])
    scores = session(model).run(None, {"features": x})[0]
    if scores.dtype != np.float64:
        raise SystemExit(f"agreement: {name}: onnxruntime returned {scores.dtype}")

    # The graph against a NumPy walk of the same float tables
    sample = slice(0, min(count, 256))
    leaves, _ = traverse(tables, np.nan_to_num(x[sample]), ~np.isnan(x[sample]), tables.split)
    if not np.array_equal(scores_of(tables, leaves), scores[sample]):
        raise SystemExit(f"agreement: {name}: onnxruntime scores differ from the NumPy tree walk")

    _, raw = menu(tables, x, scores)
    accept = final(tables, raw, dump["run_first"])
    differ = np.flatnonzero(accept != dump["port"])
    keys, valid_keys = features.key_features(dump["words"], dump["good"], dump["pairwise"])
    for event in differ:
        print(f"  {name} event {event}: port accept {int(dump['port'][event])} float accept "
              f"{int(accept[event])}; nearest margin: "
              f"{nearest_margin(tables, x, keys, valid_keys, scores, event)}")
    agree = count - len(differ)
    print(f"{name}: {agree} of {count} events agree ({100.0 * agree / count:.3f}%), "
          f"port accepts {int(dump['port'].sum())}, float accepts {int(accept.sum())}")
    return agree, count


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--harness", required=True, help="top-level testbench executable")
    parser.add_argument("--scale", choices=sorted(SCALES), default="quick")
    parser.add_argument("--out", default="build/agreement")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args(argv)

    if not os.access(args.harness, os.X_OK):
        print(f"agreement: no testbench executable {args.harness}")
        print("TEST FAILED")
        return 1
    os.makedirs(args.out, exist_ok=True)
    check_float64()

    import boost
    base_events = SCALES[args.scale]
    plan = []
    for name, recipe, seed, share in RUNS:
        events = int(base_events * share)
        objects = None
        ensemble = os.path.join(args.out, name + ".txt")
        if recipe is None:
            objects = os.path.join(args.out, name + "_events.txt")
            boost.build(ensemble, objects, seed, events)
        else:
            gen_ensemble.write(ensemble, recipe, seed)
        plan.append((name, ensemble, seed, events, objects))

    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        dumps = list(pool.map(lambda p: run_harness(args.harness, args.out, p[0], p[1], p[2], p[3], p[4]),
                              plan))
    print(f"top-level runs: {len(plan)} in {time.monotonic() - start:.0f} s")

    total_agree = total = 0
    for (name, ensemble, _, events, _), dump in zip(plan, dumps):
        agree, count = compare(name, ensemble, dump, args.out)
        if count != events:
            print(f"agreement: {name}: {count} events dumped, {events} run")
            print("TEST FAILED")
            return 1
        total_agree += agree
        total += count
    figure = total_agree / total
    print(f"agreement: {total_agree} of {total} events ({100.0 * figure:.3f}%), "
          f"target {100.0 * TARGET:.1f}%")
    if figure < TARGET:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
