#!/usr/bin/env python3
"""Draw one-line RTL faults across the units and append them to mutants.tsv.

Lines are drawn with shuf from a fixed random source, half from control
logic and half from datapath logic. Each drawn line gets the first operator
of a fixed list that applies to it. Rows already in the table are kept, so a
later draw only adds rows.
"""

import argparse
import difflib
import os
import re
import subprocess

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")

# Unit of each RTL file prefix, and the test that is run against its mutants
UNITS = [
    ("cj_trk", "trk", "loopback"),
    ("cj_cwd", "cwd", "loopback"),
    ("cj_hdlc_", "hdlc", "unit_hdlc"),
    ("cj_fcm_", "fcm", "fcm_roundtrip"),
    ("cj_axc_gather", "axc", "unit_axg"),
    ("cj_axg_", "axc", "unit_axg"),
    ("cj_axc_scatter", "axc", "loopback"),
    ("cj_pkt", "pkt", "unit_pkt"),
    ("cj_sch", "sch", "loopback"),
    ("cj_prs", "prs", "loopback"),
    ("cj_pob", "pob", "loopback"),
    ("cj_bld", "bld", "loopback"),
    ("cj_reg", "reg", "loopback"),
]

# Operators in order of preference: (pattern, replacement)
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"<=(?=[^=])", "<"),
    (r"(?<=[\w\)\]]) \+ ", " - "),
    (r"(?<=[\w\)\]]) - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[\w\(])", ""),
    (r"~(?=[\w\(])", ""),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|busy|last|first|en|take|req|gnt|grant)\b|_valid|_ready|_state|_en\b")


def unit_of(name):
    for prefix, unit, test in UNITS:
        if name.startswith(prefix):
            return unit, test
    return None, None


def candidates():
    rows = []
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if not name.endswith(".v"):
            continue
        unit, test = unit_of(name)
        if unit is None:
            continue
        path = os.path.join("rtl", name)
        with open(os.path.join(ROOT, path)) as handle:
            lines = handle.read().splitlines()
        for number, text in enumerate(lines, 1):
            code = text.split("//", 1)[0]
            stripped = code.strip()
            if not stripped or stripped.startswith(("input", "output", "localparam", "parameter",
                                                    "wire [", "reg ", "`", "/*", "module")):
                continue
            if mutate(text) is None:
                continue
            kind = "control" if CONTROL.search(code) else "data"
            rows.append((kind, path, number, text, unit, test))
    return rows


# A nonblocking assignment: operators are looked for right of its arrow only
NBA = re.compile(r"^\s*[A-Za-z_][\w\[\]+:\-' ]*?<=")


def split_nba(code):
    match = NBA.match(code)
    if match:
        return code[:match.end()], code[match.end():]
    return "", code


def mutate(text):
    code, sep, comment = text.partition("//")
    head, body = split_nba(code)
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, body)
        if match:
            return head + body[:match.start()] + replacement + body[match.end():] + sep + comment
    return None


def shuf(lines, count, seed):
    source = os.path.join(ROOT, "dv", "mutants", "random_source")
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    del seed
    return result.stdout.splitlines()


def relocate(revision):
    """Follow each row's line from the tree at revision to the working tree."""
    with open(TABLE) as handle:
        table = handle.read().splitlines()
    for position, line in enumerate(table):
        if line.startswith("#"):
            continue
        row = line.split("\t")
        path, number, old = row[1], int(row[2]), row[6]
        before = subprocess.run(["git", "show", f"{revision}:{path}"], cwd=ROOT,
                                capture_output=True, text=True, check=True).stdout.splitlines()
        with open(os.path.join(ROOT, path)) as handle:
            after = handle.read().splitlines()
        moved = None
        matcher = difflib.SequenceMatcher(None, before, after, autojunk=False)
        for start_before, start_after, size in matcher.get_matching_blocks():
            if start_before <= number - 1 < start_before + size:
                moved = number - 1 - start_before + start_after
        if moved is None or after[moved].strip() != old:
            print(f"{row[0]} {path}:{number} line gone")
            continue
        if moved + 1 != number:
            print(f"{row[0]} {path}:{number} -> {moved + 1}")
            row[2] = str(moved + 1)
            table[position] = "\t".join(row)
    with open(TABLE, "w") as handle:
        handle.write("\n".join(table) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--relocate", metavar="REVISION",
                        help="only move the line numbers of existing rows from the tree at REVISION")
    opts = parser.parse_args()
    if opts.relocate:
        relocate(opts.relocate)
        return

    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = [l.rstrip("\n").split("\t") for l in handle if not l.startswith("#")]
    taken = {(row[1], row[2]) for row in existing}
    next_id = len(existing) + 1

    rows = candidates()
    keyed = {f"{path}:{number}": (kind, path, number, text, unit, test)
             for kind, path, number, text, unit, test in rows
             if (path, str(number)) not in taken}
    picked = []
    for kind in ("control", "data"):
        keys = sorted(k for k, v in keyed.items() if v[0] == kind)
        picked += shuf(keys, opts.count // 2, kind)

    with open(TABLE, "a") as handle:
        if not existing:
            handle.write("# Deliberate test bugs: each row is applied to a copy of the RTL and run\n")
            handle.write("# id\tfile\tline\tkind\tunit\ttest\told\tnew\n")
        for key in picked:
            kind, path, number, text, unit, test = keyed[key]
            new = mutate(text)
            handle.write("\t".join([f"M{next_id:02d}", path, str(number), kind, unit, test,
                                    text.strip(), new.strip()]) + "\n")
            next_id += 1


if __name__ == "__main__":
    main()
