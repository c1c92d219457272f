#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
"""Run the rows of dv/mutants/mutants.tsv whose unit is listed in
dv/mutants/ci_units.txt (or the units named with --unit).

A mutant is killed when its test fails in simulation: a mismatch, an assertion
or the testbench's cycle watchdog. A build error or a wall-clock time-out is not
a kill. A survivor fails the target unless dv/mutants/waivers.txt names it with
a reason.
"""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
PROOFS = ROOT / "dv" / "mutants" / "eqy"
MITERS = ROOT / "dv" / "mutants" / "sby"

sys.path.insert(0, str(ROOT / "dv"))
from run_tests import read_list  # noqa: E402


def load_rows():
    lines = TABLE.read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


# =============================================================================
# Locating the drawn line
# =============================================================================

IDENT = re.compile(r"[A-Za-z0-9_$]")


def squeeze(text):
    """Text without whitespace, and the index in text of each character kept."""
    kept = [(i, ch) for i, ch in enumerate(text) if not ch.isspace()]
    return "".join(ch for _, ch in kept), [i for i, _ in kept]


def find_row(source, old):
    """Start offsets in source of old, compared without whitespace.

    A match starts a line and does not run into a following identifier, so a
    row never lands inside a longer statement. It may span lines, so a
    statement that is reformatted over several lines is still found.
    """
    flat, where = squeeze(source)
    needle, _ = squeeze(old)
    if not needle:
        return [], flat, where
    starts = []
    at = flat.find(needle)
    while at >= 0:
        begin = where[at]
        line_start = source.rfind("\n", 0, begin) + 1
        end = where[at + len(needle) - 1] + 1
        clean_start = source[line_start:begin].strip() == ""
        clean_end = not (IDENT.match(needle[-1]) and end < len(source) and IDENT.match(source[end]))
        if clean_start and clean_end:
            starts.append(at)
        at = flat.find(needle, at + 1)
    return starts, flat, where


def apply_row(source, row):
    """The mutated source and the line changed, or None and the reason.

    Only the characters between the common head and tail of the old and the
    new text are replaced, so the file keeps its own layout.
    """
    starts, flat, where = find_row(source, row["old"])
    line_of = [source.count("\n", 0, where[at]) + 1 for at in starts]
    if not starts:
        return None, "the drawn line is not in the file"
    if len(starts) > 1:
        # The table's line number picks the nearest of repeated lines
        hint = int(row["line"])
        distance = sorted((abs(line - hint), index) for index, line in enumerate(line_of))
        if distance[0][0] == distance[1][0]:
            return None, "the drawn line is in the file more than once"
        starts = [starts[distance[0][1]]]
        line_of = [line_of[distance[0][1]]]

    old, _ = squeeze(row["old"])
    new, new_where = squeeze(row["new"])
    head = 0
    while head < min(len(old), len(new)) and old[head] == new[head]:
        head += 1
    tail = 0
    while tail < min(len(old), len(new)) - head and old[-1 - tail] == new[-1 - tail]:
        tail += 1
    if head == len(old) and head == len(new):
        return None, "the new text does not differ from the old"

    # Span of the changed characters in the source and in the new text
    at = starts[0]
    if head < len(old) - tail:
        begin = where[at + head]
        end = where[at + len(old) - tail - 1] + 1
    else:
        begin = end = where[at + head - 1] + 1 if head else where[at]
    if head < len(new) - tail:
        first, last = new_where[head], new_where[len(new) - tail - 1] + 1
        insert = row["new"][first:last]
        # Keep apart the tokens that the new text keeps apart
        if begin > 0 and IDENT.match(source[begin - 1]) and row["new"][first - 1].isspace():
            insert = " " + insert
        if end < len(source) and IDENT.match(source[end]) and row["new"][last:last + 1].isspace():
            insert = insert + " "
    else:
        insert = ""
    return source[:begin] + insert + source[end:], line_of[0]


def run_proof(copy, cmd, timeout):
    """Exit code of a proof tool run in the copy, or None on a time-out."""
    with open(copy / "mutant.log", "w") as log:
        try:
            proc = subprocess.Popen(cmd, cwd=copy, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            log.write(f"{error}\n")
            return -1
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return None


def prove_mutant(row, copy, proof, timeout):
    # The proof reads the gold design from the repository and the gate from the copy
    code = run_proof(copy, ["eqy", "-f", "-d", "eqy", str(proof)], timeout)
    if code is None:
        return row, "timeout", "eqy timed out"
    output = (copy / "mutant.log").read_text(errors="replace")
    if re.search(r"DONE \(PASS, rc=0\)", output) and code == 0:
        return row, "equivalent", "eqy proof"
    if re.search(r"DONE \((FAIL|UNKNOWN)", output):
        return row, "survived", "eqy found no proof"
    return row, "error", "eqy gave no verdict"


def check_miter(row, copy, proof, timeout):
    """Run every task of a SymbiYosys miter of the repository's design and the copy's.

    Each task leaves its own work directory with a status file, and every task
    that the proof lists must pass.
    """
    try:
        listed = subprocess.run(["sby", "--dumptasks", str(proof)], capture_output=True, text=True)
    except OSError:
        return row, "error", "sby did not run"
    tasks = listed.stdout.split()
    if listed.returncode != 0 or not tasks:
        return row, "error", "sby listed no tasks"
    code = run_proof(copy, ["sby", "-f", "-j", "2", "--prefix", "sby/miter", str(proof)], timeout)
    if code is None:
        return row, "timeout", "sby timed out"
    status = {}
    for task in tasks:
        path = copy / "sby" / f"miter_{task}" / "status"
        status[task] = path.read_text().split()[0] if path.exists() and path.read_text().strip() else "MISSING"
    if all(value == "PASS" for value in status.values()) and code == 0:
        return row, "equivalent", f"sby miter, {len(tasks)} tasks"
    failed = [task for task, value in status.items() if value == "FAIL"]
    if failed:
        return row, "survived", "sby miter failed in " + ", ".join(failed)
    return row, "error", "sby gave no verdict: " + ", ".join(f"{t} {v}" for t, v in status.items())


def run_mutant(row, timeout):
    start = time.monotonic()
    row, verdict, note = try_mutant(row, timeout)
    return dict(row, seconds=f"{time.monotonic() - start:.0f} s"), verdict, note


def try_mutant(row, timeout):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in ("rtl", "dv", "syn", "Makefile"):
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("build"))
        else:
            shutil.copy2(source, copy / item)

    target = copy / row["file"]
    source = target.read_text() if target.exists() else ""
    mutated, line = apply_row(source, row)
    if mutated is None:
        return row, "line-gone", line
    target.write_text(mutated)
    row = dict(row, found=str(line))

    proof = PROOFS / f"{row['id']}.eqy"
    if proof.exists():
        return prove_mutant(row, copy, proof, timeout)
    proof = MITERS / f"{row['id']}.sby"
    if proof.exists():
        return check_miter(row, copy, proof, timeout)

    env = dict(os.environ, JOBS="1", TEST_TIMEOUT=str(timeout))
    result = subprocess.run([sys.executable, str(copy / "dv" / "run_tests.py"), "--test", row["test"]],
                            cwd=copy, env=env, capture_output=True, text=True)
    output = result.stdout + result.stderr
    (copy / "mutant.log").write_text(output)
    if re.search(r"^BUILD .*: (build failed|build timed out)", output, re.M):
        return row, "build-error", "no kill"
    if re.search(r"^FAIL .*timed out", output, re.M):
        return row, "timeout", "no kill"
    if re.search(r"^FAIL ", output, re.M):
        return row, "killed", ""
    if re.search(r"^PASS ", output, re.M) and result.returncode == 0:
        return row, "survived", ""
    return row, "error", "the test runner gave no verdict"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append", help="run this unit's rows")
    parser.add_argument("--id", action="append", help="run this row")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "4")))
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--locate", action="store_true",
                        help="only find each row's line in the repository, running nothing")
    opts = parser.parse_args()

    if opts.locate:
        gone = 0
        for row in load_rows():
            path = ROOT / row["file"]
            mutated, line = apply_row(path.read_text() if path.exists() else "", row)
            gone += 1 if mutated is None else 0
            state = f"line {line}" if mutated is not None else f"line gone, {line}"
            print(f"{row['id']}  {row['file']}  {state}")
        print(f"{gone} rows with their line gone")
        return 1 if gone else 0

    units = opts.unit or read_list(ROOT / "dv" / "mutants" / "ci_units.txt")
    waived = {line.split()[0] for line in read_list(ROOT / "dv" / "mutants" / "waivers.txt")}
    if opts.id:
        rows = [row for row in load_rows() if row["id"] in opts.id]
    else:
        rows = [row for row in load_rows() if row["unit"] in units]
    if not rows:
        print("error: no mutant rows for the selected units")
        return 1

    # Rows run in parallel, each with its own copy, and report as they finish
    started = time.monotonic()
    failed = 0
    results = []
    with ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futures = [pool.submit(run_mutant, row, opts.timeout) for row in rows]
        for future in as_completed(futures):
            row, verdict, note = future.result()
            results.append((row, verdict, note))
            ok = verdict in ("killed", "equivalent") or (verdict == "survived" and row["id"] in waived)
            failed += 0 if ok else 1
            print(f"{row['id']}  {row['unit']:10} {verdict:11} {row['test']:12} "
                  f"{row['file']}:{row.get('found', row['line'])}  {row['op']}  {row['seconds']}  {note}",
                  flush=True)
    killed = sum(1 for _, verdict, _ in results if verdict == "killed")
    equivalent = sum(1 for _, verdict, _ in results if verdict == "equivalent")
    print(f"{killed} of {len(results)} mutants killed, {equivalent} proved equivalent")
    print(f"{len(results) - failed} passed, {failed} failed, "
          f"{(time.monotonic() - started) / 60:.1f} minutes with {opts.jobs} rows at a time")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
