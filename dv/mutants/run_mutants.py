#!/usr/bin/env python3
"""Apply each row of mutants.tsv to a copy of the RTL and run its test."""

import argparse
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVED = os.path.join(ROOT, "dv", "mutants", "waived.tsv")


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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--tests", default="", help="comma list of tests whose mutants run")
    parser.add_argument("ids", nargs="*")
    opts = parser.parse_args()
    enabled = set(opts.tests.split(",")) if opts.tests else None
    waived = {row[0]: row[1] for row in read_rows(WAIVED)}

    killed = survived = skipped = 0
    for row in read_rows(TABLE):
        ident, path, number, kind, unit, test, old, new = row
        if opts.ids and ident not in opts.ids:
            continue
        if enabled is not None and test not in enabled:
            print(f"{ident} {unit:5} {test:14} not run: its test is not in this run")
            skipped += 1
            continue
        work = os.path.join(opts.build, ident)
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git"))
        target = os.path.join(work, path)
        with open(target) as handle:
            lines = handle.read().split("\n")
        index = locate(lines, int(number), old)
        if index is None:
            print(f"{ident} {unit:5} {test:14} FAILED: drawn line not found")
            survived += 1
            continue
        lines[index] = lines[index].replace(old, new)
        with open(target, "w") as handle:
            handle.write("\n".join(lines))
        result = subprocess.run([sys.executable, os.path.join(work, "dv", "run_tests.py"),
                                 "--build", os.path.join(work, "build"), test],
                                cwd=work, capture_output=True, text=True)
        out = result.stdout
        if any(l.startswith("build ") and ": FAILED" in l for l in out.splitlines()):
            verdict = "does not build, row to be removed"
        elif result.returncode != 0:
            verdict = "killed"
        else:
            verdict = "survived"
        if verdict == "killed":
            killed += 1
        elif verdict.startswith("does not build"):
            skipped += 1
        elif ident in waived:
            verdict = f"survived, waived: {waived[ident]}"
        else:
            survived += 1
        print(f"{ident} {unit:5} {test:14} {verdict}", flush=True)
        shutil.rmtree(work, ignore_errors=True)

    print(f"mutants: {killed} passed, {survived} failed, {skipped} skipped")
    return 1 if survived else 0


if __name__ == "__main__":
    sys.exit(main())
