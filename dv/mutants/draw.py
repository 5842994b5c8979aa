#!/usr/bin/env python3
# Draws one-line RTL faults into the mutant table.

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SEED = "itabuna-g2d-mutants-1"
PER_POOL = 15
COLUMNS = ["id", "unit", "file", "old", "new", "operator", "class", "test", "status"]

POOLS = {
    "control": ["itb_regs", "itb_desc", "itb_sched", "itb_walk", "itb_rdma", "itb_wdma", "itb_qos"],
    "datapath": ["itb_unpack", "itb_scale", "itb_rot", "itb_comp", "itb_pack"],
}

# A row runs its unit's own testbench where the bench compiles the file, or its
# formal proof where the unit has one below, then a top-level test where the unit
# has a list below. A top-level row takes the first
# test whose pattern matches the line, else the first one without a pattern, from
# the tests that pass without mutants.
FORMAL_TESTS = {
    "qos": "formal:itb_qos",
}

TOP_TESTS = {
    "qos": [
        ("qos_overdraw_floor", r"FLOOR|floor"),
        ("qos_rate0_abort", r"rate"),
        ("qos_regs_midtraffic", r"mode|depth|QOS_OFF"),
        ("qos_cap_fairness", r"capped|QOS_CAP"),
        ("qos_mark_check", None),
    ],
    "regs": [
        ("err_read", r"fault|synd|err"),
        ("abort_resume", r"abort|resume|halt"),
        ("stream_id_change", r"stream|prot|secure"),
        ("queue_enable", r"irq|done|enable"),
        ("regs_reset", r"rst_n"),
        ("regs_access", None),
        ("regs_header", None),
    ],
    "desc": [
        ("err_illegal", r"illegal|legal|reject|code|check"),
        ("abort_resume", r"abort|resume|halt"),
        ("fence_chain", r"fence|waive"),
        ("err_read", r"fault|resp|err"),
        ("copy_basic", None),
        ("fill_basic", None),
        ("random_mix", None),
    ],
    "walk": [
        ("clip_basic", r"clip|rect"),
        ("overlap", r"overlap|reverse|backward"),
        ("modes_paired", r"mode|rot|mirror|flip|transpose"),
        ("scale_edges", r"scale|phase|step|over_fetch|support"),
        ("repeat", r"repeat|wrap"),
        ("random_mix", None),
        ("copy_basic", None),
    ],
    "wdma": [
        ("err_write", r"resp|err|fault|drain|abort"),
        ("fence_chain", r"fence"),
        ("queue_enable", r"irq|done|record"),
        ("fill_basic", None),
        ("copy_basic", None),
    ],
    "unpack": [
        ("blend_rules", r"mask"),
        ("random_mix", None),
        ("modes_two_src", None),
        ("copy_basic", None),
    ],
    "pack": [
        ("clip_basic", r"strb|strobe|clip"),
        ("random_mix", None),
        ("copy_basic", None),
        ("fill_basic", None),
    ],
}

DECL_WORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint", "longint",
    "localparam", "parameter", "typedef", "input", "output", "inout", "module",
    "endmodule", "function", "endfunction", "task", "endtask", "import", "genvar",
    "struct", "enum", "union", "automatic", "package", "interface",
}
STATEMENT_WORDS = {
    "assign", "if", "else", "return", "case", "unique", "priority", "begin", "end",
    "always_ff", "always_comb", "always_latch", "always", "default", "for", "foreach",
    "while", "repeat", "endcase", "initial",
}
ASSERT_WORDS = {"assert", "assume", "cover", "property", "sequence", "restrict"}

TOKEN = re.compile(
    r"\s*(?:"
    r"(?P<num>\d*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[01xXzZ]|\d[\d_]*(?:\.\d+)?)"
    r"|(?P<id>[A-Za-z_$][\w$]*|`\w+)"
    r"|(?P<op><<<=|>>>=|<<<|>>>|===|!==|==\?|!=\?|<<=|>>=|\*\*|<=|>=|==|!=|&&|\|\||<<|>>|->"
    r"|\+:|-:|\+\+|--|\+=|-=|::|[~^]&|[~^]\||~\^|\^~|.)"
    r")"
)
UPPER = re.compile(r"[A-Z][A-Z0-9_]*\Z")
RELATIONAL = {"<": "<=", "<=": "<", ">": ">=", ">=": ">", "==": "!=", "!=": "=="}
STEP = {"<": -1, "<=": 1, ">": 1, ">=": -1, "==": 1, "!=": 1}
MIRROR = {"<": ">", "<=": ">=", ">": "<", ">=": "<=", "==": "==", "!=": "!="}
OPERAND_END = {")", ";", ",", ":", "?", "&&", "||", "+", "-", "}", None}
TIGHT = {"*", "/", "%", "**", "<<", ">>", "<<<", ">>>", "'", "(", "[", ".", "::"}


class Tok:
    def __init__(self, kind, text, start, end, paren, bracket):
        self.kind, self.text, self.start, self.end = kind, text, start, end
        self.paren, self.bracket = paren, bracket
        self.width = False


def tokenize(code):
    tokens = []
    paren = bracket = 0
    pos = 0
    while pos < len(code):
        match = TOKEN.match(code, pos)
        if not match or match.end() == pos:
            break
        kind = match.lastgroup
        text = match.group(kind)
        start = match.start(kind)
        if kind == "op" and text in "])":
            if text == ")":
                paren -= 1
            else:
                bracket -= 1
        tokens.append(Tok(kind, text, start, match.end(), paren, bracket))
        if kind == "op" and text == "(":
            paren += 1
        elif kind == "op" and text == "[":
            bracket += 1
        pos = match.end()

    # Tokens inside a cast width such as (W + 1)'(x)
    stack = []
    for index, tok in enumerate(tokens):
        if tok.text == "(" and tok.kind == "op":
            stack.append(index)
        elif tok.text == ")" and tok.kind == "op" and stack:
            opening = stack.pop()
            if index + 1 < len(tokens) and tokens[index + 1].text == "'":
                for inner in tokens[opening:index + 1]:
                    inner.width = True
    return tokens


def matching_paren(tokens, index):
    depth = 0
    for later in range(index, len(tokens)):
        if tokens[later].kind == "op" and tokens[later].text == "(":
            depth += 1
        elif tokens[later].kind == "op" and tokens[later].text == ")":
            depth -= 1
            if depth == 0:
                return later
    return None


def is_binary(tokens, index):
    if index == 0:
        return False
    before = tokens[index - 1]
    return before.kind in ("id", "num") or before.text in (")", "]", "}")


def splice(code, start, end, text):
    return code[:start] + text + code[end:]


def mutations(code):
    """Returns (operator, new code) pairs for one line of logic, in a fixed order."""
    tokens = tokenize(code)
    found = {}

    def add(operator, new_code):
        found.setdefault(operator, []).append(new_code)

    # The first <= or = of a statement outside parentheses assigns, later ones compare.
    # A line that starts with an operator continues an expression and assigns nothing.
    assigned = bool(tokens) and tokens[0].kind == "op" and tokens[0].text not in ("(", "{", "!", "~", "-")
    relational = []
    for index, tok in enumerate(tokens):
        if tok.kind != "op":
            continue
        if tok.text == ";":
            assigned = False
        elif tok.text == "=" and tok.paren == 0:
            assigned = True
        elif tok.text == "<=" and tok.paren == 0 and tok.bracket == 0 and not assigned:
            assigned = True
        elif tok.text in RELATIONAL:
            relational.append(index)

    for index in relational:
        tok = tokens[index]
        add("rel_swap", splice(code, tok.start, tok.end, RELATIONAL[tok.text]))

    for tok in tokens:
        if tok.kind == "op" and tok.text in ("&&", "||"):
            add("log_swap", splice(code, tok.start, tok.end, "||" if tok.text == "&&" else "&&"))

    for index, tok in enumerate(tokens):
        if tok.kind == "id" and tok.text == "if" and index + 1 < len(tokens) and tokens[index + 1].text == "(":
            closing = matching_paren(tokens, index + 1)
            if closing is not None:
                inner = code[tokens[index + 1].end:tokens[closing].start]
                add("cond_invert", splice(code, tokens[index + 1].start, tokens[closing].end, f"(!({inner}))"))

    for index, tok in enumerate(tokens):
        if tok.kind != "num" or tok.bracket or tok.width:
            continue
        flat = tok.text.replace(" ", "")
        if flat in ("1'b0", "1'b1"):
            add("const_change", splice(code, tok.start, tok.end, "1'b1" if flat == "1'b0" else "1'b0"))
            continue
        after_sign = index >= 2 and tokens[index - 1].text in ("+", "-") and is_binary(tokens, index - 1)
        if not after_sign:
            continue
        sized = re.fullmatch(r"(\d+)'([dh])0*1", flat)
        if flat == "1":
            add("const_change", splice(code, tok.start, tok.end, "2"))
        elif sized and int(sized.group(1)) >= 2:
            add("const_change", splice(code, tok.start, tok.end, f"{sized.group(1)}'{sized.group(2)}2"))

    for index, tok in enumerate(tokens):
        if tok.kind != "op" or tok.bracket or tok.width:
            continue
        if tok.text in ("+", "-") and is_binary(tokens, index):
            add("arith_swap", splice(code, tok.start, tok.end, "-" if tok.text == "+" else "+"))
        elif tok.text in ("+=", "-="):
            add("arith_swap", splice(code, tok.start, tok.end, "-=" if tok.text == "+=" else "+="))

    for index in relational:
        op = tokens[index].text
        right = tokens[index + 1] if index + 1 < len(tokens) else None
        after = tokens[index + 2].text if index + 2 < len(tokens) else None
        if right and right.kind == "id" and UPPER.match(right.text) and after not in TIGHT and after in OPERAND_END:
            step = STEP[op]
            add("off_by_one", splice(code, right.start, right.end, f"({right.text} {'+' if step > 0 else '-'} 1)"))
            continue
        left = tokens[index - 1] if index >= 1 else None
        before = tokens[index - 2].text if index >= 2 else None
        if left and left.kind == "id" and UPPER.match(left.text) and before not in TIGHT:
            step = STEP[MIRROR[op]]
            add("off_by_one", splice(code, left.start, left.end, f"({left.text} {'+' if step > 0 else '-'} 1)"))

    return found


def strip_comment(line):
    cut = line.find("//")
    return line if cut < 0 else line[:cut]


def is_declaration(code):
    words = re.findall(r"[A-Za-z_]\w*", code)
    if not words:
        return True
    first = words[0]
    if first in DECL_WORDS or first in ASSERT_WORDS:
        return True
    if first in STATEMENT_WORDS:
        return False
    if re.match(r"\s*\.[A-Z]", code):
        return True
    declared = re.match(
        r"\s*(?:\w+::)?\w+(?:\s*\[[^\]]*\])*\s+\w+(?:\s*\[[^\]]*\])*\s*(?:[;,=]|$)", code
    )
    return bool(declared)


def candidate_lines(path):
    """Yields (line number, stripped text, mutations) for every line that can be mutated."""
    text = path.read_text()
    lines = text.split("\n")
    stack = []
    in_block = False
    for number, line in enumerate(lines, 1):
        stripped = line.strip()

        # Preprocessor and block comments
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifdef", "ifndef"):
                stack.append(kind == "ifndef" and name == "SYNTHESIS")
            elif kind in ("else", "elsif") and stack:
                stack[-1] = False
            elif kind == "endif" and stack:
                stack.pop()
            continue
        if in_block:
            if "*/" in line:
                in_block = False
            continue
        if stripped.startswith("/*"):
            in_block = "*/" not in stripped
            continue
        if any(stack) or stripped.startswith("`"):
            continue

        # Logic lines only
        code = strip_comment(line)
        if not code.strip() or is_declaration(code):
            continue
        if code.strip()[0] in ")]}":
            continue
        first = re.match(r"\s*(\w+)", code)
        if first and first.group(1) in ("for", "foreach"):
            continue
        if first and first.group(1) in ASSERT_WORDS or re.search(r"\b(assert|assume|cover)\b", code):
            continue
        found = mutations(code)
        if not found:
            continue
        if text.count(stripped) != 1:
            continue
        comment = line[len(code):]
        result = {}
        for operator, variants in found.items():
            result[operator] = [(variant + comment).strip() for variant in variants]
        yield number, stripped, result


def unit_of(path):
    return path.stem.split("_")[1]


def pool_of(path):
    for pool, prefixes in POOLS.items():
        for prefix in prefixes:
            if path.stem == prefix or path.stem.startswith(prefix + "_"):
                return pool
    return None


def random_source(work, label, seed):
    """Writes a reproducible byte stream for shuf --random-source."""
    path = work / (re.sub(r"[^\w.-]", "_", label) + ".bin")
    chunks = []
    for counter in range(2048):
        chunks.append(hashlib.sha256(f"{seed}/{label}/{counter}".encode()).digest())
    path.write_bytes(b"".join(chunks))
    return path


def shuf(items, count, work, label, seed):
    source = random_source(work, label, seed)
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="".join(f"{item}\n" for item in items),
        capture_output=True, text=True, check=True,
    )
    return result.stdout.splitlines()


def top_tests(root):
    seeds = {}
    for line in (root / "dv" / "tests.list").read_text().splitlines():
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            seeds.setdefault(fields[0], fields[1])
    return seeds


def bench_of(root, unit, relative):
    files = root / "dv" / "unit" / unit / "files.f"
    if files.exists() and relative in files.read_text().split():
        return f"unit_{unit}"
    return None


def top_test(unit, line, seeds, passing):
    usable = [(name, hint) for name, hint in TOP_TESTS[unit]
              if name in seeds and (passing is None or f"{name}_s{seeds[name]}" in passing)]
    if not usable and unit in FORMAL_TESTS:
        return None
    if not usable:
        sys.exit(f"no passing top-level test for unit {unit}")
    for name, hint in usable:
        if hint and re.search(hint, line):
            return f"{name}_s{seeds[name]}"
    for name, hint in usable:
        if hint is None:
            return f"{name}_s{seeds[name]}"
    return f"{usable[0][0]}_s{seeds[usable[0][0]]}"


def choose_tests(root, unit, relative, line, seeds, passing):
    tests = [bench_of(root, unit, relative), FORMAL_TESTS.get(unit)]
    if unit in TOP_TESTS:
        tests.append(top_test(unit, line, seeds, passing))
    tests = [test for test in tests if test]
    if not tests:
        sys.exit(f"no test for {relative}")
    return " ".join(tests)


def read_table(path):
    rows = []
    if path.exists():
        lines = path.read_text().splitlines()
        for line in lines[1:]:
            if line.strip():
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Draws one-line RTL faults into the mutant table.")
    parser.add_argument("--root", type=Path, default=ROOT, help="tree whose RTL is drawn from")
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants" / "mutants.tsv")
    parser.add_argument("--seed", default=SEED)
    parser.add_argument("--count", type=int, default=PER_POOL, help="lines per pool")
    parser.add_argument("--files", nargs="+", help="modules to draw from, instead of every unit file")
    parser.add_argument("--per-file", type=int, help="lines per module of --files, instead of --count per pool")
    parser.add_argument("--pools", nargs="+", choices=list(POOLS), default=list(POOLS))
    parser.add_argument("--passing", type=Path, help="results.txt of a run without mutants")
    parser.add_argument("--add", action="store_true", help="append a later draw to an existing table")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    args = parser.parse_args()

    root = args.root.resolve()
    existing = read_table(args.table)
    if existing and not args.add:
        sys.exit(f"{args.table} already holds a draw; a later draw needs --add and a new --seed")
    taken = {(row["file"], row["old"]) for row in existing}

    work = ROOT / "build" / "mutants" / "draw"
    work.mkdir(parents=True, exist_ok=True)
    passing = None
    if args.passing:
        passing = {line.split()[1] for line in args.passing.read_text().splitlines()
                   if line.startswith("PASS ")}
    seeds = top_tests(root)

    # Candidate lines per pool
    pools = {pool: [] for pool in POOLS}
    found = {}
    for path in sorted((root / "rtl" / "units").glob("itb_*.sv")):
        pool = pool_of(path)
        if pool is None or (args.files and path.stem not in args.files):
            continue
        relative = path.relative_to(root).as_posix()
        for number, old, variants in candidate_lines(path):
            if (relative, old) in taken:
                continue
            key = f"{relative}:{number}"
            pools[pool].append(key)
            found[key] = (path, relative, old, variants)
    if args.per_file and not args.files:
        sys.exit("--per-file needs --files")
    if args.list:
        for pool, keys in pools.items():
            for key in keys:
                print(f"{pool}\t{key}\t{found[key][2]}")
        return

    # Draw, then one operator and one site per line
    rows = list(existing)
    next_id = 1 + max((int(row["id"][1:]) for row in existing), default=0)
    groups = [(pool, pools[pool], args.count, f"lines-{pool}") for pool in args.pools]
    if args.per_file:
        groups = []
        for pool in args.pools:
            for module in args.files:
                keys = [key for key in pools[pool] if found[key][0].stem == module]
                if keys:
                    groups.append((pool, keys, args.per_file, f"lines-{module}"))
    for pool, keys, count, label in groups:
        for key in shuf(keys, count, work, label, args.seed):
            path, relative, old, variants = found[key]
            label = f"{args.seed}-{key}"
            operator = shuf(list(variants), 1, work, f"operator-{label}", args.seed)[0]
            sites = variants[operator]
            site = int(shuf([str(i) for i in range(len(sites))], 1, work, f"site-{label}", args.seed)[0])
            unit = unit_of(path)
            rows.append({
                "id": f"M{next_id:02d}",
                "unit": f"itb_{unit}",
                "file": relative,
                "old": old,
                "new": sites[site],
                "operator": operator,
                "class": pool,
                "test": choose_tests(root, unit, relative, old, seeds, passing),
                "status": "not run",
            })
            next_id += 1

    args.table.parent.mkdir(parents=True, exist_ok=True)
    with args.table.open("w") as table:
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"{len(rows) - len(existing)} rows drawn into {args.table}")


if __name__ == "__main__":
    main()
