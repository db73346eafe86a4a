#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py
# Draw of one-line RTL faults for the mutant table
# =============================================================================
#
# Usage: draw_mutants.py [--seed S] [--count N] [--output FILE] [--candidates FILE]
#        draw_mutants.py --add --seed S [--count N] [--class control|data]
#        draw_mutants.py --check
# The draw is reproducible from its seed. --check draws again and compares
# the result with the committed table. The constants below give the file set,
# units, table and test rules of the correlator. Another block's draw script
# imports this module, sets its own values and calls main().

import argparse
import hashlib
import os
import pathlib
import random
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"

SEED = "fusilier-mutants-1"
COUNT = 30
UNITS = ("in", "link", "esum", "pv", "puppi", "sort", "out", "csr")
UNIT_MINIMUM = 2
UNIT_MAXIMUM = 5
RAM_MAXIMUM = 1

# Candidate files are rtl/<FILE_PATTERN>. Generated tables, top-level wiring
# and the reset synchronizer hold no unit logic, and the vertex finder's and
# the jet engine's files belong to their own tables.
FILE_PATTERN = "fu_*.v"
UNIT_PREFIX = "fu_"
EXCLUDED_FILES = ("fu_puppi_reciprocal.v", "fu_top.v", "fu_reset_sync.v")
EXCLUDED_PREFIXES = ("fu_vtx_", "fu_jet_")
ID_PREFIX = "m"

# Base order of the operators, which the seeded shuffle of each line starts from
OPERATORS = ("invert_condition", "swap_and_or", "swap_equality", "shift_relation", "constant_off_by_one",
             "swap_operands", "drop_term", "neighbour_select", "stuck_at_zero")

HEADER = """\
# =============================================================================
# mutants.tsv
# Table of one-line RTL mutants
# =============================================================================
# Every row is a deliberate bug for the mutation run. It is applied only to a
# copy of the repository by dv/mutants/run_mutants.sh, never to the product.
# Rows are drawn by dv/mutants/draw_mutants.py. A row leaves the table only if
# its mutant does not build or its line is gone, and later draws only add rows.
# Columns are tab-separated. Old and new text are the whole line, indentation
# included.
"""
COLUMNS = ("id", "file", "line", "class", "operator", "old", "new", "test")
DRAWN_COLUMNS = COLUMNS[:-1]

# -----------------------------------------------------------------------------
# Line classification
# -----------------------------------------------------------------------------
CONTROL_WORDS = {
    "valid", "enable", "strobe", "start", "close", "closed", "ready", "busy", "pending", "active",
    "state", "count", "counter", "bank", "pointer", "address", "slot", "sequence", "phase", "wait",
    "swap", "issue", "retire", "latch", "last", "first", "done", "tvalid", "tready", "tlast",
    "request", "stall", "slack", "drop", "dropped", "timer", "level", "order", "pop", "push", "full",
    "empty", "commit", "due", "accept", "free", "allocate", "position", "left", "error", "sticky",
    "irq", "hit", "mapped", "refuse", "frame", "discard", "capacity", "status", "emitted",
    "psel", "penable", "pready", "pslverr", "pwrite", "pstrb", "writable", "go", "run", "step",
    "stage", "fill", "emit", "read", "write", "select", "mode", "lost", "silent", "expect", "rst", "index", "have",
    "seen", "keep", "framing", "older", "use", "reserved", "invalid", "early", "since", "apb", "paddr",
    "present", "pass", "begin", "insert", "merge", "fire", "handover", "scan", "load", "finish",
}
DATA_WORDS = {
    "pt", "eta", "phi", "z0", "sum", "distance", "dr2", "weight", "key", "record", "payload", "data",
    "word", "energy", "mantissa", "exponent", "product", "residual", "tdata", "prdata", "pwdata",
    "magnitude", "square", "delta", "reciprocal", "gain", "resolution", "calibrated", "term",
    "logistic", "total", "value", "offset", "core", "margin", "cut", "band", "quality", "charge",
    "type", "flags", "candidate", "rank", "winner",
}

IDENTIFIER = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*")
COMPARE = r"[<>]=?\s|==|!="


def words(text):
    return {part for name in IDENTIFIER.findall(text) for part in name.lower().split("_") if part}


def name_words(target):
    """Words of a signal name, without selects and stage or register suffixes."""
    name = IDENTIFIER.match(target.strip())
    parts = [part for part in name.group(0).lower().split("_") if part] if name else []
    while len(parts) > 1 and re.fullmatch(r"q|d|n|r|s\d+", parts[-1]):
        parts.pop()
    return parts


def classify(target, text, single_bit=False):
    """Control for sequencing and handshake state, data for values and fields.

    A one-bit target is data when its expression compares or adds values
    that carry only data words, else control. Otherwise the last word of the
    assigned name decides, then any word of it, then the words of the
    expression. An expression with words of both kinds is data when it
    compares values, else control. With no known word, a condition is control.
    """
    found = words(text)
    if single_bit:
        only_data = found & DATA_WORDS and not found & CONTROL_WORDS
        return "data" if re.search(COMPARE + r"|\s[+-]\s", text) and only_data else "control"
    parts = name_words(target)
    for group in (set(parts[-1:]), set(parts), found):
        control, data = bool(group & CONTROL_WORDS), bool(group & DATA_WORDS)
        if control and data and group is found:
            return "data" if re.search(COMPARE, text) else "control"
        if control or data:
            return "control" if control else "data"
    return "control" if not target else "data"


def unit_of(name):
    stem = name[len(UNIT_PREFIX):-len(".v")]
    return "ram" if stem.startswith("ram_") else stem.split("_")[0]


# -----------------------------------------------------------------------------
# Candidate lines
# -----------------------------------------------------------------------------
STRUCTURE = re.compile(
    r"^(begin|end|else|end else|else begin|end else begin|endcase|endgenerate|generate|endmodule|"
    r"endfunction|\);|\)|\{|\};|\}|\) begin)\s*(:\s*\w+)?$")
DECLARATION = re.compile(r"^(input|output|inout|wire|reg|integer|genvar|localparam|parameter|function)\b")
SKIPPED_START = re.compile(r"^(always|initial|for\s*\(|case\s*\(|casez\s*\(|casex\s*\(|module\b|`|/\*|//)")
CONNECTION = re.compile(r"^\.(\w+)\s*\((.*)\),?$")
SIMPLE_NAME = re.compile(r"^[A-Za-z_]\w*$")
ASSIGNMENT = re.compile(r"^(?:assign\s+|(?:wire|reg)\b[^=;]*?)?([A-Za-z_][\w.]*(?:\[[^\]]*\])*)\s*(<=|=)\s")
FUNCTION = re.compile(r"^\s*function\s+(?:automatic\s+)?(?:integer\s+|\[[^\]]*\]\s*)?(\w+)\s*;")


def strip_comment(line):
    position = line.find("//")
    return line if position < 0 else line[:position].rstrip()


def constant_functions(lines):
    """Functions called only from localparam definitions or other such functions."""
    owner = []
    current = None
    for line in lines:
        match = FUNCTION.match(line)
        current = match.group(1) if match else current
        owner.append(current)
        if line.strip().startswith("endfunction"):
            current = None
    constant = set(name for name in owner if name)
    changed = True
    while changed:
        changed = False
        for name in sorted(constant):
            call = re.compile(r"\b%s\s*\(" % re.escape(name))
            for index, line in enumerate(lines):
                code = strip_comment(line)
                if (owner[index] == name or not call.search(code) or owner[index] in constant
                        or code.strip().startswith(("localparam", "parameter"))):
                    continue
                constant.discard(name)
                changed = True
                break
    return constant


def declared_widths(lines):
    """Names declared one bit wide, and names of memories."""
    single, memory = set(), set()
    declaration = re.compile(r"^\s*(?:input|output|inout)?\s*(?:wire|reg)?\s*(?:signed\s*)?(\[[^\]]*\])?\s*(.*)$")
    for line in lines:
        code = strip_comment(line).strip()
        if not re.match(r"^(input|output|inout|wire|reg)\b", code):
            continue
        match = declaration.match(code)
        for item in match.group(2).split("=")[0].rstrip(";,").split(","):
            name = IDENTIFIER.match(item.strip())
            if name and "[" in item:
                memory.add(name.group(0))
            elif name and match.group(1) is None:
                single.add(name.group(0))
    return single, memory


class Source:
    def __init__(self, path):
        self.relative = "rtl/" + path.name
        self.unit = unit_of(path.name)
        self.lines = path.read_text().splitlines()
        self.single, self.memory = declared_widths(self.lines)

    def single_bit(self, target):
        name = IDENTIFIER.match(target)
        selects = re.findall(r"\[([^\]]*)\]", target)
        if not name or name.group(0) in self.memory:
            return False
        if not selects:
            return name.group(0) in self.single
        return len(selects) == 1 and ":" not in selects[0]

    def candidates(self):
        """Yields (number, class, in reset branch) for every logic line."""
        constant = constant_functions(self.lines)
        in_header = in_parameters = in_instance = skip_statement = in_block_comment = False
        skip_until = reset_indent = None
        target = ""
        for number, line in enumerate(self.lines, start=1):
            code = strip_comment(line).strip()
            indent = len(line) - len(line.lstrip())
            if reset_indent is not None and code and indent <= reset_indent:
                reset_indent = None
            in_reset = reset_indent is not None
            if in_block_comment:
                in_block_comment = "*/" not in code
                continue
            if code.startswith("/*") and "*/" not in code:
                in_block_comment = True
                continue
            if skip_until:
                skip_until = None if code.startswith(skip_until) else skip_until
                continue
            if skip_statement:
                skip_statement = not code.endswith(";")
                continue
            if not code:
                continue
            in_header = in_header or code.startswith("module ")
            if in_header:
                in_header = not code.endswith(");")
                continue
            function = FUNCTION.match(code)
            if function:
                skip_until = "endfunction" if function.group(1) in constant else None
                continue
            if re.match(r"^(wire|reg)\b[^=]*\w*unused\w*\s*=", code) or re.match(r"^assign\s+\w*unused", code):
                skip_statement = not code.endswith(";")
                continue
            if re.match(r"^\w+\s*#\($", code):
                in_parameters = True
                continue
            if in_parameters:
                if code.startswith(")"):
                    in_parameters = False
                    in_instance = code.endswith("(")
                continue
            if re.match(r"^\w+\s+u_\w+\s*\($", code):
                in_instance = True
                continue
            if in_instance:
                in_instance = code != ");"
                connection = CONNECTION.match(code)
                if in_instance and connection and not SIMPLE_NAME.match(connection.group(2).strip()):
                    yield number, classify(connection.group(1), connection.group(2)), in_reset
                continue
            if re.match(r"^(end\s+)?(else\s+)?if\s*\(.*\)\s*begin\s*:\s*g_\w+$", code):
                continue
            if re.match(r"^if\s*\(\s*!\s*rst_n\s*\)\s*begin$", code):
                reset_indent = indent
                continue
            if (STRUCTURE.match(code) or SKIPPED_START.match(code)
                    or DECLARATION.match(code) and ("=" not in code or re.match(r"^(localparam|parameter)\b", code))
                    or re.match(r"^(default|[\w']+)\s*:\s*begin$", code) or re.match(r"^\w+:$", code)):
                continue
            assignment = ASSIGNMENT.match(code)
            case_item = re.match(r"^[\w'?]+\s*:\s*(.*)$", code)
            if case_item and not assignment:
                assignment = ASSIGNMENT.match(case_item.group(1))
            if assignment:
                target = assignment.group(1)
            condition = re.match(r"^(?:end\s+)?(?:else\s+)?if\s*\((.*)$", code)
            if condition:
                yield number, classify("", condition.group(1)), in_reset
            elif assignment:
                yield number, classify(target, code[assignment.end():], self.single_bit(target)), in_reset
            else:
                yield number, classify(target, code, self.single_bit(target)), in_reset


# -----------------------------------------------------------------------------
# Expression helpers
# -----------------------------------------------------------------------------
OPEN = {"(": ")", "[": "]", "{": "}"}
CLOSE = {")": "(", "]": "[", "}": "{"}


def enclosing(text, position):
    """(open position, open character) of the innermost group around position."""
    stack = []
    for index, character in enumerate(text[:position + 1]):
        if character in CLOSE and stack:
            stack.pop()
        if index == position:
            return stack[-1] if stack else (None, None)
        if character in OPEN:
            stack.append((index, character))
    return None, None


def matching(text, position):
    """Position of the bracket that closes the one at position."""
    depth = 0
    for index in range(position, len(text)):
        depth += (text[index] in OPEN) - (text[index] in CLOSE)
        if text[index] in CLOSE and depth == 0:
            return index
    return None


def opening(text, end):
    """Position of the bracket that opens the one at end - 1."""
    depth = 0
    for index in range(end - 1, -1, -1):
        depth += (text[index] == text[end - 1]) - (text[index] == CLOSE[text[end - 1]])
        if depth == 0:
            return index
    return None


def in_select(text, position):
    return text[:position].count("[") > text[:position].count("]")


def in_replication_count(text, position):
    """True inside the count of a {N{...}} replication."""
    start, character = enclosing(text, position)
    if start is None:
        return False
    end = matching(text, start)
    if character == "(":
        return end is not None and text[end + 1:].lstrip().startswith("{")
    if character != "{":
        return False
    inner = text[start + 1:end if end is not None else len(text)]
    head, depth = inner[:position - start - 1], 0
    for character in inner[position - start - 1:]:
        if character in "([":
            depth += 1
        elif character in ")]":
            depth -= 1
        elif depth == 0 and character == ",":
            return False
        elif depth == 0 and character == "{":
            return "," not in head
    return False


def in_replication_body(text, position):
    """True inside the {...} of a {N{...}} replication."""
    start, character = enclosing(text, position)
    if start is None or character != "{":
        return False
    before = text[:start].rstrip()
    return before.endswith(")") or bool(re.search(r"\{\s*[\w' +\-*]+$", before))


def assignment_split(code):
    """(left side with operator, right side, target, operator) of a one-line assignment, else None."""
    indent = len(code) - len(code.lstrip())
    match = ASSIGNMENT.match(code.strip())
    if not match:
        case_item = re.match(r"^([\w'?]+\s*:\s*)(.*)$", code.strip())
        match = case_item and ASSIGNMENT.match(case_item.group(2))
        if not match:
            return None
        indent += len(case_item.group(1))
    split = indent + match.end()
    return code[:split], code[split:], match.group(1), match.group(2)


def operand_end(text, start):
    """End of the operand that starts at start."""
    index = start
    while index < len(text) and text[index] in "~!-":
        index += 1
    if index < len(text) and text[index] in OPEN:
        end = matching(text, index)
        if end is None:
            return None
        index = end + 1
    else:
        literal = re.match(r"\d+'[sS]?[bBdDhH][0-9a-fA-F_xXzZ?]+|\d+|[A-Za-z_][\w$.]*", text[index:])
        if not literal:
            return None
        index += literal.end()
    while index < len(text) and text[index] == "[":
        end = matching(text, index)
        if end is None:
            return None
        index = end + 1
    return index


def operand_start(text, end):
    """Start of the operand that ends just before end."""
    index = end
    while index is not None and index > 0 and text[index - 1] == "]":
        index = opening(text, index)
    if index is not None and index > 0 and text[index - 1] == ")":
        index = opening(text, index)
    elif index is not None:
        while index > 0 and re.match(r"[\w$.']", text[index - 1]):
            index -= 1
    while index is not None and index > 0 and text[index - 1] in "~!":
        index -= 1
    return index


def top_level(text):
    """Positions of characters outside every bracket."""
    depth, positions = 0, []
    for index, character in enumerate(text):
        if character in OPEN:
            depth += 1
        elif character in CLOSE:
            depth -= 1
        elif depth == 0:
            positions.append(index)
    return positions


# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
# Each takes the code of a line without its comment and returns the changed
# code, or None where it does not apply.
SIZED = re.compile(r"(?<![\w'])(\d+)'([sS]?)([bBdDhH])([0-9a-fA-F_]+)(?![\w'?])")
UNSIZED = re.compile(r"(?<![\w'.$])(\d+)(?![\w'.])")
BINARY_LOGIC = re.compile(r"(?:(?<=\s)|^)(&&|\|\||&|\|)(?=\s)")


def invert_condition(code, source):
    match = re.search(r"\bif\s*\(", code)
    if match:
        start = match.end() - 1
        end = matching(code, start)
        return None if end is None else code[:start] + "(!" + code[start:end + 1] + ")" + code[end + 1:]
    question = code.find(" ? ")
    start = operand_start(code, question) if question >= 0 else None
    if start is None or start == question:
        return None
    return code[:start] + "!(" + code[start:question] + ")" + code[question:]


def swap_and_or(code, source):
    swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
    for match in BINARY_LOGIC.finditer(code):
        if not in_select(code, match.start()):
            return code[:match.start()] + swap[match.group(1)] + code[match.end():]
    return None


def swap_equality(code, source):
    match = re.search(r"(?<![=!])(==|!=)(?!=)", code)
    return match and code[:match.start()] + ("!=" if match.group(1) == "==" else "==") + code[match.end():]


def shift_relation(code, source):
    # A nonblocking assignment continued on the next line ends in "<=", which
    # is no comparison, so the operator applies to the rest of the line.
    head = code.rstrip()
    if head.endswith("<="):
        new = shift_relation(head[:-2], source)
        return None if new is None else new + code[len(head) - 2:]
    split = assignment_split(code)
    assignment = len(split[0]) - 3 if split and split[3] == "<=" else None
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    for match in re.finditer(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", code):
        if match.start() != assignment and code[match.start() - 1:match.start()] not in ("<", ">"):
            return code[:match.start()] + swap[match.group(1)] + code[match.end():]
    return None


def constant_off_by_one(code, source):
    sized = list(SIZED.finditer(code))
    found = [(match, True) for match in sized] + [
        (match, False) for match in UNSIZED.finditer(code)
        if not any(other.start() <= match.start() < other.end() for other in sized)]
    for match, is_sized in sorted(found, key=lambda item: item[0].start()):
        if (in_select(code, match.start()) or in_replication_count(code, match.start())
                or in_replication_body(code, match.start()) or code[match.end():].lstrip().startswith("{")
                or re.match(r"^\s*[\w'?]+\s*:", code) and match.start() < code.find(":")):
            continue
        if not is_sized:
            return code[:match.start()] + str(int(match.group(1)) + 1) + code[match.end():]
        width, digits = int(match.group(1)), match.group(4).replace("_", "")
        base = {"b": 2, "d": 10, "h": 16}[match.group(3).lower()]
        value = int(digits, base)
        value = value + 1 if value + 1 < (1 << width) else value - 1
        text = {2: format(value, "0%db" % len(digits)), 10: str(value), 16: format(value, "0%dx" % len(digits))}[base]
        text = text.upper() if base == 16 and digits.isupper() else text
        return code[:match.start()] + "%s'%s%s%s" % (match.group(1), match.group(2), match.group(3), text) \
            + code[match.end():]
    return None


def swap_operands(code, source):
    split = assignment_split(code)
    if not split or not split[1].rstrip().endswith(";"):
        return None
    left, right = split[0], split[1]
    expression = right.rstrip()[:-1]
    trailing = right[len(expression):]
    outside = top_level(expression)
    question = next((index for index in outside if expression[index] == "?"), None)
    if question is not None:
        depth, colon = 0, None
        for index in (index for index in outside if index > question):
            if expression[index] == "?":
                depth += 1
            elif expression[index] == ":" and depth == 0:
                colon = index
                break
            elif expression[index] == ":":
                depth -= 1
        if colon is None:
            return None
        first, second = expression[question + 1:colon].strip(), expression[colon + 1:].strip()
        if first == second:
            return None
        second = "(" + second + ")" if "?" in second else second
        return left + expression[:question + 1] + " " + second + " : " + first + trailing
    for index in outside:
        if expression[index:index + 3] == " - ":
            first, second = expression[:index].strip(), expression[index + 3:].strip()
            if " + " in expression or " - " in second or first == second:
                return None
            return left + second + " - " + first + trailing
    stripped = expression.strip()
    if not stripped.startswith("{") or matching(stripped, 0) != len(stripped) - 1:
        return None
    inner = stripped[1:-1]
    commas = [index for index in top_level(inner) if inner[index] == ","]
    parts = [inner[start + 1:end].strip() for start, end in zip([-1] + commas, commas + [len(inner)])]
    if not commas or parts[0] == parts[1]:
        return None
    parts[0], parts[1] = parts[1], parts[0]
    return left + "{" + ", ".join(parts) + "}" + trailing


def drop_term(code, source):
    for match in re.finditer(r"(?:(?<=\s)|^)([+-])(?=\s)", code):
        position = match.start()
        if in_select(code, position) or in_replication_count(code, position):
            continue
        start = match.end()
        while start < len(code) and code[start] == " ":
            start += 1
        end = operand_end(code, start)
        if end is None:
            continue
        if not code[:position].strip():
            return code[:position] + code[end:].lstrip()
        cut = position
        while cut > 0 and code[cut - 1] == " " and code[:cut].strip():
            cut -= 1
        return code[:cut] + code[end:]
    return None


def neighbour_select(code, source):
    if re.search(r"(<=|=)\s*$", code):
        return None
    split = assignment_split(code)
    for match in re.compile(r"(?<=[\w\]])\[([^\[\]]+)\]").finditer(code, len(split[0]) if split else 0):
        inner = match.group(1)
        if re.fullmatch(r"\d+", inner.strip()):
            value = int(inner)
            replacement = str(value - 1 if value > 0 else value + 1)
        elif "+:" in inner and "-:" not in inner:
            base, width = inner.split("+:", 1)
            numeric = re.fullmatch(r"\d+", base.strip())
            replacement = "%d+:%s" % (int(base) + 1, width) if numeric else "%s+1+:%s" % (base, width)
        elif re.fullmatch(r"\s*\d+\s*:\s*\d+\s*", inner):
            high, low = (int(part) for part in inner.split(":"))
            step = -1 if low > 0 else 1
            replacement = "%d:%d" % (high + step, low + step)
        else:
            continue
        return code[:match.start(1)] + replacement + code[match.end(1):]
    return None


def stuck_at_zero(code, source):
    split = assignment_split(code)
    if (not split or not split[1].rstrip().endswith(";") or not source.single_bit(split[2])
            or split[1].strip().rstrip(";").strip() in ("1'b0", "0")):
        return None
    return split[0] + "1'b0;"


def mutate(source, number, seed):
    """First applicable operator in this line's seeded order."""
    line = source.lines[number - 1]
    code = strip_comment(line)
    order = list(OPERATORS)
    random.Random("%s/%s:%d" % (seed, source.relative, number)).shuffle(order)
    for operator in order:
        new = globals()[operator](code, source)
        if new is not None and new != code:
            return operator, new + line[len(code):]
    return None, None


# -----------------------------------------------------------------------------
# Test choice
# -----------------------------------------------------------------------------
# First match wins. The unit testbenches take every fu_link, fu_puppi and
# fu_sort line, the RAM wrapper test every wrapper line. A reset value of a
# unit without its own testbench goes to the reset test.
RESET_TEST = "reset_mid_traffic"
RESET_UNITS = ("in", "esum", "pv", "out", "csr")
TEST_RULES = (
    ("link", None, None, "unit:link"),
    ("puppi", None, None, "unit:puppi"),
    ("sort", None, None, "unit:sort"),
    ("ram", None, None, "unit:ram"),
    ("in", None, r"capacity|full_error|overflow", "capacity_track"),
    ("in", None, r"span", "range_span"),
    ("in", None, r"range|reserved|invalid", "range_fields"),
    ("in", None, r"silent|timeout", "silent_track"),
    ("in", None, r"tlast|lost", "lost_tlast_track"),
    ("in", None, r"mismatch|event_id|_id\b", "id_mismatch"),
    ("in", None, r"pending|header", "header_while_pending"),
    ("in", None, r"spacing|discard", "close_spacing"),
    ("in", None, r"vertex", "no_vertex"),
    ("in", None, r"wrap|overlap|owner|phi", "phi_wrap_edges"),
    ("esum", None, r"saturat|overflow|limit", "cluster_sum_saturate"),
    ("pv", None, r"vertex_valid|no_vertex", "no_vertex"),
    ("csr", None, r"sticky|irq|drop_count", "sink_stall_before_gap"),
    ("csr", None, r"discard", "close_spacing"),
    ("csr", None, r"SLACK", "sink_slack_edges"),
    ("csr", None, r"OFFSET|_CORE_|_MARGIN_", "phi_wrap_edges"),
    ("csr", None, r"csr_config|mode_config|link_cut|track_select|resolution|eta_band|z0_cut|puppi_cone|"
                  r"logistic_index|weighted_pt_min", "bank_swap_back_to_back"),
    ("out", None, r"drop|slack|stall|timer|deadline|in_time|due", "sink_slack_edges"),
    ("out", "control", None, "sink_short_stalls"),
    (None, None, r"\bendcap\b|MODE_ENDCAP|merged", "endcap_full"),
    (None, None, r"\bforward\b|MODE_FORWARD", "forward_full"),
    ("esum", "data", None, "track_over_cluster"),
    ("csr", None, None, "apb_busy_banks"),
    (None, "control", None, "back_to_back_full"),
    (None, "data", None, "random_mix"),
)


def choose_test(unit, kind, text, in_reset):
    if in_reset and unit in RESET_UNITS:
        return RESET_TEST
    for rule_unit, rule_class, pattern, test in TEST_RULES:
        if rule_unit in (None, unit) and rule_class in (None, kind) and (pattern is None or re.search(pattern, text)):
            return test
    raise ValueError("no test rule for %s %s" % (unit, kind))


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------
def random_source(seed, path, size=1 << 20):
    """Byte stream for shuf --random-source, from SHA-256 in counter mode."""
    with open(path, "wb") as stream:
        for counter in range((size + 31) // 32):
            stream.write(hashlib.sha256(("%s:%d" % (seed, counter)).encode()).digest())


def read_table(path):
    if not path.exists():
        return []
    return [dict(zip(COLUMNS, line.split("\t"))) for line in path.read_text().splitlines()
            if line and not line.startswith("#") and line.split("\t")[0] != "id"]


def draw(seed, count, root, candidates_path=None, taken=(), first_id=1, log=sys.stderr, only_class=None):
    sources, candidates = {}, []
    for path in sorted((root / "rtl").glob(FILE_PATTERN)):
        if path.name not in EXCLUDED_FILES and not path.name.startswith(EXCLUDED_PREFIXES):
            source = sources.setdefault("rtl/" + path.name, Source(path))
            candidates += [(source.relative, number, source.unit, kind, in_reset)
                           for number, kind, in_reset in source.candidates()]
    if candidates_path:
        with open(candidates_path, "w") as stream:
            for relative, number, unit, kind, in_reset in candidates:
                stream.write("%s:%d\t%s\t%s\t%s\t%s\n" % (relative, number, unit, kind, "reset" if in_reset else "-",
                                                          sources[relative].lines[number - 1].strip()))
    lookup = {"%s:%d" % (row[0], row[1]): row for row in candidates}
    with tempfile.TemporaryDirectory() as folder:
        source_path, list_path = os.path.join(folder, "random_source"), os.path.join(folder, "lines")
        random_source(seed, source_path)
        with open(list_path, "w") as stream:
            stream.write("".join("%s\n" % key for key in lookup))
        shuffled = subprocess.run(["shuf", "--random-source=" + source_path, list_path],
                                  check=True, capture_output=True, text=True).stdout.split()

    # A later draw of one class keeps the half split of the table
    per_class = count if only_class else count // 2
    class_count = {"control": 0, "data": 0}
    if only_class:
        class_count = {kind: 0 if kind == only_class else count for kind in class_count}
    unit_count = {unit: 0 for unit in UNITS + ("ram",)}
    for row in taken:
        unit = unit_of(pathlib.PurePath(row["file"]).name)
        unit_count[unit] = unit_count.get(unit, 0) + 1
    taken_lines = {"%s:%s" % (row["file"], row["line"]) for row in taken}
    drawn = []
    for key in shuffled:
        if len(drawn) == count:
            break
        relative, number, unit, kind, in_reset = lookup[key]
        if (key in taken_lines or class_count[kind] >= per_class
                or unit_count[unit] >= (RAM_MAXIMUM if unit == "ram" else UNIT_MAXIMUM)):
            continue
        after = dict(unit_count, **{unit: unit_count[unit] + 1})
        if only_class is None and sum(max(0, UNIT_MINIMUM - after[name]) for name in UNITS) > count - len(drawn) - 1:
            continue
        source = sources[relative]
        operator, new = mutate(source, number, seed)
        if operator is None:
            log.write("draw: %s redrawn, no operator applies: %s\n" % (key, source.lines[number - 1].strip()))
            continue
        old = source.lines[number - 1]
        class_count[kind] += 1
        unit_count[unit] += 1
        drawn.append({"id": "%s%02d" % (ID_PREFIX, first_id + len(drawn)), "file": relative, "line": str(number),
                      "class": kind, "operator": operator, "old": old, "new": new,
                      "test": choose_test(unit, kind, old, in_reset)})
    if len(drawn) < count:
        raise SystemExit("draw: only %d of %d lines drawn" % (len(drawn), count))
    return drawn


def format_rows(rows, columns=COLUMNS):
    return "".join("\t".join(row[column] for column in columns) + "\n" for row in rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", default=SEED)
    parser.add_argument("--count", type=int, default=COUNT)
    parser.add_argument("--output", type=pathlib.Path, default=TABLE)
    parser.add_argument("--candidates", help="write the candidate lines and their class here")
    parser.add_argument("--add", action="store_true",
                        help="append a new draw to the existing table, skipping lines already in it")
    parser.add_argument("--class", dest="only_class", choices=("control", "data"),
                        help="with --add, draw lines of this class only")
    parser.add_argument("--check", action="store_true",
                        help="draw again with the default seed and compare with the committed table")
    arguments = parser.parse_args()

    if arguments.check:
        # Rows that did not build have left the table. A row's test may be
        # changed after a run, the drawn mutant may not.
        committed = {row["id"]: row for row in read_table(TABLE)}
        drawn = draw(SEED, COUNT, ROOT, arguments.candidates)
        for row in drawn:
            if row["id"] not in committed:
                print("draw: %s of the first draw has left the table" % row["id"])
        drawn = [row for row in drawn if row["id"] in committed]
        first = [committed[row["id"]] for row in drawn]
        if format_rows(first, DRAWN_COLUMNS) != format_rows(drawn, DRAWN_COLUMNS):
            print("draw: committed table differs from the draw of seed %s" % SEED)
            return 1
        for row, fresh in zip(first, drawn):
            if row["test"] != fresh["test"]:
                print("draw: %s runs %s, the draw chose %s" % (row["id"], row["test"], fresh["test"]))
        print("draw: committed table matches the draw of seed %s" % SEED)
        return 0

    existing = read_table(arguments.output) if arguments.add else []
    if any("\t" in row["old"] or "\t" in row["new"] for row in existing):
        raise SystemExit("draw: tab in table text")
    first_id = max([int(row["id"][len(ID_PREFIX):]) for row in existing] + [0]) + 1
    drawn = draw(arguments.seed, arguments.count, ROOT, arguments.candidates, taken=existing,
                 first_id=first_id, only_class=arguments.only_class)
    with open(arguments.output, "w") as stream:
        stream.write(HEADER + "\t".join(COLUMNS) + "\n" + format_rows(existing + drawn))
    for row in drawn:
        print("%s %-22s %5s %-7s %-19s %s" % (row["id"], row["file"], row["line"], row["class"], row["operator"],
                                              row["test"]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
