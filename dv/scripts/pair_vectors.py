#!/usr/bin/env python3
# =============================================================================
# pair_vectors.py : pairwise unit stimulus with expected entries
# =============================================================================
"""Write leading-object events and their expected pairwise entries.

Each line is one event in hexadecimal tokens: ten objects as valid, pt, eta,
phi, quality, then the 24 pairs as valid, deta key, dphi key, mass key. The
directed events come first, then random events up to the requested number of
pairs.
"""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import mass_ref  # noqa: E402

LEAD_OBJS = 10

# Pair table of the interface specification, section 7.4
PAIRS = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3), (4, 5), (6, 7), (8, 9),
         (0, 4), (0, 5), (1, 4), (1, 5), (0, 6), (0, 7), (1, 6), (1, 7), (0, 8),
         (1, 8), (4, 6), (4, 7), (5, 6), (4, 8), (6, 8)]


def eta_field(eta):
    return eta & 0xFFF


def obj(valid, pt, eta, phi, qual=0):
    return (valid, pt, eta_field(eta), phi & 0xFFF, qual)


def directed_pairs():
    """(a, b) object pairs that the test must cover."""
    cases = []
    # Delta-phi across the wrap, in both orders, and half a turn apart
    for phi_a, phi_b in ((4095, 0), (0, 4095), (0, 2048), (2048, 0), (1000, 3048),
                         (4095, 2047), (2047, 4095), (4095, 1), (1, 4095)):
        cases.append((obj(1, 300, 10, phi_a), obj(1, 400, -10, phi_b)))
    # Delta-eta at both extremes
    for eta_a, eta_b in ((-2048, 2047), (2047, -2048), (-2048, -2048), (2047, 2047),
                         (-2048, 0), (0, 2047)):
        cases.append((obj(1, 1000, eta_a, 7), obj(1, 2000, eta_b, 9)))
    # Zero pT on either side and on both
    for pt_a, pt_b in ((0, 500), (500, 0), (0, 0)):
        cases.append((obj(1, pt_a, 100, 200), obj(1, pt_b, -100, 900)))
    # Smallest pT above 8 at the smallest angles
    cases.append((obj(1, 9, 0, 0), obj(1, 9, 0, 1)))
    cases.append((obj(1, 9, 0, 4095), obj(1, 9, 0, 0)))
    cases.append((obj(1, 9, 1, 5), obj(1, 9, 0, 5)))
    cases.append((obj(1, 1, 0, 0), obj(1, 1, 0, 1)))
    # Largest mass squared
    cases.append((obj(1, 65535, -2048, 0), obj(1, 65535, 2047, 2048)))
    cases.append((obj(1, 65535, 2047, 3000), obj(1, 65535, -2048, 952)))
    # Collinear pairs
    for pt in (1, 9, 65535):
        cases.append((obj(1, pt, 55, 1234), obj(1, 65535, 55, 1234)))
    # One or both objects invalid
    cases.append((obj(0, 100, 5, 6), obj(1, 200, 7, 8)))
    cases.append((obj(1, 100, 5, 6), obj(0, 200, 7, 8)))
    cases.append((obj(0, 100, 5, 6), obj(0, 200, 7, 8)))
    return cases


def directed_events(rng):
    """Each case placed on every pair: objects alternate between a and b, or
    b and a, over the leading list."""
    events = []
    for a, b in directed_pairs():
        for first, second in ((a, b), (b, a)):
            objects = []
            for o in range(LEAD_OBJS):
                valid, pt, eta, phi, _ = first if rng.random() < 0.5 else second
                objects.append((valid, pt, eta, phi, rng.getrandbits(20)))
            objects[0] = first[:4] + (rng.getrandbits(20),)
            objects[1] = second[:4] + (rng.getrandbits(20),)
            events.append(objects)
    return events


def random_pt(rng):
    pick = rng.random()
    if pick < 0.1:
        return rng.randrange(0, 17)
    if pick < 0.5:
        return rng.getrandbits(rng.randrange(1, 17))
    return rng.randrange(0, 65536)


def random_event(rng):
    objects = []
    for _ in range(LEAD_OBJS):
        valid = 1 if rng.random() < 0.9 else 0
        objects.append((valid, random_pt(rng), rng.getrandbits(12), rng.getrandbits(12),
                        rng.getrandbits(20)))
    # Now and then a shared angle, for collinear and one-sided pairs
    if rng.random() < 0.05:
        o, p = rng.sample(range(LEAD_OBJS), 2)
        objects[p] = objects[p][:2] + objects[o][2:4] + objects[p][4:]
    return objects


def event_line(objects):
    tokens = []
    for valid, pt, eta, phi, qual in objects:
        tokens += [f"{valid:x}", f"{pt:x}", f"{eta:x}", f"{phi:x}", f"{qual:x}"]
    for a, b in PAIRS:
        valid, deta, dphi, code = mass_ref.pair_entries(objects[a][:4], objects[b][:4])
        tokens += [f"{valid:x}", f"{deta:x}", f"{dphi:x}", f"{code:x}"]
    return " ".join(tokens)


def main():
    parser = argparse.ArgumentParser(description="Write pairwise unit stimulus.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--pairs", type=int, required=True, help="random pairs after the directed ones")
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()

    rng = random.Random(opts.seed)
    events = directed_events(rng)
    events += [random_event(rng) for _ in range(-(-opts.pairs // len(PAIRS)))]
    os.makedirs(os.path.dirname(os.path.abspath(opts.out)), exist_ok=True)
    with open(opts.out, "w", encoding="ascii") as out:
        out.write(f"{len(events)}\n")
        for objects in events:
            out.write(event_line(objects) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
