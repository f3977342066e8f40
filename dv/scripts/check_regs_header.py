#!/usr/bin/env python3
"""Compare sw/cj_roe_regs.h and the testbench register constants with doc/registers.rst."""

import argparse
import glob
import os
import re
import sys

from doc_tables import CheckError, evaluate, literal, read_tables, verilog_expression

# HEADER NAMES OF CHAPTER FIELDS
# A chapter field is keyed by its register (or scalar word, or table and word)
# and its lowest bit. None marks bits that are not a field.
FIELDS = {
    "VERSION": {16: "CJ_VERSION_MAJOR", 0: "CJ_VERSION_MINOR"},
    "GSTATUS": {0: "CJ_GS_RUN", 4: "CJ_GS_FAILED"},
    "PORT_CTRL": {0: "CJ_G_PORT_EN", 2: "CJ_G_PORT_RESTORE"},
    "PORT_STALL": {0: "CJ_G_STALL"},
    "PORT0_RATE": {0: "CJ_G_PORT_RATE"},
    "PORT1_RATE": {0: "CJ_G_PORT_RATE"},
    "SHED": {0: "CJ_G_SHED0", 4: "CJ_G_SHED1"},
    "BF_CYCLES": {0: "CJ_G_BF_CYCLES"},
    "REORDER": {0: "CJ_G_REORDER"},
    "GUARD": {0: "CJ_G_GUARD", 8: None},
    "PORT_STATUS": {0: "CJ_PS_FAILED", 4: "CJ_PS_LINK_PORT"},
    "COMMIT": {0: "CJ_CMT_BFN", 16: "CJ_CMT_HFN", 31: "CJ_CMT_GO"},
    "TOD_HF": {0: "CJ_HF"},
    "ING_HF": {0: "CJ_HF"},
    "EGR_HF": {0: "CJ_HF"},
    "CTRL": {0: "CJ_LC_ING_EN", 1: "CJ_LC_EGR_EN", 2: "CJ_LC_TIMED", 3: "CJ_LC_CM_MSB_FIRST",
             4: "CJ_LC_PORT_PRI", 5: "CJ_LC_PORT_BAK"},
    "FMT": {0: "CJ_LC_BEAT_M1", 8: "CJ_LC_CWB"},
    "NBF": {0: "CJ_LC_NBF_M1", 16: "CJ_LC_WIN_M1"},
    "LAG": {0: "CJ_LC_LAG"},
    "SCM": {0: "CJ_LC_PCM", 16: "CJ_LC_SCM_MAX"},
    "ETH": {0: "CJ_LC_ETYPE", 16: "CJ_LC_AXC_PT"},
    "LMAC_LO": {0: None},
    "LMAC_HI": {0: "CJ_LC_MAC_HI"},
    "PMAC_LO": {0: None},
    "PMAC_HI": {0: "CJ_LC_MAC_HI"},
    "FSA_LO": {0: None},
    "FSA_HI": {0: "CJ_LC_MAC_HI"},
    "FMASK_LO": {0: None},
    "FMASK_HI": {0: "CJ_LC_MAC_HI"},
    "START_LABEL": {0: "CJ_LC_START_BFN", 16: "CJ_LC_START_HFN"},
    "FCM_POL_ING": {0: "CJ_LC_FP_RATE", 16: "CJ_LC_FP_BURST"},
    "FCM_POL_EGR": {0: "CJ_LC_FP_RATE", 16: "CJ_LC_FP_BURST"},
    "BFN_INIT": {0: "CJ_LC_BFN_INIT"},
    "MAP.0": {0: "CJ_MAP_CLASS", 4: "CJ_MAP_YFIRST", 9: "CJ_MAP_YLAST"},
    "AXC.0": {0: "CJ_AX_EN", 1: "CJ_AX_METHOD3", 16: "CJ_AX_FIRST"},
    "AXC.1": {0: "CJ_AX_NC", 16: "CJ_AX_PHASE"},
    "AXC.2": {0: "CJ_AX_KLOG2", 16: "CJ_AX_NST"},
    "AXC.3": {0: "CJ_AX_SAMPLE"},
    "FLOW.0": {0: "CJ_FL_EN", 1: "CJ_FL_TS", 2: "CJ_FL_ID", 8: "CJ_FL_CAP"},
    "FLOW.1": {0: "CJ_FL_SEQ"},
    "FLOW.2": {0: "CJ_FL_RATE", 16: "CJ_FL_BURST"},
    "FLOW.3": {0: "CJ_FL_WAIT"},
    "FLOW.4": {0: "CJ_FL_RING"},
    "FLOW.5": {0: "CJ_FL_KHF", 16: "CJ_FL_SEG"},
    "FLOW.6": {0: "CJ_FL_VBYTES", 16: "CJ_FL_RING_HF"},
    "RXMAP.0": {0: "CJ_RX_FLOW", 8: "CJ_RX_VALID"},
}

# Registers with a reset value other than zero, or with a header define of it
RESET_VALUES = {"ID": "CJ_ID_VALUE", "VERSION": "CJ_VERSION_VALUE"}

# Link window entries whose header name is not CJ_L_<name>
LINK_NAMES = {"scalar words": "CJ_L_SCALAR"}

# Address macros of the link window tables and the counts behind them
WINDOW_MACROS = {
    "scalar words": "CJ_L_WORD",
    "MAP": "CJ_L_MAP_ENTRY",
    "AXC": "CJ_L_AXC_WORD",
    "MASK": "CJ_L_MASK_WORD",
    "FLOW": "CJ_L_FLOW_WORD",
    "RXMAP": "CJ_L_RXMAP_ENTRY",
    "FLOW_CNT": "CJ_L_FLOW_CNT_WORD",
    "LINK_CNT": "CJ_L_LINK_CNT_WORD",
}
WINDOW_COUNTS = {"FLOW": ["CJ_FLOWS"], "FLOW_CNT": ["CJ_FLOWS", "CJ_FEV_N"],
                 "LINK_CNT": ["CJ_LEV_N"]}

# Subchannel classes of MAP word 0 [3:0]
CLASSES = {"none": "CJ_CLS_NONE", "sync": "CJ_CLS_SYNC", "HFN": "CJ_CLS_HFN",
           "BFN low": "CJ_CLS_BFN_LO", "BFN high": "CJ_CLS_BFN_HI", "slow C&M": "CJ_CLS_SCM",
           "fast C&M": "CJ_CLS_FCM", "VSD": "CJ_CLS_VSD", "Ctrl_AxC": "CJ_CLS_CTRL"}

# Cells that give a layout in prose, compared as text so that a change is seen
PROSE_CELLS = {
    "SYNC": "sync word, byte Y at bits [8(Y mod 4)+7:8(Y mod 4)] of word 20 + Y/4",
}

# Testbench constants whose header name is not CJ_<name> after the prefix rules
TB_PREFIXES = {"A_": "CJ_A_", "R_": "CJ_R_", "L_": "CJ_L_", "CLS_": "CJ_CLS_",
               "LEV_": "CJ_LEV_", "LCNT_": "CJ_LEV_", "PEV_": "CJ_PEV_", "PCNT_": "CJ_PEV_",
               "FEV_": "CJ_FEV_", "REF_": "CJ_REF_"}
TB_NAMES = {"R_IRQ_STATUS_ADDR": "CJ_R_IRQ_STATUS",
            "L_ING_HF_WORD": "CJ_L_ING_HF", "LEV_CMT_REFUSED_IDX": "CJ_LEV_CMT_REFUSED",
            "CLS_BFNL": "CJ_CLS_BFN_LO", "CLS_BFNH": "CJ_CLS_BFN_HI",
            "ID_VALUE": "CJ_ID_VALUE", "VERSION_VALUE": "CJ_VERSION_VALUE",
            "HF_MOD": "CJ_HF_MOD"}

RANGE = re.compile(r"\[(\d+)(?::(\d+))?\]")
SPLIT_WORDS = re.compile(r"^[^\[]*, \[(\d+):(\d+)\] in word (\d+) and \[(\d+):(\d+)\] in word (\d+)"
                         r" \[(\d+):(\d+)\]$")
FIELD_START = ("; ", ", ", " and ")


class Header:
    """The #defines of the C header, every line accounted for."""

    def __init__(self, path):
        self.path = path
        self.values = {}
        self.macros = {}
        self.claimed = set()
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        guard = None
        for number, text in enumerate(lines, 1):
            body = re.sub(r"/\*.*?\*/", "", text).strip()
            where = f"{path}:{number}"
            if not body:
                if "/*" in text and "*/" not in text:
                    raise CheckError(f"{where}: comment over several lines")
                continue
            if body.startswith("#ifndef "):
                guard = body.split()[1]
                continue
            if body in ("#include <stdint.h>", "#endif"):
                continue
            match = re.match(r"^#define\s+([A-Z_][A-Z0-9_]*)(\(([^)]*)\))?(?:\s+(.*))?$", body)
            if not match:
                raise CheckError(f"{where}: unparsed line: {body}")
            name, _, args, value = match.groups()
            if name == guard and value is None:
                continue
            if value is None:
                raise CheckError(f"{where}: {name} has no value")
            if name in self.values or name in self.macros:
                raise CheckError(f"{where}: {name} defined twice")
            expression = re.sub(r"\(uint32_t\)", "", value)
            expression = re.sub(r"\b(0[xX][0-9a-fA-F]+|\d+)[uU]\b", r"\1", expression)
            if args is not None:
                self.macros[name] = ([arg.strip() for arg in args.split(",")], expression, where)
            else:
                self.values[name] = evaluate(expression, self.values, where)

    def has(self, name):
        return name in self.values

    def get(self, name):
        self.claimed.add(name)
        return self.values[name]

    def call(self, name, *arguments):
        self.claimed.add(name)
        params, expression, where = self.macros[name]
        if len(params) != len(arguments):
            raise CheckError(f"{where}: {name} takes {len(params)} arguments")
        names = dict(self.values)
        names.update(zip(params, arguments))
        return evaluate(expression, names, where)


class Check:
    def __init__(self, header):
        self.header = header
        self.errors = []
        self.compared = 0
        self.used_fields = set()

    def fail(self, message):
        self.errors.append(message)

    def call(self, name, *arguments):
        """Value of a header macro, None with a failure when it does not evaluate."""
        try:
            return self.header.call(name, *arguments)
        except CheckError as error:
            self.fail(str(error))
            return None

    def equal(self, name, expected, where, label):
        self.compared += 1
        if name in self.header.macros:
            self.fail(f"{where}: {label}: {name} is a macro, a value was expected")
        elif not self.header.has(name):
            self.fail(f"{where}: {label} ({expected:#x}) has no {name} in the header")
        elif self.header.get(name) != expected:
            self.fail(f"{where}: {label}: chapter {expected:#x}, header {name} "
                      f"{self.header.values[name]:#x}")

    def field(self, base, lsb, msb, where, label):
        """A field at [msb:lsb] as base_MASK and base_SHIFT, or as a bare mask."""
        mask = ((1 << (msb - lsb + 1)) - 1) << lsb
        found = False
        if self.header.has(base + "_MASK"):
            self.equal(base + "_MASK", mask, where, label + " mask")
            found = True
            if self.header.has(base + "_SHIFT"):
                self.equal(base + "_SHIFT", lsb, where, label + " shift")
        elif self.header.has(base):
            self.equal(base, mask, where, label + " mask")
            found = True
        if self.header.has(base + "_SHIFT") and not found:
            self.fail(f"{where}: {label}: {base}_SHIFT without {base}_MASK")
        if not found:
            self.compared += 1
            self.fail(f"{where}: {label} has no {base}_MASK or {base} in the header")

    def mapped_fields(self, key, fields, where):
        """Compare the fields of one register with the header names of FIELDS."""
        names = FIELDS.get(key)
        if fields and names is None:
            self.fail(f"{where}: no header names for the fields of {key}")
            return
        for word_key, lsb, msb, text in fields:
            entry = word_key or key
            names = FIELDS.get(entry, {})
            if lsb not in names:
                self.fail(f"{where}: no header name for field [{msb}:{lsb}] of {entry} ({text})")
                continue
            self.used_fields.add((entry, lsb))
            if names[lsb] is not None:
                self.field(names[lsb], lsb, msb, where, f"{entry} [{msb}:{lsb}]")


def parse_fields(cell, where):
    """Bit fields of a cell as (word, lsb, msb, text); word is None for the row's word."""
    text = literal(cell)
    split = SPLIT_WORDS.match(text)
    if split:
        low = [int(value) for value in split.groups()[0:3]]
        high = [int(value) for value in split.groups()[3:8]]
        if low[0] - low[1] + 1 != 32 or high[0] - high[1] != high[3] - high[4]:
            raise CheckError(f"{where}: inconsistent split field '{text}'")
        return [("LO", low[1], low[0], "low word"), ("HI", high[4], high[3], "high word")]
    matches = list(RANGE.finditer(text))
    if text.count("[") != len(matches):
        raise CheckError(f"{where}: unparsed bit range in '{text}'")
    fields = []
    for position, match in enumerate(matches):
        before = text[:match.start()]
        if position == 0 and before:
            raise CheckError(f"{where}: text before the first field in '{text}'")
        if position and not before.endswith(FIELD_START):
            raise CheckError(f"{where}: bit range inside a field description in '{text}'")
        end = matches[position + 1].start() if position + 1 < len(matches) else len(text)
        description = text[match.end():end].strip().rstrip(";,").strip()
        description = re.sub(r"\s+and$", "", description)
        msb = int(match.group(1))
        lsb = int(match.group(2)) if match.group(2) is not None else msb
        if lsb > msb or msb > 31:
            raise CheckError(f"{where}: bad bit range {match.group(0)}")
        fields.append((None, lsb, msb, description))
    taken = 0
    for _, lsb, msb, _ in fields:
        bits = ((1 << (msb - lsb + 1)) - 1) << lsb
        if bits & taken:
            raise CheckError(f"{where}: overlapping fields in '{text}'")
        taken |= bits
    return fields


def hex_cell(cell, where):
    match = re.fullmatch(r"``0x([0-9A-F]+)``", cell.strip())
    if not match:
        raise CheckError(f"{where}: offset '{cell}' is not a hexadecimal literal")
    return int(match.group(1), 16)


def name_cell(cell, where, pattern=r"[A-Z][A-Z0-9_]*"):
    name = literal(cell)
    if not re.fullmatch(pattern, name):
        raise CheckError(f"{where}: unparsed name '{cell}'")
    return name


def check_windows(check, table, state):
    names = {}
    for row_line, cells in table.rows:
        where = table.where(row_line)
        names[literal(cells[0])] = (where, literal(cells[1]), literal(cells[2]))
    expected = {"Global", "Port counters", "Link L"}
    if set(names) != expected:
        raise CheckError(f"{table.where(table.line)}: windows {sorted(names)}, "
                         f"expected {sorted(expected)}")
    where, base, _ = names["Global"]
    check.equal("CJ_A_GLOBAL", int(base, 16), where, "global window base")
    where, base, contents = names["Port counters"]
    match = re.fullmatch(r"(\d+) counters per port, port p at 0x([0-9A-F]+) \+ 0x([0-9A-F]+) \* p",
                         contents)
    if not match or int(match.group(2), 16) != int(base, 16):
        raise CheckError(f"{where}: unparsed port counter window '{contents}'")
    count, stride = int(match.group(1)), int(match.group(3), 16)
    state["port_counters"] = count
    check.equal("CJ_A_PORT_CNT", int(base, 16), where, "port counter window base")
    check.equal("CJ_A_PORT_CNT_STRIDE", stride, where, "port counter window stride")
    check.equal("CJ_PEV_N", count, where, "port counters per port")
    for port, counter in ((0, 0), (1, count - 1)):
        check.compared += 1
        if check.call("CJ_PORT_CNT", port, counter) != int(base, 16) + stride * port + 4 * counter:
            check.fail(f"{where}: CJ_PORT_CNT({port}, {counter}) disagrees with the chapter")
    where, base, _ = names["Link L"]
    match = re.fullmatch(r"0x([0-9A-F]+) \+ 0x([0-9A-F]+) \* L", base)
    if not match:
        raise CheckError(f"{where}: unparsed link window base '{base}'")
    link0, stride = int(match.group(1), 16), int(match.group(2), 16)
    check.equal("CJ_A_LINK0", link0, where, "link window base")
    check.equal("CJ_A_LINK_STRIDE", stride, where, "link window stride")
    state["link_stride"] = stride
    for link in range(state["links"]):
        check.compared += 1
        if check.call("CJ_A_LINK", link) != link0 + stride * link:
            check.fail(f"{where}: CJ_A_LINK({link}) disagrees with the chapter")


def check_global(check, table, state):
    for row_line, cells in table.rows:
        where = table.where(row_line)
        offset = hex_cell(cells[0], where)
        name = name_cell(cells[1], where)
        access = cells[2].strip()
        if access not in ("RO", "RW", "WO", "W1C"):
            raise CheckError(f"{where}: unknown access '{access}'")
        reset_text = literal(cells[3])
        if not re.fullmatch(r"0|0x[0-9A-F]+", reset_text):
            raise CheckError(f"{where}: unparsed reset '{cells[3]}'")
        reset = int(reset_text, 16) if reset_text != "0" else 0
        check.equal("CJ_R_" + name, offset, where, f"offset of {name}")
        if name in RESET_VALUES:
            check.equal(RESET_VALUES[name], reset, where, f"reset of {name}")
        elif reset:
            check.fail(f"{where}: reset {reset:#x} of {name} has no header name in RESET_VALUES")
        text = literal(cells[4])
        if text == "see `Interrupts`_":
            fields = state["irq_fields"]
        elif re.fullmatch(r"same layout as [A-Z_]+", text):
            fields = state["global_fields"].get(text.split()[-1])
            if fields is None:
                raise CheckError(f"{where}: '{text}' names no earlier register")
        else:
            fields = parse_fields(cells[4], where)
        state["global_fields"][name] = fields
        if name == "IRQ_STATUS" or name == "IRQ_ENABLE":
            continue
        check.mapped_fields(name, fields, where)


def check_named_bits(check, table, prefix, where_name):
    fields = []
    for row_line, cells in table.rows:
        where = table.where(row_line)
        match = re.fullmatch(r"\[(\d+)(?::(\d+))?\]", cells[0].strip())
        if not match:
            raise CheckError(f"{where}: unparsed bits '{cells[0]}'")
        msb = int(match.group(1))
        lsb = int(match.group(2)) if match.group(2) is not None else msb
        name = name_cell(cells[1], where)
        check.field(prefix + name, lsb, msb, where, f"{where_name}.{name}")
        fields.append((None, lsb, msb, name))
    return fields


def check_link_window(check, table, state):
    rows = []
    for row_line, cells in table.rows:
        where = table.where(row_line)
        offset = hex_cell(cells[0], where)
        name = name_cell(cells[1], where, r"[A-Z][A-Z0-9_]*|scalar words")
        if cells[2].strip() not in ("RO", "RW", "WO"):
            raise CheckError(f"{where}: unknown access '{cells[2]}'")
        check.equal(LINK_NAMES.get(name, "CJ_L_" + name), offset, where, f"offset of {name}")
        rows.append((where, offset, name, literal(cells[3])))
    rows.sort(key=lambda row: row[1])
    for index, (where, offset, name, contents) in enumerate(rows):
        following = rows[index + 1][1] if index + 1 < len(rows) else state["link_stride"]
        if name in WINDOW_MACROS:
            check_window_table(check, where, offset, following, name, contents, state)
        elif contents == "see below":
            if name != "STATUS":
                raise CheckError(f"{where}: 'see below' for {name}")
        else:
            check.mapped_fields(name, parse_fields(contents, where), where)
            if offset + 4 > following:
                check.fail(f"{where}: {name} overlaps the next entry")


def check_window_table(check, where, offset, following, name, contents, state):
    outer = re.fullmatch(r"(\d+) [^,]*, \w+ f code c at 0x([0-9A-F]+) \+ (\d+)f \+ (\d+)c", contents)
    single = re.fullmatch(r"(\d+) [^,]*, counter i at 0x([0-9A-F]+) \+ (\d+)i", contents)
    words = re.fullmatch(r"(\d+) [^,]* of (\d+) words", contents)
    entries = re.fullmatch(r"(\d+) [^,]* entries", contents)
    scalar = re.fullmatch(r"(\d+) words of the pending bank, see `Scalar words`_", contents)
    counts = []
    if outer:
        count, base = int(outer.group(1)), int(outer.group(2), 16)
        inner_count = re.search(r"of (\d+) counters", contents)
        if base != offset or not inner_count:
            raise CheckError(f"{where}: unparsed window '{contents}'")
        stride, step = int(outer.group(3)), int(outer.group(4))
        counts = [count, int(inner_count.group(1))]
        size = count * stride
        samples = [(0, 0), (1, 1), (count - 1, counts[1] - 1)]
        expect = [offset + stride * i + step * c for i, c in samples]
    elif single:
        count, base, stride = int(single.group(1)), int(single.group(2), 16), int(single.group(3))
        if base != offset:
            raise CheckError(f"{where}: base of '{contents}' is not its offset")
        counts = [count]
        size = count * stride
        samples = [(0,), (1,), (count - 1,)]
        expect = [offset + stride * i for (i,) in samples]
    elif words:
        count, per_entry = int(words.group(1)), int(words.group(2))
        counts = [count]
        state["words_per_entry"][name] = per_entry
        size = count * per_entry * 4
        samples = [(0, 0), (1, 1), (count - 1, per_entry - 1)]
        expect = [offset + 4 * per_entry * i + 4 * w for i, w in samples]
    elif entries or scalar:
        count = int((entries or scalar).group(1))
        counts = [count]
        state["words_per_entry"][name] = 1
        if scalar:
            state["scalar_words"] = count
        size = count * 4
        samples = [(0,), (1,), (count - 1,)]
        expect = [offset + 4 * i for (i,) in samples]
    else:
        raise CheckError(f"{where}: unparsed table window '{contents}'")
    if offset + size > following:
        check.fail(f"{where}: {name} ends at {offset + size:#x}, beyond the next entry {following:#x}")
    macro = WINDOW_MACROS[name]
    if macro not in check.header.macros:
        check.compared += 1
        check.fail(f"{where}: {name} has no address macro {macro} in the header")
    else:
        for arguments, value in zip(samples, expect):
            check.compared += 1
            got = check.call(macro, *arguments)
            if got is not None and got != value:
                check.fail(f"{where}: {macro}{arguments} is {got:#x}, chapter {value:#x}")
    state["counts"][name] = counts
    for define, count in zip(WINDOW_COUNTS.get(name, []), counts):
        check.equal(define, count, where, f"entries of {name}")


def word_list(cell, where):
    text = cell.strip()
    if re.fullmatch(r"\d+", text):
        return [int(text)]
    match = re.fullmatch(r"(\d+), (\d+)", text)
    if match:
        return [int(match.group(1)), int(match.group(2))]
    match = re.fullmatch(r"(\d+) to (\d+)", text)
    if match:
        return list(range(int(match.group(1)), int(match.group(2)) + 1))
    raise CheckError(f"{where}: unparsed word '{cell}'")


def check_scalar(check, table, state, reserved_from):
    covered = []
    previous = None
    for row_line, cells in table.rows:
        where = table.where(row_line)
        words = word_list(cells[0], where)
        names = [name_cell(name, where) for name in cells[1].split(",")]
        if len(names) == len(words):
            pairs = list(zip(names, words))
        elif len(names) == 1 and len(words) == 2:
            pairs = [(names[0] + "_LO", words[0]), (names[0] + "_HI", words[1])]
        elif len(names) == 1:
            pairs = [(names[0] + "0", words[0])]
        else:
            raise CheckError(f"{where}: {len(names)} names for {len(words)} words")
        for word_name, word in pairs:
            check.equal("CJ_LW_" + word_name, word, where, f"scalar word {word_name}")
        covered.extend(words)
        text = literal(cells[2])
        if names[0] in PROSE_CELLS:
            check.compared += 1
            if text != PROSE_CELLS[names[0]]:
                check.fail(f"{where}: {names[0]} layout changed to '{text}', update PROSE_CELLS")
            previous = (names, pairs, [])
            continue
        if re.search(r"^same\b|, same layout$", text):
            if previous is None or RANGE.search(text):
                raise CheckError(f"{where}: '{text}' follows no earlier word")
            fields = previous[2]
        else:
            fields = parse_fields(cells[2], where)
        for word_name, _ in pairs:
            mine = [(word_name, lsb, msb, desc) for part, lsb, msb, desc in fields
                    if part is None or word_name.endswith("_" + part)]
            check.mapped_fields(word_name, mine, where)
        previous = (names, pairs, fields)
    expected = list(range(reserved_from))
    if sorted(covered) != expected:
        check.fail(f"{table.where(table.line)}: scalar words {sorted(covered)} are not 0 to "
                   f"{reserved_from - 1}")
    if reserved_from > state.get("scalar_words", 0):
        check.fail(f"{table.where(table.line)}: scalar words beyond the window")


def check_table_words(check, table, state):
    current = None
    for row_line, cells in table.rows:
        where = table.where(row_line)
        label = literal(cells[0])
        if label:
            match = re.fullmatch(r"([A-Z]+) (?:entry|container|flow) [a-zA-Z]", label)
            if not match:
                raise CheckError(f"{where}: unparsed table '{cells[0]}'")
            current = match.group(1)
        if current is None:
            raise CheckError(f"{where}: row without a table")
        per_entry = state["words_per_entry"].get(current)
        if per_entry is None:
            raise CheckError(f"{where}: table {current} is not in the link window")
        words = word_list(cells[1], where)
        if max(words) >= per_entry:
            check.fail(f"{where}: {current} word {max(words)} beyond its {per_entry} words")
        fields = parse_fields(cells[2], where)
        for word in words:
            check.mapped_fields(f"{current}.{word}", fields, where)
        if current == "MAP" and words == [0]:
            check_classes(check, literal(cells[2]), where)


def check_classes(check, text, where):
    match = re.search(r"class \(([^()]*)\)", text)
    if not match:
        raise CheckError(f"{where}: class values of the MAP entry not found")
    seen = set()
    for item in match.group(1).split(","):
        value = re.fullmatch(r"\s*(\d+) (.+?)\s*", item)
        if not value or value.group(2) not in CLASSES:
            raise CheckError(f"{where}: unparsed class '{item.strip()}'")
        seen.add(value.group(2))
        check.equal(CLASSES[value.group(2)], int(value.group(1)), where, f"class {value.group(2)}")
    for name in sorted(set(CLASSES) - seen):
        check.fail(f"{where}: class {name} of the mapping table is not in the chapter")


def check_numbered(check, table, prefix, label, total=None):
    indices = []
    for row_line, cells in table.rows:
        where = table.where(row_line)
        if not re.fullmatch(r"\d+", cells[0].strip()):
            raise CheckError(f"{where}: unparsed number '{cells[0]}'")
        name = name_cell(cells[1], where)
        indices.append(int(cells[0]))
        check.equal(prefix + name, int(cells[0]), where, f"{label} {name}")
    if len(set(indices)) != len(indices):
        check.fail(f"{table.where(table.line)}: a {label} number is used twice")
    if total is not None and sorted(indices) != list(range(total)):
        check.fail(f"{table.where(table.line)}: {label} numbers are not 0 to {total - 1}")
    return indices


def check_text(check, text, path):
    flat = " ".join(text.split())
    where = path
    match = re.search(r"Hyperframe labels are linear, ``BFN \* (\d+) \+ HFN``, below (\d+)\.", flat)
    if not match:
        raise CheckError(f"{where}: the hyperframe label sentence is missing")
    check.equal("CJ_HF_MOD", int(match.group(2)), where, "hyperframe label modulus")
    for bfn, hfn in ((0, 1), (1, 0), (4095, 149)):
        check.compared += 1
        if check.call("CJ_HF_LABEL", bfn, hfn) != bfn * int(match.group(1)) + hfn:
            check.fail(f"{where}: CJ_HF_LABEL({bfn}, {hfn}) disagrees with the chapter")
    match = re.search(r"then VSD \((\d+)\), Ctrl_AxC \((\d+)\), slow C&M \((\d+)\) and fast C&M "
                      r"\((\d+)\)\.", flat)
    if not match:
        raise CheckError(f"{where}: the sentence with the non-AxC flow numbers is missing")
    for define, value in zip(("CJ_FLOW_VSD", "CJ_FLOW_CTRL", "CJ_FLOW_SCM", "CJ_FLOW_FCM"),
                             match.groups()):
        check.equal(define, int(value), where, define)
    match = re.search(r"Words (\d+) to (\d+) are reserved", flat)
    if not match or int(match.group(2)) != 31:
        raise CheckError(f"{where}: the reserved scalar words sentence is missing")
    unused = re.search(r"Code (\d+) is not used\.", flat)
    return int(match.group(1)), int(unused.group(1)) if unused else None


def check_interface(check, path):
    with open(path, encoding="utf-8") as handle:
        flat = " ".join(handle.read().split())
    links = re.search(r"Link ``L`` \(0 to (\d+)\) uses slice", flat)
    ports = re.search(r"Port ``P`` \(0 or (\d+)\) uses slice", flat)
    if not links or not ports:
        raise CheckError(f"{path}: link and port counts not found")
    check.equal("CJ_LINKS", int(links.group(1)) + 1, path, "links")
    check.equal("CJ_PORTS", int(ports.group(1)) + 1, path, "ports")
    return int(links.group(1)) + 1


def check_testbench(check, paths):
    count = 0
    pattern = re.compile(r"^\s*localparam\s+(?:int|longint)\s+([A-Z][A-Z0-9_]*)\s*=\s*([^;]+);")
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            for number, text in enumerate(handle, 1):
                match = pattern.match(text)
                if not match:
                    continue
                name, value = match.groups()
                define = TB_NAMES.get(name)
                if define is None:
                    prefix = next((p for p in TB_PREFIXES if name.startswith(p)), None)
                    if prefix is None:
                        continue
                    define = TB_PREFIXES[prefix] + name[len(prefix):]
                where = f"{path}:{number}"
                expected = evaluate(verilog_expression(value), {}, where)
                count += 1
                if not check.header.has(define):
                    check.fail(f"{where}: testbench {name} has no header {define}")
                elif check.header.values[define] != expected:
                    check.fail(f"{where}: testbench {name} = {expected:#x}, header {define} "
                               f"{check.header.values[define]:#x}")
    return count


def run(doc_path, header_path, interface_path, tb_paths):
    header = Header(header_path)
    check = Check(header)
    with open(doc_path, encoding="utf-8") as handle:
        doc_text = handle.read()
    state = {"links": check_interface(check, interface_path), "irq_fields": None,
             "global_fields": {}, "words_per_entry": {}, "counts": {}}
    tables = read_tables(doc_path)
    reserved_from, unused_code = check_text(check, doc_text, doc_path)

    def lead(table):
        before = doc_text.split("\n")[:table.line - 1]
        paragraph = []
        for text in reversed(before[:-1] if before and not before[-1].strip() else before):
            if not text.strip():
                break
            paragraph.insert(0, text.strip())
        return " ".join(paragraph)

    by_header = {}
    for table in tables:
        by_header.setdefault(table.header, []).append(table)

    def one(columns):
        found = by_header.pop(columns, [])
        if len(found) != 1:
            raise CheckError(f"{doc_path}: expected one table with header {columns}, "
                             f"found {len(found)}")
        return found[0]

    # Order matters: the windows give strides and counts, the interrupt bits
    # are the fields of IRQ_STATUS
    check_windows(check, one(("Window", "Base", "Contents")), state)
    state["irq_fields"] = check_named_bits(check, one(("Bits", "Name", "Set by")), "CJ_IRQ_",
                                           "IRQ_STATUS")
    check_global(check, one(("Offset", "Name", "Access", "Reset", "Fields")), state)
    check_link_window(check, one(("Offset", "Name", "Access", "Contents")), state)
    check_named_bits(check, one(("Bits", "Name", "Meaning")), "CJ_ST_", "STATUS")
    check_scalar(check, one(("Word", "Name", "Fields")), state, reserved_from)
    check_table_words(check, one(("Table", "Word", "Fields")), state)
    codes = check_numbered(check, one(("Code", "Name", "Checked when", "Refused if")),
                           "CJ_REF_", "refusal code")
    if unused_code is not None and unused_code in codes:
        check.fail(f"{doc_path}: code {unused_code} is said to be unused and is in the table")
    check_numbered(check, one(("Code", "Name", "Counts")), "CJ_FEV_", "per-flow counter code")
    for table in by_header.pop(("Index", "Name", "Counts"), []):
        text = lead(table)
        if text.startswith("The link counters are numbered"):
            check_numbered(check, table, "CJ_LEV_", "link counter",
                           state["counts"]["LINK_CNT"][0])
        elif text.startswith("The port counters are numbered"):
            check_numbered(check, table, "CJ_PEV_", "port counter", state["port_counters"])
        else:
            raise CheckError(f"{table.where(table.line)}: counter table after '{text}'")
    # Tables with nothing the header gives: interrupt bounds, commit examples,
    # the longest frames of the port gap check and the counter summary
    for columns in (("Event", "Bound (core cycles)", "Counted from"),
                    ("Flow", "Longest frame n, bytes"),
                    ("Control flows of both links", "n", "C_max", "G", "k * max(G, 0)", "Result"),
                    ("Counter", "Counts")):
        by_header.pop(columns, None)
    for columns, found in by_header.items():
        check.fail(f"{found[0].where(found[0].line)}: table with header {columns} is not known "
                   f"to this check")
    for key, names in FIELDS.items():
        for lsb in names:
            if (key, lsb) not in check.used_fields:
                check.fail(f"mapping entry {key} bit {lsb} matches no field of the chapter")
    for name in sorted(set(header.values) | set(header.macros)):
        if name not in header.claimed:
            check.fail(f"{header_path}: {name} is not in the register chapter")
    tb_count = check_testbench(check, tb_paths)
    return check, tb_count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=os.path.join(os.path.dirname(__file__), "..", ".."))
    parser.add_argument("--doc", help="register chapter, doc/registers.rst unless given")
    parser.add_argument("--header", help="C header, sw/cj_roe_regs.h unless given")
    parser.add_argument("--tb", nargs="*", help="testbench files, dv/tb/* unless given")
    args = parser.parse_args()
    root = os.path.relpath(args.root)
    doc_path = args.doc or os.path.join(root, "doc", "registers.rst")
    header_path = args.header or os.path.join(root, "sw", "cj_roe_regs.h")
    interface_path = os.path.join(root, "doc", "interface.rst")
    tb_paths = args.tb if args.tb is not None else sorted(
        glob.glob(os.path.join(root, "dv", "tb", "*.sv")) +
        glob.glob(os.path.join(root, "dv", "tb", "*.svh")))
    if not tb_paths:
        print("check_regs_header: FAIL: no testbench files found")
        return 1
    try:
        check, tb_count = run(doc_path, header_path, interface_path, tb_paths)
    except (CheckError, OSError) as error:
        print(f"check_regs_header: FAIL: {error}")
        return 1
    for error in check.errors:
        print(f"check_regs_header: FAIL: {error}")
    if check.errors:
        return 1
    print(f"check_regs_header: {check.compared} comparisons of the header with the register "
          f"chapter and {tb_count} testbench constants agree")
    return 0


if __name__ == "__main__":
    sys.exit(main())
