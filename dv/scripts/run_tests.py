#!/usr/bin/env python3
# =============================================================================
# run_tests.py : Build and run the Verilator test benches
# =============================================================================
"""Builds each test bench folder with Verilator and runs every line of its
tests.txt. A run passes when it prints 'PASS <name>' and exits 0. Runs listed
in dv/known_failures.txt are reported but do not fail the suite."""

import argparse
import concurrent.futures as futures
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
VERILATOR_FLAGS = [
    "--binary", "--assert", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Irtl", "-Idv/tb", "--output-split", "20000",
]
# The transaction layer's benches, and the receiver's, expand every waiting
# test task in full, so their C++ takes many minutes to optimize while their
# runs take seconds
BENCH_SIM_OPT = {"tl": "-O0", "tl_sys": "-O0", "tl_rx": "-O0"}
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]


def read_known():
    known = {}
    path = ROOT / "dv" / "known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def read_tests(bench, tags, only=()):
    runs = []
    for line in (bench / "tests.txt").read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split()
        tag = None
        if words[0].startswith("@"):
            tag = words.pop(0)[1:]
        if tag and tag not in tags:
            continue
        if only and words[0] not in only:
            continue
        runs.append((words[0], words[1:]))
    return runs


def build(bench, build_dir, jobs, coverage=False):
    top = "tb_" + bench.name
    if not (bench / f"{top}.sv").exists():
        tops = sorted(p.stem for p in bench.glob("tb_*.sv"))
        top = tops[0]
    opt = os.environ.get("PYL_SIM_OPT", BENCH_SIM_OPT.get(bench.name, "-O1"))
    flags = VERILATOR_FLAGS + ["-CFLAGS", opt] + (COVERAGE_FLAGS if coverage else [])
    cmd = ["verilator", *flags, "-j", str(jobs), "--top-module", top,
           "-f", str(bench / "tb.f"), "-Mdir", str(build_dir), "-o", "sim"]
    log = build_dir.parent / f"{bench.name}.build.log"
    build_dir.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    return result.returncode == 0, log


def run(bench, build_dir, name, args, timeout, coverage=False):
    log = build_dir.parent / f"{bench.name}.{name}.log"
    cmd = [str(build_dir / "sim"), "+verilator+rand+reset+2", "+verilator+seed+1", *args]

    # One data file per run, removed first so a crashed run leaves none
    if coverage:
        data = build_dir.parent / "coverage" / f"{name}.dat"
        data.parent.mkdir(parents=True, exist_ok=True)
        data.unlink(missing_ok=True)
        cmd.append(f"+verilator+coverage+file+{data}")
    start = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        text = log.read_text(errors="replace")
        passed = result.returncode == 0 and re.search(rf"^PASS {re.escape(name)}\b", text, re.M)
        failed = re.search(r"^FAIL|%Error|Assertion failed|assertion .* failed", text, re.M)
        ok = bool(passed) and not failed
        reason = "" if ok else (failed.group(0) if failed else f"exit {result.returncode}, no PASS line")
    except subprocess.TimeoutExpired:
        text = log.read_text(errors="replace") if log.exists() else ""
        ok, reason = False, f"wall-clock limit of {timeout} s"
    measures = [l for l in text.splitlines() if l.startswith("MEASURE")]
    return ok, reason, measures, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("benches", nargs="*", help="bench folders, default: all")
    parser.add_argument("--tags", default="", help="comma-separated extra tags to run")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2),
                        help="benches built and runs started at once")
    parser.add_argument("--only", default="", help="comma-separated test names, default: every test")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and cover-property coverage, one .dat per run")
    args = parser.parse_args()

    tags = set(t for t in args.tags.split(",") if t)
    only = set(t for t in args.only.split(",") if t)
    benches = [ROOT / b for b in args.benches] if args.benches else (
        sorted((ROOT / "dv" / "unit").glob("*/tests.txt")) + sorted((ROOT / "dv").glob("*/tests.txt")))
    benches = [b.parent if b.name == "tests.txt" else b for b in benches]
    known = read_known()
    build_root = ROOT / args.build

    passed = failed = expected = 0
    unexpected_pass = []
    with futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        builds = {b: pool.submit(build, b, build_root / b.name / "obj", 2, args.coverage)
                  for b in benches}
        for bench in benches:
            ok, log = builds[bench].result()
            rel = bench.relative_to(ROOT / "dv")
            runs = read_tests(bench, tags, only)
            if not ok:
                # A listed failure is expected of its run, never of the build
                for name, _ in runs:
                    key = f"{rel}/{name}"
                    failed += 1
                    print(f"FAIL  {key}: build failed, see {os.path.relpath(log, ROOT)}")
                continue
            jobs_run = {pool.submit(run, bench, build_root / bench.name / "obj", n, a, args.timeout,
                                    args.coverage): n
                        for n, a in runs}
            for job in futures.as_completed(jobs_run):
                name = jobs_run[job]
                ok, reason, measures, seconds, log = job.result()
                key = f"{rel}/{name}"
                for line in measures:
                    print(f"      {line}")
                if ok and key in known:
                    unexpected_pass.append(key)
                    passed += 1
                    print(f"PASS  {key} ({seconds:.0f} s, listed as known failure)")
                elif ok:
                    passed += 1
                    print(f"PASS  {key} ({seconds:.0f} s)")
                elif key in known:
                    expected += 1
                    print(f"XFAIL {key}: {reason} ({known[key]})")
                else:
                    failed += 1
                    print(f"FAIL  {key}: {reason}, see {os.path.relpath(log, ROOT)}")

    if only and passed + failed + expected == 0:
        print("no test matched " + ",".join(sorted(only)))
        return 1
    print(f"known failures: {expected}")
    if unexpected_pass:
        print("listed as known failures but passed: " + " ".join(unexpected_pass))
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
