#!/usr/bin/env python3
# =============================================================================
# mass_accuracy.py : mass-squared codes of the block against float64
# =============================================================================
"""Compare the mass-squared codes dumped by the pairwise testbench with m2
computed in NumPy float64 from the stimulus.

The dump has one line per valid pair seen at the block's output: event number,
pair number and code, in hexadecimal. Every valid pair of the stimulus must be
in the dump, in order, and the extreme pairs must be among them. The check
fails when the worst relative error over pairs with both pT above 8 LSB exceeds
2^-7.
"""

import argparse
import math
import sys

import numpy as np

LIMIT = 2.0 ** -7
PT_MIN = 8
OBJ_TOKENS = 5
PAIR_TOKENS = 4
LEAD_OBJS = 10

# Pair table of the interface specification, section 7.4
PAIRS = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3), (4, 5), (6, 7), (8, 9),
         (0, 4), (0, 5), (1, 4), (1, 5), (0, 6), (0, 7), (1, 6), (1, 7), (0, 8),
         (1, 8), (4, 6), (4, 7), (5, 6), (4, 8), (6, 8)]


def fail(message):
    print(f"mass_accuracy: FAIL: {message}")
    sys.exit(1)


def read_stimulus(path):
    """Arrays of (event, pair, pt_a, pt_b, eta_a, eta_b, phi_a, phi_b) for valid pairs."""
    rows = []
    with open(path, encoding="ascii") as vectors:
        count = int(vectors.readline())
        for event in range(count):
            tokens = [int(tok, 16) for tok in vectors.readline().split()]
            if len(tokens) != LEAD_OBJS * OBJ_TOKENS + len(PAIRS) * PAIR_TOKENS:
                fail(f"{path}: event {event} has {len(tokens)} tokens")
            objects = [tokens[OBJ_TOKENS * o:OBJ_TOKENS * o + 4] for o in range(LEAD_OBJS)]
            for p, (a, b) in enumerate(PAIRS):
                if objects[a][0] and objects[b][0]:
                    rows.append((event, p, objects[a][1], objects[b][1], objects[a][2],
                                 objects[b][2], objects[a][3], objects[b][3]))
    return np.array(rows, dtype=np.int64).reshape(-1, 8)


def read_dump(path):
    rows = []
    with open(path, encoding="ascii") as dump:
        for number, line in enumerate(dump, 1):
            tokens = line.split()
            if len(tokens) != 3:
                fail(f"{path}:{number}: cannot parse '{line.strip()}'")
            rows.append([int(tok, 16) for tok in tokens])
    return np.array(rows, dtype=np.int64).reshape(-1, 3)


def code_values(codes):
    exponent = codes >> 9
    mant = codes & 511
    values = (512.0 + mant) / 512.0 * np.exp2(exponent.astype(np.float64) - 64.0)
    return np.where(exponent == 0, 0.0, values)


def main():
    parser = argparse.ArgumentParser(description="Check mass-squared codes against float64.")
    parser.add_argument("--vectors", required=True, help="stimulus written by pair_vectors.py")
    parser.add_argument("--dump", required=True, help="codes dumped by the testbench")
    parser.add_argument("--min-pairs", type=int, default=1,
                        help="fewest pairs with both pT above 8 LSB that must be compared")
    opts = parser.parse_args()

    stim = read_stimulus(opts.vectors)
    dump = read_dump(opts.dump)
    if len(dump) != len(stim):
        fail(f"{len(stim)} valid pairs in the stimulus, {len(dump)} in the dump")
    if not np.array_equal(dump[:, :2], stim[:, :2]):
        first = int(np.argmax(np.any(dump[:, :2] != stim[:, :2], axis=1)))
        fail(f"dump line {first + 1} is event {dump[first, 0]} pair {dump[first, 1]}, "
             f"expected event {stim[first, 0]} pair {stim[first, 1]}")

    pt_a, pt_b = stim[:, 2].astype(np.float64), stim[:, 3].astype(np.float64)
    eta_a = np.where(stim[:, 4] >= 2048, stim[:, 4] - 4096, stim[:, 4])
    eta_b = np.where(stim[:, 5] >= 2048, stim[:, 5] - 4096, stim[:, 5])
    deta = np.abs(eta_a - eta_b).astype(np.float64) / 256.0
    dphi_lsb = np.mod(stim[:, 6] - stim[:, 7], 4096)
    dphi_lsb = np.where(dphi_lsb > 2048, 4096 - dphi_lsb, dphi_lsb)
    dphi = dphi_lsb.astype(np.float64) * 2.0 * np.pi / 4096.0
    exact = 2.0 * pt_a * pt_b * (np.cosh(deta) - np.cos(dphi))
    got = code_values(dump[:, 2])

    zero = exact == 0.0
    if np.any(got[zero] != 0.0) or np.any(got[~zero] == 0.0):
        bad = int(np.argmax((got == 0.0) != zero))
        fail(f"event {stim[bad, 0]} pair {stim[bad, 1]}: code {dump[bad, 2]:04x} for m2 {exact[bad]!r}")
    rel = np.zeros_like(exact)
    rel[~zero] = np.abs(got[~zero] / exact[~zero] - 1.0)

    # The extreme pairs of the requirement
    big = (stim[:, 2] == 65535) & (stim[:, 3] == 65535) & (np.abs(eta_a - eta_b) == 4095) & (dphi_lsb == 2048)
    small = (stim[:, 2] == 9) & (stim[:, 3] == 9) & (eta_a == eta_b) & (dphi_lsb == 1)
    if not np.any(big) or not np.any(small):
        fail("the extreme pairs (pT 65535 at deta 4095 and dphi 2048, pT 9 at dphi 1) are missing")

    above = (stim[:, 2] > PT_MIN) & (stim[:, 3] > PT_MIN) & ~zero
    if np.count_nonzero(above) < opts.min_pairs:
        fail(f"{np.count_nonzero(above)} pairs with both pT above {PT_MIN}, "
             f"fewer than {opts.min_pairs}")
    worst = int(np.argmax(np.where(above, rel, -1.0)))
    worst_all = float(rel.max())

    print(f"mass_accuracy: {len(stim)} pairs, {np.count_nonzero(above)} with both pT above {PT_MIN} LSB")
    print(f"mass_accuracy: m2 span {exact[~zero].min():.4g} to {exact.max():.4g} pT LSB^2")
    print(f"mass_accuracy: worst relative error {rel[worst]:.6g} (2^{math.log2(rel[worst]):.2f}) "
          f"at pT {stim[worst, 2]} and {stim[worst, 3]}, code {dump[worst, 2]:04x}, "
          f"limit 2^-7 = {LIMIT:.6g}")
    print(f"mass_accuracy: worst over every nonzero pair 2^{math.log2(worst_all):.2f}")
    if rel[worst] > LIMIT:
        fail("the worst relative error exceeds 2^-7")
    print("mass_accuracy: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
