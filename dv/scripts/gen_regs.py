#!/usr/bin/env python3
"""Write the C header, the RTL register map and the testbench register constants
from rtl/include/cj_regs.tsv, or check doc/registers.rst and cj_defs.vh against it."""

import argparse
import os
import re
import sys

from doc_tables import CheckError, literal, read_localparams, read_tables

TABLE = "rtl/include/cj_regs.tsv"
SCRIPT = "dv/scripts/gen_regs.py"
OUTPUTS = {"c": "sw/cj_roe_regs.h", "v": "rtl/include/cj_regmap.vh", "t": "dv/tb/cj_tb_regs.svh"}
HEX_DIGITS = {"window": 5, "reg": 3, "link": 4}


class Row:
    def __init__(self, number, cells):
        self.line = number
        self.kind, self.name = cells[0], cells[1]
        self.rest = " ".join(cells[2:])
        cells += ["-"] * (6 - len(cells))
        self.value, self.width, self.outputs = cells[2], cells[3], cells[4]
        self.note = "" if cells[5] == "-" else " ".join(cells[5:])

    def number(self):
        return int(self.value, 0)

    def bits(self):
        msb, lsb = (int(part) for part in self.width.split(":"))
        return msb, lsb


def read_table(root):
    rows = []
    with open(os.path.join(root, TABLE), encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            macro = re.match(r"macro\s+(\w+\([^)]*\))\s+(.*)$", text)
            row = Row(number, ["macro", macro.group(1)] if macro else text.split())
            if macro:
                row.rest = macro.group(2).strip()
            rows.append(row)
    owners = {row.name for row in rows if row.kind in ("reg", "link", "word")}
    seen = set()
    for row in rows:
        where = f"{TABLE}:{row.line}"
        if row.kind not in ("section", "macro", "window", "reg", "link", "word", "field", "const"):
            raise CheckError(f"{where}: unknown kind {row.kind}")
        if row.kind == "field" and row.value not in owners and not re.fullmatch(r"[A-Z]+\.\d+", row.value):
            raise CheckError(f"{where}: field of unknown register {row.value}")
        if row.kind not in ("section", "macro") and row.name != "-":
            if row.name in seen:
                raise CheckError(f"{where}: {row.name} is listed twice")
            seen.add(row.name)
    return rows


def vector_position(row, by_name):
    """Bit of a field in the link or global configuration vector, or in its word."""
    lsb = row.bits()[1]
    owner = by_name.get(row.value)
    if owner is not None and owner.kind == "word":
        return 32 * owner.number() + lsb
    # The global configuration vector starts at PORT_CTRL and holds GCFG_W bits
    base = by_name["R_PORT_CTRL"].number()
    end = base + by_name["GCFG_W"].number() // 8
    if owner is not None and owner.kind == "reg" and base <= owner.number() < end:
        return 8 * (owner.number() - base) + lsb
    return lsb


def c_lines(row):
    name = "CJ_" + row.name
    if row.kind == "macro":
        return [(name, row.rest)]
    if row.kind in HEX_DIGITS:
        return [(name, f"0x{row.number():0{HEX_DIGITS[row.kind]}X}u")]
    if row.kind == "field":
        msb, lsb = row.bits()
        mask = f"0x{((1 << (msb - lsb + 1)) - 1) << lsb:08X}u"
        if msb == lsb:
            return [(name, mask)]
        if "m" in row.outputs:
            return [(name + "_MASK", mask)]
        return [(name + "_SHIFT", str(lsb)), (name + "_MASK", mask)]
    if row.value.startswith("0x"):
        return [(name, f"0x{row.number():08X}u")]
    return [(name, f"{row.number()}u")]


def assign(left, value):
    return f"{left:<36} = {value};"


def v_line(row, by_name):
    name = "CJ_" + row.name
    if row.kind in HEX_DIGITS:
        width = {"window": 18, "reg": 12, "link": 14}[row.kind]
        return assign(f"localparam [{width - 1}:0] {name}",
                      f"{width}'h{row.number():0{HEX_DIGITS[row.kind]}X}")
    if row.kind == "field":
        msb, lsb = row.bits()
        suffix = "" if msb == lsb else "_LSB"
        return assign(f"localparam {name}{suffix}", vector_position(row, by_name))
    if row.width != "-":
        width = int(row.width)
        radix = f"h{row.number():0{width // 4}X}" if row.value.startswith("0x") else f"d{row.number()}"
        return assign(f"localparam [{width - 1}:0] {name}", f"{width}'{radix}")
    return assign(f"localparam {name}", row.number())


def t_line(row):
    if row.kind == "field":
        value = str(row.bits()[1])
    elif row.kind in HEX_DIGITS or row.value.startswith("0x"):
        value = f"'h{row.number():0{HEX_DIGITS.get(row.kind, 8)}X}"
    else:
        value = str(row.number())
    return "  " + assign(f"localparam int {row.name}", value)


def generate(rows):
    by_name = {row.name: row for row in rows if row.kind != "section"}
    text = {key: [] for key in OUTPUTS}
    heading = {key: None for key in OUTPUTS}
    sections = []
    for row in rows:
        if row.kind == "section":
            sections.append((row.name + " " + row.rest).strip())
            continue
        for key in ("c", "v", "t") if row.kind != "macro" else ("c",):
            if key not in row.outputs and row.kind != "macro":
                continue
            lines = text[key]
            if sections and heading[key] != len(sections):
                heading[key] = len(sections)
                lines.append((sections[-1], None))
            if key == "c":
                lines.extend((None, f"#define {name:<24} {value}") for name, value in c_lines(row))
            elif key == "v":
                line = v_line(row, by_name)
                note = f"{'':<{max(2, 50 - len(line))}}// {row.note}" if row.note else ""
                lines.append((None, line + note))
            else:
                lines.append((None, t_line(row)))
    stamp = f"Generated by {SCRIPT} from {TABLE}. Edit the table, not this file."
    files = {}
    for key, lines in text.items():
        body = []
        for section, line in lines:
            if line is None:
                form = {"c": "\n/* {} */", "v": "\n// {}", "t": "\n  // {}"}[key]
                body.append(form.format(section))
            else:
                body.append(line)
        if key == "c":
            head = [f"/* {stamp} */", "", "#ifndef CJ_ROE_REGS_H", "#define CJ_ROE_REGS_H", "",
                    "#include <stdint.h>"]
            body = head + body + ["", "#endif /* CJ_ROE_REGS_H */"]
        else:
            body = [f"// {stamp}"] + body
        files[OUTPUTS[key]] = "\n".join(body) + "\n"
    return files


def doc_names(cells_name, cells_index, prefix):
    """Names and numbers of a doc row, with word pairs (6, 7) as _LO and _HI."""
    names = [prefix + literal(name) for name in cells_name.split(",")]
    numbers = [int(part) for part in re.findall(r"\d+", cells_index)]
    if len(names) == 1 and len(numbers) == 2 and "," in cells_index:
        return {names[0] + "_LO": numbers[0], names[0] + "_HI": numbers[1]}
    if len(names) == 1 and "to" in cells_index:
        return {names[0] + "0": numbers[0]}
    return dict(zip(names, numbers))


def doc_fields(register, cell):
    """Bit ranges at the start of each part of a Fields cell; none for prose layouts."""
    text = literal(cell)
    if "in word" in text:
        return set()
    found = re.findall(r"(?:^|; |, |\band )\[(\d+)(?::(\d+))?\]", text)
    return {(register, int(msb), int(lsb or msb)) for msb, lsb in found}


def check_doc(root, rows):
    path = os.path.join(root, "doc", "registers.rst")
    tables = {}
    for table in read_tables(path):
        tables.setdefault(table.header, []).append(table)
    doc, fields, checked = {}, set(), set()

    def rows_of(header, index=0):
        return [cells for _, cells in tables[header][index].rows]

    for cells in rows_of(("Offset", "Name", "Access", "Reset", "Fields")):
        doc["R_" + literal(cells[1])] = int(literal(cells[0]), 16)
        fields |= doc_fields(literal(cells[1]), cells[4])
    for cells in rows_of(("Offset", "Name", "Access", "Contents")):
        name = "L_SCALAR" if literal(cells[1]) == "scalar words" else "L_" + literal(cells[1])
        doc[name] = int(literal(cells[0]), 16)
        fields |= doc_fields(name, cells[3])
    for cells in rows_of(("Word", "Name", "Fields")):
        words = doc_names(cells[1], cells[0], "LW_")
        doc.update(words)
        for name in words:
            fields |= doc_fields(name, cells[2])
    table = None
    for cells in rows_of(("Table", "Word", "Fields")):
        table = literal(cells[0]).split()[0] if literal(cells[0]) else table
        fields |= doc_fields(f"{table}.{cells[1]}", cells[2])
    for header, register, prefix in ((("Bits", "Name", "Set by"), "IRQ_STATUS", "IRQ_"),
                                     (("Bits", "Name", "Meaning"), "L_STATUS", "ST_")):
        for cells in rows_of(header):
            msb, lsb = re.fullmatch(r"\[(\d+)(?::(\d+))?\]", cells[0]).groups()
            doc[prefix + literal(cells[1])] = (register, int(msb), int(lsb or msb))
    for header, index, prefix in ((("Code", "Name", "Checked when", "Refused if"), 0, "REF_"),
                                  (("Code", "Name", "Counts"), 0, "FEV_"),
                                  (("Index", "Name", "Counts"), 0, "LEV_"),
                                  (("Index", "Name", "Counts"), 1, "PEV_")):
        for cells in rows_of(header, index):
            doc[prefix + literal(cells[1])] = int(cells[0])
    windows = {literal(cells[0]): literal(cells[1]) for cells in rows_of(("Window", "Base", "Contents"))}
    doc["A_GLOBAL"] = int(windows["Global"], 16)
    doc["A_PORT_CNT"] = int(windows["Port counters"], 16)
    doc["A_LINK0"], doc["A_LINK_STRIDE"] = (int(part, 16) for part in
                                            re.findall(r"0x[0-9A-F]+", windows["Link L"]))

    table_values = {}
    for row in rows:
        if row.kind in ("window", "reg", "link", "word", "const") and re.match(
                r"(A|R|L|LW|REF|FEV|LEV|PEV)_", row.name) and not row.name.endswith("_N"):
            table_values[row.name] = row.number()
        elif row.kind == "field":
            msb, lsb = row.bits()
            register = row.value[2:] if row.value.startswith("R_") else row.value
            if row.name.startswith(("IRQ_", "ST_")):
                table_values[row.name] = (register, msb, lsb)
            else:
                checked.add((register, msb, lsb))
    table_values.pop("A_PORT_CNT_STRIDE")
    errors = []
    for name in sorted(set(doc) | set(table_values)):
        if doc.get(name) != table_values.get(name):
            errors.append(f"{name}: registers.rst {doc.get(name)}, table {table_values.get(name)}")
    registers = {register for register, _, _ in fields}
    for register, msb, lsb in sorted((fields ^ {f for f in checked if f[0] in registers})):
        side = "registers.rst" if (register, msb, lsb) in fields else "the table"
        errors.append(f"field [{msb}:{lsb}] of {register} is only in {side}")
    return errors


def check_defs(root, rows):
    """Names that cj_defs.vh shares with the table must have the same value there."""
    values = {"CJ_" + row.name: row.number() for row in rows if row.kind == "const"}
    values.update({"CJ_" + row.name + "_LSB": row.bits()[1] for row in rows
                   if row.kind == "field" and row.name.startswith("MAP_")})
    defs = read_localparams([os.path.join(root, "rtl", "include", "cj_defs.vh")])
    return [f"cj_defs.vh: {name} is {defs[name]}, the table has {values[name]}"
            for name in sorted(set(values) & set(defs)) if values[name] != defs[name]]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=os.path.join(os.path.dirname(__file__), "..", ".."))
    parser.add_argument("--out", help="folder to write into, the root unless given")
    parser.add_argument("--check", action="store_true",
                        help="compare doc/registers.rst and cj_defs.vh with the table")
    args = parser.parse_args()
    try:
        rows = read_table(args.root)
        if args.check:
            errors = check_doc(args.root, rows) + check_defs(args.root, rows)
            for error in errors:
                print(f"gen_regs: FAIL: {error}")
            if not errors:
                print(f"gen_regs: registers.rst and cj_defs.vh agree with {TABLE}")
            return 1 if errors else 0
        for path, text in generate(rows).items():
            target = os.path.join(args.out or args.root, path)
            os.makedirs(os.path.dirname(target), exist_ok=True)
            with open(target, "w", encoding="utf-8") as handle:
                handle.write(text)
    except (CheckError, OSError, KeyError, ValueError, AttributeError, IndexError) as error:
        print(f"gen_regs: FAIL: {error!r}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
