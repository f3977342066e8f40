#!/usr/bin/env python3

import argparse
import os
import re
import sys

DELAYED_RE = re.compile(r"^\s*wire\s+(delayed_\w+(?:\s*,\s*delayed_\w+)*)\s*;\s*$")
UDP_RE = re.compile(r"^\s*(altos_\w+)\s*\(([^)]*)\)\s*;\s*$")


def two_state(udp, terminals, path, number):
    """Returns the lines that stand for one UDP instance in a two-state model.

    Verilator expands the UDP table of every flop instance, which costs
    memory and time on a large netlist. With 0 and 1 only, the tables reduce
    to these processes, and the checks of an unknown clock (the _err UDPs)
    have nothing to do.
    """
    if udp.endswith("_err"):
        return []
    state = terminals[0] + "__state"
    if udp == "altos_dff":
        _, _, clk, d, _ = terminals
        body = [f"\talways @(posedge {clk}) {state} <= {d};\n"]
    elif udp == "altos_dff_sr_0":
        _, _, clk, d, s, r, _ = terminals
        body = [f"\talways @(posedge {clk} or posedge {s} or posedge {r})\n",
                f"\t\tif ({r}) {state} <= 1'b0;\n",
                f"\t\telse if ({s}) {state} <= 1'b1;\n",
                f"\t\telse {state} <= {d};\n"]
    elif udp == "altos_latch":
        _, _, clk, d = terminals
        body = [f"\talways @* if ({clk}) {state} = {d};\n"]
    else:
        sys.exit(f"strip_cell_timing: {path}:{number}: no two-state form of {udp}")
    return [f"\treg {state};\n"] + body + [f"\tassign {terminals[0]} = {state};\n"]


def strip(lines, path, udps):
    """Yields a cell model file with the timing part of every cell left out.

    The function of a cell is kept as the PDK writes it, UDPs included. Only
    the specify block, the conditions it uses and the delayed copies of the
    inputs go, so the notifier never changes, as in a run without timing.
    """
    in_module = False
    in_function = False
    in_timing = False
    in_primitive = False
    cells = 0
    for number, line in enumerate(lines, 1):
        text = line.strip()
        # Nothing instantiates the UDPs of a two-state copy
        if udps == "two-state" and text.startswith("primitive "):
            in_primitive = True
        if in_primitive:
            in_primitive = text != "endprimitive"
            continue
        if text.startswith("module "):
            if in_module:
                sys.exit(f"strip_cell_timing: {path}:{number}: module inside a module")
            in_module = True
            cells += 1
        elif text == "endmodule":
            if not in_module:
                sys.exit(f"strip_cell_timing: {path}:{number}: endmodule outside a module")
            in_module = False
            in_function = False
            in_timing = False
        elif in_module and text == "// Function":
            in_function = True
        elif in_module and text == "// Timing":
            in_timing = True
            continue
        if in_timing:
            continue
        match = UDP_RE.match(line) if in_module and udps == "two-state" else None
        if match:
            terminals = [term.strip() for term in match.group(2).split(",")]
            yield from two_state(match.group(1), terminals, path, number)
            continue
        match = DELAYED_RE.match(line) if in_module and not in_function else None
        yield line
        if match:
            for name in re.split(r"\s*,\s*", match.group(1)):
                yield f"\tassign {name} = {name[len('delayed_'):]};\n"
    if in_module:
        sys.exit(f"strip_cell_timing: {path}: unterminated module")
    if cells == 0:
        sys.exit(f"strip_cell_timing: {path}: no cell")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="folder of the stripped copies")
    parser.add_argument("--udps", choices=["keep", "two-state"], default="keep",
                        help="keep the UDPs, or replace them by two-state processes for Verilator")
    parser.add_argument("models", nargs="+")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    for path in args.models:
        with open(path) as handle:
            lines = handle.readlines()
        target = os.path.join(args.out, os.path.basename(path))
        with open(target, "w") as out:
            out.writelines(strip(lines, path, args.udps))


if __name__ == "__main__":
    main()
