#!/usr/bin/env python3
# =============================================================================
# report.py : synthesis and timing summary per build
# =============================================================================

import re
import sys
from pathlib import Path

MACRO_RE = re.compile(r"^(fakeram|fakeregfile)")
# Library flops and latches of ASAP7 (DFF*, SDF*, DHL*, DLL*, ASYNC_DFF*)
FLOP_RE = re.compile(r"^(ASYNC_)?(DFF|SDF|DHL|DLL)\w*_ASAP7_75t_[RLS]$")
PATHS_SHOWN = 5


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


# =============================================================================
# Cell statistics
# =============================================================================

def parse_stat(path):
    """Local cells, area, cell types and submodules of every module, and the
    hierarchy totals."""
    modules = {}
    hierarchy = {}
    current = None
    group = None
    for number, line in enumerate(read(path).splitlines(), 1):
        head = re.match(r"^=== (.+) ===$", line)
        if head:
            current = head.group(1)
            if current != "design hierarchy":
                if current in modules:
                    raise ReportError(f"{path}:{number}: module {current} listed twice")
                modules[current] = {"cells": 0, "area": 0.0, "types": {}, "subs": {}}
            group = None
            continue
        text = line.strip()
        if current is None or not text:
            continue
        if text.startswith(("+--", "|", "Area for cell type", "of which used for sequential")):
            continue
        area = re.match(r"^Chip area for (?:top )?module '\\?(.+)': ([\d.]+(?:[eE][+-]?\d+)?)$", text)
        if area:
            if current == "design hierarchy":
                hierarchy["chip_area"] = float(area.group(2))
            else:
                modules[current]["chip_area"] = float(area.group(2))
            continue
        row = re.match(r"^\s*(\d+|-)\s+([\d.]+(?:[eE][+-]?\d+)?|-)( +)(\S.*)$", line)
        if not row:
            raise ReportError(f"{path}:{number}: unparsed line: {text}")
        count = 0 if row.group(1) == "-" else int(row.group(1))
        value = 0.0 if row.group(2) == "-" else float(row.group(2))
        item = len(row.group(3)) > 1
        label = row.group(4).strip()
        if current == "design hierarchy":
            # The first block lists each module with its submodules included
            if not item and label not in hierarchy and "cells" not in hierarchy:
                hierarchy[label] = (count, value)
            if not item and label == "cells":
                hierarchy["cells"] = (count, value)
            continue
        if not item:
            group = {"cells": "types", "submodules": "subs"}.get(label)
            if label == "cells":
                modules[current]["cells"] = count
                modules[current]["area"] = value
            continue
        if group is None:
            raise ReportError(f"{path}:{number}: row outside a cell or submodule list: {text}")
        modules[current][group][label] = count
    if not modules:
        raise ReportError(f"{path}: no module sections")
    for name, module in modules.items():
        if "chip_area" not in module:
            raise ReportError(f"{path}: module {name} has no chip area line")
        if sum(module["types"].values()) != module["cells"]:
            raise ReportError(f"{path}: cell types of {name} do not add up to its count")
    return modules, hierarchy


def find_module(modules, name):
    for key in modules:
        if key == name or key.lstrip("\\") == name:
            return key
    return None


def totals(modules, name, memo):
    """Cells, area, macros and flops of one instance of a module, submodules
    included."""
    if name in memo:
        return memo[name]
    module = modules[name]
    cells = module["cells"]
    area = module["chip_area"]
    macros = sum(n for t, n in module["types"].items() if MACRO_RE.match(t))
    flops = sum(n for t, n in module["types"].items() if FLOP_RE.match(t))
    for sub, count in module["subs"].items():
        key = find_module(modules, sub)
        if key is None:
            raise ReportError(f"submodule {sub} of {name} has no section")
        sub_cells, sub_area, sub_macros, sub_flops = totals(modules, key, memo)
        cells += count * sub_cells
        area += count * sub_area
        macros += count * sub_macros
        flops += count * sub_flops
    memo[name] = (cells, area, macros, flops)
    return memo[name]


def unit_name(module):
    """Module name without the parameter decoration of the flow."""
    name = module.lstrip("\\")
    match = re.search(r"(gv_\w+|fake\w+)", name)
    return match.group(1) if match else name


def print_hierarchy(modules, top):
    """One row per unit and parent. Instances of one unit that were synthesized
    as separate modules share a row, with their largest figures."""
    memo = {}
    rows = []

    def walk(names, parents, depth):
        # names holds one module name per instance under one parent instance
        figures = [totals(modules, name, memo) for name in names]
        cells = max(f[0] for f in figures)
        area = max(f[1] for f in figures)
        macros = max(f[2] for f in figures)
        flops = max(f[3] for f in figures)
        total = parents * sum(f[0] for f in figures)
        rows.append((depth, unit_name(names[0]), parents * len(names), cells, area, macros, flops, total))
        children = {}
        for sub, number in modules[names[0]]["subs"].items():
            key = find_module(modules, sub)
            children.setdefault(unit_name(key), []).extend([key] * number)
        for unit in sorted(children):
            walk(children[unit], parents * len(names), depth + 1)

    walk([top], 1, 0)
    print(f"  {'unit':<28} {'inst':>5} {'cells/inst':>11} {'area/inst um2':>14} "
          f"{'macros/inst':>11} {'flops/inst':>10} {'cells total':>12}")
    for depth, name, count, cells, area, macros, flops, total in rows:
        print(f"  {'  ' * depth + name:<28} {count:>5} {cells:>11,} {area:>14,.1f} "
              f"{macros:>11} {flops:>10,} {total:>12,}")
    return memo[top]


# =============================================================================
# Timing
# =============================================================================

CORNERS = ("WC", "BC")


def parse_summary(path):
    """Worst slack and TNS of setup (max) and hold (min) at each corner, and the
    failing endpoint counts over both corners."""
    values = {}
    for number, line in enumerate(read(path).splitlines(), 1):
        if not line.strip():
            continue
        match = re.match(r"^(worst slack|tns) (max|min) (WC|BC) (-?[\d.]+|INF|-INF)$", line.strip())
        count = re.match(r"^failing endpoints (max|min) (\d+)$", line.strip())
        if match:
            key = ("wns" if match.group(1) == "worst slack" else "tns", match.group(2), match.group(3))
            values[key] = float(match.group(4).replace("INF", "inf"))
        elif count:
            values[("fail", count.group(1))] = int(count.group(2))
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    wanted = [(kind, check, corner) for kind in ("wns", "tns") for check in ("max", "min")
              for corner in CORNERS] + [("fail", "max"), ("fail", "min")]
    missing = [" ".join(key) for key in wanted if key not in values]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return values


def print_summary(summary):
    for check, title in (("max", "setup"), ("min", "hold ")):
        for corner in CORNERS:
            print(f"  {title} {corner}  WNS {summary[('wns', check, corner)]:8.1f} ps, "
                  f"TNS {summary[('tns', check, corner)]:10.1f} ps")
    print(f"  failing endpoints: {summary[('fail', 'max')]} setup, {summary[('fail', 'min')]} hold")


def timing_met(summary):
    return all(summary[("wns", check, corner)] >= 0 for check in ("max", "min") for corner in CORNERS)


def check_reset(path):
    """Print the worst reset path into a register for setup and hold at each
    corner and return False when one is negative. A report without a row for
    each, or a row with no path, is an error."""
    lines = read(path).splitlines()
    if not lines or lines[0] != "reset into registers, check corner slack endpoint":
        raise ReportError(f"{path}: header missing")
    if len(lines) > 1 and lines[1] in ("no reset port", "reset drives nothing"):
        print(f"  reset into registers: {lines[1]}")
        return True
    rows = {}
    for number, line in enumerate(lines[1:], 2):
        if not line.strip():
            break
        row = re.match(r"^(max|min) (WC|BC) (-?[\d.]+) (\S+)$", line.strip())
        if not row:
            raise ReportError(f"{path}:{number}: unparsed or pathless line: {line}")
        rows[(row.group(1), row.group(2))] = (float(row.group(3)), row.group(4))
    missing = [f"{check} {corner}" for check in ("max", "min") for corner in CORNERS
               if (check, corner) not in rows]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    print("  reset into registers:")
    for check, title in (("max", "setup"), ("min", "hold ")):
        for corner in CORNERS:
            slack, endpoint = rows[(check, corner)]
            print(f"    {title} {corner}  {slack:8.1f} ps  {endpoint}")
    return all(slack >= 0 for slack, _ in rows.values())


# =============================================================================
# Port to port paths
# =============================================================================

# Combinational paths through gv_top that have a reason, as start and end
# patterns. Any other port to port path fails.
PORT_REASONS = (
    (r"i_rst_n", r"o_(dec|daq|apb)_\w+",
     "outputs held low while reset is low (interface specification, section 16)"),
    (r"i_apb_\w+", r"o_apb_\w+",
     "register accesses complete with no wait state (interface specification, section 14.1)"),
)
PORT_FORBIDDEN = re.compile(r"^(i_evt_marker|i_evt_tag|i_lane_\w+)(\[\d+\])?$")


def parse_port_paths(path):
    lines = read(path).splitlines()
    if not lines or lines[0] != "combinational port to port paths, start end slack":
        raise ReportError(f"{path}: header missing")
    pairs = []
    total = None
    for number, line in enumerate(lines[1:], 2):
        text = line.strip()
        if not text:
            continue
        end = re.match(r"^pairs (\d+)$", text)
        row = re.match(r"^(\S+) (\S+) (-?[\d.]+|INF|-INF)$", text)
        if end and total is None:
            total = int(end.group(1))
        elif row and total is None:
            pairs.append((row.group(1), row.group(2), row.group(3)))
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {text}")
    if total is None:
        raise ReportError(f"{path}: no pair count, so the search did not finish")
    if total != len(pairs):
        raise ReportError(f"{path}: {total} pairs counted, {len(pairs)} listed")
    return pairs


def bus(name):
    return re.sub(r"\[\d+\]$", "", name)


def check_port_paths(path):
    """Print the port to port paths grouped by bus, each with its reason, and
    return False when any has no reason or starts at a marker, tag or lane."""
    groups = {}
    for start, end, slack in parse_port_paths(path):
        key = (bus(start), bus(end))
        groups.setdefault(key, []).append(slack)
    ok = True
    print(f"  combinational port to port paths:{'' if groups else ' none'}")
    for (start, end), slacks in sorted(groups.items()):
        reason = None
        if not PORT_FORBIDDEN.match(start):
            for start_re, end_re, text in PORT_REASONS:
                if re.fullmatch(start_re, start) and re.fullmatch(end_re, end):
                    reason = text
        worst = min(float(s.replace("INF", "inf")) for s in slacks)
        if PORT_FORBIDDEN.match(start):
            verdict = "FAIL, starts at a marker, tag or lane input"
        else:
            verdict = reason if reason else "FAIL, no stated reason"
        bits = f"{len(slacks)} output bit{'s' if len(slacks) > 1 else ''}"
        print(f"    {start} -> {end} ({bits}, worst slack {worst:.1f} ps): {verdict}")
        ok = ok and reason is not None
    return ok


# =============================================================================
# Unit budgets
# =============================================================================

# Outputs of a layout unit that may reach another unit later than the input
# delay, as driving unit, receiving pin and reason. Only APB paths that the
# interface specification makes combinational are listed. The slack of the
# whole path is printed with each.
UNIT_REASONS = (
    (r"gv_swap", r"u_csr/i_swap_refuse",
     "SWAP_CTRL refusal, decided in the completing clock from the swap state as it stands "
     "after the wait-state edge (interface specification, sections 13.2 and 14.1)"),
)


def parse_units(path):
    """Input delay, missing units, late driver pins and the worst pin of each
    driving unit group."""
    lines = read(path).splitlines()
    header = re.match(r"^unit budgets, input delay (-?[\d.]+)$", lines[0] if lines else "")
    if not header:
        raise ReportError(f"{path}: header missing")
    missing, late, worst = [], [], []
    total = constants = None
    value = r"(-?[\d.]+|none|INF|-INF)"
    for number, line in enumerate(lines[1:], 2):
        text = line.strip()
        if not text:
            continue
        fields = text.split()
        end = re.match(r"^drivers (\d+) crossings (\d+)$", text)
        if end and total is None:
            total = (int(end.group(1)), int(end.group(2)))
        elif fields[0] == "constants" and len(fields) == 2 and fields[1].isdigit() and total is None:
            constants = int(fields[1])
        elif fields[0] == "missing" and len(fields) == 2 and total is None:
            missing.append(fields[1])
        elif (fields[0] == "late" and len(fields) == 6 and re.fullmatch(value, fields[4])
              and re.fullmatch(value, fields[5]) and total is None):
            late.append(tuple(fields[1:]))
        elif fields[0] == "unit" and len(fields) == 5 and re.fullmatch(value, fields[2]) and total is None:
            worst.append(tuple(fields[1:]))
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {text}")
    if total is None:
        raise ReportError(f"{path}: no driver count, so the search did not finish")
    if total[0] == 0:
        raise ReportError(f"{path}: no path between units found")
    if constants is None:
        raise ReportError(f"{path}: no constant count")
    return float(header.group(1)), missing, late, worst, constants


def unit_base(group):
    return re.sub(r"\[\d+\]$", "", group)


def check_units(path):
    """Print the worst arrival into another unit per unit, and return False
    when a unit is missing or an output arrives after the input delay with no
    stated reason."""
    delay, missing, late, worst, constants = parse_units(path)
    ok = True
    print(f"  unit outputs into other units, input delay {delay:.1f} ps "
          f"({constants} driver pins held constant by tie cells left out):")
    for unit in missing:
        print(f"    {unit}: FAIL, no instance in the netlist")
        ok = False
    summary = {}
    for group, arrival, driver, receiver in worst:
        unit = unit_base(group)
        seen = float(arrival.replace("none", "inf").replace("INF", "inf"))
        if unit not in summary or seen > summary[unit][0]:
            summary[unit] = (seen, driver, receiver)
    for unit, (seen, driver, receiver) in sorted(summary.items()):
        print(f"    {unit:<22} worst {seen:7.1f} ps  {driver} -> {receiver}")
    for group, driver, receiver, arrival, slack in late:
        unit = unit_base(group)
        reason = None
        if group != "none" and arrival != "none":
            for unit_re, receiver_re, text in UNIT_REASONS:
                if re.fullmatch(unit_re, unit) and re.fullmatch(receiver_re, receiver):
                    reason = text
        if group == "none":
            verdict = "FAIL, driven by logic in no layout unit"
        elif arrival == "none":
            verdict = "FAIL, no arrival found"
        else:
            verdict = reason if reason else "FAIL, later than the input delay with no stated reason"
        print(f"    late {driver} -> {receiver}: arrival {arrival} ps, "
              f"whole path slack {slack} ps: {verdict}")
        ok = ok and reason is not None
    return ok


def parse_paths(path):
    """Start, end and slack of every path in a full report_checks listing."""
    paths = []
    start = end = None
    for line in read(path).splitlines():
        text = line.strip()
        if text.startswith("Startpoint:"):
            start = text.split(":", 1)[1].strip()
        elif text.startswith("Endpoint:"):
            end = text.split(":", 1)[1].strip()
        elif text.endswith("(MET)") or text.endswith("(VIOLATED)"):
            if start is None or end is None:
                raise ReportError(f"{path}: slack line without start and end points")
            paths.append((float(text.split()[0]), start, end))
            start = end = None
    if not paths:
        raise ReportError(f"{path}: no timing path")
    return paths


def parse_near(path):
    lines = read(path).splitlines()
    header = re.match(r"^endpoints with slack below (-?[\d.]+), worst path each$",
                      lines[0] if lines else "")
    if not header:
        raise ReportError(f"{path}: header missing")
    rows = []
    for number, line in enumerate(lines[1:], 2):
        text = line.strip()
        if not text or text.startswith(("Startpoint", "---")) or text == "No paths found.":
            continue
        match = re.match(r"^(\S+) \(.*?\)\s+(\S+) \(.*?\)\s+(-?[\d.]+)$", text)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {text}")
        rows.append((float(match.group(3)), match.group(1), match.group(2)))
    return float(header.group(1)), rows


def unit_of(pin):
    """Instance of a pin, two levels deep, with the lane and bank indices folded."""
    parts = pin.split("/")
    if len(parts) == 1:
        return "port"
    if len(parts) == 2:
        # A cell of the top level, some of them flattened from a unit
        unit = parts[0].split(".")[0] if parts[0].startswith("u_") else "gv_top"
    else:
        unit = "/".join(parts[:-2][:2])
    return re.sub(r"\[\d+\]", "[*]", unit)


def parse_time(path):
    text = read(path)
    values = {}
    for key, pattern in (("wall", r"Elapsed \(wall clock\) time.*: (\S+)"),
                         ("rss", r"Maximum resident set size \(kbytes\): (\d+)"),
                         ("status", r"Exit status: (\d+)")):
        match = re.search(pattern, text)
        if not match:
            raise ReportError(f"{path}: no {key} line")
        values[key] = match.group(1)
    return values


# =============================================================================
# One build
# =============================================================================

def build_names(build):
    """Flow nickname and title of a build folder, lanes_<n> or input12_<n>."""
    match = re.fullmatch(r"(lanes|input12)_(\d+)", build.name)
    if not match:
        raise ReportError(f"{build}: not a build folder of make synth or make synth-input12")
    kind, lanes = match.groups()
    if kind == "lanes":
        return f"gv_top_{lanes}", f"{lanes} lanes"
    return f"gv_top_input12_{lanes}", f"12-lane input, {lanes} tree lanes"


def report_build(build):
    nickname, title = build_names(build)
    stat = build / "flow" / "reports" / "asap7" / nickname / "base" / "synth_stat.txt"
    sta = build / "sta"
    print(f"== {title} ({build})")

    run = parse_time(build / "time.txt")
    print(f"  flow run time {run['wall']}, peak memory {int(run['rss']) / 1e6:.2f} GB, "
          f"exit status {run['status']}")
    if run["status"] != "0":
        raise ReportError(f"{build}: synthesis exited with status {run['status']}")

    modules, hierarchy = parse_stat(stat)
    top = find_module(modules, "gv_top")
    if top is None:
        raise ReportError(f"{stat}: no gv_top section")
    cells, area, macros, flops = print_hierarchy(modules, top)
    if flops == 0:
        raise ReportError(f"{stat}: no flop cell type found")
    if "cells" not in hierarchy or "chip_area" not in hierarchy:
        raise ReportError(f"{stat}: design hierarchy totals missing")
    if hierarchy["cells"][0] != cells or abs(hierarchy["chip_area"] - area) > 0.001 * area:
        raise ReportError(f"{stat}: summed cells and area differ from the hierarchy totals")
    print(f"  total {cells:,} cells, {area:,.1f} um2, {macros} macros, {flops:,} flops")

    check = read(sta / "check.rpt").strip()
    if check:
        raise ReportError(f"{sta / 'check.rpt'}: constraint check found: {check.splitlines()[0]}")

    summary = parse_summary(sta / "summary.rpt")
    setup = parse_paths(sta / "setup.rpt")
    internal = parse_paths(sta / "reg_to_reg.rpt")
    hold = parse_paths(sta / "hold.rpt")
    margin, near = parse_near(sta / "near.rpt")
    failing = sum(1 for slack, _, _ in near if slack < 0)
    if summary[("wns", "max", "WC")] < 0 and failing == 0:
        raise ReportError(f"{sta}: negative setup slack at WC but no endpoint listed below zero")

    print_summary(summary)
    ports_ok = check_port_paths(sta / "port_paths.rpt")
    ports_ok = check_units(sta / "units.rpt") and ports_ok
    reset_ok = check_reset(sta / "reset.rpt")
    for title, paths in (("worst setup paths", setup), ("worst register to register paths", internal)):
        print(f"  {title}:")
        for slack, start, end in paths[:PATHS_SHOWN]:
            print(f"    {slack:8.1f}  {start}  ->  {end}")
    print(f"  worst hold path at BC: {hold[0][0]:.1f}  {hold[0][1]}  ->  {hold[0][2]}")
    combine = parse_paths(sta / "combine.rpt")
    print(f"  worst path through a tree node combine stage at WC: {combine[0][0]:.1f}  "
          f"{combine[0][1]}  ->  {combine[0][2]}")

    groups = {}
    for slack, start, end in near:
        key = (unit_of(start), unit_of(end))
        count, worst = groups.get(key, (0, slack))
        groups[key] = (count + 1, min(worst, slack))
    print(f"  endpoints with slack below {margin:.0f} ps, by start and end unit:"
          f"{'' if groups else ' none'}")
    for (start, end), (count, worst) in sorted(groups.items(), key=lambda item: item[1][1]):
        print(f"    {count:7}  worst {worst:8.1f}  {start} -> {end}")
    return timing_met(summary) and ports_ok and reset_ok


def main():
    if len(sys.argv) < 2:
        print("usage: report.py BUILD_DIR...", file=sys.stderr)
        return 2
    met = True
    try:
        for build in sys.argv[1:]:
            met = report_build(Path(build)) and met
    except ReportError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    if not met:
        print("timing not met, or a port to port path or a late unit output without a reason")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
