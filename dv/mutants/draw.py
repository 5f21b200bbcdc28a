#!/usr/bin/env python3
import argparse
import random
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
COLUMNS = ("id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status")
LEFT_MARK = "# left\t"

# unit: RTL folders, rows, control rows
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
    "om_ecmp": (["rtl/ecmp"], 2, 1),
    "om_top": (["rtl/top"], 2, 1),
    "om_acl": (["rtl/acl"], 4, 2),
}

# the shortest test that runs the file, else the unit's
TESTS = {
    "rtl/common/om_delay.v": "common_delay_reset5",
    "rtl/common/om_fifo.v": "common_fifo_d4",
    "rtl/common/om_fifo_ram.v": "common_fifo_ram_d4",
    "rtl/common/om_ram_dp.v": "common_ram_dp",
    "rtl/common/om_ram_dp_bank.v": "common_ram_dp_macro",
    "rtl/common/om_ram_sp.v": "common_ram_sp",
    "rtl/common/om_ram_sp_bank.v": "common_ram_sp_macro_tile",
    "rtl/common/om_rst_sync.v": "common_rst_sync",
    "rtl/common/om_secded_dec72.v": "common_secded_dec72",
    "rtl/common/om_secded_enc72.v": "common_secded_enc72",
    "rtl/eng/om_leaf.v": "leaf_unit",
    "rtl/eng/om_tnode.v": "tnode_unit",
    "om_mem": "mem_unit",
    "om_eng": "eng_unit",
    "om_upd": "upd_unit_stream",
    "om_dir": "dir_unit_pnr",
    "om_spt": "spt_unit",
    "om_kin": "kin_unit",
    "om_res": "res_unit",
    "om_csr": "csr_unit",
    "om_ecmp": "ecmp_unit",
    "om_top": "top_short_prefix",
    "om_acl": "acl_unit",
    "rtl/upd/om_upd_acl.v": "upd_unit_acl_stream",
}

OPERATORS = ("eq_ne", "relational", "logic_and_or", "bit_and_or", "invert_condition", "drop_not",
             "plus_minus", "swap_ternary", "const_flip", "index_off", "drop_or_term", "drop_and_term")

SKIPPED = re.compile(r"^(`|module\b|endmodule\b|input\b|output\b|inout\b|parameter\b|localparam\b|integer\b|genvar\b"
                     r"|function\b|endfunction\b|task\b|endtask\b|always\b|initial\b|generate\b|endgenerate\b"
                     r"|for\b|case[zx]?\b|endcase\b|default\s*:\s*$|begin\b|end\b|\$|\.|\)|#)")
DECLARATION = re.compile(r"^(wire|reg|logic)\b[^=]*$")
UNUSED_SINK = re.compile(r"^wire\s+(\[[^\]]*\]\s*)?\w*unused\b")
INSTANCE = re.compile(r"^(\w+\s*#\s*\(|(?!assign\b|if\b)\w+\s+\w+\s*\()")
ASSIGNMENT = re.compile(r"(?<![=!<>])(<=|=)(?!=)")
CONTROL_WORDS = {"valid", "ready", "en", "enable", "fire", "state", "count", "cnt", "busy", "done", "grant",
                 "stall", "pending", "ok", "bad", "err", "error", "full", "empty", "hit", "sel", "req", "ack", "wait",
                 "halt", "start", "last", "first", "flag", "mode", "rst", "reset"}
DATA_WORDS = {"info", "data", "word", "key", "tag", "entry", "code", "addr"}


def code_of(line):
    return line.split("//", 1)[0].rstrip()


def candidates(path):
    """Lines of logic in a file, as line number, text and where the expression starts."""
    found = []
    lines = path.read_text().splitlines()
    block = False
    skip_until_semicolon = False
    for number, line in enumerate(lines, 1):
        code = code_of(line)
        if block:
            if "*/" in code:
                block = False
            continue
        if code.strip().startswith("/*"):
            block = "*/" not in code
            continue
        text = code.strip()
        if not text:
            continue
        if skip_until_semicolon:
            skip_until_semicolon = not text.endswith(";")
            continue
        head = re.sub(r"^(end\s+)?(else\s+)?", "", text)
        # a sink that only marks signals as read for lint is no logic
        if UNUSED_SINK.match(head):
            skip_until_semicolon = not text.endswith(";")
            continue
        if SKIPPED.match(head) or DECLARATION.match(head) or INSTANCE.match(head):
            if (re.match(r"(module|input|output|parameter|localparam|function|task)\b", head)
                    or INSTANCE.match(head)) and not text.endswith(";"):
                skip_until_semicolon = True
            continue
        # the table holds whole lines, so a line with a comment or a tab is left out
        if "\t" in line or "/*" in code or text != line.strip():
            continue
        found.append((number, text, expression_start(text, head)))
    return found


def expression_start(text, head):
    """Where the expression begins: after 'if', after the assignment, or at the line's start."""
    if re.match(r"if\s*\(", head):
        return len(text) - len(head)
    match = ASSIGNMENT.search(text)
    return match.end() if match else 0


def target_of(text):
    match = ASSIGNMENT.search(text)
    if not match:
        return ""
    names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[.*", "", text[:match.start()]))
    return names[-1] if names else ""


def classify(text, start):
    expression = text[start:]
    words = set(target_of(text).lower().split("_"))
    if re.search(r"\bif\b|==|!=|&&|\|\||[<>]=?|!(?!=)", expression):
        return "control"
    if words & CONTROL_WORDS and not words & DATA_WORDS:
        return "control"
    return "data"


# operators: each gives the new lines it makes of a line, its expression starting at 'start'

def substitute(text, start, pattern, replacement):
    kept = assignment_after_condition(text, start)
    return [text[:start + m.start()] + replacement(m) + text[start + m.end():]
            for m in re.finditer(pattern, text[start:]) if start + m.start() != kept]


def assignment_after_condition(text, start):
    """Where the statement after an if condition assigns, which no operator may touch."""
    if not text.startswith("if", start):
        return None
    close = close_of(text, text.index("(", start))
    match = ASSIGNMENT.search(text, close or len(text))
    return match.start() if match else None


def close_of(text, index):
    depth = 0
    for position in range(index, len(text)):
        depth += (text[position] in "([{") - (text[position] in ")]}")
        if depth == 0:
            return position
    return None


def atom_end(text, index):
    """End of the operand that starts at index (an optional unary, a name or number with selects, or a group)."""
    while index < len(text) and text[index] in " !~":
        index += 1
    if index < len(text) and text[index] in "({":
        close = close_of(text, index)
        if close is None:
            return None
        index = close + 1
    else:
        match = re.match(r"[\w']+", text[index:])
        if not match:
            return None
        index += match.end()
    while index < len(text) and text[index] == "[":
        close = close_of(text, index)
        if close is None:
            return None
        index = close + 1
    return index


def op_eq_ne(text, start):
    return substitute(text, start, r"(?<![=!])(==|!=)(?!=)", lambda m: "!=" if m.group() == "==" else "==")


def op_relational(text, start):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return substitute(text, start, r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", lambda m: swap[m.group()])


def op_logic_and_or(text, start):
    return substitute(text, start, r"&&|\|\|", lambda m: "||" if m.group() == "&&" else "&&")


def op_bit_and_or(text, start):
    swap = {"&": "|", "|": "&"}
    return substitute(text, start, r"(?<=[\w)\]}])(\s*)(&|\|)(?![&|])", lambda m: m.group(1) + swap[m.group(2)])


def op_invert_condition(text, start):
    match = re.match(r"if\s*\(", text[start:])
    if not match:
        return []
    open_at = start + match.end() - 1
    close = close_of(text, open_at)
    if close is None:
        return []
    return [text[:open_at + 1] + "!(" + text[open_at + 1:close] + ")" + text[close:]]


def op_drop_not(text, start):
    return substitute(text, start, r"(?<!\^)[!~](?![=^])", lambda m: "")


def op_plus_minus(text, start):
    return substitute(text, start, r"(?<=[\w)\]] )[+-](?=[ ])", lambda m: "-" if m.group() == "+" else "+")


def op_swap_ternary(text, start):
    results = []
    for question in [m.start() + start for m in re.finditer(r"\?", text[start:])]:
        depth = 0
        colon = None
        for position in range(question + 1, len(text)):
            character = text[position]
            depth += (character in "([{") - (character in ")]}")
            if depth < 0 or character in ",;" and depth == 0 or character == "?" and depth == 0:
                break
            if character == ":" and depth == 0:
                colon = position
                break
        if colon is None:
            continue
        end = atom_end(text, colon + 1)
        if end is None or text[end:].strip() not in (";", ")", ");", ""):
            continue
        first, second = text[question + 1:colon].strip(), text[colon + 1:end].strip()
        if first != second:
            results.append(f"{text[:question + 1]} {second} : {first}{text[end:]}")
    return results


def op_const_flip(text, start):
    return substitute(text, start, r"(?<![\w\[])(\d*'[bdhBDH])([01])\b",
                      lambda m: m.group(1) + ("1" if m.group(2) == "0" else "0"))


def op_index_off(text, start):
    results = []
    for match in re.finditer(r"(?<=[\w\]])\[", text):
        close = close_of(text, match.start())
        inside = text[match.start() + 1:close] if close else ""
        if not inside or re.search(r"(?<![+-]):", inside):
            continue
        base = re.split(r"[+-]:", inside)[0].rstrip()
        if base.isdigit():
            new_base = str(int(base) - 1 if int(base) else 1)
        else:
            new_base = base + " + 1"
        results.append(text[:match.start() + 1] + new_base + text[match.start() + 1 + len(base):])
    return results


def drop_term(text, start, pattern, weaker):
    """Drop the operator and the operand after it, where no tighter operator follows that operand."""
    results = []
    for match in re.finditer(pattern, text[start:]):
        end = atom_end(text, start + match.end())
        if end is None:
            continue
        rest = text[end:].lstrip()
        if rest[:1] in ("", ";", ")", ",", "}", "?", ":") or rest.startswith(weaker):
            results.append(text[:start + match.start()].rstrip() + text[end:])
    return results


def op_drop_or_term(text, start):
    return (drop_term(text, start, r"\|\|", ("||",))
            + drop_term(text, start, r"(?<!\|)\|(?!\|)", ("|", "&&", "||")))


def op_drop_and_term(text, start):
    return (drop_term(text, start, r"&&", ("&&", "||"))
            + drop_term(text, start, r"(?<!&)&(?!&)", ("&", "^", "|", "&&", "||")))


def faults(text, start):
    return {name: [new for new in globals()["op_" + name](text, start) if new.strip() != text.strip()]
            for name in OPERATORS}


def fault_of(key, text, start, seed):
    """The first operator of the seeded order that applies to the line, and one of its faults."""
    generator = random.Random(f"{seed}:{key}")
    order = list(OPERATORS)
    generator.shuffle(order)
    options = faults(text, start)
    for name in order:
        if options[name]:
            return name, generator.choice(options[name])
    return None


# table

def read_table(path=None, left=False):
    """The table's rows, or with left=True the rows that have left it."""
    rows = []
    path = path or TABLE
    for line in path.read_text().splitlines() if path.is_file() else []:
        if left != line.startswith(LEFT_MARK) or line.startswith("id\t") or not line.strip():
            continue
        if line.startswith("#") and not left:
            continue
        fields = line.removeprefix(LEFT_MARK).split("\t")
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{path.name}: row has {len(fields)} fields, not {len(COLUMNS)}: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def is_drawn(row):
    """False for a hand-placed row, which counts in no unit's share."""
    return not row["id"].startswith("H")


def spacing_free(text):
    return re.sub(r"\s*([^\w\s'])\s*", r"\1", " ".join(text.split()))


def locate(row, root=ROOT):
    """The row's line number now, or None and why it is gone. A line that was only respaced is found."""
    path = root / row["file"]
    if not path.is_file():
        return None, f"{row['file']} is gone"
    lines = path.read_text().splitlines()
    number = int(row["line"])
    for same in (str.strip, spacing_free):
        old = same(row["old"])
        if 0 < number <= len(lines) and same(lines[number - 1]) == old:
            return number, ""
        matches = [index + 1 for index, line in enumerate(lines) if same(line) == old]
        if len(matches) == 1:
            return matches[0], ""
        if matches:
            return None, "old text found on lines " + ", ".join(map(str, matches))
    return None, "old text not found"


def leave(results):
    """Turn the rows named in results ({id: reason}) into '# left' comments, leaving every other line."""
    lines = TABLE.read_text().splitlines()
    for index, line in enumerate(lines):
        fields = line.split("\t")
        if not line.startswith("#") and len(fields) == len(COLUMNS) and fields[0] in results:
            lines[index] = LEFT_MARK + "\t".join(fields[:-1] + [results[fields[0]]])
    TABLE.write_text("\n".join(lines) + "\n")


def changed_lines(name, base):
    """Line numbers of a file that differ from revision base, as git's diff gives them."""
    diff = subprocess.run(["git", "diff", "--unified=0", base, "--", name], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(first, first + count))
    return numbers


def draw(unit, seed, rows, left, changed=None, count=None):
    """Rows that fill the unit's share; with count, that many more rows, drawn from the lines changed since
    the revision changed, half of them (rounded up) in control logic."""
    folders, share, control_share = SHARES[unit]
    if count is None:
        own = [row for row in rows if row["unit"] == unit and is_drawn(row)]
        wanted = {"control": control_share - sum(row["kind"] == "control" for row in own)}
        wanted["data"] = share - control_share - sum(row["kind"] == "data" for row in own)
    else:
        wanted = {"control": (count + 1) // 2, "data": count // 2}
    taken = {(row["file"], row["old"]) for row in rows + left}
    pools = {"control": [], "data": []}
    for path in sorted(path for folder in folders for path in (ROOT / folder).glob("*.v")):
        name = str(path.relative_to(ROOT))
        fresh = changed_lines(name, changed) if changed else None
        for number, text, start in candidates(path):
            if fresh is not None and number not in fresh:
                continue
            if (name, text) not in taken and any(faults(text, start).values()):
                pools[classify(text, start)].append((name, number, text, start))

    drawn = []
    for kind in ("control", "data"):
        if wanted[kind] <= 0:
            continue
        if len(pools[kind]) < wanted[kind]:
            raise SystemExit(f"{unit}: {len(pools[kind])} {kind} lines for {wanted[kind]} rows")
        for name, number, text, start in random.Random(f"{seed}:{unit}:{kind}").sample(pools[kind], wanted[kind]):
            operator, new = fault_of(f"{name}:{text}", text, start, seed)
            test = TESTS.get(name, TESTS.get(unit))
            if test is None:
                raise SystemExit(f"{unit}: no test for {name}")
            drawn.append({"unit": unit, "file": name, "line": str(number), "kind": kind, "operator": operator,
                          "old": text, "new": new.strip(), "test": test, "status": "pending"})
    return drawn


def main():
    parser = argparse.ArgumentParser(description="draw mutant lines for units and append them to the table")
    parser.add_argument("units", nargs="*", help=", ".join(SHARES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--dry-run", action="store_true", help="print the rows, leave the table alone")
    parser.add_argument("--pool", action="store_true", help="print the units' candidate lines and their faults")
    parser.add_argument("--changed", metavar="REV",
                        help="draw only from lines changed since revision REV, --rows rows per unit")
    parser.add_argument("--rows", type=int, default=2, help="rows per unit with --changed")
    arguments = parser.parse_args()
    for unit in arguments.units:
        if unit not in SHARES:
            parser.error(f"{unit} is not a unit")
    if arguments.rows < 1:
        parser.error("--rows must be at least 1")

    if arguments.pool:
        for unit in arguments.units:
            for path in sorted(path for folder in SHARES[unit][0] for path in (ROOT / folder).glob("*.v")):
                for number, text, start in candidates(path):
                    names = [name for name, new in faults(text, start).items() if new]
                    print(f"{path.relative_to(ROOT)}:{number}\t{classify(text, start)}\t{','.join(names) or '-'}\t{text}")
        return 0

    # rows whose old text is gone leave before the draw, so that their units draw replacements
    gone = {}
    for row in read_table():
        number, reason = locate(row)
        if number is None:
            gone[row["id"]] = "line is gone: " + reason
    for key, reason in gone.items():
        print(f"{key} leaves: {reason}")
    if gone and not arguments.dry_run:
        leave(gone)
    rows = [row for row in read_table() if row["id"] not in gone]
    left = read_table(left=True)

    new_rows = []
    count = arguments.rows if arguments.changed else None
    for unit in arguments.units:
        new_rows += draw(unit, arguments.seed, rows + new_rows, left, arguments.changed, count)
    numbers = [int(row["id"][1:]) for row in read_table() + left if re.fullmatch(r"M\d+", row["id"])]
    for offset, row in enumerate(new_rows, max(numbers, default=0) + 1):
        row["id"] = f"M{offset:02d}"
    lines = ["\t".join(row[column] for column in COLUMNS) for row in new_rows]
    print("\n".join(lines))
    if arguments.dry_run or not lines:
        return 0
    with open(TABLE, "a") as table:
        since = f" lines changed since {arguments.changed}, {count} rows each" if arguments.changed else ""
        table.write(f"# draw {' '.join(arguments.units)} seed {arguments.seed}{since}\n" + "\n".join(lines) + "\n")
    print(f"{len(lines)} rows added")
    return 0


if __name__ == "__main__":
    sys.exit(main())
