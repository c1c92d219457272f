#!/usr/bin/env python3
# =============================================================================
# unit_synth.py : cells, flops and pins of one synthesized unit
# =============================================================================

import re
import sys
from pathlib import Path

from report import ReportError, find_module, parse_stat, parse_time, read, totals


def port_bits(netlist, top):
    """Bits of every input and output port of the top module."""
    text = read(netlist)
    body = re.search(r"^module\s+\\?" + re.escape(top) + r"\s*\(.*?^endmodule", text, re.M | re.S)
    if not body:
        raise ReportError(f"{netlist}: no module {top}")
    bits = 0
    for match in re.finditer(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([^;]+);",
                             body.group(0), re.M):
        width = abs(int(match.group(2)) - int(match.group(3))) + 1 if match.group(2) else 1
        bits += width * len([name for name in match.group(4).split(",") if name.strip()])
    if bits == 0:
        raise ReportError(f"{netlist}: module {top} has no port")
    return bits


def main():
    if len(sys.argv) != 5:
        print("usage: unit_synth.py SYNTH_STAT NETLIST TOP TIME_FILE", file=sys.stderr)
        return 2
    stat, netlist, top, time_file = sys.argv[1], Path(sys.argv[2]), sys.argv[3], Path(sys.argv[4])
    try:
        modules, _ = parse_stat(Path(stat))
        key = find_module(modules, top)
        if key is None:
            raise ReportError(f"{stat}: no section for {top}")
        cells, area, macros, flops = totals(modules, key, {})
        pins = port_bits(netlist, top)
        run = parse_time(time_file)
    except ReportError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    print(f"{top}: {cells:,} cells, {area:,.1f} um2, {flops:,} flops, {macros} macros, {pins:,} pins")
    print(f"synthesis run time {run['wall']}, peak memory {int(run['rss']) / 1e6:.2f} GB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
