#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines with shuf and pick each fault
# =============================================================================
"""Append mutant rows to dv/mutants/mutants.tsv.

Candidate lines are RTL statements of the named files that carry one of the
operators below, outside comments and outside the assertion section. Lines are
split into control and data lines and drawn with shuf from a fixed random
source. Each drawn line gets the first operator of the list that applies, at its
first occurrence. Lines of earlier rows are found by their text, as run.py finds
them, and are not drawn again. Rows are only ever appended. With --since, only
the lines that differ from a git revision are drawn, and every line of a file
that the revision lacks.
"""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run import apply_row  # noqa: E402

# Fixed operator list, in priority order: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("land-to-lor", r"&&", "||"),
    ("lor-to-land", r"\|\|", "&&"),
    ("ge-to-gt", r">=", ">"),
    ("gt-to-ge", r"(?<![-=>])>(?![>=])", ">="),
    ("and-to-or", r"(?<=\s)&(?=\s)", "|"),
    ("or-to-and", r"(?<=\s)\|(?=\s)", "&"),
    ("add-to-sub", r"(?<=\s)\+(?=\s)", "-"),
    ("sub-to-add", r"(?<=\s)-(?=\s)", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"~(?=[A-Za-z_(])", ""),
    ("drop-lnot", r"!(?=[A-Za-z_(])", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|start|open|busy|run|en|ready|state|cnt|count|ptr|full|empty|"
    r"hold|load|free|armed|drain|sel|first|due|clear)\w*", re.IGNORECASE)


def changed_lines(path, revision):
    """Numbers of the lines of path that differ from its text at revision, or
    None for a file that the revision lacks, whose lines are all new."""
    known = subprocess.run(["git", "cat-file", "-e", f"{revision}:{path}"], capture_output=True)
    if known.returncode != 0:
        return None
    diff = subprocess.run(["git", "diff", "--no-ext-diff", "-U0", revision, "--", path],
                          check=True, capture_output=True, text=True).stdout
    lines = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start = int(hunk.group(1))
        count = int(hunk.group(2)) if hunk.group(2) is not None else 1
        lines.update(range(start, start + count))
    return lines


def candidates(path, lines=None):
    rows = []
    in_assert = False
    for number, text in enumerate(Path(path).read_text().splitlines(), start=1):
        stripped = text.strip()
        if "ifndef SYNTHESIS" in stripped:
            in_assert = True
        if in_assert:
            if stripped.startswith("`endif"):
                in_assert = False
            continue
        if lines is not None and number not in lines:
            continue
        code = stripped.split("//", 1)[0]
        if not code or code.startswith(("localparam", "parameter", "import", "typedef")):
            continue
        if re.match(r"(input|output|logic|wire|reg)\b", code):
            continue
        # Reset branches and generate loop bounds make trivial or unbuildable faults
        if "i_rst_n" in code or re.search(r"\bgenvar\b", code):
            continue
        for name, pattern, replacement in OPERATORS:
            if re.search(pattern, code):
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                rows.append((path, number, text, name, pattern, replacement, kind))
                break
    return rows


def shuf(lines, count, seed):
    source = subprocess.run(["bash", "-c", f"yes gravina-{seed} | head -c 1048576"],
                            check=True, capture_output=True).stdout
    src = Path(os.environ.get("GV_BUILD_DIR", "build")) / "mutants" / "random_source"
    src.parent.mkdir(parents=True, exist_ok=True)
    src.write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={src}"],
                         input="\n".join(lines) + "\n", text=True, check=True,
                         capture_output=True).stdout
    return [line for line in out.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True, help="unit name used in the table")
    parser.add_argument("--test", required=True, help="test expected to kill the mutants")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--since", metavar="REVISION",
                        help="draw only lines that differ from this git revision")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    pool = [row for path in args.files
            for row in candidates(path, changed_lines(path, args.since) if args.since else None)]
    table = Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    taken = set()
    header = existing[0].split("\t") if existing else []
    for line in existing[1:]:
        row = dict(zip(header, line.split("\t")))
        source = Path(row["file"]).read_text() if Path(row["file"]).exists() else ""
        _, found = apply_row(source, row)
        # A row whose line is gone no longer holds any line
        if isinstance(found, int):
            taken.add((row["file"], str(found)))
    # Ids follow the highest in the table, so a removed row in the middle leaves a gap
    next_id = max((int(line.split("\t")[0][1:]) for line in existing[1:]), default=0) + 1
    if not existing:
        existing = ["id\tunit\tfile\tline\top\tkind\ttest\told\tnew"]
        next_id = 1

    new_rows = []
    free = [r for r in pool if (r[0], str(r[1])) not in taken]
    control = sum(1 for r in free if r[6] == "control")
    data = len(free) - control
    # Half control lines, or as near to half as the unit's lines allow
    want_control = min(control, max(args.count - data, args.count - args.count // 2))
    for kind, count in (("control", want_control), ("data", args.count - want_control)):
        keys = [f"{r[0]}:{r[1]}" for r in free if r[6] == kind]
        for key in shuf(keys, count, args.seed):
            path, number = key.rsplit(":", 1)
            row = next(r for r in pool if r[0] == path and r[1] == int(number))
            _, _, text, name, pattern, replacement, _ = row
            new_text = re.sub(pattern, replacement, text, count=1)
            new_rows.append("\t".join([f"M{next_id:02d}", args.unit, path, number, name, kind,
                                       args.test, text.strip(), new_text.strip()]))
            next_id += 1

    if len(new_rows) < args.count:
        sys.exit(f"only {len(new_rows)} candidate lines for {args.count} mutants")
    table.write_text("\n".join(existing + new_rows) + "\n")
    print("\n".join(new_rows))


if __name__ == "__main__":
    main()
