#!/usr/bin/env python3
"""Draw RTL lines for one-line mutants and append them to the mutant table.

Usage:
    python3 dv/mutants/draw.py --seed 1                  # 30 over the units present
    python3 dv/mutants/draw.py --units csr --count 4 --test csr=csr_regs
    python3 dv/mutants/draw.py --seed 1 --dry-run        # print, write nothing
    python3 dv/mutants/draw.py --update-lines            # after the RTL has changed

A candidate is a code line of a unit's *.sv files with at least one operator
from FAULTS outside brackets, strings and comments. These are skipped:
  - assertion statements with their else action, and property, sequence and
    covergroup blocks
  - lines calling a checking system task ($error, $display, $isunknown, ...)
  - translate_off and `ifndef SYNTHESIS regions, and preprocessor lines
  - parameter and localparam statements, and if conditions that name only
    parameters (capitals), because a fault there changes the configuration
    rather than the logic
  - for-loop headers, reset branches (if (!rst_n)), which every test kills,
    and lines holding a tab
  - lines whose `<=` cannot be told apart from an assignment

A `<=` is a comparison inside parentheses or braces, after `?`, or after a
blocking or continuous `=`. It is a nonblocking assignment when only an
lvalue stands between it and the start of its statement. Anything else makes
the line ambiguous.

A line is control when it holds a condition (inside the parentheses of if,
case or while, or a `?` select), when it sets a name to 1'b0 or 1'b1, or
when the name it assigns ends, after dropping register suffixes such as _q
and _d, in one of CONTROL_WORDS. Every other line is data.

The default total is spread over the units present, the first units in the
list taking one more when it does not divide. Each unit's share is split
into control and data halves, and when a share is odd the extra line
alternates between control and data from unit to unit. A unit short of
lines of one class passes the rest of that class to the units after it, and
what the last units cannot give comes from the first ones. Lines are drawn
with shuf, whose random source is a byte stream hashed from the seed, the
unit and the class. The fault on each line is the first operator of FAULTS
found on it, at its leftmost place.

Rows are only appended. A line whose file and text are already in the table
is not drawn again, and new rows take the next free ids.

With --update-lines nothing new is drawn except replacements. Each row's
line number moves to the occurrence of its old text nearest the recorded
line, the one that run_mutants.py mutates. A row whose old text is no longer
in its file gets status gone, and one line of the same unit and class is
drawn for it with the same seed rules, taking the row's test and the status
active. Run it on the commit the mutants will run on and commit the table
before the run.
"""
import argparse
import csv
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

UNITS = ["ingress", "route", "ibuf", "sched", "xbar", "obuf", "egress", "csr"]
DEFAULT_TOTAL = 30
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status", "reason"]

# FAULT OPERATORS
# In order of preference: (name, token to find, replacement or None to remove).
# plus_one and minus_one apply only before a literal one, and le only to a comparison.
FAULTS = [
    ("eq", "==", "!="),
    ("ne", "!=", "=="),
    ("land", "&&", "||"),
    ("lor", "||", "&&"),
    ("lt", "<", "<="),
    ("le", "<=", "<"),
    ("gt", ">", ">="),
    ("ge", ">=", ">"),
    ("plus_one", "+", "-"),
    ("minus_one", "-", "+"),
    ("one", "1'b1", "1'b0"),
    ("zero", "1'b0", "1'b1"),
    ("not", "!", None),
    ("invert", "~", None),
    ("or", "|", "&"),
    ("and", "&", "|"),
    ("xor", "^", "|"),
]

CONTROL_WORDS = {
    "state", "valid", "vld", "ready", "rdy", "enable", "en", "count", "cnt", "pointer",
    "ptr", "head", "tail", "grant", "gnt", "request", "req", "credit", "credits", "full",
    "empty", "push", "pop", "stall", "busy", "idle", "done", "ack", "flush", "sel",
    "select", "rst", "reset", "active", "hold", "held", "phase", "first", "last", "start",
    "started", "blocked", "matched", "accept", "accepted", "irq", "left",
}
REGISTER_SUFFIXES = {"q", "d", "n", "r", "reg", "next", "nxt", "w", "o", "i"}

CHECK_TASK = re.compile(
    r"\$(display|write|error|fatal|warning|info|isunknown|past|rose|fell|stable|changed|"
    r"onehot|onehot0|countones|finish|stop|monitor|strobe|sampled)\b")
ASSERTION = re.compile(r"\b(assert|assume|cover|restrict|expect)\b")
BLOCK_OPEN = {"property": "endproperty", "sequence": "endsequence", "covergroup": "endgroup",
              "checker": "endchecker", "clocking": "endclocking"}
SKIPPED_LINE = re.compile(r"^\s*(for|import|typedef)\b")
SKIPPED_STATEMENT = re.compile(r"^(parameter|localparam)\b")
RESET_BRANCH = re.compile(r"^\s*(end\s+else\s+)?if\s*\(\s*!\s*\w*rst\w*\s*\)")
TRANSLATE_OFF = re.compile(r"//\s*(synopsys|pragma|synthesis)\s+translate_off")
TRANSLATE_ON = re.compile(r"//\s*(synopsys|pragma|synthesis)\s+translate_on")

# TOKENIZER
OPERATORS = sorted([
    "<<<=", ">>>=", "<<=", ">>=", "===", "!==", "==?", "!=?", "<<<", ">>>", "|->", "|=>",
    "<->", "->>", "==", "!=", "<=", ">=", "&&", "||", "<<", ">>", "->", "**", "++", "--",
    "+=", "-=", "*=", "/=", "%=", "&=", "|=", "^=", "~&", "~|", "~^", "^~", "::", "+:",
    "-:", "##", ".*",
], key=len, reverse=True)
TOKEN = re.compile(
    r"(?P<space>\s+)"
    r"|(?P<comment>//.*)"
    r"|(?P<block>/\*)"
    r"|(?P<string>\"(?:\\.|[^\"\\])*\")"
    r"|(?P<number>(?:\d[\d_]*)?\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ?_]+"
    r"|'[01xXzZ]\b|\d[\d_]*(?:\.\d+)?)"
    r"|(?P<cast>')"
    r"|(?P<name>[A-Za-z_][\w$]*|\$[\w$]+|\\\S+)"
    r"|(?P<directive>`\w+)"
    r"|(?P<op>" + "|".join(re.escape(op) for op in OPERATORS) + r"|[^\s\w])"
)
OPEN = {"(": ")", "[": "]", "{": "}"}
CLOSE = {")", "]", "}"}
BOUNDARY_KEYWORDS = {"begin", "end", "else", "default", "endcase", "always", "always_ff",
                     "always_comb", "always_latch", "initial", "final", "fork", "join"}
ONE = re.compile(r"^(?:\d*\s*'[sS]?[bBoOdDhH]\s*0*1|1)$")


class Token:
    __slots__ = ("kind", "text", "start", "end", "depth", "bracket", "condition")

    def __init__(self, kind, text, start, end):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = end
        self.depth = 0
        self.bracket = False
        self.condition = False


def tokenize(line, in_block):
    """Tokens of one line, and whether a block comment is still open at its end."""
    tokens = []
    position = 0
    while position < len(line):
        if in_block:
            close = line.find("*/", position)
            if close < 0:
                return tokens, True
            position = close + 2
            in_block = False
            continue
        match = TOKEN.match(line, position)
        if not match:
            tokens.append(Token("op", line[position], position, position + 1))
            position += 1
            continue
        kind = match.lastgroup
        if kind == "block":
            in_block = True
            position = match.end()
            continue
        if kind not in ("space", "comment"):
            tokens.append(Token(kind, match.group(), match.start(), match.end()))
        position = match.end()
    return tokens, in_block


class Line:
    def __init__(self, number, text, tokens, previous_last):
        self.number = number
        self.text = text
        self.tokens = tokens
        self.previous_last = previous_last  # last token of the code line above


def scan_file(path):
    """Tokenize a file, marking nesting depth and skipped regions."""
    with open(path, errors="replace") as handle:
        texts = handle.read().splitlines()
    lines = []
    in_block = False
    stack = []                  # open brackets: (closer, is_condition, is_bracket)
    skip_statement = False      # inside an assertion or parameter statement
    statement_depth = 0
    skip_until = None           # keyword ending a skipped block
    translate_off = False
    ifdef_stack = []            # True for each open `ifndef SYNTHESIS branch
    previous_last = ";"
    for number, text in enumerate(texts, 1):
        tokens, in_block_next = tokenize(text, in_block)
        skipped = False

        # SIMULATION-ONLY REGIONS
        if TRANSLATE_OFF.search(text):
            translate_off = True
        if TRANSLATE_ON.search(text):
            translate_off = False
            skipped = True
        words = [token.text for token in tokens]
        if words[:1] in (["`ifndef"], ["`ifdef"]):
            guard = len(words) > 1 and words[1] == "SYNTHESIS"
            ifdef_stack.append([guard, guard and words[0] == "`ifndef"])
        elif words[:1] in (["`else"], ["`elsif"]) and ifdef_stack:
            guard, skipping = ifdef_stack[-1]
            ifdef_stack[-1][1] = guard and not skipping
        elif words[:1] == ["`endif"] and ifdef_stack:
            ifdef_stack.pop()
        if translate_off or any(entry[1] for entry in ifdef_stack) or (
                words and words[0].startswith("`")):
            skipped = True

        # VERIFICATION BLOCKS
        code = " ".join(words)
        if skip_until is None and words[:1] and words[0] in BLOCK_OPEN:
            skip_until = BLOCK_OPEN[words[0]]
        if skip_until is not None:
            skipped = True
            if skip_until in words:
                skip_until = None
        if skip_statement:
            skipped = True
        elif ASSERTION.search(code) or SKIPPED_STATEMENT.match(code):
            skipped = True
            skip_statement = True
            statement_depth = len(stack)
        if CHECK_TASK.search(code):
            skipped = True

        # NESTING
        previous_text = None
        for token in tokens:
            if token.text in CLOSE:
                if stack:
                    stack.pop()
                token.depth = len(stack)
                token.bracket = any(entry[2] for entry in stack)
                token.condition = any(entry[1] for entry in stack)
            else:
                token.depth = len(stack)
                token.bracket = any(entry[2] for entry in stack)
                token.condition = any(entry[1] for entry in stack)
                if token.text in OPEN:
                    condition = previous_text in ("if", "case", "casez", "casex", "while")
                    stack.append((OPEN[token.text], condition, token.text == "["))
            if skip_statement and (
                    (token.text in (";", ",") and len(stack) == statement_depth)
                    or len(stack) < statement_depth):
                skip_statement = False
            previous_text = token.text

        if not skipped and tokens and "\t" not in text.strip():
            lines.append(Line(number, text, tokens, previous_last))
        if tokens:
            previous_last = tokens[-1].text
        in_block = in_block_next
    return lines


# OPERATOR ROLES
def operand_end(token):
    return token.kind in ("name", "number") or token.text in (")", "]", "}")


def assignment_lvalue(tokens, index, previous_last):
    """True when tokens[index] (a depth-0 `<=`) follows only an lvalue."""
    position = index - 1
    seen = False
    while position >= 0:
        token = tokens[position]
        if token.text in ("]", "}"):
            opener = "[" if token.text == "]" else "{"
            level = 0
            while position >= 0:
                if tokens[position].text == token.text:
                    level += 1
                elif tokens[position].text == opener:
                    level -= 1
                    if level == 0:
                        break
                position -= 1
            seen = True
            position -= 1
            continue
        if token.kind == "name" and token.text not in BOUNDARY_KEYWORDS:
            seen = True
            position -= 1
            continue
        if token.text in (".", "::") and seen:
            position -= 1
            continue
        break
    if not seen:
        return False
    if position < 0:
        return previous_last in (";", ")", ":") or previous_last in BOUNDARY_KEYWORDS
    before = tokens[position]
    return before.text in (";", ")", ":") or before.text in BOUNDARY_KEYWORDS


def classify_less_equal(line):
    """Map each `<=` token index to 'assign' or 'compare'; None if the line is ambiguous."""
    roles = {}
    tokens = line.tokens
    for index, token in enumerate(tokens):
        if token.text != "<=":
            continue
        if token.depth > 0:
            roles[index] = "compare"
            continue
        statement_start = 0
        for back in range(index - 1, -1, -1):
            if tokens[back].text == ";" and tokens[back].depth == 0:
                statement_start = back + 1
                break
        before = tokens[statement_start:index]
        if any(other.depth == 0 and other.text in ("?", "=") for other in before):
            roles[index] = "compare"
        elif assignment_lvalue(tokens, index, line.previous_last) and not any(
                roles.get(statement_start + offset) == "assign"
                for offset in range(len(before))):
            roles[index] = "assign"
        else:
            return None
    return roles


def find_fault(line):
    """First operator of FAULTS on the line: (name, start, end, replacement) or None."""
    roles = classify_less_equal(line)
    if roles is None:
        return None
    tokens = line.tokens
    for name, find, replace in FAULTS:
        for index, token in enumerate(tokens):
            if token.bracket or token.text == "[" or token.kind == "string":
                continue
            previous = tokens[index - 1] if index > 0 else None
            following = tokens[index + 1] if index + 1 < len(tokens) else None
            if name in ("one", "zero"):
                if token.kind == "number" and token.text.lower() == find:
                    return name, token.start, token.end, replace
                continue
            if token.kind != "op" or token.text != find:
                continue
            if name == "le" and roles.get(index) != "compare":
                continue
            if name in ("plus_one", "minus_one"):
                if not (previous and operand_end(previous) and following
                        and following.kind == "number" and ONE.match(following.text)):
                    continue
            if name in ("not", "invert") and previous is not None and operand_end(previous):
                continue
            if replace is None:
                end = token.end
                while end < len(line.text) and line.text[end] == " " and name == "invert":
                    end += 1
                return name, token.start, end, ""
            return name, token.start, token.end, replace
    return None


# CLASSIFICATION
def name_is_control(name):
    parts = [part for part in name.lower().split("_") if part]
    while parts and parts[-1] in REGISTER_SUFFIXES:
        parts.pop()
    return bool(parts) and parts[-1] in CONTROL_WORDS


def target_name(tokens):
    """Name assigned by the line: the last field of the lvalue, or the port of `.port(...)`."""
    for index, token in enumerate(tokens):
        if token.depth == 0 and token.text in ("=", "<="):
            names = [other.text for other in tokens[:index]
                     if other.kind == "name" and not other.bracket
                     and other.text not in BOUNDARY_KEYWORDS and other.text != "assign"]
            return names[-1] if names else None
    if len(tokens) > 1 and tokens[0].text == "." and tokens[1].kind == "name":
        return tokens[1].text
    return None


def sets_flag(tokens):
    """True for `name <= 1'b0;` and the like."""
    for index, token in enumerate(tokens):
        if token.depth == 0 and token.text in ("=", "<="):
            rest = [other.text.lower() for other in tokens[index + 1:]]
            return rest in (["1'b0", ";"], ["1'b1", ";"])
    return False


def classify(line):
    tokens = line.tokens
    if any(token.condition or token.text in ("?", "if", "case", "casez", "casex", "while")
           for token in tokens):
        return "control"
    target = target_name(tokens)
    if target and name_is_control(target):
        return "control"
    if sets_flag(tokens):
        return "control"
    return "data"


def constant_condition(line):
    """True for an if whose condition names only parameters (capitals) and their fields."""
    tokens = line.tokens
    start = next((index for index, token in enumerate(tokens) if token.text == "if"), None)
    if start is None or start + 1 >= len(tokens) or tokens[start + 1].text != "(":
        return False
    for index in range(start + 2, len(tokens)):
        token = tokens[index]
        if token.text == ")" and token.depth == tokens[start + 1].depth:
            return True
        if token.kind != "name" or token.bracket or token.text.startswith("$"):
            continue
        following = tokens[index + 1].text if index + 1 < len(tokens) else ""
        previous = tokens[index - 1].text
        if following in ("::", "'") or previous in (".", "::"):
            continue
        if not re.fullmatch(r"[A-Z][A-Z0-9_]*", token.text):
            return False
    return False


def candidates(root, unit, folder):
    found = {"control": [], "data": []}
    for path in sorted(glob.glob(os.path.join(root, folder, "*.sv"))):
        relative = os.path.relpath(path, root)
        for line in scan_file(path):
            if SKIPPED_LINE.match(line.text) or RESET_BRANCH.match(line.text):
                continue
            if constant_condition(line):
                continue
            fault = find_fault(line)
            if fault is None:
                continue
            _, start, end, replace = fault
            new = (line.text[:start] + replace + line.text[end:]).strip()
            old = line.text.strip()
            if new == old:
                continue
            kind = classify(line)
            found[kind].append(dict(unit=unit, file=relative, line=line.number, old=old,
                                    new=new, **{"class": kind}))
    return found


# DRAW
def random_source(path, seed, unit, kind, size):
    with open(path, "wb") as handle:
        counter = 0
        written = 0
        while written < size:
            block = hashlib.sha256(f"{seed}/{unit}/{kind}/{counter}".encode()).digest()
            handle.write(block)
            written += len(block)
            counter += 1


def shuffled(rows, seed, unit, kind, scratch):
    if not rows:
        return []
    keys = [f"{row['file']}:{row['line']}" for row in rows]
    source = os.path.join(scratch, f"{unit}-{kind}.bin")
    random_source(source, seed, unit, kind, max(65536, 64 * len(rows)))
    done = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(keys) + "\n",
                          capture_output=True, text=True, check=True)
    by_key = dict(zip(keys, rows))
    return [by_key[key] for key in done.stdout.split()]


def spread(total, units):
    base, extra = divmod(total, len(units))
    return {unit: base + (1 if index < extra else 0) for index, unit in enumerate(units)}


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, newline="") as handle:
        reader = csv.reader(handle, delimiter="\t", quoting=csv.QUOTE_NONE)
        header = next(reader, None)
        if header != COLUMNS:
            sys.exit(f"{path}: header must be: {' '.join(COLUMNS)}")
        return [dict(zip(COLUMNS, row)) for row in reader if row]


def write_table(path, rows):
    with open(path, "w", newline="") as handle:
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def update_lines(root, table, seed, dry_run):
    rows = read_table(table)
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = 1 + max([int(row["id"].lstrip("M")) for row in rows] or [0])
    added = []
    with tempfile.TemporaryDirectory() as scratch:
        for row in rows:
            if row["status"] == "gone":
                continue
            with open(os.path.join(root, row["file"]), errors="replace") as handle:
                texts = [text.strip() for text in handle.read().splitlines()]
            matches = [number for number, text in enumerate(texts, 1) if text == row["old"].strip()]
            recorded = int(row["line"])
            if matches:
                number = min(matches, key=lambda candidate: (abs(candidate - recorded), candidate))
                if number != recorded:
                    print(f"{row['id']}: {row['file']} line {recorded} to {number}", file=sys.stderr)
                    row["line"] = str(number)
                continue

            # LINE GONE
            row["status"], row["reason"] = "gone", "line gone"
            pool = candidates(root, row["unit"], os.path.dirname(row["file"]))[row["class"]]
            fresh = [other for other in shuffled(pool, seed, row["unit"], row["class"], scratch)
                     if (other["file"], other["old"]) not in taken]
            if not fresh:
                print(f"{row['id']}: line gone, no {row['class']} line of {row['unit']} left",
                      file=sys.stderr)
                continue
            pick = fresh[0]
            taken.add((pick["file"], pick["old"]))
            added.append(dict(id=f"M{next_id:03d}", unit=row["unit"], file=pick["file"],
                              line=str(pick["line"]), old=pick["old"], new=pick["new"],
                              test=row["test"], status="active", reason="",
                              **{"class": row["class"]}))
            print(f"{row['id']}: line gone, drew {added[-1]['id']} at {pick['file']}:"
                  f"{pick['line']}", file=sys.stderr)
            next_id += 1
    if dry_run:
        for row in rows + added:
            print("\t".join(row[column] for column in COLUMNS))
    else:
        write_table(table, rows + added)
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n\n")[0])
    parser.add_argument("--root", default=os.path.dirname(os.path.dirname(
        os.path.dirname(os.path.abspath(__file__)))))
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", nargs="+", default=UNITS, metavar="UNIT[=FOLDER]",
                        help="unit names; the folder defaults to rtl/UNIT")
    parser.add_argument("--count", type=int, help="lines per unit")
    parser.add_argument("--total", type=int, default=DEFAULT_TOTAL,
                        help="lines spread over the units present, when --count is not given")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=TEST",
                        help="test expected to catch the unit's mutants (else TBD)")
    parser.add_argument("--status", default="pending", choices=("pending", "active"))
    parser.add_argument("--dry-run", action="store_true")
    parser.add_argument("--update-lines", action="store_true",
                        help="move each row to the line of its old text, and replace rows "
                        "whose text is gone")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    table = os.path.join(root, args.table)
    if args.update_lines:
        return update_lines(root, table, args.seed, args.dry_run)
    tests = dict(item.split("=", 1) for item in args.test)
    existing = read_table(table)
    taken = {(row["file"], row["old"]) for row in existing}
    next_id = 1 + max([int(row["id"].lstrip("M")) for row in existing] or [0])

    # UNITS PRESENT
    present = []
    for item in args.units:
        unit, _, folder = item.partition("=")
        folder = folder or os.path.join("rtl", unit)
        if glob.glob(os.path.join(root, folder, "*.sv")):
            present.append((unit, folder))
        else:
            print(f"{unit}: no *.sv in {folder}, skipped", file=sys.stderr)
    if not present:
        sys.exit("no unit present")
    if args.count is not None:
        shares = {unit: args.count for unit, _ in present}
    else:
        shares = spread(args.total, [unit for unit, _ in present])

    # DRAW PER UNIT
    pools = {}
    picked = {}
    carry = {"control": 0, "data": 0}
    odd_to_control = True
    with tempfile.TemporaryDirectory() as scratch:
        for unit, folder in present:
            found = candidates(root, unit, folder)
            pools[unit] = {kind: [row for row in shuffled(rows, args.seed, unit, kind, scratch)
                                  if (row["file"], row["old"]) not in taken]
                           for kind, rows in found.items()}
            want = {"control": shares[unit] // 2, "data": shares[unit] // 2}
            if shares[unit] % 2:
                want["control" if odd_to_control else "data"] += 1
                odd_to_control = not odd_to_control
            picked[unit] = []
            for kind in ("control", "data"):
                count = min(want[kind] + carry[kind], len(pools[unit][kind]))
                carry[kind] += want[kind] - count
                picked[unit] += pools[unit][kind][:count]
                del pools[unit][kind][:count]
            print(f"{unit}: {len(found['control'])} control and {len(found['data'])} data "
                  f"candidates", file=sys.stderr)

    # SHORTFALL
    # A class that the last units could not fill comes from the units before them, and
    # from the other class only when no unit has lines of its own class left.
    for kinds in (("control", "data"), ("data", "control")):
        for kind, source in ((kinds[0], kinds[0]), (kinds[0], kinds[1])):
            for unit, _ in present:
                count = min(carry[kind], len(pools[unit][source]))
                picked[unit] += pools[unit][source][:count]
                del pools[unit][source][:count]
                carry[kind] -= count
    for unit, _ in present:
        control = sum(row["class"] == "control" for row in picked[unit])
        print(f"{unit}: drew {control} control and {len(picked[unit]) - control} data",
              file=sys.stderr)
    if carry["control"] + carry["data"]:
        print(f"warning: {carry['control'] + carry['data']} lines short, the units have no "
              f"more candidates", file=sys.stderr)
    drawn = [row for unit, _ in present
             for row in sorted(picked[unit], key=lambda row: (row["file"], row["line"]))]

    # APPEND
    rows = []
    for row in drawn:
        rows.append(dict(id=f"M{next_id:03d}", unit=row["unit"], file=row["file"],
                         line=str(row["line"]), old=row["old"], new=row["new"],
                         test=tests.get(row["unit"], "TBD"), status=args.status, reason="",
                         **{"class": row["class"]}))
        next_id += 1
    if args.dry_run:
        handle = sys.stdout
    else:
        os.makedirs(os.path.dirname(table), exist_ok=True)
        new_file = not os.path.exists(table)
        handle = open(table, "a", newline="")
        if new_file:
            handle.write("\t".join(COLUMNS) + "\n")
    for row in rows:
        handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    if handle is not sys.stdout:
        handle.close()
        print(f"appended {len(rows)} rows to {os.path.relpath(table, root)}", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
