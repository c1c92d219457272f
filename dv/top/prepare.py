#!/usr/bin/env python3
# =============================================================================
# prepare.py : generate the ensembles named by the top-level test lists
# =============================================================================
"""Generate every ensemble that the top-level test lists name.

An ensemble is named <recipe>_s<seed> in a +ensemble= or +ensemble2= argument
and is written to <out>/<name>.txt, where the testbench looks for it.
"""

import argparse
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "scripts"))

import gen_ensemble  # noqa: E402

NAME = re.compile(r"^\+ensemble2?=(.+)$")


def ensemble_names(paths):
    names = set()
    for path in paths:
        with open(path, encoding="ascii") as tests:
            for line in tests:
                if not line.strip() or line.lstrip().startswith("#"):
                    continue
                for arg in line.split()[2:]:
                    match = NAME.match(arg)
                    if match:
                        names.add(match.group(1))
    return sorted(names)


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/top/ensembles")
    parser.add_argument("lists", nargs="*",
                        default=[os.path.join(HERE, "tests.txt"), os.path.join(HERE, "tests_full.txt")])
    args = parser.parse_args(argv)
    os.makedirs(args.out, exist_ok=True)
    for name in ensemble_names(args.lists):
        match = re.match(r"^(\w+)_s(\d+)$", name)
        if not match or match.group(1) not in gen_ensemble.RECIPES:
            print(f"prepare: unknown ensemble name {name}", file=sys.stderr)
            return 1
        path = os.path.join(args.out, name + ".txt")
        gen_ensemble.write(path, match.group(1), int(match.group(2)))
        print(f"prepare: {path}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
