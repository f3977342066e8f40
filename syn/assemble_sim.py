#!/usr/bin/env python3

import argparse
import os
import re
import sys

from assemble_hier import shell_lines, unit_lines

UNITS = ("cj_link", "cj_sch", "cj_prs", "cj_reg")
LINK0_RE = re.compile(r"^(\s+)cj_link(\s+\\g_link\[0\]\.u_link\s+\()$")
LINK0_MODULE = "cj_link_link0"


def main():
    parser = argparse.ArgumentParser(
        description="Top-level shell with some units as netlists, the others left to the RTL")
    parser.add_argument("--shell", required=True)
    parser.add_argument("--unit", action="append", default=[], help="name=netlist")
    parser.add_argument("--link0-only", action="store_true",
                        help="the cj_link netlist stands for link 0 alone")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    units = dict(item.split("=", 1) for item in args.unit)
    for name, path in units.items():
        if name not in UNITS:
            sys.exit(f"assemble_sim: {name} is not a unit of the shell")
        if not os.path.isfile(path):
            sys.exit(f"assemble_sim: missing {name} netlist {path}")
    if not os.path.isfile(args.shell):
        sys.exit(f"assemble_sim: missing shell netlist {args.shell}")
    link0 = args.link0_only and "cj_link" in units

    # Parameters go on every unit, so an RTL unit runs at its defaults, as
    # the netlists do (LINK 0 for every link).
    renamed = 0
    with open(args.out, "w") as out:
        for line in shell_lines(args.shell, UNITS):
            match = LINK0_RE.match(line.rstrip("\n")) if link0 else None
            if match:
                line = match.group(1) + LINK0_MODULE + match.group(2) + "\n"
                renamed += 1
            out.write(line)
        for name, path in units.items():
            out.write("\n")
            for line in unit_lines(path, name):
                if link0 and name == "cj_link" and line.startswith("module cj_link("):
                    line = "module " + LINK0_MODULE + line[len("module cj_link"):]
                    renamed += 1
                out.write(line)
    if link0 and renamed != 2:
        sys.exit(f"assemble_sim: link 0 instance or cj_link module not found once ({renamed})")


if __name__ == "__main__":
    main()
