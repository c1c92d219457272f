#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : per-file coverage figures and cover point check
# =============================================================================

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
LINE_TARGET = 90.0
RECORD = re.compile(r"^C '([^']*)' (\d+)$")
# A bound cover module is named u_cover, or u_cover_<name> beside another one
COVER_INSTANCE = "u_cover"
COVER_NAME = re.compile(r"^u_cover(_\w+)?$")


def read_list(path):
    """Non-empty lines of a text file, with # comments removed."""
    lines = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].split("//", 1)[0].strip()
        if line:
            lines.append((number, line))
    return lines


def parse(path, problems):
    """Coverage points of a Verilator data file as (keys, count)."""
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if number == 1 and line.startswith("# SystemC::Coverage"):
            continue
        match = RECORD.match(line)
        if not match:
            problems.append(f"{path.name} line {number}: unparsed: {line[:80]}")
            continue
        keys = {}
        for field in match.group(1).split("\x01")[1:]:
            key, _, value = field.partition("\x02")
            keys[key] = value
        if not {"f", "l", "t", "h"} <= keys.keys():
            problems.append(f"{path.name} line {number}: point without file, line, type or hierarchy")
            continue
        points.append((keys, int(match.group(2))))
    return points


# =============================================================================
# Line and branch points
# =============================================================================

def code_points(points):
    """Line and branch points of RTL files, summed over instances and builds."""
    merged = defaultdict(int)
    for keys, count in points:
        if keys["t"] in ("line", "branch") and keys["f"].startswith("rtl/"):
            ident = (keys["f"], int(keys["l"]), keys.get("n", ""), keys["t"], keys.get("o", ""),
                     keys.get("S", keys["l"]))
            merged[ident] += count
    return merged


def read_exclusions(path, problems):
    """Excluded points as {(file, line): reason}, line 0 for a whole file (file:*)."""
    excluded = {}
    if not path.exists():
        problems.append(f"no exclusion file {path.relative_to(ROOT)}")
        return excluded
    for number, line in read_list(path):
        match = re.match(r"^(\S+):(\d+|\*)\s+(.+)$", line)
        if not match:
            problems.append(f"{path.relative_to(ROOT)} line {number}: not 'file:line reason'")
            continue
        where = 0 if match.group(2) == "*" else int(match.group(2))
        excluded[(match.group(1), where)] = match.group(3)
    return excluded


# =============================================================================
# Toggle points
# =============================================================================

def toggle_points(points):
    """Toggle points of RTL files per signal bit and direction, summed over instances."""
    merged = defaultdict(int)
    signal_module = {}
    for keys, count in points:
        if keys["t"] == "toggle" and keys["f"].startswith("rtl/"):
            module = keys.get("page", "").partition("/")[2]
            merged[(keys["f"], module, keys.get("o", ""))] += count
    for (file, module, comment) in merged:
        signal_module[comment] = module
    return merged


def signal_name(comment):
    """Signal of a toggle comment such as 'busy_r:0->1' or 'o_data[3]:1->0'."""
    name = comment.rsplit(":", 1)[0]
    return re.sub(r"\[\d+\]", "[]", name)


# =============================================================================
# Cover points
# =============================================================================

def cover_points(points, problems):
    """User cover points named by bound module and name below the bound instance."""
    merged = defaultdict(int)
    for keys, count in points:
        if keys["t"] != "user":
            continue
        module = Path(keys["f"]).stem
        hier = keys["h"].split(".")
        bound = [k for k, name in enumerate(hier) if COVER_NAME.match(name)]
        if not bound:
            problems.append(f"cover point {keys.get('o', '')} of {keys['h']} is not in a bound {COVER_INSTANCE}")
            continue
        # The hierarchy ends in the point's own name
        below = hier[bound[-1] + 1:]
        if not below or below[-1] != keys.get("o", ""):
            problems.append(f"cover point {keys.get('o', '')} has hierarchy {keys['h']}")
            continue
        merged[f"{module} {'.'.join(below)}"] += count
    return merged


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="Report and check merged Verilator coverage.")
    parser.add_argument("data", type=Path, help="merged coverage data file")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv" / "coverage" / "exclusions.txt")
    parser.add_argument("--required", type=Path, default=ROOT / "dv" / "coverage" / "cover_points.txt")
    opts = parser.parse_args()

    problems = []
    if not opts.data.exists():
        print(f"error: no coverage data file {opts.data}")
        return 1
    points = parse(opts.data, problems)
    if not points:
        problems.append("the coverage data file holds no points")
    excluded = read_exclusions(opts.exclusions, problems)

    # Per-file line and toggle figures
    code = code_points(points)
    toggles = toggle_points(points)
    merged_toggles = defaultdict(int)
    for (file, module, comment), count in toggles.items():
        merged_toggles[(file, comment)] += count
    files = sorted({ident[0] for ident in code} | {ident[0] for ident in toggles})
    rtl_files = [line for _, line in read_list(ROOT / "rtl" / "gv.f")]
    unreached = defaultdict(list)
    used_exclusions = set()
    print(f"{'File':34} {'Line points':>16} {'Line %':>7} {'Excl':>5} {'Toggle points':>16} {'Toggle %':>9}")
    totals = [0, 0, 0, 0, 0]
    for file in files:
        mine = {ident: count for ident, count in code.items() if ident[0] == file}
        hit = sum(1 for count in mine.values() if count > 0)
        missed = sorted((ident for ident, count in mine.items() if count == 0), key=lambda i: (i[1], i[2]))
        waived = [ident for ident in missed if (file, ident[1]) in excluded]
        used_exclusions.update((file, ident[1]) for ident in waived)
        unreached[file] = missed
        bits = [count for ident, count in merged_toggles.items() if ident[0] == file]
        toggled = sum(1 for count in bits if count > 0)
        line_pct = 100.0 * hit / len(mine) if mine else 100.0
        toggle_pct = 100.0 * toggled / len(bits) if bits else 100.0
        print(f"{file:34} {hit:>7} / {len(mine):<6} {line_pct:7.1f} {len(waived):>5} "
              f"{toggled:>7} / {len(bits):<6} {toggle_pct:9.1f}")
        totals = [totals[0] + hit, totals[1] + len(mine), totals[2] + len(waived),
                  totals[3] + toggled, totals[4] + len(bits)]
        if mine and line_pct < LINE_TARGET and len(waived) < len(missed):
            problems.append(f"{file}: line coverage {line_pct:.1f}% is under {LINE_TARGET:.0f}% with "
                            f"{len(missed) - len(waived)} unreached points not in the exclusion file")
    line_total = 100.0 * totals[0] / totals[1] if totals[1] else 0.0
    toggle_total = 100.0 * totals[3] / totals[4] if totals[4] else 0.0
    print(f"{'Total':34} {totals[0]:>7} / {totals[1]:<6} {line_total:7.1f} {totals[2]:>5} "
          f"{totals[3]:>7} / {totals[4]:<6} {toggle_total:9.1f}")
    for file in rtl_files:
        if file in files:
            continue
        text = (ROOT / file).read_text() if (ROOT / file).exists() else ""
        if re.search(r"^\s*package\s", text, re.M) and not re.search(r"^\s*module\s", text, re.M):
            print(f"note: {file} is a package, in which Verilator places no points")
            continue
        if (file, 0) in excluded:
            used_exclusions.add((file, 0))
            print(f"note: {file} has no coverage points ({excluded[(file, 0)]})")
        else:
            problems.append(f"{file} is in the file list but has no coverage points in the data")

    # Unreached line and branch points
    print("\nUnreached line and branch points (E: in the exclusion file)")
    for file in files:
        for ident in unreached[file]:
            mark = "E" if (file, ident[1]) in excluded else " "
            print(f"  {mark} {file}:{ident[1]} {ident[3]} {ident[4]} (lines {ident[5]})")
    for key in sorted(set(excluded) - used_exclusions):
        print(f"note: exclusion {key[0]}:{key[1]} matches no unreached point")

    # Ports and registers that never toggle, merged over every parameter set
    # of a module. A bit counts as toggled when it rose and fell.
    print("\nPorts and registers with bits that never toggle (bits not toggled / bits)")
    per_direction = defaultdict(int)
    for (file, module, comment), count in toggles.items():
        per_direction[(file, comment)] += count
    per_bit = defaultdict(lambda: [0, 0])
    for (file, comment), count in per_direction.items():
        bit, _, _ = comment.rpartition(":")
        entry = per_bit[(file, bit)]
        entry[0] += 1
        entry[1] += 1 if count > 0 else 0
    per_signal = defaultdict(lambda: [0, 0, 0])
    for (file, bit), (directions, hit) in per_bit.items():
        name = re.sub(r"\[\d+\]", "[]", bit)
        leaf = name.split(".")[-1]
        if not (leaf.startswith(("i_", "o_")) or re.search(r"_r(\[\])*$", leaf)):
            continue
        entry = per_signal[(file, name)]
        entry[0] += 1
        entry[1] += 1 if hit < directions else 0
        entry[2] += 1 if hit == 0 else 0
    for (file, name), (bits, stuck, dead) in sorted(per_signal.items()):
        if stuck:
            state = "never toggles" if dead == bits else f"{stuck} of {bits}"
            print(f"  {Path(file).stem:20} {name:40} {state}")

    # Cover points
    covers = cover_points(points, problems)
    required = [line for _, line in read_list(opts.required)] if opts.required.exists() else []
    if not opts.required.exists():
        problems.append(f"no list of required cover points {opts.required.relative_to(ROOT)}")
    print(f"\nCover points ({len(covers)} in the data, {len(required)} required)")
    for name in sorted(covers):
        print(f"  {covers[name]:>10}  {name}")
        if covers[name] == 0:
            problems.append(f"cover point {name} has no hit")
    for name in required:
        if name not in covers:
            problems.append(f"required cover point {name} is missing from the data")

    if problems:
        print("\nFAILED")
        for problem in problems:
            print(f"  {problem}")
        return 1
    print("\ncoverage PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
