#!/usr/bin/env python3
"""Build the testbenches of a test list and run its tests."""

import argparse
import concurrent.futures
import heapq
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# Every generated file is compiled on its own (no file groups), whatever the
# job count. Without the DFG pass Verilator keeps the set of members of the
# model when a mutant changes an expression, so a mutant copy regenerates a
# few files and the shared header unchanged, and the compiler cache serves it
# the rest of the build of make test. With the DFG pass its numbered
# temporaries shift and every file of the copy is compiled again.
VERILATOR = [
    "verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
    "-Wno-style", "-O2", "-fno-dfg", "--x-assign", "unique", "--x-initial", "unique",
    "--output-groups", "0", "-CFLAGS", "-O1",
]

# Code that runs once (constructors, coverage point registration) is built at
# -O0 and without the precompiled header made at -O1. With coverage one
# function registers some 40,000 points, which takes GCC most of a build at -O1.
for pattern in ("%__Slow.o", "%_Slow_0.o", "%_Slow_1.o"):
    VERILATOR += ["-MAKEFLAGS", f"--eval={pattern}:CPPFLAGS+=-O0",
                  "-MAKEFLAGS", f"--eval={pattern}:VK_PCH_I_SLOW="]

def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                entries.append(shlex.split(line))
    return entries


def read_seconds(path):
    """Run time of each test in a recent make test, used only to order the work."""
    seconds = {}
    if os.path.exists(path):
        for entry in read_list(path):
            if len(entry) != 2 or not entry[1].replace(".", "", 1).isdigit():
                raise SystemExit(f"{path}: expected a test name and its seconds: {' '.join(entry)}")
            seconds[entry[0]] = float(entry[1])
    return seconds


# The error kinds of fail() in tb_top
ERROR_KINDS = ("check", "latency", "port_gap", "both_ports")


def read_known(path):
    """Listed tests, each with the error kinds it may fail with and its reason."""
    known = {}
    if os.path.exists(path):
        for entry in read_list(path):
            if entry[0].startswith("coverage:"):
                continue
            kinds = entry[1].split(",") if len(entry) > 2 else []
            if not kinds or any(kind not in ERROR_KINDS for kind in kinds):
                raise SystemExit(f"{path}: expected a test name, its error kinds ({', '.join(ERROR_KINDS)}) "
                                 f"joined by commas, and a reason: {' '.join(entry)}")
            known[entry[0]] = (set(kinds), " ".join(entry[2:]))
    return known


TAGGED_ERROR = re.compile(r"ERROR \[(\w+)\] @\d+: ")
ERRORS_BY_KIND = re.compile(r"errors by kind:((?: \w+ \d+)+)$")


def unlisted_failure(log, code, post_ok, kinds):
    """Why a listed test's failure is not the one its line names, or None if it is."""
    if code != 0:
        return f"the run ended with exit {code}"
    if post_ok is False:
        return "its post-check failed"
    with open(log) as handle:
        lines = [line.strip() for line in handle.read().splitlines()]
    for line in lines:
        # Verilator prints a failed assertion and $fatal this way
        if "%Error" in line or "%Fatal" in line or "Assertion failed" in line:
            return f"the simulator reported {line}"
        if "cycle watchdog expired" in line:
            return "the cycle watchdog expired"
    counts = [match for match in map(ERRORS_BY_KIND.match, lines) if match]
    if len(counts) != 1 or "FAIL" not in lines:
        return "the testbench did not report its errors by kind"
    fields = counts[0].group(1).split()
    reported = {kind for kind, count in zip(fields[::2], fields[1::2]) if int(count) > 0}
    if not reported:
        return "it reported no error"
    if reported - kinds:
        return "it reported errors of kind " + ", ".join(sorted(reported - kinds))
    for line in lines:
        if line.startswith("ERROR"):
            match = TAGGED_ERROR.match(line)
            if not match or match.group(1) not in kinds:
                return f"it reported {line}"
    return None


COVERAGE = ["--coverage-line", "--coverage-user", "dv/coverage.vlt"]


def build(bench, build_dir, coverage=False, jobs="2"):
    """Compile one testbench; bench is a line of dv/benches.txt."""
    name, top, *sources = bench
    out_dir = os.path.join(build_dir, name)
    os.makedirs(out_dir, exist_ok=True)
    cmd = VERILATOR + (COVERAGE if coverage else []) + ["-j", jobs, "--Mdir", out_dir,
                                                        "--top-module", top, "-o", name]
    # Sources are named relative to the root, so that the generated C++ of
    # two copies of the tree is the same text and the compiler cache hits
    for src in sources:
        src = src.replace("${CJ_ROOT}", ".")
        cmd += src.split() if src.startswith("-") else [src]
    # Extra Verilator options last, for example "-CFLAGS -O0" for a quick build
    cmd += shlex.split(os.environ.get("CJ_VERILATOR_FLAGS", ""))
    env = dict(os.environ, CJ_ROOT=".")
    cache = os.environ.get("CJ_CCACHE_DIR")
    if cache and shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_DIR=os.path.abspath(cache), CCACHE_MAXSIZE="20G",
                   CCACHE_NOHASHDIR="1", CCACHE_SLOPPINESS="pch_defines,time_macros")
    log = os.path.join(out_dir, "build.log")
    start = time.time()
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, env=env)
    return name, result.returncode, log, time.time() - start


def post_check(post, log, timeout):
    """Run a test's post-check script and append its output to the log."""
    python = os.environ.get("PYTHON", "python3")
    cmd = [python, os.path.join(ROOT, post[0])] + post[1:]
    try:
        with open(log, "a") as handle:
            handle.write("post-check: " + " ".join(post) + "\n")
            handle.flush()
            result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        return result.returncode == 0
    except (OSError, subprocess.TimeoutExpired) as exc:
        with open(log, "a") as handle:
            handle.write(f"post-check failed to run: {exc}\n")
        return False


def run(test, build_dir, timeout, coverage=False):
    name, bench, *args = test
    exe = os.path.join(build_dir, bench, bench)
    log = os.path.join(build_dir, "logs", name + ".log")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    args = [a.replace("${BUILD}", build_dir) for a in args]
    post = []
    post_ok = None
    if "--post" in args:
        split = args.index("--post")
        args, post = args[:split], args[split + 1:]
    if coverage:
        data = coverage_file(build_dir, name)
        os.makedirs(os.path.dirname(data), exist_ok=True)
        if os.path.exists(data):
            os.remove(data)
        args.append("+verilator+coverage+file+" + data)
    start = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run([exe] + args, cwd=ROOT, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=timeout,
                                    env=dict(os.environ, CJ_ROOT=ROOT, CJ_BUILD=build_dir,
                                             CJ_TEST=name))
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    with open(log) as handle:
        text = handle.read()
    lines = [l for l in text.splitlines() if l.strip()]
    verdict = "PASS" if (code == 0 and any(l.strip() == "PASS" for l in lines)
                         and not any(l.strip() == "FAIL" for l in lines)) else "FAIL"
    if post and code != "timeout":
        post_ok = post_check(post, log, timeout)
        if not post_ok:
            verdict = "FAIL"
    # Data of a run that crashed or timed out is not used
    if coverage and (not isinstance(code, int) or code < 0) and os.path.exists(
            coverage_file(build_dir, name)):
        os.remove(coverage_file(build_dir, name))
    if coverage and not os.path.exists(coverage_file(build_dir, name)):
        with open(log, "a") as handle:
            handle.write("coverage data missing\n")
        verdict, code = "FAIL", "no coverage"
    return name, verdict, code, log, post_ok, time.time() - start


def write_verdicts(build_dir, verdicts):
    """Verdicts of this run, kept next to its coverage data for the report."""
    path = os.path.join(build_dir, "coverage", "verdicts.txt")
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as handle:
        for name in sorted(verdicts):
            handle.write(f"{name} {verdicts[name]}\n")


def coverage_file(build_dir, name):
    return os.path.join(build_dir, "coverage", name + ".dat")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--list", default=os.path.join("dv", "tests.txt"),
                        help="test list, relative to the project root")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage and keep one data file per test")
    parser.add_argument("--build-only", action="store_true")
    parser.add_argument("--no-build", action="store_true",
                        help="run the executables already in the build folder")
    parser.add_argument("tests", nargs="*")
    opts = parser.parse_args()

    benches = read_list(os.path.join(ROOT, "dv", "benches.txt"))
    tests = read_list(os.path.join(ROOT, opts.list))
    known = read_known(os.path.join(ROOT, "dv", "known_issues.txt"))
    if opts.tests:
        unlisted = set(opts.tests) - {t[0] for t in tests}
        for name in sorted(unlisted):
            print(f"ERROR: test {name} is not in {opts.list}", flush=True)
        if unlisted:
            return 1
        tests = [t for t in tests if t[0] in opts.tests]
    names = {b[0] for b in benches}
    unknown = {t[0] for t in tests if t[1] not in names}
    for test in tests:
        if test[0] in unknown:
            print(f"ERROR: test {test[0]} names bench {test[1]}, which dv/benches.txt does not define",
                  flush=True)
    needed = {t[1] for t in tests}
    benches = [] if opts.no_build else [b for b in benches if b[0] in needed]

    # Order of the work only: a test missing from the times file counts as a minute
    recorded = read_seconds(os.path.join(ROOT, "dv", "test_seconds.txt"))
    seconds = {t[0]: recorded.get(t[0], 60.0) for t in tests}
    weight = {}
    for test in tests:
        weight[test[1]] = weight.get(test[1], 0) + seconds[test[0]]
    benches.sort(key=lambda b: -weight.get(b[0], 0))
    builders = max(1, opts.jobs // 2)
    cores = len(os.sched_getaffinity(0))
    build_jobs = os.environ.get("CJ_BUILD_JOBS", str(max(1, cores // builders)))
    # The heaviest bench gets every core, because every top-level test waits
    # for it while the unit benches are small
    first_jobs = os.environ.get("CJ_BUILD_JOBS", str(cores))

    # READY QUEUE
    # A free runner takes the longest test of the benches built so far, so
    # the unit tests fill the tail behind the top-level tests
    jobs = [None] * len(tests)
    ready = []
    ready_lock = threading.Lock()
    run_pool = concurrent.futures.ThreadPoolExecutor(opts.jobs)

    def run_next():
        with ready_lock:
            _, index = heapq.heappop(ready)
        try:
            jobs[index].set_result(run(tests[index], opts.build, opts.timeout, opts.coverage))
        except Exception as exc:
            jobs[index].set_exception(exc)

    def start(bench):
        for index, test in enumerate(tests):
            if test[1] == bench:
                jobs[index] = concurrent.futures.Future()
                with ready_lock:
                    heapq.heappush(ready, (-seconds[test[0]], index))
                run_pool.submit(run_next)

    # BUILD
    failed_builds = False
    if opts.no_build:
        for bench in sorted(needed):
            if os.path.exists(os.path.join(opts.build, bench, bench)):
                start(bench)
    with concurrent.futures.ThreadPoolExecutor(builders) as pool:
        pending = [pool.submit(build, b, opts.build, opts.coverage, first_jobs if i == 0 else build_jobs)
                   for i, b in enumerate(benches)]
        for done in concurrent.futures.as_completed(pending):
            name, code, log, secs = done.result()
            print(f"build {name}: {'ok' if code == 0 else 'FAILED'} ({secs:.0f} s)", flush=True)
            if code != 0:
                failed_builds = True
                with open(log) as handle:
                    sys.stdout.write("".join(handle.readlines()[-30:]))
            elif not opts.build_only:
                start(name)
    if opts.build_only:
        run_pool.shutdown()
        return 1 if failed_builds or unknown else 0

    # RESULTS
    passed = failed = expected = 0
    verdicts = {}
    with run_pool:
        for test, job in zip(tests, jobs):
            if job is None:
                code = "unknown bench" if test[0] in unknown else "not built"
                name, verdict, log, post_ok, secs = test[0], "FAIL", "-", None, 0.0
            else:
                name, verdict, code, log, post_ok, secs = job.result()
            note = ""
            if verdict == "PASS":
                passed += 1
                if name in known:
                    note = " listed in dv/known_issues.txt, so its line may be out of date"
            elif name in known:
                kinds, reason = known[name]
                why = "it did not run" if log == "-" else unlisted_failure(log, code, post_ok, kinds)
                if why is None:
                    expected += 1
                    note = f" known issue ({','.join(sorted(kinds))}): {reason}"
                else:
                    failed += 1
                    note = f" listed for {','.join(sorted(kinds))} errors only, but {why}"
            else:
                failed += 1
            print(f"{verdict} {name} ({secs:.0f} s, exit {code}){note}", flush=True)
            verdicts[name] = verdict
            if verdict == "FAIL" and log != "-":
                with open(log) as handle:
                    tail = [line for line in handle.read().splitlines() if line.strip()][-15:]
                print("    " + "\n    ".join(tail))

    if opts.coverage:
        write_verdicts(opts.build, verdicts)
    if expected:
        print(f"known issues: {expected} listed test(s) failed as expected")
    print(f"tests: {passed} passed, {failed} failed")
    return 1 if failed or failed_builds or not (passed or expected) else 0


if __name__ == "__main__":
    sys.exit(main())
