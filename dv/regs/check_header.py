#!/usr/bin/env python3
"""Register header check."""

import ast
import operator
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PACKAGE = ROOT / "rtl" / "hnl_pkg.sv"
CTRL_PACKAGE = ROOT / "rtl" / "ctrl" / "hnl_ctrl_pkg.sv"
HEADER = ROOT / "sw" / "hnl_scpcc_regs.h"

PREFIX = "HNL_"
GUARD = "HNL_SCPCC_REGS_H"

# Constants that software sees, by name
VISIBLE_PREFIXES = ("REG_", "ID_", "Q_", "SH_", "COMMIT_", "CONFIG_", "CTRL_", "STATUS_",
                    "DESC_", "CPL_", "BLK_", "STREAM_")
VISIBLE_NAMES = ("QUEUE_STRIDE",)

# Codes that software writes or reads, by enum type
VISIBLE_ENUMS = ("hnl_op_e", "hnl_crc_sel_e", "hnl_job_status_e", "hnl_blk_crc_e",
                 "hnl_blk_stop_e", "hnl_commit_err_e", "hnl_queue_cause_e")

# Fields whose width the packages give under another name, as header name:
# (LSB, width). An enum type's name stands for its width. The names are
# looked up in the control package, which imports hnl_pkg.
FIELDS = {
    "CORE_AWAKE": ("0", "NUM_CORES"),
    "IRQ_STATUS": ("0", "NUM_QUEUES"),
    "SLOT_BUSY": ("0", "SLOT_UNITS"),
    "SH_TAP": ("0", "TAP_W"),
    "SH_PERM_INDEX": ("0", "PERM_INDEX_W"),
    "SH_PERM_DATA": ("0", "PERM_W"),
    "PROFILE_VALID": ("0", "NUM_PROFILES"),
    "Q_DESC_BASE_HI": ("0", "BASE_HI_W"),
    "Q_DESC_SIZE": ("0", "RING_SIZE_W"),
    "Q_DESC_TAIL": ("0", "RING_IDX_W"),
    "Q_DESC_HEAD": ("0", "RING_IDX_W"),
    "Q_CPL_BASE_HI": ("0", "BASE_HI_W"),
    "Q_CPL_SIZE": ("0", "RING_SIZE_W"),
    "Q_CPL_HEAD": ("0", "RING_IDX_W"),
    "Q_CPL_TAIL": ("0", "RING_IDX_W"),
    "Q_IRQ_COUNT": ("0", "IRQ_COUNT_W"),
    "Q_ABORT_FIRST": ("0", "RING_IDX_W"),
    "Q_ABORT_COUNT": ("0", "RING_IDX_W"),
    "BLK_CRC": ("BLK_CRC_LSB", "hnl_blk_crc_e"),
    "BLK_STOP": ("BLK_STOP_LSB", "hnl_blk_stop_e"),
}

# Limits and counts, as header name: package expression
LIMITS = {
    "NUM_QUEUES": "NUM_QUEUES",
    "NUM_PROFILES": "NUM_PROFILES",
    "NUM_STREAM_CHANNELS": "NUM_STREAM_CHANNELS",
    "NUM_SLOTS": "NUM_SLOTS",
    "K_MAX": "K_MAX",
    "M_MAX": "M_MAX",
    "J_MAX": "J_MAX",
    "MSC_MAX": "MSC_MAX",
    "W_MAX": "W_MAX",
    "T_MAX": "T_MAX",
    "T_MULTIPLE": "LANES",
    "WT_MAX": "WT_MAX",
    "IV_MAX": "IV_MAX",
    "IH_MAX": "IH_MAX",
    "PUNCT_PERIOD_MAX": "PUNCT_PERIOD_MAX",
    "L_MAX": "L_MAX",
    "RING_LOG2_MAX": "RING_LOG2_MAX",
}

REGISTER_BITS = 32

OPERATORS = {
    ast.Add: operator.add,
    ast.Sub: operator.sub,
    ast.Mult: operator.mul,
    ast.FloorDiv: operator.floordiv,
    ast.Mod: operator.mod,
    ast.LShift: operator.lshift,
    ast.RShift: operator.rshift,
    ast.BitOr: operator.or_,
    ast.BitAnd: operator.and_,
    ast.BitXor: operator.xor,
    ast.USub: operator.neg,
    ast.UAdd: operator.pos,
    ast.Invert: operator.invert,
}


def evaluate(text, lookup, where):
    """Evaluate an integer expression of literals, names and arithmetic."""

    def walk(node):
        if isinstance(node, ast.Expression):
            return walk(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name):
            return lookup(node.id, where)
        if isinstance(node, ast.BinOp) and type(node.op) in OPERATORS:
            return OPERATORS[type(node.op)](walk(node.left), walk(node.right))
        if isinstance(node, ast.UnaryOp) and type(node.op) in OPERATORS:
            return OPERATORS[type(node.op)](walk(node.operand))
        raise ValueError(f"{where}: cannot evaluate {text!r}")

    try:
        tree = ast.parse(text.replace("/", "//"), mode="eval")
    except SyntaxError as error:
        raise ValueError(f"{where}: cannot parse {text!r}") from error
    return walk(tree)


def sv_literals(text):
    """Turn SystemVerilog numbers into Python ones."""

    def based(match):
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2).lower()]
        digits = match.group(3).replace("_", "")
        if re.search(r"[xXzZ?]", digits):
            raise ValueError(f"literal {match.group(0)} has unknown bits")
        return str(int(digits, base))

    text = re.sub(r"(\d*)\s*'[sS]?([hdboHDBO])\s*([0-9a-fA-F_xXzZ?]+)", based, text)
    return re.sub(r"\b(\d[\d_]*)\b", lambda match: match.group(1).replace("_", ""), text)


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


class Package:
    """Constants, enum members and enum widths of a package, evaluated when asked for."""

    def __init__(self, path, imports=()):
        self.name = path.name
        self.imports = list(imports)
        self.expressions = {}
        self.enum_of = {}
        self.type_widths = {}
        self.values = {}
        text = strip_comments(path.read_text())
        text = re.sub(r"\bfunction\b.*?\bendfunction\b", " ", text, flags=re.S)
        statements = re.finditer(
            r"\blocalparam\b(?P<decl>[^=;]*)=(?P<value>[^;]*);"
            r"|\btypedef\s+enum\b(?P<base>[^{]*)\{(?P<members>[^}]*)\}\s*(?P<type>\w+)\s*;", text)
        for statement in statements:
            if statement.group("decl") is not None:
                name = re.findall(r"[A-Za-z_]\w*", statement.group("decl"))[-1]
                self.expressions[name] = " ".join(statement.group("value").split())
                continue
            self.type_widths[statement.group("type")] = self.base_width(statement.group("base"))
            previous = None
            for member in statement.group("members").split(","):
                name, _, value = (part.strip() for part in member.partition("="))
                if not name:
                    continue
                if not value:
                    value = "0" if previous is None else f"{previous} + 1"
                self.expressions[name] = value
                self.enum_of[name] = statement.group("type")
                previous = name

    def base_width(self, base):
        """Width of an enum's base type, as an expression."""
        base = " ".join(base.split())
        ranged = re.fullmatch(r"(?:logic|bit|reg)\s*\[([^:\]]+):([^\]]+)\]", base)
        if ranged:
            return f"({ranged.group(1)}) - ({ranged.group(2)}) + 1"
        if base in ("logic", "bit", "reg"):
            return "1"
        if base in ("", "int", "int unsigned"):
            return "32"
        raise ValueError(f"{self.name}: cannot size the enum base {base!r}")

    def knows(self, name):
        return (name in self.expressions or name in self.type_widths
                or any(package.knows(name) for package in self.imports))

    def value(self, name, where=None):
        if name in self.values:
            if self.values[name] is None:
                raise ValueError(f"{self.name}: {name} depends on itself")
            return self.values[name]
        if name in self.expressions:
            expression = self.expressions[name]
        elif name in self.type_widths:
            expression = self.type_widths[name]
        else:
            for package in self.imports:
                if package.knows(name):
                    return package.value(name, where)
            raise ValueError(f"{where or self.name}: unknown name {name}")
        self.values[name] = None
        if "," in expression or "{" in expression:
            raise ValueError(f"{self.name}: {name} is not a single integer")
        self.values[name] = evaluate(sv_literals(expression), self.value, f"{self.name}: {name}")
        return self.values[name]


def expected_defines(package):
    """Name and value of every define that the header must hold.

    A visible constant NAME is HNL_NAME in the header. A field with NAME_LSB
    and NAME_W, or a bit NAME_BIT, also gets HNL_NAME_MASK.
    """
    expected = {}
    for name in package.expressions:
        if name in package.enum_of:
            visible = package.enum_of[name] in VISIBLE_ENUMS
        else:
            visible = name.startswith(VISIBLE_PREFIXES) or name in VISIBLE_NAMES
        if not visible:
            continue
        value = package.value(name)
        expected[PREFIX + name] = value

        # Masks of fields and single bits
        if name in package.enum_of:
            continue
        mask = None
        if name.endswith("_LSB") and name[:-4] + "_W" in package.expressions:
            mask = ((1 << package.value(name[:-4] + "_W")) - 1) << value
        elif name.endswith("_BIT"):
            mask = 1 << value
        if mask is not None:
            if name[:-4] + "_MASK" in package.expressions:
                raise ValueError(f"{package.name}: {name[:-4]}_MASK would name two things")
            expected[PREFIX + name[:-4] + "_MASK"] = mask
    return expected


def expect(expected, name, value, where):
    """Add one define, refusing a name that the package already gives another value."""
    if name in expected and expected[name] != value:
        raise ValueError(f"{where}: {name} is {value:#x} here and {expected[name]:#x} in the package")
    expected[name] = value


def expected_extras(scope, expected):
    """Add the fields and limits that the tables above take from the packages."""
    for field, (lsb_text, width_text) in FIELDS.items():
        where = f"field {field}"
        lsb = evaluate(sv_literals(lsb_text), scope.value, where)
        width = evaluate(sv_literals(width_text), scope.value, where)
        if width < 1 or lsb < 0 or lsb + width > REGISTER_BITS:
            raise ValueError(f"{where}: bits [{lsb + width - 1}:{lsb}] do not fit a register")
        expect(expected, f"{PREFIX}{field}_LSB", lsb, where)
        expect(expected, f"{PREFIX}{field}_W", width, where)
        expect(expected, f"{PREFIX}{field}_MASK", ((1 << width) - 1) << lsb, where)
    for limit, text in LIMITS.items():
        where = f"limit {limit}"
        expect(expected, PREFIX + limit, evaluate(sv_literals(text), scope.value, where), where)


def known_value(defines, name, where):
    if name not in defines:
        raise ValueError(f"{where}: {name} is not defined above")
    return defines[name]


def read_header(path):
    """Return every HNL_ define of the header with its value."""
    defines = {}
    problems = []
    text = re.sub(r"/\*.*?\*/", " ", path.read_text(), flags=re.S)
    for number, line in enumerate(text.splitlines(), start=1):
        line = re.sub(r"//.*", "", line).strip()
        match = re.match(r"#\s*define\s+(\w+)(\([^)]*\))?\s*(.*)$", line)
        if not match:
            continue
        name, arguments, value = match.groups()
        where = f"{path.name}:{number}"
        if name == GUARD and not value:
            continue
        if arguments is not None:
            problems.append(f"{where}: {name} takes arguments, which the check cannot compare")
            continue
        if not name.startswith(PREFIX):
            problems.append(f"{where}: {name} lacks the prefix {PREFIX}")
            continue
        if name in defines:
            problems.append(f"{where}: {name} is defined twice")
            continue
        c_value = re.sub(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]*\b",
                         lambda literal: str(int(literal.group(1), 0)), value)
        try:
            defines[name] = evaluate(c_value, lambda known, at: known_value(defines, known, at),
                                     where)
        except ValueError as error:
            problems.append(str(error))
    return defines, problems


def main(arguments):
    package_path = Path(arguments[0]) if arguments else PACKAGE
    header_path = Path(arguments[1]) if len(arguments) > 1 else HEADER
    ctrl_path = Path(arguments[2]) if len(arguments) > 2 else CTRL_PACKAGE

    print(f"check_header: reading {package_path} and {ctrl_path}")
    try:
        package = Package(package_path)
        ctrl = Package(ctrl_path, imports=[package])
        expected = expected_defines(package)
        from_package = len(expected)
        expected_extras(ctrl, expected)
    except (OSError, ValueError) as error:
        print(f"check_header: ERROR: {error}")
        print("check_header: FAIL")
        return 1
    print(f"check_header: {len(package.expressions)} constants in the package, "
          f"{from_package} defines expected from them, "
          f"{len(expected) - from_package} more from {len(FIELDS)} fields and {len(LIMITS)} limits")

    print(f"check_header: reading {header_path}")
    try:
        defines, problems = read_header(header_path)
    except OSError as error:
        print(f"check_header: ERROR: {error}")
        print("check_header: FAIL")
        return 1
    print(f"check_header: {len(defines)} defines in the header")

    # Compare both ways
    for name in sorted(expected.keys() - defines.keys()):
        problems.append(f"{name} = {expected[name]:#x} is missing from the header")
    for name in sorted(defines.keys() - expected.keys()):
        problems.append(f"{name} = {defines[name]:#x} has no counterpart in the package")
    for name in sorted(expected.keys() & defines.keys()):
        if expected[name] != defines[name]:
            problems.append(f"{name}: header {defines[name]:#x}, package {expected[name]:#x}")

    for problem in problems:
        print(f"check_header: ERROR: {problem}")
    agreed = len(expected.keys() & defines.keys()) - sum(
        1 for name in expected.keys() & defines.keys() if expected[name] != defines[name])
    print(f"check_header: {agreed} names agree, {len(problems)} problems")
    if problems or not expected:
        print("check_header: FAIL")
        return 1
    print("check_header: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
