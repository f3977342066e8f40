#!/usr/bin/env python3

import argparse
import os
import re
import sys

MODULE_RE = re.compile(r"^module (\S+?)\s*\(")
INSTANCE_RE = re.compile(r"^(\s+)(\S+)(\s+(?:#\(|\S+\s*\())")


def rename(name, prefix):
    if name.startswith("\\"):
        return "\\" + prefix + "__" + name[1:]
    return prefix + "__" + name


def unit_lines(path, unit):
    """Yields the unit netlist with every module but the unit itself renamed.

    Units are synthesized apart, so two of them can hold different modules of
    one name (a parameterized wrapper, for example).
    """
    with open(path) as handle:
        lines = handle.readlines()
    modules = set()
    for line in lines:
        match = MODULE_RE.match(line)
        if match:
            modules.add(match.group(1))
    if unit not in modules:
        sys.exit(f"assemble_hier: no module {unit} in {path}")
    for line in lines:
        match = MODULE_RE.match(line)
        if match and match.group(1) != unit:
            line = "module " + rename(match.group(1), unit) + line[match.end(1):]
        else:
            match = INSTANCE_RE.match(line)
            if match and match.group(2) in modules and match.group(2) != unit:
                line = match.group(1) + rename(match.group(2), unit) + line[match.end(2):]
        yield line


def shell_lines(path, units):
    """Yields the shell netlist with the parameters of the unit instances dropped.

    A unit is synthesized once with its default parameters, and yosys writes
    every parameter of a black box, local ones included.
    """
    start_re = re.compile(r"^(\s+)(" + "|".join(re.escape(unit) for unit in units) + r") #\($")
    end_re = re.compile(r"^\s+\) (\S+\s*\()$")
    unit = None
    with open(path) as handle:
        for line in handle:
            if unit is None:
                match = start_re.match(line.rstrip("\n"))
                if match:
                    unit = match.group(1) + match.group(2)
                    continue
                yield line
            else:
                match = end_re.match(line.rstrip("\n"))
                if match:
                    yield unit + " " + match.group(1) + "\n"
                    unit = None
    if unit is not None:
        sys.exit(f"assemble_hier: unterminated parameters of {unit.strip()} in {path}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--shell", required=True)
    parser.add_argument("--unit", action="append", default=[], help="name=netlist")
    parser.add_argument("--out", required=True)
    parser.add_argument("--status", required=True)
    args = parser.parse_args()

    units = [item.split("=", 1) for item in args.unit]
    if not os.path.isfile(args.shell):
        sys.exit(f"assemble_hier: missing shell netlist {args.shell}")
    with open(args.out, "w") as out, open(args.status, "w") as status:
        out.writelines(shell_lines(args.shell, [name for name, _ in units]))
        for name, path in units:
            if os.path.isfile(path):
                out.write("\n")
                out.writelines(unit_lines(path, name))
                status.write(f"{name} netlist {path}\n")
            else:
                status.write(f"{name} missing {path}\n")


if __name__ == "__main__":
    main()
