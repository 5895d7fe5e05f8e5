#!/usr/bin/env python3
"""Draw the lines of the mutation table and pick each one's fault.

Run from the repository root. The first draw writes the table and later
draws only append to it (--control, --datapath). --remove moves a row that
does not build or whose line is gone to the removed list and draws its
replacement of the same class, from the files that --files and --rtl-list
name.
"""

import argparse
import fnmatch
import hashlib
import os
import re
import subprocess
import sys
import tempfile

TABLE = "dv/mutants/mutants.tsv"
RTL_LIST = "rtl/mlg.f"
TEST_DIR = "dv/tests/unit"
SEED = "mlg-mutants"
COUNT_PER_CLASS = 15
HEADER = """\
# Mutation table. Every row is a deliberate one-line bug that the mutation run
# applies to a copy of one RTL file under build/mutants, never to rtl/ itself,
# and none of them is an option or switch of the design. The named unit test
# must fail on the copy. Rows were drawn by dv/mutants/draw.py and are only
# ever added to; a row is removed only if it does not build or its line is
# gone, and then it is listed below as removed. The result column is filled
# in by a run, and a waived survivor gives its reason in the last column.
"""
REMOVED = "# removed\t"
COLUMNS = ["id", "draw", "file", "line", "class", "operator", "test", "old", "new", "result", "waiver"]

# A line's fault is chosen by its position in the shuffle, indexing this list
OPERATORS = [
    "invert_condition", "swap_logic", "compare", "off_by_one", "stuck_at", "swap_mux", "drop_term", "plus_minus"
]

# Words of an assigned name that mark control state
CONTROL_WORDS = set(
    "valid vld ready rdy req ack grant gnt busy done start stall full empty count cnt ptr head tail state fsm "
    "phase pending pend take taken fire en enable last first idle active hold lock locked timer timeout credit "
    "credits tokens err error clear clr rise fall trigger ok wins claim any push pop we sel owner slot cycle kick "
    "go run stop mode drop abort wdg watchdog hit accept next restart missing pass step win level tick expire "
    "overrun stale retry rr wrap end reading writing".split()
)
CONTROL_SUFFIXES = ("valid", "ready", "last", "en")

DECLARATION = re.compile(
    r"^(wire|reg|integer|genvar|localparam|parameter|input|output|inout|module|endmodule|function|endfunction|"
    r"task|endtask|generate|endgenerate|always|initial|for|while|repeat|case|casez|casex|endcase|begin|end\b|"
    r"else\s*begin|else$|`)"
)
CASE_LABEL = re.compile(r"^(default|[A-Z][A-Z0-9_]*|\d+'?[bdh]?[0-9a-fA-F_]*)\s*:(?!:)\s*")
ASSIGN = re.compile(r"^(assign\s+)?(.+?)\s*(<=|=)\s*(.+);$")
IF_LINE = re.compile(r"^((?:end\s+)?(?:else\s+)?if\s*)\(")
LITERAL = r"\d*'[sS]?[bBoOdDhH]\s*[0-9a-fA-F_xXzZ?]+"
TOKEN = re.compile(
    r"\s+|" + LITERAL + r"|\d[\d_]*|[A-Za-z_$][A-Za-z0-9_$]*"
    r"|<<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\+:|-:|\*\*|."
)
COMPARE = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">"}
BITWISE = ["||", "&&", "|", "^", "&"]
OPENING = ("(", "[", "{")
CLOSING = (")", "]", "}")


# Tokens

def tokenize(text):
    return TOKEN.findall(text)


def is_binary(tokens, i):
    """True when the operator at i follows an operand."""
    before = next((t for t in reversed(tokens[:i]) if not t.isspace()), "(")
    return bool(re.match(r"[A-Za-z0-9_$']", before[-1])) or before in CLOSING


def protected(tokens):
    """Mark the tokens inside brackets and replication counts."""
    marks = []
    depth = 0
    for t in tokens:
        depth += t == "["
        marks.append(depth != 0)
        depth -= t == "]"
    for i in (i for i, t in enumerate(tokens) if t == "{"):
        level = 0
        for j in range(i + 1, len(tokens)):
            u = tokens[j]
            if u in ("(", "["):
                level += 1
            elif u in (")", "]"):
                level -= 1
            elif level == 0 and u in (",", "}"):
                break
            elif level == 0 and u == "{":
                marks[i + 1:j] = [True] * (j - i - 1)
                break
    return marks


def group_bounds(tokens, i):
    """Start and end (exclusive) of the group that holds token i."""
    def edge(indices, deeper, shallower):
        level = 0
        for j in indices:
            if tokens[j] in deeper:
                level += 1
            elif tokens[j] in shallower or (tokens[j] == "," and level == 0):
                if level == 0:
                    return j
                level -= 1
        return None

    start = edge(range(i - 1, -1, -1), CLOSING, OPENING)
    end = edge(range(i + 1, len(tokens)), OPENING, CLOSING)
    return (0 if start is None else start + 1), (len(tokens) if end is None else end)


def replace_first(expr, change):
    """Replace the first token outside brackets that change() has a substitute for."""
    tokens = tokenize(expr)
    for i, mark in enumerate(protected(tokens)):
        new = None if mark else change(tokens, i)
        if new is not None:
            return "".join(tokens[:i] + [new] + tokens[i + 1:])
    return None


# Operators

def literal_step(tok):
    """The literal one up, or one down where one up overflows."""
    m = re.match(r"^(\d*)'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)$", tok)
    if m:
        width, sign, base, digits = m.groups()
        radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
        value = int(digits.replace("_", ""), radix)
        value += 1 if value + 1 < 1 << int(width or 32) else -1
        digits = {2: "{:b}", 8: "{:o}", 10: "{:d}", 16: "{:x}"}[radix].format(value)
        return "{}'{}{}{}".format(width, sign, base, digits)
    if re.match(r"^\d[\d_]*$", tok):
        return str(int(tok.replace("_", "")) + 1)
    return None


def off_by_one(tokens, i):
    t = tokens[i]
    following = next((u for u in tokens[i + 1:] if not u.isspace()), "")
    if literal_step(t) is None and re.match(r"^[A-Z][A-Z0-9_]+$", t) and following not in ("[", "("):
        return "(" + t + " + 1)"
    return literal_step(t)


def invert(kind, expr):
    s = expr.strip()
    if kind != "if":
        return None
    if re.match(r"^![A-Za-z_][A-Za-z0-9_]*$", s):
        return s[1:]
    if re.match(r"^[A-Za-z_][A-Za-z0-9_]*(\[[^\]]*\])?$", s):
        return "!" + s
    return "!(" + s + ")"


def stuck(kind, expr, value):
    constant = not re.search(r"\b[a-z_][A-Za-z0-9_$]*", re.sub(LITERAL, "", expr))
    return value if kind == "assign" and not constant else None


def swap_mux(expr):
    tokens = tokenize(expr)
    marks = protected(tokens)
    for i in (i for i, t in enumerate(tokens) if t == "?" and not marks[i]):
        start, end = group_bounds(tokens, i)
        level = nested = 0
        for colon in range(i + 1, end):
            u = tokens[colon]
            level += (u in OPENING) - (u in CLOSING)
            if level == 0 and u == "?":
                nested += 1
            elif level == 0 and u == ":":
                if nested == 0:
                    break
                nested -= 1
        else:
            return None
        wrap = lambda text: "(" + text.strip() + ")" if "?" in text else text.strip()
        lead = " " if start > 0 and tokens[start - 1] == "," else ""
        condition = "".join(tokens[start:i]).strip()
        first, second = "".join(tokens[i + 1:colon]), "".join(tokens[colon + 1:end])
        swapped = "{}{} ? {} : {}".format(lead, condition, wrap(second), wrap(first))
        return "".join(tokens[:start]) + swapped + "".join(tokens[end:])
    return None


def drop_term(expr):
    """Drop the last operand of the weakest binary operator at the top level."""
    tokens = tokenize(expr.strip())
    sig = [i for i, t in enumerate(tokens) if not t.isspace()]
    # Look through one pair of parentheses around the whole expression
    if sig and tokens[sig[0]] == "(" and tokens[sig[-1]] == ")":
        if group_bounds(tokens, sig[0] + 1) == (sig[0] + 1, sig[-1]):
            inner = drop_term("".join(tokens[sig[0] + 1:sig[-1]]))
            return None if inner is None else "(" + inner + ")"
    level = 0
    found = {}
    for i, t in enumerate(tokens):
        level += (t in OPENING) - (t in CLOSING)
        if level == 0 and t == "?":
            return None
        if level == 0 and t in BITWISE and is_binary(tokens, i):
            found[t] = i
    op = next((op for op in BITWISE if op in found), None)
    return None if op is None else "".join(tokens[:found[op]]).rstrip()


def apply_operator(name, kind, expr):
    swap = lambda table: lambda tokens, i: table.get(tokens[i]) if is_binary(tokens, i) else None
    if name == "invert_condition":
        return invert(kind, expr)
    if name == "swap_logic":
        return replace_first(expr, lambda tokens, i: {"&&": "||", "||": "&&"}.get(tokens[i]))
    if name == "compare":
        return replace_first(expr, swap(COMPARE))
    if name == "off_by_one":
        return replace_first(expr, off_by_one)
    if name in ("stuck_at", "stuck_at_0", "stuck_at_1"):
        return stuck(kind, expr, "~0" if name == "stuck_at_1" else "0")
    if name == "swap_mux":
        return swap_mux(expr)
    if name == "drop_term":
        return drop_term(expr)
    if name == "plus_minus":
        return replace_first(expr, swap({"+": "-", "-": "+"}))
    raise ValueError(name)


# Lines

def split_comment(text):
    at = text.find("//")
    return (text, "") if at < 0 else (text[:at].rstrip(), text[at:])


def parse_line(text):
    """Return (kind, lhs, prefix, expr, suffix) for a line that can take a fault."""
    code = split_comment(text.strip())[0]
    m = CASE_LABEL.match(code)
    label = m.group(0) if m else ""
    code = code[len(label):]
    if not code or DECLARATION.match(code):
        return None
    m = IF_LINE.match(code)
    if m:
        tokens = tokenize(code[m.end() - 1:])
        level = 0
        for i, t in enumerate(tokens):
            level += (t == "(") - (t == ")")
            if t == ")" and level == 0:
                tail = "".join(tokens[i:])
                if not re.match(r"^\)\s*(begin(\s*:\s*\w+)?)?$", tail):
                    return None
                return ("if", None, label + m.group(1) + "(", "".join(tokens[1:i]), tail)
        return None
    m = ASSIGN.match(code)
    if not m:
        return None
    keyword, lhs, op, rhs = m.groups()
    if not re.match(r"^(\{[^=]*\}|[A-Za-z_][A-Za-z0-9_]*(\s*\[[^=]*\])*)$", lhs):
        return None
    if keyword is None and op == "=" and re.match(r"^(wire|reg)\b", lhs):
        return None
    return ("assign", lhs, label + (keyword or "") + lhs + " " + op + " ", rhs, ";")


def classify(parsed):
    kind, lhs, prefix, expr, suffix = parsed
    if kind == "if":
        return "control"
    words = set()
    for name in re.findall(r"[A-Za-z_][A-Za-z0-9_]*", re.sub(r"\[[^\]]*\]", "", lhs)):
        words.update(name.lower().split("_"))
    if words & CONTROL_WORDS or any(w.endswith(CONTROL_SUFFIXES) for w in words):
        return "control"
    # Counters and conditions
    if re.search(r"[-+]\s*(1|1'b1|1'd1)\b", expr):
        return "control"
    tokens = tokenize(expr)
    marks = protected(tokens)
    if any(not marks[i] and (t in ("&&", "||") or t in COMPARE and is_binary(tokens, i)) for i, t in enumerate(tokens)):
        return "control"
    return "datapath"


def active_lines(lines):
    """Numbers of the lines that the tests compile, as they define no macro."""
    stack = []
    for number, text in enumerate(lines, 1):
        directive = re.match(r"^`(ifdef|ifndef|elsif|else|endif)\b", text.strip())
        if not directive:
            if all(stack):
                yield number
        elif directive.group(1) in ("ifdef", "ifndef"):
            stack.append(directive.group(1) == "ifndef")
        elif directive.group(1) == "elsif":
            stack[-1] = False
        elif directive.group(1) == "else":
            stack[-1] = not stack[-1]
        else:
            stack.pop()


def read_list(path):
    """Source files of a list, with the lists it names after -f read in place."""
    with open(path) as handle:
        entries = [line.split("//")[0].strip() for line in handle]
    files = []
    for e in entries:
        if e.startswith("-f "):
            files += read_list(e[3:].strip())
        elif e and e[0] not in "+-":
            files.append(e)
    return files


def unit_tests():
    """Map each RTL file to its own test, the smallest test list that holds it."""
    tests = {}
    for name in sorted(os.listdir(TEST_DIR)):
        if name.startswith("tb_") and name.endswith(".f") and os.path.exists(os.path.join(TEST_DIR, name[:-2] + ".sv")):
            tests[name[:-2]] = [f for f in read_list(os.path.join(TEST_DIR, name)) if f.startswith("rtl/")]
    owner = {}
    for test, files in sorted(tests.items(), key=lambda item: (len(item[1]), item[0])):
        for f in files:
            owner.setdefault(f, test)
    return owner


def candidates(owner, patterns=("*",), rtl_list=RTL_LIST):
    rows = []
    for path in read_list(rtl_list):
        if path not in owner or not any(fnmatch.fnmatch(path, p) for p in patterns):
            continue
        with open(path) as handle:
            lines = handle.read().split("\n")
        depth = 0
        reset_depth = None
        for number in active_lines(lines):
            text = lines[number - 1]
            code = split_comment(text)[0]
            depth -= len(re.findall(r"\bend\b", code))
            if reset_depth is not None and depth < reset_depth:
                reset_depth = None
            in_reset = reset_depth is not None
            depth += len(re.findall(r"\bbegin\b", code))
            if re.match(r"^\s*if\s*\(\s*[!~]\s*rst_n\s*\)\s*begin\b", code):
                reset_depth = depth
            parsed = parse_line(text)
            # A datapath register may go without reset, so its reset value is no fault
            if parsed is None or in_reset and classify(parsed) == "datapath":
                continue
            operators = [name for name in OPERATORS if apply_operator(name, parsed[0], parsed[3]) is not None]
            if operators:
                rows.append((path, number, text.strip(), parsed, classify(parsed), operators))
    return rows


# Draws

def shuffle(items, seed):
    """Shuffle with shuf, fed by a byte stream fixed by the seed."""
    if not items:
        return []
    with tempfile.NamedTemporaryFile() as source:
        source.write(hashlib.shake_256(seed.encode()).digest(1 << 20))
        source.flush()
        out = subprocess.run(["shuf", "--random-source=" + source.name], input="\n".join(items) + "\n",
                             capture_output=True, text=True, check=True)
    return out.stdout.split("\n")[:-1]


def draw(seed, draw_number, wanted, taken, patterns=("*",), rtl_list=RTL_LIST):
    owner = unit_tests()
    pool = {"{}:{}".format(c[0], c[1]): c for c in candidates(owner, patterns, rtl_list)}
    rows = []
    for position, key in enumerate(shuffle(sorted(pool), "{}-{}".format(seed, draw_number))):
        path, number, text, parsed, cls, operators = pool[key]
        code = split_comment(text)[0]
        if wanted.get(cls, 0) == 0 or (path, code) in taken:
            continue
        wanted[cls] -= 1
        name = operators[position % len(operators)]
        if name == "stuck_at":
            # Stuck at 0 or at all ones, alternately
            name = "stuck_at_1" if position // len(operators) % 2 else "stuck_at_0"
        kind, lhs, prefix, expr, suffix = parsed
        new = prefix + apply_operator(name, kind, expr).strip() + suffix
        rows.append(dict(draw=draw_number, file=path, line=number, test=owner[path], result="-", waiver="",
                         old=code, new=new, operator=name, **{"class": cls}))
    if any(wanted.values()):
        sys.exit("not enough lines to draw from: {}".format(wanted))
    return rows


def read_table(path):
    rows, removed = [], []
    with open(path) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if line.startswith(REMOVED):
                removed.append(dict(zip(COLUMNS, fields[1:])))
            elif line.strip() and not line.startswith("#") and fields[0] != "id":
                rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows, removed


def write_table(path, rows, removed):
    with open(path, "w") as handle:
        handle.write(HEADER)
        handle.writelines(REMOVED + "\t".join(str(row[c]) for c in COLUMNS) + "\n" for row in removed)
        handle.write("\t".join(COLUMNS) + "\n")
        handle.writelines("\t".join(str(row[c]) for c in COLUMNS) + "\n" for row in rows)


def add_rows(path, wanted, seed, patterns=("*",), rtl_list=RTL_LIST):
    """Append a new draw for lines that no row, kept or removed, holds."""
    rows, removed = read_table(path)
    every = rows + removed
    taken = {(r["file"], r["old"]) for r in every}
    added = draw(seed, max(int(r["draw"]) for r in every) + 1, wanted, taken, patterns, rtl_list)
    first = max(int(r["id"][1:]) for r in every) + 1
    for number, row in enumerate(added, first):
        row["id"] = "M{:02d}".format(number)
        print("added {} {}:{} {}".format(row["id"], row["file"], row["line"], row["operator"]))
    write_table(path, rows + added, removed)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--control", type=int, default=0, help="control rows to append")
    parser.add_argument("--datapath", type=int, default=0, help="datapath rows to append")
    parser.add_argument("--files", nargs="+", default=["*"], help="draw only from RTL files that match these patterns")
    parser.add_argument("--rtl-list", default=RTL_LIST, help="file list of the design to draw from")
    parser.add_argument("--remove", metavar="ID", help="remove a row and draw its replacement")
    parser.add_argument("--reason", choices=["no build", "line gone"], help="why the row is removed")
    parser.add_argument("--seed", default=SEED, help="seed of the shuffle")
    parser.add_argument("--list", action="store_true", help="print the lines that can take a fault")
    args = parser.parse_args()

    if args.list:
        for path, number, text, parsed, cls, operators in candidates(unit_tests(), args.files, args.rtl_list):
            print("{}:{}\t{}\t{}\t{}".format(path, number, cls, ",".join(operators), text))
    elif args.control or args.datapath:
        add_rows(args.table, {"control": args.control, "datapath": args.datapath}, args.seed, args.files,
                 args.rtl_list)
    elif args.remove:
        rows, removed = read_table(args.table)
        gone = [r for r in rows if r["id"] == args.remove]
        if not gone or not args.reason:
            sys.exit("--remove needs a row of the table and --reason")
        gone[0]["result"] = args.reason
        write_table(args.table, [r for r in rows if r is not gone[0]], removed + gone)
        add_rows(args.table, {gone[0]["class"]: 1}, args.seed, args.files, args.rtl_list)
    elif os.path.exists(args.table):
        sys.exit("{} exists; later draws only add rows (--control, --datapath)".format(args.table))
    else:
        rows = draw(args.seed, 1, {"control": COUNT_PER_CLASS, "datapath": COUNT_PER_CLASS}, set())
        for number, row in enumerate(rows, 1):
            row["id"] = "M{:02d}".format(number)
        write_table(args.table, rows, [])


if __name__ == "__main__":
    main()
