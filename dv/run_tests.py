#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run unit and top-level tests
# =============================================================================

import argparse
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "test"
RTL_F = "rtl/gv.f"
ASAP7_F = "rtl/gv_asap7.f"
WAIVERS = "rtl/lint/verilator.vlt"

BUILD_PARAMS = {
    "default": {"PAIRWISE_EN": 1, "SPY_EN": 1, "MULTICLASS_EN": 1},
    "min": {"PAIRWISE_EN": 0, "SPY_EN": 0, "MULTICLASS_EN": 0},
}

VERILATOR_COMMON = [
    "verilator", "--assert", "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-lint", "-Wno-style",
]

# Verilator's own closing report, printed after the testbench's last line
SIM_TRAILER = re.compile(r"^- (\S+:\d+: (Second )?[Vv]erilog \$finish|S i m u l a t i o n|Verilator: )")


class Run:
    def __init__(self, test, label, cmd, build):
        self.test = test
        self.label = label
        self.cmd = cmd
        self.build = build
        self.log = build.dir / f"run_{label.replace(' ', '_')}.log"


class Build:
    def __init__(self, name, directory, cmd):
        self.name = name
        self.dir = directory
        self.cmd = cmd
        self.ok = False
        self.message = ""


def read_list(path):
    """Non-empty lines of a text file, with # comments removed."""
    if not path.exists():
        return []
    lines = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            lines.append(line)
    return lines


def run_command(cmd, log, timeout):
    """Run cmd from the repository root into log. Returns (exit code, timed out)."""
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            return proc.wait(timeout=timeout), False
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return -1, True


def last_line(log):
    lines = [line.strip() for line in log.read_text(errors="replace").splitlines()]
    lines = [line for line in lines if line and not SIM_TRAILER.match(line)]
    return lines[-1] if lines else ""


# =============================================================================
# Discovery
# =============================================================================

def extra_args(path):
    """Flags and files of a test's extra.f, less the files rtl/gv.f already lists."""
    if not path.exists():
        return []
    listed = set(read_list(ROOT / RTL_F))
    args = []
    for line in path.read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if line and line not in listed:
            args.append(line)
    return args


def unit_tests(builds, runs):
    for tb_dir in sorted((ROOT / "dv" / "unit").glob("*/")):
        name = tb_dir.name
        tb = tb_dir / f"tb_{name}.sv"
        if not tb.exists():
            continue
        out = BUILD / name
        cmd = VERILATOR_COMMON + [
            "--binary", "--timing", "--timescale", "1ns/1ps", "-j", "2",
            "-f", RTL_F, WAIVERS,
        ]
        cmd += extra_args(tb_dir / "extra.f")
        cmd += [str(tb.relative_to(ROOT)), "--top-module", f"tb_{name}",
                "-Mdir", str(out), "-o", f"tb_{name}"]
        build = Build(name, out, cmd)
        builds.append(build)
        seeds = read_list(tb_dir / "seeds.txt") or ["1"]
        for seed in seeds:
            if not seed.isdigit():
                raise SystemExit(f"error: {tb_dir}/seeds.txt: bad seed '{seed}'")
            runs.append(Run(name, f"{name} seed={seed}",
                            [str(out / f"tb_{name}"), "+verilator+rand+reset+2",
                             f"+verilator+seed+{seed}", f"+seed={seed}", "+verilator+quiet"],
                            build))


def top_tests(builds, runs, listing):
    if not listing.exists():
        return
    harness = {}
    for line in read_list(listing):
        fields = line.split()
        if len(fields) < 2 or fields[1] not in BUILD_PARAMS:
            raise SystemExit(f"error: {listing.relative_to(ROOT)}: bad line '{line}'")
        name, build_name, args = fields[0], fields[1], fields[2:]
        if build_name not in harness:
            out = BUILD / f"top_{build_name}"
            sources = sorted((ROOT / "dv" / "top").glob("*.cpp"))
            sources += sorted((ROOT / "dv" / "top" / "model").glob("*.cpp"))
            params = BUILD_PARAMS[build_name]
            # The harness runs the RAM wrappers on the ASAP7 macro models
            cmd = VERILATOR_COMMON + [
                "--cc", "--exe", "--build", "-j", "4",
                "-CFLAGS", "-O2 -std=c++17",
                "-CFLAGS", f"-I{ROOT / 'dv' / 'top'} -I{ROOT / 'dv' / 'top' / 'model'}",
                "-DGV_ASAP7", "-f", ASAP7_F,
                "-f", RTL_F, WAIVERS, "--top-module", "gv_top",
                "-Mdir", str(out), "-o", "Vgv_top",
            ]
            # The harness sees the build's parameters as macros
            for key, value in params.items():
                cmd += [f"-G{key}={value}", "-CFLAGS", f"-DGV_{key}={value}"]
            cmd += [str(src.relative_to(ROOT)) for src in sources]
            harness[build_name] = Build(f"top_{build_name}", out, cmd)
            builds.append(harness[build_name])
        build = harness[build_name]
        runs.append(Run(name, name, [str(build.dir / "Vgv_top")] + args
                        + ["+verilator+rand+reset+2"], build))


def agreement_test(builds, runs, scale):
    """Float64 agreement of the accept bits, on the default build's harness."""
    build = next((b for b in builds if b.name == "top_default"), None)
    if build is None:
        raise SystemExit("error: the agreement test needs the default top-level build")
    out = ROOT / "build" / "agreement" / scale
    runs.append(Run("agreement", "agreement",
                    [sys.executable, "dv/scripts/agreement.py", "--harness", str(build.dir / "Vgv_top"),
                     "--scale", scale, "--out", str(out)], build))


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="Build and run the unit and top-level tests.")
    parser.add_argument("--test", help="run only the test of this name")
    parser.add_argument("--full", action="store_true",
                        help="run the long top-level tests of dv/top/tests_full.txt only")
    parser.add_argument("--agreement", choices=["quick", "full"], default="quick",
                        help="event count of the float64 agreement test")
    opts = parser.parse_args()

    jobs = int(os.environ.get("JOBS", "4"))
    timeout = float(os.environ.get("TEST_TIMEOUT", "900"))
    known = set(read_list(ROOT / "dv" / "known_failures.txt"))

    builds, runs = [], []
    if not opts.full:
        unit_tests(builds, runs)
    unit_count = len(runs)
    listing = "tests_full.txt" if opts.full else "tests.txt"
    top_tests(builds, runs, ROOT / "dv" / "top" / listing)
    if not opts.full:
        agreement_test(builds, runs, opts.agreement)
    print(f"{unit_count} unit runs, {len(runs) - unit_count} top runs")
    unit_names = {run.test for run in runs[:unit_count]}
    top_names = [run.test for run in runs[unit_count:]]
    clashes = unit_names.intersection(top_names) | {n for n in top_names if top_names.count(n) > 1}
    if clashes:
        print(f"error: test names used twice: {' '.join(sorted(clashes))}")
        return 1

    if opts.test:
        runs = [run for run in runs if run.test == opts.test]
        if not runs:
            print(f"error: no test named '{opts.test}'")
            return 1
        needed = {id(run.build) for run in runs}
        builds = [build for build in builds if id(build) in needed]
    if not runs:
        print("error: no tests found")
        return 1

    # Ensembles named by the top-level tests
    if any(run.build.name.startswith("top_") for run in runs):
        prepare = subprocess.run([sys.executable, str(ROOT / "dv" / "top" / "prepare.py"),
                                  "--out", str(ROOT / "build" / "top" / "ensembles"),
                                  str(ROOT / "dv" / "top" / listing)],
                                 cwd=ROOT, capture_output=True, text=True)
        if prepare.returncode != 0:
            print(prepare.stdout + prepare.stderr)
            print("error: dv/top/prepare.py failed")
            return 1

    # Builds
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {}
        for build in builds:
            build.dir.mkdir(parents=True, exist_ok=True)
            futures[pool.submit(run_command, build.cmd, build.dir / "build.log", timeout)] = build
        for future in as_completed(futures):
            build = futures[future]
            code, timed_out = future.result()
            build.ok = code == 0 and not timed_out
            if timed_out:
                build.message = "build timed out"
            elif code != 0:
                build.message = f"build failed ({code})"
            state = "ok" if build.ok else build.message
            print(f"BUILD  {build.name}: {state}  [{(build.dir / 'build.log').relative_to(ROOT)}]",
                  flush=True)

    # Runs
    results = {}

    def execute(run):
        if not run.build.ok:
            return False, run.build.message, 0.0
        start = time.monotonic()
        code, timed_out = run_command(run.cmd, run.log, timeout)
        elapsed = time.monotonic() - start
        if timed_out:
            return False, f"timed out after {timeout:.0f} s", elapsed
        if code != 0:
            return False, f"exit status {code}", elapsed
        if "TEST PASSED" not in last_line(run.log):
            return False, "no TEST PASSED on the last line", elapsed
        return True, "", elapsed

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(execute, run): run for run in runs}
        for future in as_completed(futures):
            run = futures[future]
            passed, reason, elapsed = future.result()
            xfail = run.test in known
            if passed:
                state = "XPASS" if xfail else "PASS"
            else:
                state = "XFAIL" if xfail else "FAIL"
            results[run.label] = state
            detail = f"  {reason}" if reason else ""
            log = run.log if run.log.exists() else run.build.dir / "build.log"
            print(f"{state:5}  {run.label} ({elapsed:.1f} s){detail}  [{log.relative_to(ROOT)}]",
                  flush=True)

    counts = {state: list(results.values()).count(state)
              for state in ("PASS", "FAIL", "XFAIL", "XPASS")}
    print(f"{counts['XFAIL']} xfail, {counts['XPASS']} xpass")
    print(f"{counts['PASS'] + counts['XPASS']} passed, {counts['FAIL']} failed")
    return 1 if counts["FAIL"] else 0


if __name__ == "__main__":
    sys.exit(main())
