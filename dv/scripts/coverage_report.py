#!/usr/bin/env python3
"""Merge the coverage data of a make test run and check the coverage target."""

import argparse
import os
import re
import shlex
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                entries.append(shlex.split(line))
    return entries


def coverage_file(build_dir, name):
    return os.path.join(build_dir, "coverage", name + ".dat")


def read_verdicts(build_dir):
    path = os.path.join(build_dir, "coverage", "verdicts.txt")
    if not os.path.exists(path):
        return {}
    with open(path) as handle:
        return dict(line.split() for line in handle if line.strip())


# The eleven units of doc/architecture.rst by their top modules. A file is
# counted for the unit whose tops reach it through instances and includes.
# Coverage data merges every instance of a module into one count, so a file
# that several units reach (RAM wrappers, FIFO, table input, CRC-32) cannot be
# split between them and is counted as shared. A file reached only from
# cj_link or cj_roe_top is counted as top.
UNITS = [
    ("trk", ("cj_trk",)),
    ("cwd", ("cj_cwd",)),
    ("hdlc", ("cj_hdlc_ing", "cj_hdlc_egr")),
    ("fcm", ("cj_fcm_ing", "cj_fcm_egr")),
    ("axc", ("cj_axc_gather", "cj_axc_scatter")),
    ("pkt", ("cj_pkt",)),
    ("sch", ("cj_sch",)),
    ("prs", ("cj_prs",)),
    ("pob", ("cj_pob",)),
    ("bld", ("cj_bld",)),
    ("reg", ("cj_reg",)),
]
GROUPS = [unit for unit, _ in UNITS] + ["top", "shared"]
TOP_MODULE = "cj_roe_top"

TARGET = 90.0

MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)
INSTANCE = re.compile(r"^\s*(\w+)\s*(?:#|\w+\s*\()", re.M)
INCLUDE = re.compile(r'^\s*`include\s+"([^"]+)"', re.M)


def rtl_units(rtl_dir):
    """Group of every file under rtl_dir, keyed by its path relative to the root."""
    rtl_dir = os.path.abspath(rtl_dir)
    texts, modules = {}, {}
    for folder in (rtl_dir, os.path.join(rtl_dir, "include")):
        for base in sorted(os.listdir(folder)):
            if base.endswith((".v", ".vh")):
                path = os.path.join(folder, base)
                with open(path) as handle:
                    text = re.sub(r"//[^\n]*|/\*.*?\*/", "", handle.read(), flags=re.S)
                texts[path] = text
                for module in MODULE.findall(text):
                    modules[module] = path

    children = {}
    for path, text in texts.items():
        used = {modules[m] for m in INSTANCE.findall(text) if m in modules}
        used |= {os.path.join(rtl_dir, "include", f) for f in INCLUDE.findall(text)}
        children[path] = used - {path}

    def reach(tops):
        seen, todo = set(), [modules[t] for t in tops if t in modules]
        while todo:
            path = todo.pop()
            if path not in seen:
                seen.add(path)
                todo.extend(children.get(path, ()))
        return seen

    owners = {unit: reach(tops) for unit, tops in UNITS}
    whole = reach([TOP_MODULE])
    groups = {}
    for path in texts:
        mine = [unit for unit, _ in UNITS if path in owners[unit]]
        group = mine[0] if len(mine) == 1 else "shared" if mine else \
            "top" if path in whole else "other"
        groups[os.path.join("rtl", os.path.relpath(path, rtl_dir))] = group
    return groups


def read_waivers(path):
    """Line exclusions per file and waived cover points, each with its reason.

    A line of the list is file:first[-last], file:* or cover:name, then the reason.
    """
    lines, points = {}, set()
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split("#", 1)[0].split(None, 1)
            if not fields:
                continue
            if len(fields) < 2 or ":" not in fields[0]:
                raise SystemExit(f"{path}:{number}: expected file:line or cover:name and a reason")
            name, span = fields[0].rsplit(":", 1)
            if name == "cover":
                points.add(span)
            elif span == "*":
                lines.setdefault(name, set()).add("*")
            else:
                first, _, last = span.partition("-")
                if not first.isdigit() or not (last or first).isdigit():
                    raise SystemExit(f"{path}:{number}: bad line span {span}")
                lines.setdefault(name, set()).update(range(int(first), int(last or first) + 1))
    return lines, points


SHORTFALL = "coverage:"


def read_shortfalls(path):
    """Units allowed below target, from the coverage: entries of the known issues.

    An entry is coverage:unit, the unit's lines and branches as measured
    ("lines 89.2% branches 83.3%") and the reason. The unit passes while it
    stays at or above both listed figures.
    """
    shortfalls = {}
    if not os.path.exists(path):
        return shortfalls
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line.startswith(SHORTFALL):
                continue
            fields = line.split()
            match = re.match(r"lines (\d+(?:\.\d+)?)% branches (\d+(?:\.\d+)?)%,? (.+)",
                             " ".join(fields[1:]))
            if not match:
                raise SystemExit(f"{path}:{number}: expected coverage:unit lines N% branches N%"
                                 " and a reason")
            shortfalls[fields[0][len(SHORTFALL):]] = (float(match.group(1)),
                                                      float(match.group(2)), match.group(3))
    return shortfalls


def read_plan_points(path):
    """Cover point names in the first column of the test plan's tables."""
    names, row = set(), None
    with open(path) as handle:
        for line in handle:
            if line.startswith("   * - "):
                row = line
            elif row is not None and line.startswith("       "):
                row += line
            else:
                if row is not None:
                    names.update(re.findall(r"``(c_[a-z0-9_]+)``", row))
                row = None
    if row is not None:
        names.update(re.findall(r"``(c_[a-z0-9_]+)``", row))
    return names


def read_info(path):
    """Line counts per rtl/ file from an lcov file."""
    files = {}
    current = None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                source = os.path.relpath(os.path.realpath(os.path.join(ROOT, line[3:])), ROOT)
                current = files.setdefault(source, {"lines": {}, "branches": {}}) \
                    if source.startswith("rtl" + os.sep) else None
            elif current is not None and line.startswith("DA:"):
                number, count = line[3:].split(",")[:2]
                lines = current["lines"]
                lines[int(number)] = lines.get(int(number), 0) + int(count)
    return files


# Decisions among the points of a data file, by type and comment. Verilator
# writes case items as line points.
BRANCH_KINDS = {("branch", "if"), ("branch", "else"), ("branch", "cond_then"),
                ("branch", "cond_else"), ("line", "case")}


def read_branches(path):
    """Branch counts per rtl/ file from a coverage data file, keyed by line and kind.

    The lcov file cannot be used for branches. verilator_coverage writes
    branch records only on lines that carry more than one point, and repeats
    a point on every line of its statement span, so a module with several
    specializations (one per link) gets records that a module with one does
    not. Here every if, else, conditional operator arm and case item counts
    once at its own line, summed over instances and specializations.
    """
    files = {}
    for fields, count in data_points(path):
        kind = (fields.get("t"), fields.get("o"))
        if kind not in BRANCH_KINDS:
            continue
        source = os.path.relpath(os.path.realpath(os.path.join(ROOT, fields.get("f", ""))), ROOT)
        if not source.startswith("rtl" + os.sep):
            continue
        branches = files.setdefault(source, {})
        point = (int(fields["l"]), kind[1])
        branches[point] = branches.get(point, 0) + count
    return files


def data_points(path):
    """Fields and count of every point of a verilator_coverage data file."""
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line.rstrip().rpartition(" ")
            fields = dict(f.split("\x02", 1) for f in key[3:-1].split("\x01") if "\x02" in f)
            yield fields, int(count)


def read_cover_points(path):
    """Counts of the test plan's cover points (dv/sva/cj_cover*.sv) in a data file.

    Verilator merges the instances of one bound checker under one point per
    source line, so a point's count is summed over links and ports.
    """
    points = {}
    for fields, count in data_points(path):
        if fields.get("t") != "user":
            continue
        if not os.path.basename(fields.get("f", "")).startswith("cj_cover"):
            continue
        name = fields.get("page", "").split("/")[-1] + " " + fields.get("o", "")
        points[name] = points.get(name, 0) + count
    return points


def file_rows(files, waived, groups, rtl):
    """Per file: name, group, lines hit and total, branches hit and total.

    A file that has no data gets None for its counts, and a file waived with
    file:* is left out.
    """
    rows = []
    for name in sorted(set(rtl) | set(files)):
        skip = waived.get(name, set())
        if "*" in skip:
            continue
        if name not in files:
            rows.append((name, groups.get(name, "other"), None, None, None, None))
            continue
        lines = {n: c for n, c in files[name]["lines"].items() if n not in skip}
        branches = {k: c for k, c in files[name]["branches"].items() if k[0] not in skip}
        rows.append((name, groups.get(name, "other"),
                     sum(1 for c in lines.values() if c), len(lines),
                     sum(1 for c in branches.values() if c), len(branches)))
    return rows


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def coverage_report(build_dir, tests, failing, waiver_path):
    """Merge the data files, print line and branch figures for rtl/, return False below target."""
    out_dir = os.path.join(build_dir, "coverage")
    data = [coverage_file(build_dir, t[0]) for t in tests]
    data = [d for d in data if os.path.exists(d)]
    if not data:
        print("coverage: no data files")
        return False
    merged = os.path.join(out_dir, "merged.dat")
    info = os.path.join(out_dir, "merged.info")
    for cmd in (["verilator_coverage", "--write", merged] + data,
                ["verilator_coverage", "--write-info", info, merged]):
        if subprocess.run(cmd, cwd=ROOT).returncode != 0:
            print("coverage: " + " ".join(cmd[:3]) + " failed")
            return False

    waived, cover_waived = read_waivers(waiver_path)
    shortfalls = read_shortfalls(os.path.join(ROOT, "dv", "known_issues.txt"))
    files = read_info(info)
    for name, branches in read_branches(merged).items():
        files.setdefault(name, {"lines": {}, "branches": {}})["branches"] = branches
    # A waiver of a file without data fails the target, and the report is
    # still written, so that a run of a few tests shows its figures
    stale = [name for name in waived if name not in files and "*" not in waived[name]]

    # Per file, after waivers
    rtl = sorted(os.path.join("rtl", f) for f in os.listdir(os.path.join(ROOT, "rtl"))
                 if f.endswith(".v"))
    rows = file_rows(files, waived, rtl_units(os.path.join(ROOT, "rtl")), rtl)

    commit = subprocess.run(["git", "describe", "--always", "--dirty", "--abbrev=12"], cwd=ROOT,
                            capture_output=True, text=True).stdout.strip() or "unknown"
    used = [t[0] for t in tests if os.path.exists(coverage_file(build_dir, t[0]))]
    report = [f"commit {commit}",
              f"coverage from {len(data)} test(s): " + " ".join(used),
              "failing tests counted: " + ("not known, no verdicts of a run" if failing is None
                                           else " ".join(failing) or "none"), "",
              f"{'file':32} {'unit':7} {'lines':>15} {'branches':>15}"]
    for name, unit, lhit, ltotal, bhit, btotal in rows:
        if ltotal is None:
            report.append(f"{name:32} {unit:7} {'no data':>15} {'no data':>15}")
            continue
        report.append(f"{name:32} {unit:7} {lhit:5}/{ltotal:<5} {percent(lhit, ltotal):5.1f}%"
                      f" {bhit:5}/{btotal:<5} {percent(bhit, btotal):5.1f}%")

    # Per unit
    report += ["", f"{'unit':7} {'lines':>15} {'branches':>15}  result"]
    passed = True
    for unit in GROUPS + ["other"]:
        mine = [r for r in rows if r[1] == unit]
        if not mine and unit == "other":
            continue
        missing = [os.path.basename(r[0]) for r in mine if r[3] is None]
        mine = [r for r in mine if r[3] is not None]
        lhit, ltotal, bhit, btotal = (sum(r[i] for r in mine) for i in range(2, 6))
        lines_pct, branches_pct = percent(lhit, ltotal), percent(bhit, btotal)
        ok = lines_pct >= TARGET and branches_pct >= TARGET
        # A unit without points has no figure, which is no pass
        if not ltotal or not btotal:
            ok = False
            missing = missing or ["no " + ("line" if not ltotal else "branch") + " points"]
        result = "ok" if ok else f"below {TARGET:.0f}%"
        # A listed shortfall passes while the unit holds its listed figures
        if unit in shortfalls:
            floor_lines, floor_branches, _ = shortfalls[unit]
            if ok:
                result = "ok, its coverage: entry in dv/known_issues.txt can go"
            elif lines_pct >= floor_lines and branches_pct >= floor_branches:
                ok = True
                result = (f"below {TARGET:.0f}%, known issue at lines {floor_lines:.1f}%"
                          f" branches {floor_branches:.1f}%")
            else:
                result = (f"below {TARGET:.0f}% and below its known issue figures"
                          f" (lines {floor_lines:.1f}% branches {floor_branches:.1f}%)")
        if missing:
            ok = False
            result = "no figure: " + " ".join(missing)
        passed = passed and ok
        if not mine:
            report.append(f"{unit:7} {'-':>15} {'-':>15}  " + result)
            continue
        report.append(f"{unit:7} {lhit:5}/{ltotal:<5} {percent(lhit, ltotal):5.1f}%"
                      f" {bhit:5}/{btotal:<5} {percent(bhit, btotal):5.1f}%  " + result)

    for name in stale:
        report.append(f"coverage: waiver names {name}, which has no coverage data")
        passed = False
    units = set(GROUPS) | {"other"}
    for unit in sorted(set(shortfalls) - units):
        report.append(f"coverage: dv/known_issues.txt lists unit {unit}, which does not exist")
        passed = False

    # Cover points; one never hit fails like a unit below target
    points = read_cover_points(merged)
    hits = {}
    for name, path in zip(used, data):
        for point, count in read_cover_points(path).items():
            if count:
                hits.setdefault(point, []).append(name)
    labels = {point.split()[-1] for point in points}
    for label in sorted(cover_waived - labels):
        report.append(f"coverage: waiver names cover point {label}, which has no data")
        passed = False
    for label in sorted(read_plan_points(os.path.join(ROOT, "doc", "testplan.rst")) - labels):
        report.append(f"coverage: test plan cover point {label} has no data")
        passed = False
    report += ["", f"{'cover point':44} {'count':>10} {'tests':>5}  result"]
    if not points:
        report.append("no cover points in the data")
        passed = False
    for point in sorted(points):
        waived_point = point.split()[-1] in cover_waived
        ok = points[point] > 0 or waived_point
        passed = passed and ok
        result = "ok" if points[point] else "waived" if waived_point else "never hit"
        report.append(f"{point:44} {points[point]:10} {len(hits.get(point, [])):5}  " + result)
    missed = sum(1 for c in points.values() if not c)
    report.append(f"cover points: {len(points) - missed} of {len(points)} hit, "
                  f"{len(cover_waived & labels)} waived")
    with open(os.path.join(out_dir, "cover_tests.txt"), "w") as handle:
        for point in sorted(points):
            handle.write(point + ": " + " ".join(hits.get(point, [])) + "\n")

    text = "\n".join(report) + "\n"
    with open(os.path.join(out_dir, "summary.txt"), "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build"))
    parser.add_argument("--list", default=os.path.join("dv", "tests.txt"))
    parser.add_argument("--waivers", default=os.path.join("dv", "coverage_waivers.txt"))
    parser.add_argument("tests", nargs="*")
    opts = parser.parse_args()

    tests = read_list(os.path.join(ROOT, opts.list))
    if opts.tests:
        tests = [t for t in tests if t[0] in opts.tests]
    absent = [t[0] for t in tests if not os.path.exists(coverage_file(opts.build, t[0]))]
    found = [t for t in tests if t[0] not in absent]
    verdicts = read_verdicts(opts.build)
    failing = [t[0] for t in found if verdicts.get(t[0]) != "PASS"] if verdicts else None
    passed = coverage_report(opts.build, found, failing, os.path.join(ROOT, opts.waivers))
    if absent:
        print(f"coverage: no data for {len(absent)} test(s): " + " ".join(absent))
    return 0 if passed and not absent else 1


if __name__ == "__main__":
    sys.exit(main())
