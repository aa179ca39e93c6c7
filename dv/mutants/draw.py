#!/usr/bin/env python3
# Mutant draw

import argparse
import csv
import hashlib
import re
import shlex
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from mutant_table import COLUMNS, ROOT, TableError, read_table, relative  # noqa: E402

UNITS = ["engine", "core", "ctrl", "dma", "fe", "enc"]
DEFAULT_TESTS = {
    "engine": "engine",
    "core": "core",
    "ctrl": "ctrl",
    "dma": "dma",
    "fe": "fe",
    "enc": "enc",
}

# Fault operators, in the order the draw lists them
OPERATORS = [
    "eq_to_ne",
    "ne_to_eq",
    "lt_to_le",
    "le_to_lt",
    "gt_to_ge",
    "ge_to_gt",
    "plus_to_minus",
    "minus_to_plus",
    "logic_and_to_or",
    "logic_or_to_and",
    "bit_and_to_or",
    "bit_or_to_and",
    "flip_bit",
    "drop_not",
    "swap_branches",
    "index_step",
    "reset_value",
]

# Identifier words that mark a line as control logic
CONTROL_WORDS = {
    "valid", "ready", "vld", "rdy", "state", "fsm", "count", "cnt", "counter", "ptr",
    "addr", "address", "en", "enable", "busy", "done", "last", "first", "take", "pop",
    "push", "full", "empty", "credit", "beat", "beats", "fill", "issue", "finish",
    "advance", "accept", "req", "request", "ack", "grant", "gnt", "start", "stop",
    "abort", "irq", "idle", "head", "tail", "wr", "rd", "index", "idx", "sel", "row",
    "rows", "level", "len", "length", "remain", "remaining", "left", "pending", "pend",
    "clear", "flush", "stall", "hold", "kick", "load", "loaded", "phase", "words",
    "units", "need", "quarter", "mode", "cmd", "job", "slot", "call", "outstanding",
    "wait", "timeout", "wake", "sleep", "gate", "cpl", "resp", "base", "next", "select",
}

KEYWORDS_DECL = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint", "longint",
    "genvar", "localparam", "parameter", "typedef", "input", "output", "inout", "import",
    "export", "var", "automatic", "static", "const", "real", "string", "enum", "struct",
    "union", "signed", "unsigned", "event", "ref",
}
KEYWORDS_HEADER = {"module", "interface", "program", "package", "function", "task"}
KEYWORDS_ASSERT = {"assert", "assume", "cover", "restrict", "expect"}
KEYWORDS_UNTIL = {
    "property": "endproperty",
    "sequence": "endsequence",
    "clocking": "endclocking",
    "covergroup": "endgroup",
    "checker": "endchecker",
}
KEYWORDS_OTHER = {
    "assign", "always", "always_ff", "always_comb", "always_latch", "if", "else", "case",
    "casez", "casex", "unique", "unique0", "priority", "endcase", "begin", "end", "for",
    "foreach", "while", "do", "repeat", "forever", "return", "default", "endfunction",
    "endtask", "endmodule", "endpackage", "endinterface", "endprogram", "generate",
    "endgenerate", "fork", "join", "initial", "final", "disable", "iff", "posedge",
    "negedge", "or", "and", "not", "inside", "break", "continue", "null", "this", "new",
}
KEYWORDS = KEYWORDS_DECL | KEYWORDS_HEADER | KEYWORDS_ASSERT | set(KEYWORDS_UNTIL) | KEYWORDS_OTHER

TOKEN = re.compile(
    r"""
    (?P<space>\s+)
  | (?P<number>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ?_]+|'[01xXzZ]|\d[\d_]*)
  | (?P<name>[A-Za-z_$][\w$]*(?:::[A-Za-z_][\w$]*)*(?:::\*)?)
  | (?P<op><<<|>>>|===|!==|\|->|\|=>|<=|>=|==|!=|&&|\|\||<<|>>|->|\+\+|--|\+:|-:|\*\*
        |~&|~\||~\^|\^~|\+=|-=|\*=|.)
    """,
    re.X,
)

SYSTEM_TASKS = re.compile(r"\$(error|display|fatal|warning|info|finish|stop|write|monitor|strobe)\b")
LOOP_NAME = re.compile(r"\bfor\s*\(\s*(?:int|integer|genvar)?\s*(?:unsigned\s+)?(\w+)\s*=")
RESET_CONDITION = re.compile(r"\bif\s*\(\s*[!~]\s*\w*rst\w*\s*\)")
OPENERS = {"(": ")", "[": "]", "{": "}"}
CLOSERS = {")", "]", "}"}


class DrawError(Exception):
    pass


class Token:
    __slots__ = ("kind", "text", "start", "end")

    def __init__(self, kind, text, start, end):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = end

    def __repr__(self):
        return f"{self.kind}:{self.text}"


def tokenize(code):
    tokens = []
    for match in TOKEN.finditer(code):
        if match.lastgroup != "space":
            tokens.append(Token(match.lastgroup, match.group(), match.start(), match.end()))
    return tokens


def blank_comments(lines):
    """Return each line's code, with comments turned into spaces so positions hold."""
    codes = []
    in_block = False
    for line in lines:
        chars = list(line)
        position = 0
        while position < len(chars):
            if in_block:
                if line.startswith("*/", position):
                    chars[position] = chars[position + 1] = " "
                    in_block = False
                    position += 2
                    continue
                chars[position] = " "
                position += 1
            elif line.startswith("/*", position):
                in_block = True
                chars[position] = chars[position + 1] = " "
                position += 2
            elif line.startswith("//", position):
                for rest in range(position, len(chars)):
                    chars[rest] = " "
                break
            elif chars[position] == '"':
                closing = line.find('"', position + 1)
                position = len(chars) if closing < 0 else closing + 1
            else:
                position += 1
        codes.append("".join(chars).rstrip())
    return codes


def is_operand_end(token):
    if token is None:
        return False
    if token.kind == "number":
        return True
    if token.kind == "name":
        return token.text not in KEYWORDS
    return token.text in CLOSERS


def statement_end(tokens, depth):
    """Track bracket depth over tokens; return (ended, depth) at the first ';' at depth 0."""
    for token in tokens:
        if token.text in OPENERS:
            depth += 1
        elif token.text in CLOSERS:
            depth -= 1
        elif token.text == ";" and depth <= 0:
            return True, 0
    return False, depth


def header_end(tokens, depth, saw_paren, first_line):
    """Track a module, function or task header; return (ended, depth, saw_paren).

    A header with a port or argument list ends at the first ';' at depth 0 after
    the list opens. One without a list must end on its own first line.
    """
    for token in tokens:
        if token.text in OPENERS:
            depth += 1
            saw_paren = saw_paren or token.text == "("
        elif token.text in CLOSERS:
            depth -= 1
        elif token.text == ";" and depth == 0 and (saw_paren or first_line):
            return True, depth, saw_paren
    return False, depth, saw_paren


def line_words(tokens, skip_names):
    words = set()
    for token in tokens:
        if token.kind == "name" and token.text not in KEYWORDS and token.text not in skip_names:
            for part in re.split(r"[_.:$]+", token.text.lower()):
                if part:
                    words.add(part)
    return words


class FileScan:
    """Find the logic lines of one RTL file and the faults that apply to each."""

    def __init__(self, path):
        self.path = path
        self.lines = path.read_text().splitlines()
        self.codes = blank_comments(self.lines)
        self.tokens = [tokenize(code) for code in self.codes]
        count = len(self.lines)
        self.logic = [False] * count
        self.reset = [False] * count
        self.assertion = [False] * count
        self.functions = []
        self.loop_names = set(LOOP_NAME.findall("\n".join(self.codes)))
        self._scan()
        self._drop_assertion_functions()

    # Walk the file once and mark logic, reset and assertion lines
    def _scan(self):
        mode = None
        depth = 0
        saw_paren = False
        until_word = None
        block_level = 0
        in_assertion = False
        conditional_depth = 0
        reset_level = 0
        reset_next = False
        function_start = None
        function_name = None

        for index, code in enumerate(self.codes):
            tokens = self.tokens[index]
            stripped = code.strip()
            if not stripped:
                continue

            # Keep conditional code out of the draw
            if stripped.startswith("`"):
                directive = stripped.split()[0]
                if directive in ("`ifdef", "`ifndef"):
                    conditional_depth += 1
                elif directive == "`endif":
                    conditional_depth -= 1
                continue
            if conditional_depth > 0:
                continue

            # Follow the reset branch through its begin and end
            in_reset = reset_level > 0 or reset_next
            reset_next = False
            if reset_level > 0:
                for token in tokens:
                    if token.text == "begin":
                        reset_level += 1
                    elif token.text == "end":
                        reset_level -= 1
                        if reset_level == 0:
                            break
            if RESET_CONDITION.search(code):
                after = code[RESET_CONDITION.search(code).end():]
                if re.search(r"\bbegin\b", after):
                    reset_level = 1
                elif not after.strip():
                    reset_next = True
                continue
            self.reset[index] = in_reset

            # Continue a statement that is not logic
            if mode == "statement":
                self.assertion[index] = in_assertion
                ended, depth = statement_end(tokens, depth)
                if ended:
                    mode = "after_assertion" if in_assertion else None
                continue
            if mode == "header":
                ended, depth, saw_paren = header_end(tokens, depth, saw_paren, False)
                if ended:
                    mode = None
                continue
            if mode == "until":
                self.assertion[index] = in_assertion
                if tokens and tokens[0].text == until_word:
                    mode = None
                continue
            if mode == "block":
                for token in tokens:
                    if token.text == "begin":
                        block_level += 1
                    elif token.text == "end":
                        block_level -= 1
                if block_level <= 0:
                    mode = None
                continue
            if mode == "after_assertion":
                mode = None
                if tokens and tokens[0].text == "else":
                    self.assertion[index] = True
                    ended, depth = statement_end(tokens, 0)
                    mode = "after_assertion" if ended else "statement"
                    continue
                in_assertion = False
            in_assertion = False

            first = tokens[0]
            second = tokens[1] if len(tokens) > 1 else None
            third = tokens[2] if len(tokens) > 2 else None

            # Labels and case items alone on a line
            if re.fullmatch(r"\w+\s*:", stripped):
                continue

            # Module, package, function and task headers
            if first.text in KEYWORDS_HEADER or (
                first.text in ("virtual", "extern", "static") and second is not None
                and second.text in KEYWORDS_HEADER
            ):
                if first.text == "function" or (second is not None and second.text == "function"):
                    function_start = index
                    names = [token for position, token in enumerate(tokens)
                             if token.kind == "name" and position + 1 < len(tokens)
                             and tokens[position + 1].text in ("(", ";")]
                    function_name = names[0].text if names else None
                ended, depth, saw_paren = header_end(tokens, 0, False, True)
                mode = None if ended else "header"
                continue
            if first.text == "endfunction":
                if function_start is not None and function_name is not None:
                    self.functions.append((function_name, function_start, index))
                function_start = None
                continue

            # Assertions, with or without a label
            if first.text in KEYWORDS_ASSERT or (
                first.kind == "name" and second is not None and second.text == ":"
                and third is not None and third.text in KEYWORDS_ASSERT
            ) or (first.text == "default" and second is not None and second.text == "disable"):
                in_assertion = True
                self.assertion[index] = True
                ended, depth = statement_end(tokens, 0)
                mode = "after_assertion" if ended else "statement"
                continue
            if first.text in KEYWORDS_UNTIL:
                in_assertion = True
                self.assertion[index] = True
                mode, until_word = "until", KEYWORDS_UNTIL[first.text]
                continue

            # Simulation-only blocks
            if first.text in ("initial", "final"):
                if any(token.text == "begin" for token in tokens):
                    block_level = sum(1 for token in tokens if token.text == "begin") - sum(
                        1 for token in tokens if token.text == "end")
                    mode = "block" if block_level > 0 else None
                else:
                    ended, depth = statement_end(tokens, 0)
                    mode = None if ended else "statement"
                continue

            # Declarations and instances
            declaration = first.text in KEYWORDS_DECL
            if first.kind == "name" and first.text not in KEYWORDS and not declaration:
                position = 1
                while position < len(tokens) and tokens[position].text == "[":
                    level = 0
                    while position < len(tokens):
                        if tokens[position].text == "[":
                            level += 1
                        elif tokens[position].text == "]":
                            level -= 1
                            if level == 0:
                                break
                        position += 1
                    position += 1
                if position < len(tokens):
                    following = tokens[position]
                    if following.text == "#" or (following.kind == "name" and following.text not in KEYWORDS):
                        declaration = True
            if declaration:
                ended, depth = statement_end(tokens, 0)
                mode = None if ended else "statement"
                continue

            # Generate structure and loop headers
            if first.text in ("for", "foreach", "generate", "endgenerate"):
                continue
            if first.text == "." or SYSTEM_TASKS.search(code) or '"' in code:
                continue

            self.logic[index] = True

    # Leave out functions that only assertions call
    def _drop_assertion_functions(self):
        dropped = set()
        changed = True
        while changed:
            changed = False
            for name, start, end in self.functions:
                if name in dropped:
                    continue
                pattern = re.compile(r"\b" + re.escape(name) + r"\s*\(")
                used = False
                for index, code in enumerate(self.codes):
                    if start <= index <= end or self.assertion[index]:
                        continue
                    if any(other_start <= index <= other_end
                           for other, other_start, other_end in self.functions if other in dropped):
                        continue
                    if pattern.search(code):
                        used = True
                        break
                if not used:
                    dropped.add(name)
                    changed = True
        for name, start, end in self.functions:
            if name in dropped:
                for index in range(start, end + 1):
                    self.logic[index] = False

    def candidates(self):
        for index, line in enumerate(self.lines):
            if not self.logic[index]:
                continue
            options = mutations(line, self.codes[index], self.tokens[index], self.reset[index])
            if options:
                words = line_words(self.tokens[index], self.loop_names)
                kind = "control" if words & CONTROL_WORDS else "datapath"
                yield index + 1, line, kind, options


def nonblocking_position(tokens):
    """Index of the token that assigns on this line, or None."""
    depth = 0
    for position, token in enumerate(tokens):
        if token.text in OPENERS:
            depth += 1
        elif token.text in CLOSERS:
            depth -= 1
        elif token.text in ("<=", "=") and depth == 0:
            if position == 0:
                return None
            return position
        elif depth == 0 and token.kind == "op" and token.text not in (".", "'", ":", "{", "}"):
            return None
    return None


def edit(line, start, end, replacement):
    return line[:start] + replacement + line[end:]


def ternary_swaps(line, tokens):
    swaps = []
    depths = []
    depth = 0
    for token in tokens:
        if token.text in CLOSERS:
            depth -= 1
        depths.append(depth)
        if token.text in OPENERS:
            depth += 1
    for position, token in enumerate(tokens):
        if token.text != "?":
            continue
        level = depths[position]
        colon = None
        end = None
        for scan in range(position + 1, len(tokens)):
            text = tokens[scan].text
            if depths[scan] < level:
                end = scan
                break
            if depths[scan] != level:
                continue
            if text == "?":
                break
            if text == ":" and colon is None:
                colon = scan
            elif text in (";", ",") and colon is not None:
                end = scan
                break
        if colon is None or end is None or colon == position + 1 or end == colon + 1:
            continue
        if any(tokens[scan].text == "?" for scan in range(colon + 1, end)):
            continue
        true_text = line[tokens[position + 1].start:tokens[colon - 1].end]
        false_text = line[tokens[colon + 1].start:tokens[end - 1].end]
        start = tokens[position + 1].start
        stop = tokens[end - 1].end
        swaps.append(edit(line, start, stop, f"{false_text} : {true_text}"))
    return swaps


def reset_values(line, tokens):
    position = nonblocking_position(tokens)
    if position is None:
        return []
    value = [token for token in tokens[position + 1:] if token.text != ";"]
    if not value or tokens[-1].text != ";":
        return []
    text = line[value[0].start:value[-1].end]
    literal = re.fullmatch(r"'[01]|\d*'[bBdDhHoO][0-9a-fA-F_]+|\d+", text)
    cast = value[0].kind in ("name", "number") and len(value) > 2 and value[1].text == "'" \
        and value[2].text == "("
    if not literal and not cast:
        return []
    if text == "'0" or (literal and re.fullmatch(r"(\d*'[bBdDhHoO])?[0_]+", text)):
        replacement = "1'b1" if text == "1'b0" else "'1"
    else:
        replacement = "1'b0" if text == "1'b1" else "'0"
    return [edit(line, value[0].start, value[-1].end, replacement)]


def mutations(line, code, tokens, in_reset):
    """Return {operator: [new line, ...]} for every fault that applies."""
    options = {name: [] for name in OPERATORS}
    assign_at = nonblocking_position(tokens)
    bracket = 0
    previous = None
    for position, token in enumerate(tokens):
        text = token.text
        binary = is_operand_end(previous)
        if text == "[":
            bracket += 1
        elif text == "]":
            bracket -= 1

        # Relational and equality faults
        if text == "==":
            options["eq_to_ne"].append(edit(line, token.start, token.end, "!="))
        elif text == "!=":
            options["ne_to_eq"].append(edit(line, token.start, token.end, "=="))
        elif text == "<":
            options["lt_to_le"].append(edit(line, token.start, token.end, "<="))
        elif text == "<=" and position != assign_at:
            options["le_to_lt"].append(edit(line, token.start, token.end, "<"))
        elif text == ">":
            options["gt_to_ge"].append(edit(line, token.start, token.end, ">="))
        elif text == ">=":
            options["ge_to_gt"].append(edit(line, token.start, token.end, ">"))

        # Arithmetic faults outside selects
        elif text == "+" and binary and bracket == 0:
            options["plus_to_minus"].append(edit(line, token.start, token.end, "-"))
        elif text == "-" and binary and bracket == 0:
            options["minus_to_plus"].append(edit(line, token.start, token.end, "+"))

        # Logic faults
        elif text == "&&":
            options["logic_and_to_or"].append(edit(line, token.start, token.end, "||"))
        elif text == "||":
            options["logic_or_to_and"].append(edit(line, token.start, token.end, "&&"))
        elif text == "&" and binary:
            options["bit_and_to_or"].append(edit(line, token.start, token.end, "|"))
        elif text == "|" and binary:
            options["bit_or_to_and"].append(edit(line, token.start, token.end, "&"))
        elif text == "!":
            options["drop_not"].append(edit(line, token.start, token.end, ""))
        elif token.kind == "number" and text in ("1'b0", "1'b1") and not in_reset:
            options["flip_bit"].append(edit(line, token.start, token.end,
                                            "1'b1" if text == "1'b0" else "1'b0"))

        # Index faults on single-element selects
        elif text == "[" and is_operand_end(previous):
            level = 0
            close = None
            simple = True
            for scan in range(position, len(tokens)):
                inner = tokens[scan].text
                if inner == "[":
                    level += 1
                    if level > 1:
                        simple = False
                elif inner == "]":
                    level -= 1
                    if level == 0:
                        close = scan
                        break
                elif inner in (":", "+:", "-:"):
                    simple = False
            if close is not None and simple and close > position + 1:
                inside = tokens[position + 1:close]
                if len(inside) == 1 and inside[0].kind == "number" and inside[0].text.isdigit():
                    value = int(inside[0].text)
                    options["index_step"].append(
                        edit(line, inside[0].start, inside[0].end, str(value + 1)))
                    if value > 0:
                        options["index_step"].append(
                            edit(line, inside[0].start, inside[0].end, str(value - 1)))
                else:
                    where = tokens[close].start
                    options["index_step"].append(edit(line, where, where, " + 1"))
                    options["index_step"].append(edit(line, where, where, " - 1"))
        previous = token

    options["swap_branches"] = ternary_swaps(line, tokens)
    if in_reset:
        options["reset_value"] = reset_values(line, tokens)
    return {name: [new for new in news if new.strip() != line.strip()]
            for name, news in options.items() if any(new.strip() != line.strip() for new in news)}


def unit_files(unit):
    folder = ROOT / "rtl" / unit
    if not folder.is_dir():
        raise DrawError(f"no RTL folder rtl/{unit}")
    files = sorted(folder.glob("*.sv"))
    if not files:
        raise DrawError(f"rtl/{unit} holds no .sv file")
    return files


def named_files(names, units):
    """Resolve --files to RTL paths, each under the folder of a drawn unit."""
    paths = []
    for name in names:
        path = Path(name)
        if not path.is_absolute():
            path = ROOT / path
        path = path.resolve()
        parts = Path(relative(path)).parts
        if len(parts) != 3 or parts[0] != "rtl" or parts[1] not in UNITS or path.suffix != ".sv":
            raise DrawError(f"{name} is not a .sv file in a unit folder under rtl/")
        if not path.is_file():
            raise DrawError(f"no file {name}")
        if units and parts[1] not in units:
            raise DrawError(f"{name} lies outside the units {' '.join(units)}")
        paths.append(path)
    return paths


def changed_lines(path, revision):
    """Line numbers of a file that were added or changed since a revision."""
    result = subprocess.run(["git", "diff", "--no-color", "--no-ext-diff", "-U0", revision, "--", relative(path)],
                            cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise DrawError(f"git diff {revision} failed: {result.stderr.strip()}")
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        start = int(match.group(1))
        length = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(start, start + length))
    return numbers


def collect(units, files=None, since=None):
    pool = []
    for unit in units:
        for path in unit_files(unit):
            if files is not None and path.resolve() not in files:
                continue
            changed = None if since is None else changed_lines(path, since)
            scan = FileScan(path)
            for number, line, kind, options in scan.candidates():
                if changed is not None and number not in changed:
                    continue
                pool.append({
                    "unit": unit,
                    "file": relative(path),
                    "line": number,
                    "text": line,
                    "class": kind,
                    "options": options,
                })
    return pool


def random_source(seed, label, folder, blocks):
    """Write a reproducible byte stream for shuf: SHA-256 of the seed, a label and a counter."""
    path = folder / (hashlib.sha256(label.encode()).hexdigest()[:16] + ".bin")
    with open(path, "wb") as handle:
        for counter in range(blocks):
            handle.write(hashlib.sha256(f"{seed}\n{label}\n{counter}".encode()).digest())
    return path


def shuf(items, count, seed, label, folder, blocks=4096):
    source = random_source(seed, label, folder, blocks)
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="".join(item + "\n" for item in items),
        capture_output=True,
        text=True,
    )
    if result.returncode != 0:
        raise DrawError(f"shuf failed: {result.stderr.strip()}")
    return result.stdout.splitlines()


def draw(pool, count, seed, folder):
    control_count = (count + 1) // 2
    wanted = {"control": control_count, "datapath": count - control_count}
    chosen = []
    for kind, number in wanted.items():
        keys = [f"{entry['file']}:{entry['line']}" for entry in pool if entry["class"] == kind]
        print(f"draw: {len(keys)} {kind} lines, taking {number}")
        if len(keys) < number:
            raise DrawError(f"only {len(keys)} {kind} lines left, {number} wanted")
        by_key = {f"{entry['file']}:{entry['line']}": entry for entry in pool}
        for key in shuf(keys, number, seed, f"lines/{kind}", folder, blocks=32768):
            chosen.append(by_key[key])

    # Pick the operator, then the place on the line
    for entry in chosen:
        key = f"{entry['file']}:{entry['line']}"
        names = [name for name in OPERATORS if name in entry["options"]]
        operator = shuf(names, 1, seed, f"operator/{key}", folder)[0]
        news = entry["options"][operator]
        places = [str(place) for place in range(len(news))]
        place = int(shuf(places, 1, seed, f"place/{key}/{operator}", folder)[0])
        entry["operator"] = operator
        entry["new"] = news[place]
    return sorted(chosen, key=lambda entry: (entry["file"], entry["line"]))


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into the mutant table.")
    parser.add_argument("--units", nargs="+", choices=UNITS,
                        help="units to draw from, by default those of --files")
    parser.add_argument("--files", nargs="+", metavar="FILE",
                        help="draw only from these RTL files")
    parser.add_argument("--since", metavar="REVISION",
                        help="draw only lines added or changed since this git revision")
    parser.add_argument("--count", type=int, default=0, help="lines to draw")
    parser.add_argument("--seed", required=True, help="seed of the shuf random source")
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    args = parser.parse_args()

    if not args.units and not args.files:
        parser.error("name --units, --files or both")
    if shutil.which("shuf") is None:
        raise DrawError("shuf is not on PATH")

    # Restrict the draw to named files
    files = None
    units = args.units
    if args.files:
        files = named_files(args.files, args.units)
        if not units:
            units = [unit for unit in UNITS if any(Path(relative(path)).parts[1] == unit for path in files)]
    table = Path(args.table)
    if not table.is_absolute():
        table = ROOT / table

    # Leave out lines that the table already holds
    rows = read_table(table) if table.exists() else []
    taken_lines = {(row["file"], int(row["line"])) for row in rows}
    taken_texts = {(row["file"], row["old"]) for row in rows}
    pool = collect(units, None if files is None else set(files), args.since)
    pool = [entry for entry in pool
            if (entry["file"], entry["line"]) not in taken_lines
            and (entry["file"], entry["text"].strip()) not in taken_texts]

    if args.list:
        for entry in pool:
            operators = " ".join(entry["options"])
            print(f"{entry['file']}:{entry['line']}: {entry['class']}: {operators}: {entry['text'].strip()}")
        controls = sum(1 for entry in pool if entry["class"] == "control")
        print(f"{len(pool)} candidate lines, {controls} control, {len(pool) - controls} datapath")
        return 0
    if args.count <= 0:
        raise DrawError("--count must be positive")

    with tempfile.TemporaryDirectory() as folder:
        chosen = draw(pool, args.count, args.seed, Path(folder))

    # Number the new rows after the last one. The comment lines count too, because an
    # id whose row has left the table must not come back as another mutant.
    numbers = [int(row["id"][1:]) for row in rows if re.fullmatch(r"M\d+", row["id"])]
    if table.exists():
        numbers += [int(number) for line in table.read_text().splitlines() if line.startswith("#")
                    for number in re.findall(r"\bM(\d+)\b", line)]
    next_number = max(numbers, default=0) + 1
    words = ["dv/mutants/draw.py"]
    if args.units:
        words += ["--units", *args.units]
    if files is not None:
        words += ["--files", *(relative(path) for path in files)]
    if args.since:
        words += ["--since", args.since]
    command = shlex.join(words + ["--count", str(args.count), "--seed", args.seed, "--table", relative(table)])
    draws = 0
    if table.exists():
        draws = sum(1 for line in table.read_text().splitlines() if line.startswith("# draw "))

    table.parent.mkdir(parents=True, exist_ok=True)
    new_file = not table.exists()
    with open(table, "a", newline="") as handle:
        if new_file:
            handle.write(
                "# Mutant table: deliberate test bugs, one RTL line each, drawn by dv/mutants/draw.py.\n"
                "# dv/mutants/run.py applies each row to a copy under build/mutants/, never to the\n"
                "# product, and the row's test must fail. Draws only add rows, and a row leaves only\n"
                "# when it does not build or its line is gone.\n"
            )
        handle.write(f"# draw {draws + 1}: {command}\n")
        writer = csv.writer(handle, lineterminator="\n")
        if new_file:
            writer.writerow(COLUMNS)
        for offset, entry in enumerate(chosen):
            identifier = f"M{next_number + offset:03d}"
            writer.writerow([identifier, entry["unit"], entry["file"], entry["line"], entry["class"],
                             entry["operator"], entry["text"].strip(), entry["new"].strip(),
                             DEFAULT_TESTS[entry["unit"]], "", ""])
            print(f"draw: {identifier} {entry['file']}:{entry['line']} {entry['class']} {entry['operator']}")
    print(f"draw: {len(chosen)} rows added to {relative(table)}")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (DrawError, TableError, OSError) as error:
        print(f"draw: {error}", file=sys.stderr)
        sys.exit(1)
