#!/usr/bin/env python3
"""Build and run the testbenches listed in dv/tests.txt."""

import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

VERILATOR = [
    "verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
    "-Wno-style", "-O2", "--x-assign", "unique", "--x-initial", "unique",
    "-CFLAGS", "-O1",
]


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                entries.append(shlex.split(line))
    return entries


def read_known(path):
    known = {}
    if os.path.exists(path):
        for entry in read_list(path):
            known[entry[0]] = " ".join(entry[1:])
    return known


def build(bench, build_dir):
    """Compile one testbench; bench is a line of dv/benches.txt."""
    name, top, *sources = bench
    out_dir = os.path.join(build_dir, name)
    os.makedirs(out_dir, exist_ok=True)
    cmd = VERILATOR + ["-j", os.environ.get("CJ_BUILD_JOBS", str(os.cpu_count() or 2)), "--Mdir", out_dir, "--top-module", top,
                       "-o", name]
    for src in sources:
        src = src.replace("${CJ_ROOT}", ROOT)
        cmd += src.split() if src.startswith("-") else [src]
    # Extra Verilator options last, for example "-CFLAGS -O0" for a quick build
    cmd += shlex.split(os.environ.get("CJ_VERILATOR_FLAGS", ""))
    log = os.path.join(out_dir, "build.log")
    start = time.time()
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                env=dict(os.environ, CJ_ROOT=ROOT))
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


def run(test, build_dir, timeout):
    name, bench, *args = test
    exe = os.path.join(build_dir, bench, bench)
    log = os.path.join(build_dir, "logs", name + ".log")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    args = [a.replace("${BUILD}", build_dir) for a in args]
    post = []
    if "--post" in args:
        split = args.index("--post")
        args, post = args[:split], args[split + 1:]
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
    if post and code != "timeout" and not post_check(post, log, timeout):
        verdict = "FAIL"
    return name, verdict, code, log, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--build-only", action="store_true",
                        help="build the benches of the named tests and run nothing")
    parser.add_argument("--no-build", action="store_true",
                        help="run the executables already in the build folder")
    parser.add_argument("--list", default=os.path.join("dv", "tests.txt"),
                        help="test list, relative to the project root")
    parser.add_argument("tests", nargs="*")
    opts = parser.parse_args()

    benches = read_list(os.path.join(ROOT, "dv", "benches.txt"))
    tests = read_list(os.path.join(ROOT, opts.list))
    known = read_known(os.path.join(ROOT, "dv", "known_issues.txt"))
    if opts.tests:
        tests = [t for t in tests if t[0] in opts.tests]
    needed = {t[1] for t in tests}
    benches = [b for b in benches if b[0] in needed]

    failed_builds = set()
    if opts.no_build:
        benches = []
    with concurrent.futures.ThreadPoolExecutor(max(1, opts.jobs // 2)) as pool:
        for name, code, log, secs in pool.map(lambda b: build(b, opts.build), benches):
            print(f"build {name}: {'ok' if code == 0 else 'FAILED'} ({secs:.0f} s)", flush=True)
            if code != 0:
                failed_builds.add(name)
                with open(log) as handle:
                    sys.stdout.write("".join(handle.readlines()[-30:]))

    if opts.build_only:
        return 1 if failed_builds else 0

    passed = failed = expected = 0
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        jobs = []
        for test in tests:
            if test[1] in failed_builds or not os.path.exists(
                    os.path.join(opts.build, test[1], test[1])):
                jobs.append(None)
            else:
                jobs.append(pool.submit(run, test, opts.build, opts.timeout))
        for test, job in zip(tests, jobs):
            if job is None:
                name, verdict, code, log, secs = test[0], "FAIL", "build", "-", 0.0
            else:
                name, verdict, code, log, secs = job.result()
            note = ""
            if verdict == "PASS":
                passed += 1
            elif name in known:
                expected += 1
                note = f" known issue: {known[name]}"
            else:
                failed += 1
            print(f"{verdict} {name} ({secs:.0f} s, exit {code}){note}", flush=True)
            if verdict == "FAIL" and log != "-":
                with open(log) as handle:
                    tail = [l for l in handle.read().splitlines() if l.strip()][-15:]
                print("    " + "\n    ".join(tail))

    if expected:
        print(f"known issues: {expected} listed test(s) failed as expected")
    print(f"tests: {passed} passed, {failed} failed")
    return 1 if failed or not (passed or expected) else 0


if __name__ == "__main__":
    sys.exit(main())
