#!/usr/bin/env python3
import argparse
import hashlib
import json
import random
import re
import shutil
import subprocess
import sys
import tempfile
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
COLUMNS = ("id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status")
TABLE_HEADER = (
    "# Deliberate test bugs. Each row is a one-line RTL fault that dv/mutants/run.py plants in a copy of the\n"
    "# repository, never in the design, and the test that must catch it.\n"
    "# Generated: dv/mutants/draw.py appends the rows and never rewrites them. A row that does not build or\n"
    "# whose line is gone leaves the table as a comment starting with '# left'. Status is pending, killed,\n"
    "# survived, or 'waived: reason'.\n"
)
LEFT_MARK = "# left\t"

# unit: RTL folders, rows, control rows (15 of the 30 are control)
SHARES = {
    "common": (["rtl/common"], 2, 1),
    "om_mem": (["rtl/mem"], 5, 3),
    "om_eng": (["rtl/eng"], 6, 3),
    "om_upd": (["rtl/upd"], 6, 3),
    "om_dir": (["rtl/dir"], 3, 1),
    "om_spt": (["rtl/spt"], 2, 1),
    "om_kin": (["rtl/kin"], 1, 1),
    "om_res": (["rtl/res"], 1, 0),
    "om_csr": (["rtl/csr"], 2, 1),
    "om_top": (["rtl/top"], 2, 1),
}

OPERATORS = (
    "eq_ne",
    "relational",
    "logic_and_or",
    "bit_and_or",
    "invert_condition",
    "drop_not",
    "plus_minus",
    "swap_ternary",
    "const_flip",
    "index_off",
    "drop_or_term",
    "drop_and_term",
)

# A line is control when it holds an if condition, when its target is named for a condition, enable,
# handshake, state or counter, when its target counts itself, or when its right side is a comparison.
CONTROL_WORDS = {
    "valid", "ready", "en", "enable", "we", "fire", "push", "pop", "full", "empty", "count", "cnt",
    "state", "busy", "done", "grant", "land", "accept", "rewind", "stall", "credit", "credits",
    "pending", "dirty", "active", "issue", "due", "ok", "fault", "select", "apply", "waiting", "hit",
    "hits", "taken", "on", "read", "write", "halt", "ue", "corrected", "single", "double", "wait",
    "needs", "range", "room", "bypass", "reserved", "has", "rst", "reset", "sync", "meta", "toggle",
    "stop", "start", "last", "first", "flag", "error", "err", "req", "ack", "irq", "tok", "commit",
    "drain", "halted", "idle", "match", "miss", "poison", "landed",
}
STRONG_CONTROL_WORDS = {"cnt", "count", "valid", "ready", "en", "enable", "fire", "rst", "reset", "state", "needs"}
RESET_TEST = re.compile(r"[!~]?\s*\w*(rst|reset)\w*")
STAGE_SUFFIX = re.compile(r"_(q|d|s\d+|ram|xbar|resp|next|reg)$")

TOKEN = re.compile(r"""
    (?P<number>\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d+)
  | (?P<ident>[A-Za-z_$][A-Za-z0-9_$]*)
  | (?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|~&|~\||~\^|\^~|\*\*|[-+*/%<>!~&|^?:=;,.#@(){}\[\]])
  | (?P<string>"[^"]*")
  | (?P<other>\S)
""", re.VERBOSE)

OPENERS = "([{"
CLOSERS = ")]}"
DECLARATIONS = {"input", "output", "inout", "wire", "reg", "integer", "genvar", "localparam", "parameter",
                "real", "time", "logic"}
BLOCK_WORDS = {"begin", "end", "endcase", "generate", "endgenerate", "endmodule", "endfunction",
               "endtask", "fork", "join"}
OPERAND_END = {"ident", "number"}
# binding strength of binary operators, higher binds tighter
PRECEDENCE = {
    "*": 10, "/": 10, "%": 10, "+": 9, "-": 9, "<<": 8, ">>": 8, "<<<": 8, ">>>": 8,
    "<": 7, "<=": 7, ">": 7, ">=": 7, "==": 6, "!=": 6, "===": 6, "!==": 6,
    "&": 5, "^": 4, "~^": 4, "^~": 4, "|": 3, "&&": 2, "||": 1, "?": 0, ":": 0,
}


@dataclass
class Token:
    kind: str
    text: str
    start: int
    end: int
    depth: int = 0


@dataclass
class Region:
    first: int
    last: int
    left_closed: bool
    right_closed: bool
    expression: bool = True


@dataclass
class Candidate:
    file: str
    number: int
    text: str
    tokens: list
    regions: list
    module: str
    role: str
    statement: int
    kind: str = "data"
    target: str = ""


def strip_comments(lines):
    result = []
    in_block = False
    for line in lines:
        out = []
        index = 0
        while index < len(line):
            if in_block:
                close = line.find("*/", index)
                if close < 0:
                    out.append(" " * (len(line) - index))
                    index = len(line)
                else:
                    out.append(" " * (close + 2 - index))
                    index = close + 2
                    in_block = False
            elif line.startswith("//", index):
                break
            elif line.startswith("/*", index):
                in_block = True
            elif line[index] == '"':
                close = line.find('"', index + 1)
                close = len(line) - 1 if close < 0 else close
                out.append(line[index:close + 1])
                index = close + 1
            else:
                out.append(line[index])
                index += 1
        result.append("".join(out).rstrip())
    return result


def tokenize(code):
    tokens = []
    depth = 0
    for match in TOKEN.finditer(code):
        kind = match.lastgroup
        text = match.group()
        if text in CLOSERS:
            depth -= 1
        tokens.append(Token(kind, text, match.start(), match.end(), depth))
        if text in OPENERS:
            depth += 1
    return tokens


def find_top(tokens, first, last, texts):
    base = tokens[first].depth if first <= last else 0
    for index in range(first, last + 1):
        if tokens[index].depth == base and tokens[index].text in texts:
            return index
    return None


def matching_close(tokens, index):
    depth = tokens[index].depth
    for other in range(index + 1, len(tokens)):
        if tokens[other].text in CLOSERS and tokens[other].depth == depth:
            return other
    return None


def is_parameter_only(tokens):
    names = [token.text for token in tokens if token.kind == "ident"]
    return bool(names) and all(name.upper() == name for name in names)


def target_name(tokens, first, last):
    for index in range(first, last + 1):
        token = tokens[index]
        if token.depth > tokens[first].depth and token.text not in OPENERS:
            continue
        if token.kind == "ident" and token.text not in ("assign", "wire", "reg", "logic", "signed"):
            return token.text
    return ""


def name_is_control(name):
    name = name.lower()
    while STAGE_SUFFIX.search(name):
        name = STAGE_SUFFIX.sub("", name)
    words = name.split("_")
    if re.search(r"(read|write|rd|wr)_ptr", name):
        return True
    return words[-1] in CONTROL_WORDS or any(word in STRONG_CONTROL_WORDS for word in words)


class Scanner:
    """Finds the candidate lines of one file: assignments, conditions and case items."""

    def __init__(self, path):
        self.path = path
        self.raw = path.read_text().splitlines()
        self.code = strip_comments(self.raw)
        self.candidates = []
        self.instances = []
        self.statement = 0

    def scan(self):
        mode = None
        carry = 0
        statement = None
        module = ""
        case_depth = 0
        for number, code in enumerate(self.code, 1):
            text = code.strip()
            if not text:
                continue
            tokens = tokenize(code)
            for token in tokens:
                token.depth += carry
            line_end_depth = carry + sum((t.text in OPENERS) - (t.text in CLOSERS) for t in tokens)
            ends = any(t.text == ";" and t.depth == 0 for t in tokens)

            if text.startswith("`"):
                continue

            if mode in ("header", "skip"):
                carry = line_end_depth
                if ends and carry == 0:
                    mode = None
                continue

            # a condition or loop header that runs over several lines is left out whole
            if mode == "paren":
                carry = line_end_depth
                if carry == 0:
                    mode = None
                continue

            if mode == "statement":
                region = Region(0, len(tokens) - 1, False, ends)
                self.add(number, tokens, [region], module, "continuation", statement)
                carry = line_end_depth
                if ends and carry == 0:
                    mode = None
                continue

            carry = line_end_depth
            first = tokens[0].text
            if first == "module":
                module = tokens[1].text if len(tokens) > 1 else ""
                mode = None if (ends and carry == 0) else "header"
                continue
            if first in ("case", "casez", "casex") or (first in ("unique", "priority") and len(tokens) > 1):
                case_depth += 1
                continue
            if first == "endcase":
                case_depth = max(0, case_depth - 1)
                continue

            position = 0
            while position < len(tokens) and tokens[position].text in ("end", "else"):
                position += 1
            if position == len(tokens) or tokens[position].text == "begin":
                continue
            word = tokens[position].text
            if word in ("if", "for") and carry > 0:
                mode = "paren"
                continue

            if word in DECLARATIONS:
                equals = find_top(tokens, position, len(tokens) - 1, ("=",))
                if word in ("wire", "reg", "logic") and equals is not None:
                    self.statement += 1
                    statement = self.statement
                    opened = self.statement_line(number, tokens, position, module, equals)
                    mode = "statement" if opened else None
                else:
                    mode = None if (ends and carry == 0) else "skip"
                continue
            if word in ("function", "task"):
                mode = None if (ends and carry == 0) else "skip"
                continue
            if word == "for" and position + 1 < len(tokens) and tokens[position + 1].text == "(":
                close = matching_close(tokens, position + 1)
                opened = False
                if close is not None and close + 1 < len(tokens) and tokens[close + 1].text != "begin":
                    self.statement += 1
                    statement = self.statement
                    opened = self.statement_line(number, tokens, close + 1, module)
                mode = "statement" if opened else None
                continue
            if word in ("always", "initial", "generate", "endgenerate") or word in BLOCK_WORDS:
                continue
            if word.startswith("$") or word == "." or word == "#":
                continue
            if self.is_instance(tokens, position):
                self.instances.append((module, word))
                mode = None if (ends and carry == 0) else "skip"
                continue

            self.statement += 1
            statement = self.statement
            if word == "if":
                opened = self.condition_line(number, tokens, position, module)
            elif case_depth and self.case_label_end(tokens, position) is not None:
                label_end = self.case_label_end(tokens, position)
                opened = False
                if label_end + 1 < len(tokens) and tokens[label_end + 1].text != "begin":
                    opened = self.statement_line(number, tokens, label_end + 1, module)
            else:
                opened = self.statement_line(number, tokens, position, module)
            mode = "statement" if opened else None
        self.classify()
        return self.candidates

    def is_instance(self, tokens, position):
        if tokens[position].kind != "ident" or position + 1 >= len(tokens):
            return False
        following = tokens[position + 1]
        if following.text == "#":
            return True
        return (following.kind == "ident" and position + 2 < len(tokens)
                and tokens[position + 2].text == "(")

    def case_label_end(self, tokens, position):
        seen_question = False
        for index in range(position, len(tokens)):
            token = tokens[index]
            if token.depth != tokens[position].depth:
                continue
            if token.text == "?":
                seen_question = True
            elif token.text in ("=", "<=", ";"):
                return None
            elif token.text == ":" and not seen_question:
                return index
        return None

    def condition_line(self, number, tokens, position, module):
        if position + 1 >= len(tokens) or tokens[position + 1].text != "(":
            return False
        close = matching_close(tokens, position + 1)
        if close is None:
            return False
        inner = tokens[position + 2:close]
        words = [token.text for token in inner]
        if is_parameter_only(inner) or RESET_TEST.fullmatch(" ".join(words)):
            return False
        regions = [Region(position + 2, close - 1, True, True)]
        rest = close + 1
        opened = False
        if rest < len(tokens) and tokens[rest].text != "begin":
            assignment = self.assignment(tokens, rest)
            if assignment is not None:
                more, opened = assignment
                regions += more
        self.add(number, tokens, regions, module, "condition", self.statement)
        return opened

    def assignment(self, tokens, position, equals=None):
        if equals is None:
            equals = find_top(tokens, position, len(tokens) - 1, ("=", "<="))
        if equals is None:
            return None
        end = find_top(tokens, equals + 1, len(tokens) - 1, (";",))
        regions = []
        for index in range(position, equals):
            if tokens[index].text == "[":
                close = matching_close(tokens, index)
                if close is not None and close < equals:
                    regions.append(Region(index, close, True, True, expression=False))
        last = (end - 1) if end is not None else len(tokens) - 1
        regions.append(Region(equals + 1, last, True, end is not None))
        return regions, end is None

    def statement_line(self, number, tokens, position, module, equals=None):
        if tokens[position].text == "assign":
            position += 1
        assignment = self.assignment(tokens, position, equals)
        if assignment is None:
            return False
        regions, opened = assignment
        self.add(number, tokens, regions, module, "assignment", self.statement,
                 target=target_name(tokens, position, len(tokens) - 1))
        return opened

    def add(self, number, tokens, regions, module, role, statement, target=None):
        candidate = Candidate(
            file=str(self.path.relative_to(ROOT)),
            number=number,
            text=self.raw[number - 1],
            tokens=tokens,
            regions=regions,
            module=module,
            role=role,
            statement=statement,
        )
        candidate.target = target or ""
        self.candidates.append(candidate)

    def classify(self):
        by_statement = {}
        for candidate in self.candidates:
            by_statement.setdefault(candidate.statement, []).append(candidate)
        for group in by_statement.values():
            control = any(candidate.role == "condition" for candidate in group)
            target = next((c.target for c in group if c.target), "")
            if target and name_is_control(target):
                control = True
            rhs = []
            for candidate in group:
                for region in candidate.regions:
                    if region.expression:
                        rhs += [token.text for token in candidate.tokens[region.first:region.last + 1]]
            for index in range(len(rhs) - 2):
                counts = rhs[index + 2][0].isdigit() or rhs[index + 2] == "{"
                if rhs[index] == target and rhs[index + 1] in ("+", "-") and counts:
                    control = True
            if any(text in ("==", "!=", "<", "<=", ">", ">=", "&&", "||") for text in rhs):
                control = True
            for candidate in group:
                candidate.kind = "control" if control else "data"


# operators: each returns a list of new lines

def unary_position(tokens, index):
    if index == 0:
        return True
    previous = tokens[index - 1]
    return not (previous.kind in OPERAND_END or previous.text in CLOSERS)


def region_indices(candidate, expression_only=True):
    for region in candidate.regions:
        if expression_only and not region.expression:
            continue
        for index in range(region.first, region.last + 1):
            yield region, index


def replace(candidate, token, text):
    line = candidate.text
    return line[:token.start] + text + line[token.end:]


def in_brackets(tokens, region, index):
    depth = tokens[index].depth
    for other in range(index - 1, region.first - 1, -1):
        if tokens[other].depth < depth:
            if tokens[other].text == "[":
                return True
            depth = tokens[other].depth
    return False


def signal_operands(tokens, index):
    around = tokens[max(0, index - 3):index + 4]
    return any(token.kind == "ident" and token.text.upper() != token.text for token in around)


def op_eq_ne(candidate):
    swap = {"==": "!=", "!=": "==", "===": "!==", "!==": "==="}
    return [replace(candidate, candidate.tokens[i], swap[candidate.tokens[i].text])
            for _, i in region_indices(candidate) if candidate.tokens[i].text in swap]


def op_relational(candidate):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return [replace(candidate, candidate.tokens[i], swap[candidate.tokens[i].text])
            for _, i in region_indices(candidate)
            if candidate.tokens[i].text in swap and not unary_position(candidate.tokens, i)]


def op_logic_and_or(candidate):
    swap = {"&&": "||", "||": "&&"}
    return [replace(candidate, candidate.tokens[i], swap[candidate.tokens[i].text])
            for _, i in region_indices(candidate) if candidate.tokens[i].text in swap]


def op_bit_and_or(candidate):
    swap = {"&": "|", "|": "&"}
    return [replace(candidate, candidate.tokens[i], swap[candidate.tokens[i].text])
            for _, i in region_indices(candidate)
            if candidate.tokens[i].text in swap and not unary_position(candidate.tokens, i)]


def op_invert_condition(candidate):
    if candidate.role != "condition":
        return []
    region = candidate.regions[0]
    tokens = candidate.tokens
    line = candidate.text
    start = tokens[region.first].start
    end = tokens[region.last].end
    return [line[:start] + "!(" + line[start:end] + ")" + line[end:]]


def op_drop_not(candidate):
    results = []
    tokens = candidate.tokens
    for _, index in region_indices(candidate):
        token = tokens[index]
        if token.text in ("~", "!", "~&", "~|") and unary_position(tokens, index) and index + 1 < len(tokens):
            results.append(replace(candidate, token, token.text[1:]))
    return [result for result in results if result.strip() != candidate.text.strip()]


def op_plus_minus(candidate):
    swap = {"+": "-", "-": "+"}
    tokens = candidate.tokens
    results = []
    for region, index in region_indices(candidate):
        token = tokens[index]
        if (token.text in swap and not unary_position(tokens, index) and not in_brackets(tokens, region, index)
                and signal_operands(tokens, index)):
            results.append(replace(candidate, token, swap[token.text]))
    return results


def arm_end(tokens, region, start, depth):
    nested = 0
    for index in range(start, len(tokens)):
        token = tokens[index]
        if token.depth < depth or (token.depth == depth and token.text in (",", ";")):
            return index - 1
        if token.depth == depth and token.text == "?":
            nested += 1
        if token.depth == depth and token.text == ":" and nested:
            nested -= 1
    return len(tokens) - 1 if region.right_closed else None


def op_swap_ternary(candidate):
    tokens = candidate.tokens
    line = candidate.text
    results = []
    for region, index in region_indices(candidate):
        if tokens[index].text != "?":
            continue
        depth = tokens[index].depth
        nested = 0
        colon = None
        for other in range(index + 1, region.last + 1):
            token = tokens[other]
            if token.depth < depth:
                break
            if token.depth == depth and token.text == "?":
                nested += 1
            elif token.depth == depth and token.text == ":":
                if nested:
                    nested -= 1
                else:
                    colon = other
                    break
        if colon is None or colon == index + 1:
            continue
        last = arm_end(tokens, region, colon + 1, depth)
        if last is None or last <= colon:
            continue
        first_arm = line[tokens[index + 1].start:tokens[colon - 1].end]
        second_arm = line[tokens[colon + 1].start:tokens[last].end]
        if first_arm == second_arm:
            continue
        results.append(line[:tokens[index + 1].start] + second_arm + line[tokens[colon - 1].end:tokens[colon + 1].start]
                       + first_arm + line[tokens[last].end:])
    return results


CONSTANT = re.compile(r"^(\d*)'([bBdDhH])([01])$")


def op_const_flip(candidate):
    tokens = candidate.tokens
    results = []
    for region, index in region_indices(candidate):
        token = tokens[index]
        if token.kind != "number" or in_brackets(tokens, region, index):
            continue
        match = CONSTANT.match(token.text)
        if match:
            flipped = "1" if match.group(3) == "0" else "0"
            results.append(replace(candidate, token, f"{match.group(1)}'{match.group(2)}{flipped}"))
        elif token.text in ("0", "1") and signal_operands(tokens, index):
            results.append(replace(candidate, token, "1" if token.text == "0" else "0"))
    return results


def op_index_off(candidate):
    tokens = candidate.tokens
    line = candidate.text
    results = []
    for region, index in region_indices(candidate, expression_only=False):
        if tokens[index].text != "[":
            continue
        close = matching_close(tokens, index)
        if close is None or close > region.last or close == index + 1:
            continue
        inner = range(index + 1, close)
        depth = tokens[index].depth + 1
        separators = [i for i in inner if tokens[i].depth == depth and tokens[i].text in (":", "+:", "-:")]
        if any(tokens[i].text == ":" for i in separators):
            continue
        base_last = (separators[0] - 1) if separators else close - 1
        if base_last < index + 1:
            continue
        base = tokens[index + 1:base_last + 1]
        if len(base) == 1 and base[0].kind == "number" and base[0].text.isdigit():
            value = int(base[0].text)
            results.append(replace(candidate, base[0], str(value - 1 if value > 0 else value + 1)))
        else:
            end = tokens[base_last].end
            results.append(line[:end] + " + 1" + line[end:])
    return results


def chain_bounds(tokens, region, index):
    """The first and last token of the operand chain around a binary operator, or None."""
    depth = tokens[index].depth
    strength = PRECEDENCE[tokens[index].text]

    def boundary(position):
        token = tokens[position]
        if token.depth != depth:
            return token.depth < depth
        if token.text in (",", ";", "="):
            return True
        return (token.text in PRECEDENCE and PRECEDENCE[token.text] < strength
                and not unary_position(tokens, position))

    first = next((other + 1 for other in range(index - 1, region.first - 1, -1) if boundary(other)), None)
    if first is None:
        if not region.left_closed:
            return None
        first = region.first
    last = next((other - 1 for other in range(index + 1, region.last + 1) if boundary(other)), None)
    if last is None:
        if not region.right_closed:
            return None
        last = region.last
    return first, last


def drop_term(candidate, operators):
    tokens = candidate.tokens
    line = candidate.text
    results = []
    seen = set()
    for region, index in region_indices(candidate):
        token = tokens[index]
        if token.text not in operators or unary_position(tokens, index):
            continue
        bounds = chain_bounds(tokens, region, index)
        if bounds is None or bounds in seen:
            continue
        seen.add(bounds)
        first, last = bounds
        depth = token.depth
        splits = [i for i in range(first, last + 1)
                  if tokens[i].depth == depth and tokens[i].text == token.text and not unary_position(tokens, i)]
        edges = [first - 1] + splits + [last + 1]
        for number in range(len(edges) - 1):
            term_first = edges[number] + 1
            term_last = edges[number + 1] - 1
            if term_last < term_first:
                continue
            if number == 0:
                cut_start, cut_end = tokens[term_first].start, tokens[edges[1] + 1].start
            else:
                cut_start, cut_end = tokens[edges[number] - 1].end, tokens[term_last].end
            results.append(line[:cut_start] + line[cut_end:])
    return results


def op_drop_or_term(candidate):
    return drop_term(candidate, ("|", "||"))


def op_drop_and_term(candidate):
    return drop_term(candidate, ("&", "&&"))


OPERATOR_FUNCTIONS = {name: globals()["op_" + name] for name in OPERATORS}


def faults(candidate):
    found = []
    for name in OPERATORS:
        for new in OPERATOR_FUNCTIONS[name](candidate):
            if new != candidate.text and "\n" not in new and new.strip():
                found.append((name, new))
    return found


# tests

def load_manifest():
    sys.path.insert(0, str(ROOT / "tools"))
    import run_cocotb
    return run_cocotb.read_manifest(ROOT / "dv" / "tests.txt")


class Design:
    """Which module instantiates which."""

    def __init__(self):
        self.instances = {}
        for path in sorted((ROOT / "rtl").rglob("*.v")):
            scanner = Scanner(path)
            scanner.scan()
            for parent, child in scanner.instances:
                self.instances.setdefault(parent, []).append(child)

    def distance(self, top, module):
        seen = {top: 0}
        queue = [top]
        while queue:
            parent = queue.pop(0)
            if parent == module:
                return seen[parent]
            for child in self.instances.get(parent, []):
                if child not in seen:
                    seen[child] = seen[parent] + 1
                    queue.append(child)
        return None


class Elaboration:
    """Lines that a test's build elaborates, read from the lint tool's JSON dump of the design."""

    def __init__(self, work):
        self.work = Path(work)
        self.cache = {}

    def lines(self, test):
        if test["name"] in self.cache:
            return self.cache[test["name"]]
        out = self.work / test["name"]
        out.mkdir(parents=True, exist_ok=True)
        command = ["verilator", "--json-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "--top-module", test["toplevel"], "--Mdir", str(out),
                   "--json-only-output", str(out / "tree.json"), "--json-only-meta-output", str(out / "meta.json")]
        command += ["-G" + parameter for parameter in test["parameters"]]
        command += ["+define+" + define for define in test["defines"]]
        for item in test["files"]:
            command += ["-f", item] if item.endswith(".f") else [item]
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        found = None
        if result.returncode == 0 and (out / "tree.json").is_file():
            files = json.loads((out / "meta.json").read_text())["files"]
            names = {key: value["filename"] for key, value in files.items()}
            found = set()
            for key, line in re.findall(r'"loc":"(\w+),(\d+):', (out / "tree.json").read_text()):
                if key in names:
                    found.add((names[key], int(line)))
        self.cache[test["name"]] = found
        return found


class Coverage:
    """Lines that a test runs, from a line coverage run of the clean design in the lint simulator."""

    def __init__(self, work):
        self.work = Path(work)
        self.cache = {}

    def lines(self, test):
        if test["name"] in self.cache:
            return self.cache[test["name"]]
        out = self.work / "coverage"
        data = out / test["name"] / "coverage.dat"
        if not data.is_file():
            subprocess.run([sys.executable, "tools/run_cocotb.py", "--simulator", "verilator", "--coverage",
                            "--out", str(out), "--run", test["name"]], cwd=ROOT, capture_output=True)
        verdict = out / test["name"] / "verdict"
        found = None
        if data.is_file() and verdict.is_file() and verdict.read_text().strip() == "pass":
            found = {}
            for line in data.read_text(errors="replace").splitlines():
                fields = dict(re.findall(r"\x01(\w+)\x02([^\x01']*)", line))
                if "f" not in fields or "S" not in fields:
                    continue
                count = int(line.rsplit(" ", 1)[1])
                for span in fields["S"].split(","):
                    first, _, last = span.partition("-")
                    for number in range(int(first), int(last or first) + 1):
                        key = (fields["f"], number)
                        found[key] = max(found.get(key, 0), count)
        self.cache[test["name"]] = found
        return found


def choose_test(candidate, manifest, design, elaboration, coverage):
    """The nearest test whose build elaborates the line and whose run executes it, unfiltered tests first.

    A line with no coverage point (a continuous assignment) takes the first test that elaborates it.
    """
    reach = {}
    for test in manifest.values():
        distance = design.distance(test["toplevel"], candidate.module)
        if distance is not None:
            reach[test["name"]] = distance
    if not reach:
        return None
    order = sorted((test for test in manifest.values() if test["name"] in reach),
                   key=lambda test: (reach[test["name"]], bool(test["filter"] or test["random_init"])))
    elaborating = []
    for test in order:
        lines = elaboration.lines(test)
        if lines is not None and (candidate.file, candidate.number) in lines:
            elaborating.append(test)
    if not elaborating:
        print(f"warning: no test elaborates {candidate.file}:{candidate.number}, {order[0]['name']} named",
              file=sys.stderr)
        return order[0]["name"]
    key = (candidate.file, candidate.number)
    measured = False
    for test in elaborating:
        counts = coverage.lines(test)
        if counts is None:
            continue
        measured = True
        if key not in counts:
            return elaborating[0]["name"]
        if counts[key] > 0:
            return test["name"]
    reason = "no test runs" if measured else "no coverage run passed for"
    print(f"warning: {reason} {candidate.file}:{candidate.number}, {elaborating[0]['name']} named",
          file=sys.stderr)
    return elaborating[0]["name"]


# table

def read_table(path=None, left=False):
    """The rows of the table, or with left=True the rows that have left it."""
    path = path or TABLE
    rows = []
    if not path.is_file():
        return rows
    for line in path.read_text().splitlines():
        if left and line.startswith(LEFT_MARK):
            fields = line[len(LEFT_MARK):].split("\t")[:len(COLUMNS)]
            rows.append(dict(zip(COLUMNS, fields)))
            continue
        if left or not line.strip() or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{path.name}: row has {len(fields)} fields, not {len(COLUMNS)}: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


# shuf takes its random bytes from a file, here a SHA-256 counter stream of the seed, so a draw repeats
def random_source(path, seed, unit, kind, size=1 << 16):
    with open(path, "wb") as out:
        for counter in range(size // 32):
            out.write(hashlib.sha256(f"{seed}:{unit}:{kind}:{counter}".encode()).digest())


def draw_unit(unit, seed, rows, left, manifest, work):
    folders, share, control_share = SHARES[unit]
    existing = [row for row in rows if row["unit"] == unit]
    wanted = {"control": control_share - sum(row["kind"] == "control" for row in existing),
              "data": share - control_share - sum(row["kind"] == "data" for row in existing)}
    if all(count <= 0 for count in wanted.values()):
        print(f"{unit}: {len(existing)} rows already, nothing to draw")
        return []

    taken = {(row["file"], row["old"]) for row in rows + left} | {(row["file"], row["line"]) for row in rows}
    files = sorted(path for folder in folders for path in (ROOT / folder).glob("*.v"))
    if not files:
        raise SystemExit(f"{unit}: no RTL in {', '.join(folders)}")
    design = Design()
    pools = {"control": [], "data": []}
    for path in files:
        for candidate in Scanner(path).scan():
            old = candidate.text.strip()
            if (candidate.file, old) in taken or (candidate.file, str(candidate.number)) in taken or "\t" in old:
                continue
            if not faults(candidate):
                continue
            pools[candidate.kind].append(candidate)

    drawn = []
    with tempfile.TemporaryDirectory() as scratch:
        elaboration = Elaboration(Path(scratch) / "elaboration")
        coverage = Coverage(work)
        for kind in ("control", "data"):
            count = wanted[kind]
            if count <= 0:
                continue
            pool = pools[kind]
            if len(pool) < count:
                raise SystemExit(f"{unit}: {len(pool)} {kind} lines for {count} mutants")
            keys = {f"{c.file}:{c.number}": c for c in pool}
            pool_file = Path(scratch) / f"{kind}.txt"
            pool_file.write_text("".join(f"{key}\n" for key in keys))
            source = Path(scratch) / f"{kind}.random"
            random_source(source, seed, unit, kind)
            picked = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", str(pool_file)],
                                    capture_output=True, text=True, check=True).stdout.split()
            for key in picked:
                candidate = keys[key]
                old = candidate.text.strip()
                generator = random.Random(hashlib.sha256(f"{seed}:{key}:{old}".encode()).digest())
                options = faults(candidate)
                operators = sorted({name for name, _ in options}, key=OPERATORS.index)
                operator = generator.choice(operators)
                new = generator.choice([line for name, line in options if name == operator]).strip()
                test = choose_test(candidate, manifest, design, elaboration, coverage)
                if test is None:
                    raise SystemExit(f"{unit}: no test of the manifest runs {candidate.file}")
                drawn.append({"unit": unit, "file": candidate.file, "line": str(candidate.number), "kind": kind,
                              "operator": operator, "old": old, "new": new, "test": test, "status": "pending"})
    return drawn


def main():
    parser = argparse.ArgumentParser(description="draw mutant lines for units and append them to the table")
    parser.add_argument("units", nargs="+", help=f"units: {', '.join(SHARES)}")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--dry-run", action="store_true", help="print the rows, leave the table alone")
    parser.add_argument("--pool", action="store_true", help="print every candidate line with its kind and faults")
    parser.add_argument("--work", default="build/mutants/draw", help="coverage runs that choose the tests")
    arguments = parser.parse_args()

    for unit in arguments.units:
        if unit not in SHARES:
            parser.error(f"{unit} is not a unit")

    if arguments.pool:
        for unit in arguments.units:
            for folder in SHARES[unit][0]:
                for path in sorted((ROOT / folder).glob("*.v")):
                    for candidate in Scanner(path).scan():
                        options = faults(candidate)
                        names = sorted({name for name, _ in options}, key=OPERATORS.index)
                        print(f"{candidate.file}:{candidate.number}\t{candidate.kind}\t{','.join(names) or '-'}\t"
                              f"{candidate.text.strip()}")
        return 0

    # coverage is taken afresh, from the RTL as it stands
    work = Path(arguments.work).resolve()
    if (work / "coverage").exists():
        shutil.rmtree(work / "coverage")
    rows = read_table()
    left = read_table(left=True)
    manifest = load_manifest()
    new_rows = []
    for unit in arguments.units:
        new_rows += draw_unit(unit, arguments.seed, rows + new_rows, left, manifest, work)

    numbers = [int(row["id"][1:]) for row in rows + left if re.fullmatch(r"M\d+", row["id"])]
    next_number = max(numbers, default=0) + 1
    lines = []
    for row in new_rows:
        row["id"] = f"M{next_number:02d}"
        next_number += 1
        lines.append("\t".join(row[column] for column in COLUMNS))
    for line in lines:
        print(line)
    if arguments.dry_run or not lines:
        return 0
    if not TABLE.is_file():
        TABLE.write_text(TABLE_HEADER + "\t".join(COLUMNS) + "\n")
    with open(TABLE, "a") as table:
        table.write(f"# draw {' '.join(arguments.units)} seed {arguments.seed}\n")
        table.write("".join(line + "\n" for line in lines))
    print(f"{len(lines)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
