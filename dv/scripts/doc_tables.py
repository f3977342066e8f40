"""Strict readers for the list-tables of doc/ and for Verilog constants."""

import ast
import re


class CheckError(Exception):
    pass


# LIST-TABLES

DIRECTIVE = re.compile(r"^(\s*)\.\. list-table::\s*(.*)$")
OPTION = re.compile(r"^\s+:[a-z-]+:.*$")


class Table:
    def __init__(self, path, line, rows):
        self.path = path
        self.line = line
        self.header = tuple(rows[0][1]) if rows else ()
        self.rows = rows[1:]

    def where(self, row_line):
        return f"{self.path}:{row_line}"


def read_tables(path):
    """Every list-table of a file with the line number of each row.

    A line inside a table that is neither a row, a cell nor a continuation, or
    a row whose cell count differs from the header, raises CheckError.
    """
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    tables = []
    index = 0
    while index < len(lines):
        text = lines[index]
        match = DIRECTIVE.match(text)
        if not match:
            index += 1
            continue
        start = index + 1
        base = len(match.group(1))
        index += 1
        while index < len(lines) and OPTION.match(lines[index]):
            index += 1
        rows = []
        cell_indent = None
        while index < len(lines):
            text = lines[index]
            if not text.strip():
                index += 1
                continue
            indent = len(text) - len(text.lstrip())
            if indent <= base:
                break
            body = text.strip()
            if body == "* -" or body.startswith("* - "):
                rows.append((index + 1, [body[3:].strip()]))
                cell_indent = indent + 2
            elif (body == "-" or body.startswith("- ")) and rows and indent == cell_indent:
                rows[-1][1].append(body[1:].strip())
            elif rows and indent > cell_indent:
                cell = rows[-1][1]
                cell[-1] = (cell[-1] + " " + body).strip()
            else:
                raise CheckError(f"{path}:{index + 1}: unparsed line in a list-table: {body}")
            index += 1
        if not rows:
            raise CheckError(f"{path}:{start}: list-table without rows")
        width = len(rows[0][1])
        for row_line, cells in rows:
            if len(cells) != width:
                raise CheckError(f"{path}:{row_line}: row has {len(cells)} cells, header has {width}")
        tables.append(Table(path, start, rows))
    return tables


def literal(cell):
    """Text of a cell without inline-literal quotes."""
    return cell.replace("``", "").strip()


# EXPRESSIONS

VERILOG_NUMBER = re.compile(r"(\d+)?\s*'\s*([sS]?)([hHdDbBoO])\s*([0-9a-fA-F_xXzZ]+)")
ALLOWED_NODES = (ast.Expression, ast.BinOp, ast.UnaryOp, ast.Constant, ast.Name, ast.Load,
                 ast.Add, ast.Sub, ast.Mult, ast.FloorDiv, ast.Mod, ast.LShift, ast.RShift,
                 ast.BitOr, ast.BitAnd, ast.BitXor, ast.USub, ast.UAdd, ast.Invert)


def evaluate(expression, names, where):
    """Integer value of an arithmetic expression over known names."""
    try:
        tree = ast.parse(expression.strip(), mode="eval")
    except SyntaxError as error:
        raise CheckError(f"{where}: cannot parse expression '{expression}'") from error
    for node in ast.walk(tree):
        if not isinstance(node, ALLOWED_NODES):
            raise CheckError(f"{where}: unsupported expression '{expression}'")
        if isinstance(node, ast.Name) and node.id not in names:
            raise CheckError(f"{where}: unknown name {node.id} in '{expression}'")
        if isinstance(node, ast.Constant) and not isinstance(node.value, int):
            raise CheckError(f"{where}: non-integer constant in '{expression}'")
    return eval(compile(tree, where, "eval"), {"__builtins__": {}}, dict(names))


def verilog_expression(text):
    """A Verilog constant expression in Python syntax."""
    def number(match):
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(3).lower()]
        digits = match.group(4).replace("_", "")
        if re.search(r"[xXzZ]", digits):
            raise CheckError(f"x or z in constant {match.group(0)}")
        return str(int(digits, base))
    text = VERILOG_NUMBER.sub(number, text)
    text = re.sub(r"(?<=\d)_(?=\d)", "", text)
    return text.replace("/", "//")


def strip_verilog_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


LOCALPARAM = re.compile(r"^\s*localparam\s+(?:(?:integer|int|longint)\s+)?(?:\[[^\]]*\]\s*)?"
                        r"([A-Za-z_]\w*)\s*=\s*([^;]+);")


def read_localparams(paths):
    """Localparams of Verilog include files, each resolved to an integer."""
    names = {}
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            for number, text in enumerate(strip_verilog_comments(handle.read()).split("\n"), 1):
                if not text.strip():
                    continue
                match = LOCALPARAM.match(text)
                if not match:
                    raise CheckError(f"{path}:{number}: unparsed line: {text.strip()}")
                where = f"{path}:{number}"
                names[match.group(1)] = evaluate(verilog_expression(match.group(2)), names, where)
    return names
