#!/usr/bin/env python3
"""Compare the ports of cj_roe_top with the port table of doc/interface.rst."""

import argparse
import os
import re
import sys

from doc_tables import CheckError, evaluate, literal, read_localparams, read_tables
from doc_tables import strip_verilog_comments, verilog_expression

TOP = "cj_roe_top"
PORT_HEADER = ("Port", "Direction", "Slice", "Width", "Meaning")
DIRECTIONS = {"in": "input", "out": "output", "inout": "inout"}
PORT_DECL = re.compile(r"^(input|output|inout)\s+(?:wire\s+|reg\s+)?(?:signed\s+)?"
                       r"(?:\[([^:\]]+):([^\]]+)\]\s*)?([A-Za-z_]\w*)$")


def rtl_ports(root, top_path):
    """Name to (direction, width) of the top-level port list."""
    with open(top_path, encoding="utf-8") as handle:
        source = strip_verilog_comments(handle.read())
    includes = re.findall(r"`include\s+\"([^\"]+)\"", source)
    if not includes:
        raise CheckError(f"{top_path}: no include files found")
    names = read_localparams(os.path.join(root, "rtl", "include", name) for name in includes)
    match = re.search(r"\bmodule\s+" + TOP + r"\s*(#\s*\(.*?\)\s*)?\((.*?)\)\s*;", source, re.S)
    if not match:
        raise CheckError(f"{top_path}: port list of {TOP} not found")
    if match.group(1):
        raise CheckError(f"{top_path}: {TOP} has parameters, which this check does not resolve")
    ports = {}
    for item in match.group(2).split(","):
        text = " ".join(item.split())
        decl = PORT_DECL.match(text)
        if not decl:
            raise CheckError(f"{top_path}: unparsed port declaration '{text}'")
        direction, msb, lsb, name = decl.groups()
        width = 1
        if msb is not None:
            where = f"{top_path}: port {name}"
            high = evaluate(verilog_expression(msb), names, where)
            low = evaluate(verilog_expression(lsb), names, where)
            width = abs(high - low) + 1
        if name in ports:
            raise CheckError(f"{top_path}: port {name} declared twice")
        ports[name] = (direction, width)
    return ports


def doc_ports(doc_path):
    """Name to (direction, width) of the interface chapter's port table."""
    with open(doc_path, encoding="utf-8") as handle:
        text = handle.read()
    slices = {"none": 1}
    flat = " ".join(text.split())
    links = re.search(r"Link ``L`` \(0 to (\d+)\) uses slice ``L`` of every link vector", flat)
    ports = re.search(r"Port ``P`` \(0 or (\d+)\) uses slice ``P`` of every port vector", flat)
    if not links or not ports:
        raise CheckError(f"{doc_path}: the link and port slice sentence of Ports is missing")
    slices["link"] = int(links.group(1)) + 1
    slices["port"] = int(ports.group(1)) + 1
    tables = [table for table in read_tables(doc_path) if table.header == PORT_HEADER]
    if len(tables) != 1:
        raise CheckError(f"{doc_path}: {len(tables)} port tables, expected one")
    result = {}
    for row_line, cells in tables[0].rows:
        where = tables[0].where(row_line)
        names = [literal(name) for name in cells[0].split(",")]
        widths = [width.strip() for width in cells[3].split(",")]
        direction = DIRECTIONS.get(cells[1].strip())
        slice_count = slices.get(cells[2].strip())
        if direction is None or slice_count is None or len(names) != len(widths):
            raise CheckError(f"{where}: unparsed direction, slice or widths")
        for name, width in zip(names, widths):
            if not re.fullmatch(r"[a-z_][a-z0-9_]*", name) or not width.isdigit():
                raise CheckError(f"{where}: unparsed port '{name}' or width '{width}'")
            if name in result:
                raise CheckError(f"{where}: port {name} listed twice")
            result[name] = (direction, int(width) * slice_count)
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=os.path.join(os.path.dirname(__file__), "..", ".."))
    root = os.path.relpath(parser.parse_args().root)
    try:
        rtl = rtl_ports(root, os.path.join(root, "rtl", TOP + ".v"))
        doc = doc_ports(os.path.join(root, "doc", "interface.rst"))
    except (CheckError, OSError) as error:
        print(f"check_top_ports: FAIL: {error}")
        return 1
    errors = [f"port {name} of {TOP} is missing from the interface chapter"
              for name in sorted(set(rtl) - set(doc))]
    errors += [f"port {name} of the interface chapter is not a port of {TOP}"
               for name in sorted(set(doc) - set(rtl))]
    errors += [f"port {name}: RTL {rtl[name][0]} of {rtl[name][1]} bits, "
               f"chapter {doc[name][0]} of {doc[name][1]} bits"
               for name in sorted(set(rtl) & set(doc)) if rtl[name] != doc[name]]
    for error in errors:
        print(f"check_top_ports: FAIL: {error}")
    if not errors:
        print(f"check_top_ports: {len(rtl)} ports of {TOP} agree with the interface chapter")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
