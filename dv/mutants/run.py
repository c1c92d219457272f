#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
"""Run the rows of dv/mutants/mutants.tsv whose unit is listed in
dv/mutants/ci_units.txt (or the units named with --unit, or the rows named
with --row).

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
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
PROOFS = ROOT / "dv" / "mutants" / "eqy"

sys.path.insert(0, str(ROOT / "dv"))
from run_tests import read_list  # noqa: E402


def load_rows():
    lines = TABLE.read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def prove_mutant(row, copy, proof, timeout):
    # The proof reads the gold design from the repository and the gate from the copy
    with open(copy / "mutant.log", "w") as log:
        try:
            proc = subprocess.Popen(["eqy", "-f", "-d", "eqy", str(proof)], cwd=copy, stdout=log,
                                    stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                    start_new_session=True)
        except OSError as error:
            log.write(f"{error}\n")
            return row, "error", "eqy did not run"
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return row, "timeout", "eqy timed out"
    output = (copy / "mutant.log").read_text(errors="replace")
    if re.search(r"DONE \(PASS, rc=0\)", output) and code == 0:
        return row, "equivalent", "eqy proof"
    if re.search(r"DONE \((FAIL|UNKNOWN)", output):
        return row, "survived", "eqy found no proof"
    return row, "error", "eqy gave no verdict"


def run_mutant(row, timeout):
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
    text = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(text) or text[number - 1].strip() != row["old"]:
        # The line may have moved with later edits, but it must still be unique
        matches = [i + 1 for i, line in enumerate(text) if line.strip() == row["old"]]
        if len(matches) != 1:
            return row, "line-gone", "the drawn line is not in the file once"
        number = matches[0]
    indent = text[number - 1][:len(text[number - 1]) - len(text[number - 1].lstrip())]
    text[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(text))

    proof = PROOFS / f"{row['id']}.eqy"
    if proof.exists():
        return prove_mutant(row, copy, proof, timeout)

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
    parser.add_argument("--row", action="append", help="run this row only (an id such as M51)")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "4")))
    parser.add_argument("--timeout", type=int, default=600)
    opts = parser.parse_args()

    units = opts.unit or read_list(ROOT / "dv" / "mutants" / "ci_units.txt")
    waived = {line.split()[0] for line in read_list(ROOT / "dv" / "mutants" / "waivers.txt")}
    rows = [row for row in load_rows() if row["unit"] in units]
    if opts.row:
        rows = [row for row in load_rows() if row["id"] in opts.row]
    if not rows:
        print("error: no mutant rows for the selected units")
        return 1

    with ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        results = list(pool.map(lambda row: run_mutant(row, opts.timeout), rows))

    failed = 0
    for row, verdict, note in results:
        ok = verdict in ("killed", "equivalent") or (verdict == "survived" and row["id"] in waived)
        failed += 0 if ok else 1
        print(f"{row['id']}  {row['unit']:10} {verdict:11} {row['test']:12} "
              f"{row['file']}:{row['line']}  {row['op']}  {note}")
    killed = sum(1 for _, verdict, _ in results if verdict == "killed")
    equivalent = sum(1 for _, verdict, _ in results if verdict == "equivalent")
    print(f"{killed} of {len(results)} mutants killed, {equivalent} proved equivalent")
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
