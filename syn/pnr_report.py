#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout and routed timing summary of one unit
# =============================================================================

import json
import sys
from pathlib import Path

from report import (ReportError, check_reset, parse_port_paths, parse_summary, parse_time,
                    print_summary, read, timing_met)


def metrics(path, keys):
    """Values of the named keys from one of the flow's metrics files."""
    try:
        data = json.loads(read(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: unparsed metrics: {error}") from error
    values = {}
    for key in keys:
        if key not in data:
            raise ReportError(f"{path}: no {key}")
        if not isinstance(data[key], (int, float)):
            raise ReportError(f"{path}: {key} is not a number: {data[key]!r}")
        values[key] = data[key]
    return values


def report_unit(unit_dir, nickname):
    base = Path("asap7") / nickname / "base"
    logs = unit_dir / "flow" / "logs" / base
    sta = unit_dir / "sta"
    print(f"== {nickname} ({unit_dir})")

    run = parse_time(unit_dir / "time.txt")
    print(f"  flow run time {run['wall']}, peak memory {int(run['rss']) / 1e6:.2f} GB, "
          f"exit status {run['status']}")
    if run["status"] != "0":
        raise ReportError(f"{unit_dir}: the flow exited with status {run['status']}")

    # Placement and routing figures. Cells and area are taken before the fill
    # cells go in, so the utilization is that of the placed design.
    placed = metrics(logs / "5_1_grt.json",
                     ("globalroute__design__instance__count__stdcell",
                      "globalroute__design__instance__area__stdcell",
                      "globalroute__design__instance__count__macros",
                      "globalroute__design__instance__area__macros",
                      "globalroute__design__instance__utilization",
                      "globalroute__design__core__area"))
    route = metrics(logs / "5_2_route.json",
                    ("detailedroute__route__drc_errors", "detailedroute__route__wirelength"))
    finish = metrics(logs / "6_report.json", ("finish__flow__errors__count",))
    figure = {key.split("__", 1)[1]: value for key, value in placed.items()}
    drc = int(route["detailedroute__route__drc_errors"])
    print(f"  {int(figure['design__instance__count__stdcell']):,} standard cells with taps, "
          f"{figure['design__instance__area__stdcell']:,.1f} um2")
    print(f"  {int(figure['design__instance__count__macros'])} macros, "
          f"{figure['design__instance__area__macros']:,.1f} um2")
    print(f"  core {figure['design__core__area']:,.1f} um2, utilization "
          f"{100 * figure['design__instance__utilization']:.1f} %")
    print(f"  wirelength {int(route['detailedroute__route__wirelength']):,} um, "
          f"DRC after detailed route {drc}")
    if finish["finish__flow__errors__count"] != 0:
        raise ReportError(f"{logs}: the flow logged {finish['finish__flow__errors__count']} errors")

    # Routed timing from the extracted parasitics
    check = read(sta / "check.rpt").strip()
    if check:
        raise ReportError(f"{sta / 'check.rpt'}: constraint check found: {check.splitlines()[0]}")
    summary = parse_summary(sta / "summary.rpt")
    print_summary(summary)
    pairs = parse_port_paths(sta / "port_paths.rpt")
    print(f"  combinational port to port paths: {len(pairs)}")

    ok = True
    if not check_reset(sta / "reset.rpt"):
        print("  a reset path into a register has negative slack")
        ok = False
    if not timing_met(summary):
        print("  setup or hold slack is negative")
        ok = False
    if drc != 0:
        print("  the router left DRC violations")
        ok = False
    return ok


def main():
    if len(sys.argv) != 3:
        print("usage: pnr_report.py UNIT_DIR NICKNAME", file=sys.stderr)
        return 2
    try:
        ok = report_unit(Path(sys.argv[1]), sys.argv[2])
    except ReportError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
