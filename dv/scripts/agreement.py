#!/usr/bin/env python3
# =============================================================================
# agreement.py : fixed-point accepts against a float64 ensemble evaluation
# =============================================================================
"""Compare the accept bits of top-level runs with a float64 evaluation.

Each ensemble is run through the top-level testbench, which dumps the object
and track words of every event and the accept seen at the decision port. The
trees are evaluated in float64 by the NumPy walk of oblique_eval.py on the
unrounded features in key units, computed with NumPy from the same objects and
tracks (the track entries by track_eval.py, with the track parameters of the
ensemble file), and the
menu, prescales, veto and accept masks are applied in float. An axis-only
ensemble is also written as an ONNX graph with the ai.onnx.ml TreeEnsemble
operator (opset 5, double thresholds, leaves and output) and evaluated with
onnxruntime on the physical features, which must give the same scores as the
walk. Every event whose float accept differs from the port is printed with
the node nearest its threshold, as its margin wa * xa + wb * xb - threshold,
and the cut nearest its threshold.

Each ensemble is a part. With --run a part's counts go to a result file, and
--check applies the pass criteria to the results of every part. With neither,
every part runs in this process and the check follows. --build input12 selects
the parts of the 12-lane input, whose testbench dumps 96 object words an event.
"""

import argparse
import json
import math
import os
import subprocess
import sys
import time
from collections import namedtuple
from concurrent.futures import ThreadPoolExecutor

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import features  # noqa: E402
import gen_ensemble  # noqa: E402
import oblique_eval  # noqa: E402
import track_eval  # noqa: E402

TARGET = 0.998
LANES = 32
TREES = 8

# Ensembles of the agreement run: name, recipe, seed, share of the events.
# The trk_ recipes and the fitted ensemble read the track entries and take
# about two thirds of the events. Every run but the first two and trk_uniform
# has oblique nodes.
RUNS = [
    ("mix_uniform", "mix_uniform", 101, 0.5),
    ("pair_uniform", "pair_uniform", 106, 0.5),
    ("obl_uniform", "obl_uniform", 111, 0.5),
    ("obl_deep", "obl_deep", 112, 0.5),
    ("obl_pair", "obl_pair", 113, 0.5),
    ("obl_corner", "obl_corner", 114, 0.5),
    ("obl_shallow", "obl_shallow", 117, 0.25),
    ("hybrid_uniform", "hybrid_uniform", 115, 0.5),
    ("hybrid_pair", "hybrid_pair", 116, 0.5),
    ("trk_uniform", "trk_uniform", 121, 1.0),
    ("trk_oblique", "trk_oblique", 122, 1.5),
    ("trk_hybrid", "trk_hybrid", 123, 1.0),
    ("trk_deep", "trk_deep", 124, 1.0),
    ("trk_shallow", "trk_shallow", 125, 0.5),
    ("trk_pair", "trk_pair", 126, 1.0),
    ("boost", None, 108, 1.5),
]

# Parts of the 12-lane input, on its own testbench
RUNS_INPUT12 = [
    ("in12_uniform", "in12_uniform", 131, 0.5),
    ("in12_pair", "in12_pair", 132, 0.5),
    ("in12_oblique", "in12_oblique", 133, 0.4),
    ("in12_deep", "in12_deep", 134, 0.3),
    ("in12_track", "in12_track", 135, 0.3),
]

SCALES = {"quick": 550, "full": 10000}

# Per build: its parts, the object lanes of its dumps, the events that the full
# run must reach, and whether more than TRACK_SHARE of the events must fall on
# ensembles that read the track entries
Build = namedtuple("Build", "runs obj_lanes full_events track_share")
BUILDS = {
    "default": Build(RUNS, 8, 100000, True),
    "input12": Build(RUNS_INPUT12, 12, 20000, False),
}
TRACK_SHARE = 0.5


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
    obj_lanes = 8
    slots = features.SLOTS
    port, first, good, words, tracks = [], [], [], [], []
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
                obj_lanes = int(options.get("obj_lanes", "8"))
                if obj_lanes not in (8, 12):
                    raise SystemExit(f"agreement: {path}: build with {obj_lanes} object lanes")
                slots = features.SLOTS_DENSE if obj_lanes == 12 else features.SLOTS
            elif fields[0] == "event":
                if len(fields) != 6 + slots + track_eval.TRACKS:
                    raise SystemExit(f"agreement: {path}: event line without {slots} object and 28 track words")
                port.append(fields[3] == "1")
                good.append(int(fields[4], 16))
                first.append(fields[5] == "1")
                words.append([int(w, 16) for w in fields[6:6 + slots]])
                tracks.append([int(w, 16) for w in fields[6 + slots:]])
            elif fields[0] != "ensemble":
                raise SystemExit(f"agreement: {path}: cannot parse '{line.strip()}'")
    if pairwise is None:
        raise SystemExit(f"agreement: {path}: no build line")
    return dict(port=np.array(port, dtype=bool), run_first=np.array(first, dtype=bool), obj_lanes=obj_lanes,
                good=np.array(good, dtype=np.int64), words=np.array(words, dtype=np.uint64).reshape(-1, slots),
                tracks=np.array(tracks, dtype=np.uint64).reshape(-1, track_eval.TRACKS), pairwise=pairwise, multiclass=multiclass, tree_lanes=tree_lanes)


def run_harness(harness, out, name, ensemble, seed, events, objects):
    dump = os.path.join(out, name + ".dump")
    log = os.path.join(out, name + ".log")
    cmd = [harness, "+test=physics", f"+events={events}", f"+seed={seed}",
           f"+ensemble={ensemble}", f"+dump={dump}", "+verilator+rand+reset+2", "+preload=ram"]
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

def node_margin(tables, tree, h, values):
    """wa * xa + wb * xb - threshold of one node, NaN when a used entry is invalid."""
    wa, wb = tables.wa[tree, h], tables.wb[tree, h]
    term_a = wa * values[tables.fa[tree, h]] if wa else 0.0
    term_b = wb * values[tables.fb[tree, h]] if wb else 0.0
    return term_a + term_b - tables.threshold[tree, h]


def describe_node(tables, tree, h, level, xu, margin, key_margin, flipped):
    lane, slot = divmod(tree, TREES)
    fa, fb = tables.fa[tree, h], tables.fb[tree, h]
    return (f"{'flipped ' if flipped else ''}node lane {lane} tree {slot} level {level}: "
            f"{tables.wa[tree, h]} * entry {fa} ({features.KINDS[fa]}) {xu[fa]:.17g} + "
            f"{tables.wb[tree, h]} * entry {fb} ({features.KINDS[fb]}) {xu[fb]:.17g} - threshold "
            f"{tables.threshold[tree, h]} = margin {margin:.6g} (with the keys {key_margin:.6g})")


def nearest_margin(tables, x, xu, keys_u, scores, event):
    """The node visited on the float or the key path whose float sum is nearest
    its threshold, preferring a node whose direction differs between the float
    sum and the key sum, and the cut nearest its threshold."""
    best = None
    for values in (xu[event:event + 1], keys_u[event:event + 1]):
        _, heaps, _ = oblique_eval.walk(tables, values)
        for level, heap in enumerate(heaps):
            for tree, h in enumerate(heap[0]):
                margin = node_margin(tables, tree, h, xu[event])
                key_margin = node_margin(tables, tree, h, keys_u[event])
                if math.isnan(margin) or math.isnan(key_margin):
                    continue
                flipped = (margin >= -0.5) != (key_margin >= -0.5)
                rank = (not flipped, abs(margin + 0.5))
                if best is None or rank < best[0]:
                    best = (rank, describe_node(tables, tree, h, level, xu[event], margin, key_margin, flipped))
    node = best[1] if best is not None else "no node with valid entries"

    cut = None
    for j, (source, index, _, limit) in enumerate(tables.cuts):
        value = x[event, index] if source else scores[event, index]
        if math.isnan(value):
            continue
        distance = abs(value - limit)
        relative = distance / max(abs(value), abs(limit), 1e-300)
        if cut is None or relative < cut[0]:
            what = f"feature {index} ({features.KINDS[index]})" if source else f"score {index}"
            cut = (relative, f"cut {j} on {what} value {value:.17g} threshold {limit:.17g} "
                   f"distance {distance:.3g} (relative {relative:.3g})")
    return f"{node}; nearest {cut[1] if cut is not None else 'cut: none with a valid value'}"


def track_nodes(tables):
    """Counts of axis nodes and of other nodes with a used input on entries
    128 to 143."""
    track = lambda f: (f >= features.TRACK0) & (f < features.FEATURES)  # noqa: E731
    reads = (track(tables.fa) & (tables.wa != 0)) | (track(tables.fb) & (tables.wb != 0))
    axis = (tables.wa == 1) & (tables.wb == 0)
    return int(np.sum(reads & axis)), int(np.sum(reads & ~axis))


def compare(name, ensemble, dump_path, out, build="default"):
    dump = read_dump(dump_path)
    count = len(dump["port"])
    if count == 0:
        raise SystemExit(f"agreement: {name}: the dump holds no event")
    if dump["obj_lanes"] != BUILDS[build].obj_lanes:
        raise SystemExit(f"agreement: {name}: the dump has {dump['obj_lanes']} object lanes, "
                         f"the {build} build {BUILDS[build].obj_lanes}")
    tables = oblique_eval.Tables.load(ensemble, dump["tree_lanes"], dump["multiclass"])
    params = tables.track_params
    if params is None and tables.uses_tracks():
        raise SystemExit(f"agreement: {name}: the ensemble reads track entries but sets no track parameters")
    inputs = (dump["words"], dump["good"], dump["pairwise"], dump["tracks"], params)
    x = oblique_eval.widen(features.float_features(*inputs))
    xu = oblique_eval.widen(features.unit_features(*inputs))
    scores = oblique_eval.scores(tables, xu)

    # onnxruntime on the physical features, where the ensemble has axis nodes only
    if tables.axis_only():
        model = oblique_eval.tables_model(tables)
        with open(os.path.join(out, name + ".onnx"), "wb") as stream:
            stream.write(model.SerializeToString())
        reference = oblique_eval.session(model).run(None, {"features": x})[0]
        if reference.dtype != np.float64:
            raise SystemExit(f"agreement: {name}: onnxruntime returned {reference.dtype}")
        if not tables.multiclass:
            reference[:, 1:] = 0.0
        if not np.array_equal(reference, scores):
            raise SystemExit(f"agreement: {name}: onnxruntime scores differ from the NumPy walk")
        evaluator = "axis-only, onnxruntime scores equal to the NumPy walk"
    else:
        two, one, axis = tables.node_kinds()
        evaluator = f"{two} two-entry, {one} other one-entry and {axis} axis nodes, NumPy walk"

    _, raw = menu(tables, x, scores)
    accept = final(tables, raw, dump["run_first"])
    differ = np.flatnonzero(accept != dump["port"])
    keys, valid_keys = features.key_features(*inputs)
    keys_u = oblique_eval.widen(oblique_eval.key_values(keys, valid_keys))
    for event in differ:
        print(f"  {name} event {event}: port accept {int(dump['port'][event])} float accept "
              f"{int(accept[event])}; nearest {nearest_margin(tables, x, xu, keys_u, scores, event)}")
    agree = count - len(differ)
    tracks = ""
    axis_track, other_track = track_nodes(tables)
    if tables.uses_tracks():
        vertices = int(np.count_nonzero(~np.isnan(x[:, features.TRACK0])))
        tracks = (f", track entries read by {axis_track} axis and {other_track} other nodes, "
                  f"a vertex in {vertices} events")
    print(f"{name}: {agree} of {count} events agree ({100.0 * agree / count:.3f}%), "
          f"port accepts {int(dump['port'].sum())}, float accepts {int(accept.sum())} ({evaluator}{tracks})")
    return agree, count, tables.uses_tracks(), axis_track, other_track


# =============================================================================
# Parts and their results
# =============================================================================

def find_run(name):
    return next(run for build in BUILDS.values() for run in build.runs if run[0] == name)


def part_plan(name, scale, out):
    """Ensemble file, seed, event count and object file of one part."""
    _, recipe, seed, share = find_run(name)
    events = int(SCALES[scale] * share)
    objects = os.path.join(out, name + "_events.txt") if recipe is None else None
    return os.path.join(out, name + ".txt"), seed, events, objects


def write_ensemble(name, scale, out):
    import boost
    _, recipe, _, _ = find_run(name)
    ensemble, seed, events, objects = part_plan(name, scale, out)
    if recipe is None:
        boost.build(ensemble, objects, seed, events)
    else:
        gen_ensemble.write(ensemble, recipe, seed)


def result_path(out, name):
    return os.path.join(out, name + ".result")


def finish_part(name, scale, out, dump, build="default"):
    """Compare one part's dump and write its result file. False when the dump
    does not hold the events that the part ran."""
    ensemble, _, events, _ = part_plan(name, scale, out)
    agree, count, reads_tracks, axis_track, other_track = compare(name, ensemble, dump, out, build)
    if count != events:
        print(f"agreement: {name}: {count} events dumped, {events} run")
        return False
    result = dict(part=name, scale=scale, events=events, agree=agree, count=count,
                  reads_tracks=reads_tracks, axis_track=axis_track, other_track=other_track)
    with open(result_path(out, name), "w", encoding="ascii") as stream:
        json.dump(result, stream)
        stream.write("\n")
    return True


def read_result(name, scale, out):
    """One part's result, or None with the reason printed."""
    path = result_path(out, name)
    try:
        with open(path, encoding="ascii") as stream:
            result = json.load(stream)
    except FileNotFoundError:
        print(f"agreement: {name}: no result file {path}")
        return None
    except (OSError, ValueError) as error:
        print(f"agreement: {name}: cannot read {path}: {error}")
        return None
    _, _, events, _ = part_plan(name, scale, out)
    fields = ("agree", "count", "axis_track", "other_track")
    if not isinstance(result, dict) or any(not isinstance(result.get(f), int) for f in fields) \
            or not isinstance(result.get("reads_tracks"), bool):
        print(f"agreement: {name}: cannot parse {path}")
        return None
    if result.get("part") != name or result.get("scale") != scale or result.get("events") != events:
        print(f"agreement: {name}: {path} is not a result of the {scale} run")
        return None
    if result["count"] != events or not 0 <= result["agree"] <= result["count"]:
        print(f"agreement: {name}: {result['count']} events with {result['agree']} agreeing "
              f"in {path}, {events} run")
        return None
    return result


def check(scale, out, build="default"):
    """Pass criteria over the results of every part of one build."""
    plan = BUILDS[build]
    results = [read_result(name, scale, out) for name, _, _, _ in plan.runs]
    if any(result is None for result in results):
        return False

    total_agree = total = track_events = axis_events = other_events = 0
    for result in results:
        count = result["count"]
        total_agree += result["agree"]
        total += count
        if result["reads_tracks"]:
            track_events += count
            axis_events += count if result["axis_track"] else 0
            other_events += count if result["other_track"] else 0
    figure = total_agree / total
    print(f"agreement: {total_agree} of {total} events ({100.0 * figure:.3f}%), "
          f"target {100.0 * TARGET:.1f}%")
    print(f"agreement: {track_events} events on ensembles that read the track entries "
          f"({100.0 * track_events / total:.1f}%), {axis_events} with axis nodes and "
          f"{other_events} with two-entry or weighted nodes on them")

    # Shape of the run
    passed = figure >= TARGET
    if scale == "full" and total < plan.full_events:
        print(f"agreement: {total} events, fewer than the {plan.full_events} of the full run")
        passed = False
    if plan.track_share and (track_events <= TRACK_SHARE * total or not axis_events or not other_events):
        print("agreement: too few events on ensembles whose axis and other nodes read the track entries")
        passed = False
    return passed


def verdict(passed):
    print("TEST PASSED" if passed else "TEST FAILED")
    return 0 if passed else 1


# =============================================================================
# Main
# =============================================================================

def main(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    mode = parser.add_mutually_exclusive_group()
    mode.add_argument("--list", action="store_true", help="print the part names, one per ensemble")
    mode.add_argument("--run", metavar="PART", help="run the events of one part and write its result file")
    mode.add_argument("--check", action="store_true",
                      help="apply the pass criteria to the result files of every part")
    parser.add_argument("--harness", help="top-level testbench executable")
    parser.add_argument("--scale", choices=sorted(SCALES), default="quick")
    parser.add_argument("--build", choices=sorted(BUILDS), default="default",
                        help="top-level build whose parts are listed, run and checked")
    parser.add_argument("--out", default="build/agreement")
    parser.add_argument("--jobs", type=int, default=2,
                        help="testbenches at once when every part runs in this process")
    args = parser.parse_args(argv)
    runs = BUILDS[args.build].runs
    if args.run and args.run not in [run[0] for run in runs]:
        parser.error(f"--run {args.run} is not a part of the {args.build} build")

    if args.list:
        for name, _, _, _ in runs:
            print(name)
        return 0
    if args.check:
        return verdict(check(args.scale, args.out, args.build))

    if not args.harness or not os.access(args.harness, os.X_OK):
        print(f"agreement: no testbench executable {args.harness}")
        return verdict(False)
    os.makedirs(args.out, exist_ok=True)
    oblique_eval.check_float64()
    names = [args.run] if args.run else [run[0] for run in runs]
    for name in names:
        if os.path.exists(result_path(args.out, name)):
            os.remove(result_path(args.out, name))
        write_ensemble(name, args.scale, args.out)

    def harness_run(name):
        ensemble, seed, events, objects = part_plan(name, args.scale, args.out)
        return run_harness(args.harness, args.out, name, ensemble, seed, events, objects)

    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        dumps = list(pool.map(harness_run, names))
    print(f"top-level runs: {len(names)} in {time.monotonic() - start:.0f} s")

    passed = all([finish_part(name, args.scale, args.out, dump, args.build) for name, dump in zip(names, dumps)])
    if passed and not args.run:
        passed = check(args.scale, args.out, args.build)
    return verdict(passed)


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
