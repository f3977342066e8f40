#!/usr/bin/env python3
"""Apply each row of mutants.tsv to a copy of the RTL and run its test."""

import argparse
import concurrent.futures
import contextlib
import os
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVED = os.path.join(ROOT, "dv", "mutants", "waived.tsv")
SURVIVORS = os.path.join(ROOT, "dv", "mutants", "survivors.tsv")


def read_rows(path):
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    rows.append(line.rstrip("\n").split("\t"))
    return rows


def locate(lines, number, old):
    """Line index of the drawn text, near its drawn line number."""
    index = number - 1
    if 0 <= index < len(lines) and lines[index].strip() == old:
        return index
    hits = [i for i, text in enumerate(lines) if text.strip() == old]
    if len(hits) == 1:
        return hits[0]
    return None


# A top-level bench build takes 2 to 3 GB, so fewer of them than runs go at
# once. Unit benches are small and are limited only by the pool.
GROUP_SLOTS = threading.Semaphore(3)


def set_group_slots(count):
    global GROUP_SLOTS
    GROUP_SLOTS = threading.Semaphore(count)


def bench_of(test):
    """The bench that runs a test, from the test lists."""
    for name in ("tests.txt", "tests_long.txt"):
        for row in read_rows(os.path.join(ROOT, "dv", name)):
            fields = " ".join(row).split()
            if len(fields) > 1 and fields[0] == test:
                return fields[1]
    return None


def run_row(row, build, coverage):
    """Verdict, bench, build seconds and run seconds of one row."""
    start = time.time()
    bench = bench_of(row[5])
    if bench is None:
        return "not run: its test is in no test list", "-", 0.0, 0.0
    verdict, built = check_row(row, build, coverage)
    return verdict, bench, built - start, time.time() - built


def check_row(row, build, coverage):
    ident, path, number, _kind, _unit, test, old, new = row
    work = os.path.join(build, ident)
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git"))
    target = os.path.join(work, path)
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = locate(lines, int(number), old)
    if index is None:
        return "line gone", time.time()
    lines[index] = lines[index].replace(old, new)
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    # Only the bench of the row's test is built, like the test run, so the
    # compiler cache holds every object the mutant leaves unchanged
    env = dict(os.environ, CJ_BUILD_JOBS=os.environ.get("CJ_BUILD_JOBS", "2"))
    runner = [sys.executable, os.path.join(work, "dv", "run_tests.py"), "--build", os.path.join(work, "build"),
              "--jobs", "1", "--timeout", "2400"] + (["--coverage"] if coverage else [])
    slots = GROUP_SLOTS if bench_of(test).startswith("tb_top") else contextlib.nullcontext()
    with slots:
        built = subprocess.run(runner + ["--build-only", test], cwd=work, capture_output=True, text=True, env=env)
    finished = time.time()
    if built.returncode != 0:
        shutil.rmtree(work, ignore_errors=True)
        return "does not build", finished
    result = subprocess.run(runner + ["--no-build", test], cwd=work, capture_output=True, text=True, env=env)
    out = result.stdout.splitlines()
    shutil.rmtree(work, ignore_errors=True)
    # A wall-clock time-out is no kill; the testbench's cycle watchdog is one
    if any("exit timeout" in l for l in out):
        return "survived (wall-clock time-out)", finished
    return ("killed" if result.returncode != 0 else "survived"), finished


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--tests", default="", help="comma list of tests whose mutants run")
    # Two copies at least, so that a test run on two cores does not leave
    # the other core idle
    parser.add_argument("--jobs", type=int, default=max(2, len(os.sched_getaffinity(0)) - 1))
    parser.add_argument("--builds", type=int, default=3,
                        help="top-level bench builds at once")
    parser.add_argument("--coverage", action="store_true",
                        help="build the copies with line and user coverage")
    parser.add_argument("ids", nargs="*")
    opts = parser.parse_args()
    set_group_slots(opts.builds)
    enabled = set(opts.tests.split(",")) if opts.tests else None
    waived = {row[0]: row[1] for row in read_rows(WAIVED)}
    listed = {row[0]: row[1] for row in read_rows(SURVIVORS)}

    rows = [row for row in read_rows(TABLE) if not opts.ids or row[0] in opts.ids]
    # Waived rows are decided already; running one may only end by the wall clock
    chosen = [row for row in rows if (enabled is None or row[5] in enabled) and row[0] not in waived]
    # Top-level rows first, so that the unit rows fill the tail
    chosen.sort(key=lambda row: not (bench_of(row[5]) or "").startswith("tb_top"))
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        verdicts = dict(zip((row[0] for row in chosen),
                            pool.map(lambda row: run_row(row, opts.build, opts.coverage), chosen)))

    killed = survived = skipped = 0
    for row in rows:
        ident, unit, test = row[0], row[4], row[5]
        timing = ""
        if ident in waived:
            verdict = f"waived, not run: {waived[ident]}"
        elif ident in verdicts:
            verdict, bench, build_secs, run_secs = verdicts[ident]
            timing = f" ({bench}, build {build_secs:.0f} s, run {run_secs:.0f} s)"
        else:
            verdict = "not run: its test is not in this run"
        if verdict == "killed":
            killed += 1
        elif verdict.startswith("survived") and ident in waived:
            verdict = f"survived, waived: {waived[ident]}"
            skipped += 1
        elif verdict.startswith("survived") and ident in listed:
            verdict = f"survived, known issue: {listed[ident]}"
            skipped += 1
        elif verdict.startswith("survived"):
            survived += 1
        else:
            skipped += 1
        print(f"{ident} {unit:5} {test:14} {verdict}{timing}")

    print(f"mutants: {killed} passed, {survived} failed, {skipped} skipped")
    cache = os.environ.get("CJ_CCACHE_DIR")
    if cache and shutil.which("ccache"):
        subprocess.run(["ccache", "--show-stats"], env=dict(os.environ, CCACHE_DIR=os.path.abspath(cache)))
    return 1 if survived or not killed else 0


if __name__ == "__main__":
    sys.exit(main())
