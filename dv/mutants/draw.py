#!/usr/bin/env python3
# ============================================================================
# draw.py : draw mutant lines and apply one mutant to a copy
# ============================================================================
"""Usage:
  draw.py draw  [--count N] [--seed S] [--table T]   print new rows (TSV)
  draw.py apply TABLE ID DIR                          mutate DIR/<file> in place
"""

import argparse
import glob
import hashlib
import os
import random
import re
import subprocess
import sys
import tempfile

# ----------------------------------------------------------------------------
# Units, operators and classes
# ----------------------------------------------------------------------------
LEAVES = {"jx_top.v", "jx_sp_ram.v", "jx_fifo.v", "jx_sync_bit.v", "jx_reset_sync.v"}
OPERATORS = ["compare", "logic", "arith", "invert", "constant", "stuck", "concat"]
CONTROL = re.compile(
    r"state|valid|ready|vld|cnt|count|ptr|pointer|_en\b|enable|req|gnt|grant|full|empty|busy|"
    r"hold|phase|start|fire|done|credit|token|gap|head|tail|free|stall|pop|push|avail|slot|"
    r"pending|ack|last|load|commit|decided|aged|\bwe\b|\bce\b|_we|_ce|sel\b", re.I)
UNIT_TEST = {
    "jx_copy_sel.v": "unit:copy_sel",
    "jx_copy_sel_seg.v": "unit:copy_sel",
    "jx_output.v": "unit:reseq",
    "jx_egress.v": "unit:egress",
    "jx_ctrl_apb.v": "top4:apb_reset",
    "jx_ctrl_regs.v": "top4:apb_reset",
    "jx_ctrl_evt.v": "top4:bcast_skew",
}
DEFAULT_TEST = "top4:random_mixed"
SKIP = re.compile(r"^(input|output|inout|reg|integer|genvar|localparam|parameter|module|endmodule|"
                  r"function|endfunction|task|endtask|end|begin|case|casez|endcase|default|for|"
                  r"generate|endgenerate|always|initial|`|\)|\.|assert|bind|//)")
KEYWORDS = {"begin", "end", "if", "else", "case", "assign", "wire", "reg", "signed"}
COLUMNS = ["id", "file", "line", "unit", "class", "old", "new", "test", "result"]
HEADER = """\
# ============================================================================
# mutants.tsv : deliberate one-line RTL faults for the mutant run
# ============================================================================
# Every row is a test bug put in on purpose, to show that its test catches it.
# None of them is a switch of the design: dv/mutants/run.sh applies each row
# to a copy of rtl/ under build/mutants/ and runs the row's test on it.
# Lines are drawn by dv/mutants/draw.py with shuf and a fixed random source.
# A row leaves the table only when it does not build or its line is gone,
# and later draws only add rows. Rows m37 to m42 are not drawn. They aim at
# the reserve pick, the aged heads and the order hold.
# Tests: unit:copy_sel, unit:reseq and unit:egress are the unit testbenches,
# top4:NAME is +test=NAME on the reduced 4-port top level, and top4e:NAME
# the same on its short-epoch build (TB_PORTS=4e).
# Results: not run, killed, survived, no build, timeout, line gone,
# equivalent (with its proof) or waived (with its reason).
"""


# ----------------------------------------------------------------------------
# Line parsing
# ----------------------------------------------------------------------------
def match_close(text, pos):
    """Index of the bracket closing the one at pos."""
    pairs = {"(": ")", "[": "]", "{": "}"}
    stack = []
    for k in range(pos, len(text)):
        if text[k] in pairs:
            stack.append(pairs[text[k]])
        elif stack and text[k] == stack[-1]:
            stack.pop()
            if not stack:
                return k
    return -1


def assign_op(text, start):
    """Position and length of the top-level assignment operator."""
    depth = 0
    for k in range(start, len(text)):
        c = text[k]
        if c in "([{":
            depth += 1
        elif c in ")]}":
            depth -= 1
        elif depth == 0 and c == "<" and text[k + 1:k + 2] == "=":
            return k, 2
        elif depth == 0 and c == "=" and text[k + 1:k + 2] != "=" and text[k - 1] not in "=!<>":
            return k, 1
    return -1, 0


def regions(code):
    """Spans that may be mutated, whether the line is a condition, and its target."""
    body = code.strip()
    lead = len(code) - len(code.lstrip())
    spans, cond, target = [], False, ""
    m = re.match(r"(end\s+)?(else\s+)?if\s*\(", body)
    if m:
        open_at = lead + m.end() - 1
        close_at = match_close(code, open_at)
        if close_at < 0:
            return [], False, ""
        spans.append((open_at + 1, close_at))
        cond = True
        rest = close_at + 1
    elif re.match(r"else\b", body) or SKIP.match(body):
        return [], False, ""
    else:
        rest = lead
        label = re.match(r"[\w'`]+(\s*,\s*[\w'`]+)*\s*:(?!:)", body)
        if label and "?" not in label.group(0):
            rest = lead + label.end()
            cond = True
    tail = code[rest:]
    if re.match(r"\s*(begin)?\s*$", tail):
        return spans, cond, target
    start = rest
    m = re.match(r"\s*(assign|wire(\s+signed)?(\s*\[[^\]]*\])?)\s+", tail)
    if m:
        start = rest + m.end()
    at, size = assign_op(code, start)
    if at < 0:
        return spans, cond, target
    target = code[start:at].strip()
    spans.append((at + size, len(code)))
    return spans, cond, target


def literal_step(match):
    width, base, digits = match.group(1), match.group(2).lower(), match.group(3).replace("_", "")
    if not width or any(c in digits.lower() for c in "xz?"):
        return None
    value = int(digits, {"b": 2, "d": 10, "h": 16, "o": 8}[base])
    value = value + 1 if value + 1 < (1 << int(width)) else value - 1
    text = format(value, {"b": "b", "d": "d", "h": "x", "o": "o"}[base])
    return "%s'%s%s" % (width, base, text)


def mutations(code):
    """Every (operator, new code) of a line, in a fixed order."""
    spans, cond, _ = regions(code)
    found = []

    def inside(k):
        return any(a <= k < b for a, b in spans)

    def add(op, at, end, new):
        if inside(at):
            found.append((op, code[:at] + new + code[end:]))

    flip = {"==": "!=", "!=": "==", "<=": ">", ">=": "<", "<": ">=", ">": "<="}
    for m in re.finditer(r"===|!==|==|!=|<<|>>|<=|>=|->|<|>", code):
        if m.group(0) in flip:
            add("compare", m.start(), m.end(), flip[m.group(0)])
    for m in re.finditer(r"&&|\|\||(?<=[\w)\]\s])\s[&|]\s", code):
        tok = m.group(0)
        new = {"&&": "||", "||": "&&"}.get(tok) or tok.replace("&", "#").replace("|", "&").replace("#", "|")
        add("logic", m.start(), m.end(), new)
    for m in re.finditer(r"(?<=[\w)\]]) ([+-]) (?=[\w(`{])", code):
        add("arith", m.start(1), m.end(1), "-" if m.group(1) == "+" else "+")
    if cond and spans and code.lstrip().startswith(("if", "else", "end")):
        a, b = spans[0]
        add("invert", a, b, "!(" + code[a:b] + ")")
    for m in re.finditer(r"[!~](?![=&|^])", code):
        add("invert", m.start(), m.end(), "")
    for m in re.finditer(r"(\d+)'([bdhoBDHO])([0-9a-fA-FxXzZ_?]+)", code):
        new = literal_step(m)
        if new:
            add("constant", m.start(), m.end(), new)
    for m in re.finditer(r"(?<=\[)(\d+)(?=\])", code):
        value = int(m.group(1))
        add("constant", m.start(), m.end(), str(value + 1 if value == 0 else value - 1))
    for m in re.finditer(r"(?<![\w'`.$])([a-z_][A-Za-z0-9_]*)(?![\w(])", code):
        name = m.group(1)
        if name in KEYWORDS or len(name) <= 2 or name.isupper():
            continue
        end = m.end()
        while end < len(code) and code[end] == "[":
            close = match_close(code, end)
            if close < 0:
                break
            end = close + 1
        for value in ("1'b0", "1'b1"):
            add("stuck", m.start(), end, value)
    for m in re.finditer(r"\{", code):
        close = match_close(code, m.start())
        if close < 0 or re.match(r"\{\s*[\w`()*+ -]+\s*\{", code[m.start():]):
            continue
        fields, depth, begin = [], 0, m.start() + 1
        for k in range(m.start() + 1, close):
            if code[k] in "([{":
                depth += 1
            elif code[k] in ")]}":
                depth -= 1
            elif code[k] == "," and depth == 0:
                fields.append((begin, k))
                begin = k + 1
        fields.append((begin, close))
        for j in range(len(fields) - 1):
            (a0, a1), (b0, b1) = fields[j], fields[j + 1]
            first, second = code[a0:a1], code[b0:b1]
            if first.strip() == second.strip():
                continue
            swapped = code[a0:a0 + len(first) - len(first.lstrip())] + second.strip() + "," + \
                " " + first.strip()
            add("concat", a0, b1, swapped)
    return [(op, new) for op, new in found if new != code]


def reads_signal(code):
    """Constant-only lines (reset values, defaults) are no candidates."""
    spans = regions(code)[0]
    return any(re.search(r"(?<![\w'`.$])[a-z_][A-Za-z0-9_]*(?![\w(])", code[a:b]) for a, b in spans)


def strip_comment(line):
    at = line.find("//")
    return (line[:at].rstrip() if at >= 0 else line.rstrip("\n").rstrip())


# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------
def candidates(root):
    lines = []
    for path in sorted(glob.glob(os.path.join(root, "rtl", "jx_*.v"))):
        name = os.path.basename(path)
        if name in LEAVES:
            continue
        in_block_comment = False
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                if "/*" in line:
                    in_block_comment = "*/" not in line
                    continue
                if in_block_comment:
                    in_block_comment = "*/" not in line
                    continue
                code = strip_comment(line)
                if code.strip() and reads_signal(code) and mutations(code):
                    lines.append("rtl/%s:%d" % (name, number))
    return lines


def random_source(seed, size=1 << 20):
    handle = tempfile.NamedTemporaryFile(delete=False)
    block, counter = b"", 0
    while len(block) < size:
        block += hashlib.sha256(("%s:%d" % (seed, counter)).encode()).digest()
        counter += 1
    handle.write(block)
    handle.close()
    return handle.name


def read_table(path):
    rows = []
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                if fields[0] != "id":
                    rows.append(dict(zip(COLUMNS, fields)))
    return rows


def draw(args):
    root = args.root
    table = read_table(args.table)
    used = {(row["file"], row["line"]) for row in table}
    next_id = 1 + max([int(row["id"][1:]) for row in table] or [0])
    source = random_source(args.seed)
    shuffled = subprocess.run(["shuf", "--random-source=" + source], input="\n".join(candidates(root)) + "\n",
                              capture_output=True, text=True, check=True).stdout.split()
    os.unlink(source)
    if args.header:
        print(HEADER + "\t".join(COLUMNS))
    quota = {"control": args.count // 2, "datapath": args.count - args.count // 2}

    # An odd draw gives its extra row to the class that the table has fewer
    # of, so that a row drawn to replace a gone one keeps the halves even
    classes = [row["class"] for row in table]
    if args.count % 2 and classes.count("control") < classes.count("datapath"):
        quota = {"control": args.count - args.count // 2, "datapath": args.count // 2}
    for item in shuffled:
        path, number = item.rsplit(":", 1)
        if (path, number) in used or not any(quota.values()):
            continue
        with open(os.path.join(root, path)) as handle:
            line = handle.read().split("\n")[int(number) - 1]
        code = strip_comment(line)
        spans, cond, target = regions(code)
        kind = "control" if cond or CONTROL.search(target) else "datapath"
        if quota[kind] == 0:
            continue
        quota[kind] -= 1
        pick = random.Random("%s:%s" % (args.seed, item))
        options = mutations(code)
        operator = pick.choice([op for op in OPERATORS if any(o == op for o, _ in options)])
        new = pick.choice([n for o, n in options if o == operator])
        name = os.path.basename(path)
        test = UNIT_TEST.get(name, DEFAULT_TEST)
        print("\t".join(["m%02d" % next_id, path, number, name[:-2], kind, code.strip(), new.strip(), test,
                         "not run"]))
        next_id += 1


# ----------------------------------------------------------------------------
# Apply
# ----------------------------------------------------------------------------
def apply(args):
    row = next(r for r in read_table(args.table) if r["id"] == args.id)
    path = os.path.join(args.dir, row["file"])
    if not os.path.exists(path):
        print("%s: line gone, %s no longer exists" % (row["id"], row["file"]))
        return 3
    with open(path) as handle:
        lines = handle.read().split("\n")

    # Find the line by its old text, so edits elsewhere in the file do not
    # move the row. Where the text occurs more than once, the occurrence
    # nearest the drawn line number is taken.
    drawn = int(row["line"]) - 1
    hits = [k for k, line in enumerate(lines) if strip_comment(line).strip() == row["old"]]
    if not hits:
        print("%s: line gone" % row["id"])
        return 3
    number = min(hits, key=lambda k: (abs(k - drawn), k))
    if number != drawn:
        print("%s: line moved to %d" % (row["id"], number + 1))
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    p = sub.add_parser("draw")
    p.add_argument("--count", type=int, default=30)
    p.add_argument("--seed", default="jx-mutants-1")
    p.add_argument("--table")
    p.add_argument("--header", action="store_true")
    p.add_argument("--root", default=".")
    p = sub.add_parser("apply")
    p.add_argument("table")
    p.add_argument("id")
    p.add_argument("dir")
    args = parser.parse_args()
    return draw(args) if args.cmd == "draw" else apply(args)


if __name__ == "__main__":
    sys.exit(main())
