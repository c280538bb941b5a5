#!/usr/bin/env python3
"""Draws the one-line RTL mutants into dv/mutants/mutants.tsv."""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from collections import Counter
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
UNITS = ["ingress", "ort", "rsp_match", "rob", "timeout", "health", "link", "completer", "regs"]
COLUMNS = ["id", "file", "line", "unit", "kind", "old", "new", "test"]
HEADER = ("# Deliberate test bugs: each row is applied to a copy of rtl/ and dv/, "
          "never to the repository, and its test must fail on that copy.")

DEFAULT_SEED = "ashtabula-tl-mutants-1"
DEFAULT_COUNT = 30
MIN_PER_UNIT = 2
MAX_PER_UNIT = 4
TOP_TEST = "test_top"

CONTROL_WORDS = {
    "state", "phase", "valid", "vld", "ready", "rdy", "en", "enable", "ptr", "pointer",
    "cnt", "count", "counter", "credit", "credits",
}

DECL_KEYWORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint", "longint",
    "localparam", "parameter", "typedef", "genvar", "import", "input", "output", "inout",
    "automatic", "static", "var", "enum", "struct", "union", "modport",
}
SKIP_TO_END = {
    "property": "endproperty",
    "sequence": "endsequence",
    "covergroup": "endgroup",
    "clocking": "endclocking",
}
ASSERT_KEYWORDS = {"assert", "assume", "cover", "restrict", "expect"}
HEADER_KEYWORDS = {"module", "interface", "program", "package", "function", "task"}
BLOCK_KEYWORDS = {
    "begin", "end", "fork", "join", "join_any", "join_none", "else", "generate",
    "endgenerate", "endmodule", "endfunction", "endtask", "endinterface", "endpackage",
    "endprogram", "always_comb", "always_latch", "initial", "final", "unique", "unique0",
    "priority",
}
ASSIGN_OPS = {"=", "<=", "+=", "-=", "|=", "&=", "^=", "<<=", ">>="}
OPEN = {"(": ")", "[": "]", "{": "}"}

TOKEN_RE = re.compile(r"""
    (?P<number>\d*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+ | '[01xXzZ] | \d[\d_]*(\.\d+)?)
  | (?P<ident>[A-Za-z_$`][A-Za-z0-9_$]*)
  | (?P<string>"(\\.|[^"\\])*")
  | (?P<op><<<=|>>>=|<<=|>>=|===|!==|==\?|!=\?|\|->|\|=>|<<<|>>>|::|==|!=|<=|>=|&&|\|\||<<|>>
            |->|\+:|-:|\+\+|--|\+=|-=|\|=|&=|\^=|~&|~\||~\^|\^~|\#\#|'\{|[^\sA-Za-z0-9_])
""", re.VERBOSE)


class Token:
    __slots__ = ("text", "kind", "line", "col", "role", "control")

    def __init__(self, text, kind, line, col):
        self.text = text
        self.kind = kind
        self.line = line
        self.col = col
        self.role = None
        self.control = False


def strip_comments(text):
    """Blank out comments and keep every character position."""
    out = []
    i = 0
    while i < len(text):
        if text.startswith("//", i):
            end = text.find("\n", i)
            end = len(text) if end < 0 else end
            out.append(" " * (end - i))
            i = end
        elif text.startswith("/*", i):
            end = text.find("*/", i + 2)
            end = len(text) if end < 0 else end + 2
            out.append(re.sub(r"[^\n]", " ", text[i:end]))
            i = end
        elif text[i] == '"':
            match = re.compile(r'"(\\.|[^"\\\n])*"').match(text, i)
            end = match.end() if match else i + 1
            out.append(text[i:end])
            i = end
        else:
            out.append(text[i])
            i += 1
    return "".join(out)


def tokenize(text):
    tokens = []
    line_starts = [0] + [m.end() for m in re.finditer("\n", text)]
    line = 0
    for match in TOKEN_RE.finditer(text):
        while line + 1 < len(line_starts) and line_starts[line + 1] <= match.start():
            line += 1
        tokens.append(Token(match.group(0), match.lastgroup, line + 1, match.start() - line_starts[line]))
    return tokens


def is_control_name(tokens):
    """An assignment is control when its target names state, a handshake, a pointer or a count."""
    depth = 0
    for tok in tokens:
        if tok.text in OPEN:
            depth += 1
        elif tok.text in OPEN.values():
            depth -= 1
        elif depth == 0 and tok.kind == "ident":
            if any(word in CONTROL_WORDS for word in tok.text.lower().split("_")):
                return True
    return False


class Parser:
    """Marks each token of a module as condition, right-hand side or skipped."""

    def __init__(self, tokens):
        self.tokens = tokens
        self.case_depth = 0
        self.function = None

    def group_end(self, i):
        """Index past the bracket group opening at i."""
        depth = 0
        while i < len(self.tokens):
            text = self.tokens[i].text
            if text in OPEN or text == "'{":
                depth += 1
            elif text in OPEN.values():
                depth -= 1
                if depth == 0:
                    return i + 1
            i += 1
        return i

    def statement_end(self, i):
        """Index of the ';' that ends the statement starting at i."""
        depth = 0
        while i < len(self.tokens):
            text = self.tokens[i].text
            if text in OPEN or text == "'{":
                depth += 1
            elif text in OPEN.values():
                depth -= 1
            elif text == ";" and depth == 0:
                return i
            i += 1
        return i

    def mark(self, start, end, role, control=False):
        for tok in self.tokens[start:end]:
            tok.role = role
            tok.control = control

    def top_level(self, start, end, wanted):
        depth = 0
        for i in range(start, end):
            text = self.tokens[i].text
            if depth == 0 and text in wanted:
                return i
            if text in OPEN or text == "'{":
                depth += 1
            elif text in OPEN.values():
                depth -= 1
        return None

    def looks_like_declaration(self, i):
        """TYPE [pkg::]name [dims] IDENT, or an instance with parameters."""
        tokens = self.tokens
        if tokens[i].kind != "ident":
            return False
        i += 1
        while i + 1 < len(tokens) and tokens[i].text == "::":
            i += 2
        while i < len(tokens) and tokens[i].text == "[":
            i = self.group_end(i)
        return i < len(tokens) and (tokens[i].kind == "ident" or tokens[i].text == "#")

    def assignment(self, start):
        end = self.statement_end(start)
        op = self.top_level(start, end, ASSIGN_OPS)
        if op is None:
            self.mark(start, end + 1, "skip")
            return end + 1
        control = is_control_name(self.tokens[start:op])
        self.mark(start, op + 1, "lhs", control)
        self.mark(op + 1, end, "rhs", control)
        return end + 1

    def run(self):
        tokens = self.tokens
        i = 0
        while i < len(tokens):
            tok = tokens[i]
            text = tok.text

            if text.startswith("`"):
                line = tok.line
                while i < len(tokens) and tokens[i].line == line:
                    tokens[i].role = "skip"
                    i += 1
            elif text in HEADER_KEYWORDS:
                end = self.statement_end(i)
                if text == "function":
                    paren = self.top_level(i, end, {"("}) or end
                    names = [t.text for t in tokens[i:paren] if t.kind == "ident"]
                    self.function = names[-1] if names else None
                self.mark(i, end + 1, "skip")
                i = end + 1
            elif text in SKIP_TO_END:
                j = i
                while j < len(tokens) and tokens[j].text != SKIP_TO_END[text]:
                    j += 1
                self.mark(i, j + 1, "skip")
                i = j + 1
            elif text in ASSERT_KEYWORDS or text.startswith("$"):
                end = self.statement_end(i)
                self.mark(i, end + 1, "skip")
                i = end + 1
            elif text in ("begin", "end") and i + 2 < len(tokens) and tokens[i + 1].text == ":":
                i += 3
            elif text == "endcase":
                self.case_depth -= 1
                i += 1
            elif text in BLOCK_KEYWORDS:
                i += 1
            elif text in ("always", "always_ff"):
                i += 1
                if i < len(tokens) and tokens[i].text == "@":
                    i += 1
                    if i < len(tokens) and tokens[i].text == "(":
                        end = self.group_end(i)
                        self.mark(i, end, "skip")
                        i = end
                    else:
                        i += 1
            elif text == "if" and i + 1 < len(tokens) and tokens[i + 1].text == "(":
                end = self.group_end(i + 1)
                self.mark(i + 1, end, "cond", True)
                i = end
            elif text in ("case", "casez", "casex") and i + 1 < len(tokens) and tokens[i + 1].text == "(":
                end = self.group_end(i + 1)
                self.mark(i + 1, end, "cond", True)
                self.case_depth += 1
                i = end
            elif text in ("for", "foreach", "while", "repeat") and i + 1 < len(tokens):
                end = self.group_end(i + 1)
                self.mark(i, end, "skip")
                i = end
            elif text in DECL_KEYWORDS:
                end = self.statement_end(i)
                self.mark(i, end + 1, "skip")
                i = end + 1
            elif text == "return":
                control = self.function is not None and any(
                    word in CONTROL_WORDS for word in self.function.lower().split("_"))
                end = self.statement_end(i)
                self.mark(i + 1, end, "rhs", control)
                i = end + 1
            elif text == "assign":
                i = self.assignment(i + 1)
            elif text == "default" and i + 1 < len(tokens) and tokens[i + 1].text == ":":
                i += 2
            elif text == ";":
                i += 1
            else:
                end = self.statement_end(i)
                colon = self.top_level(i, end, {":"})
                assign = self.top_level(i, end, ASSIGN_OPS)
                if colon is not None and (assign is None or colon < assign) and \
                        not any(t.text in ("?", "begin") for t in tokens[i:colon]):
                    # case item label, or a statement label outside a case
                    role = "cond" if self.case_depth > 0 else "skip"
                    self.mark(i, colon + 1, role, True)
                    i = colon + 1
                elif self.looks_like_declaration(i):
                    self.mark(i, end + 1, "skip")
                    i = end + 1
                else:
                    i = self.assignment(i)


# Faults, in order of preference. Each returns the (start, end, text) edits of
# one site on the line, or None where it does not fit.
def binary_swap(old, new):
    def fault(line_tokens, k):
        return [(k, k + 1, new)] if line_tokens[k].text == old else None
    return fault


def is_comparison_le(line_tokens, k):
    return line_tokens[k].text == "<=" and line_tokens[k].role in ("cond", "rhs")


def compare_le(line_tokens, k):
    return [(k, k + 1, "<")] if is_comparison_le(line_tokens, k) else None


def one(text):
    return re.fullmatch(r"(1'[bBdDhH]1|1)", text) is not None


def step(sign):
    def fault(line_tokens, k):
        if line_tokens[k].text != sign or k + 1 >= len(line_tokens):
            return None
        if not one(line_tokens[k + 1].text) or line_tokens[k + 1].role != line_tokens[k].role:
            return None
        if k > 0 and re.fullmatch(r"[A-Z][A-Z0-9_]*", line_tokens[k - 1].text):
            # a width or bound made from parameters, not logic
            return None
        return [(k + 1, k + 2, "2'b10")]
    return fault


def drop_unary(symbol):
    def fault(line_tokens, k):
        if line_tokens[k].text != symbol or k + 1 >= len(line_tokens):
            return None
        following = line_tokens[k + 1]
        if following.kind not in ("ident", "number") and following.text not in ("(", "{"):
            return None
        return [(k, k + 1, "")]
    return fault


def literal(old, new):
    def fault(line_tokens, k):
        return [(k, k + 1, new)] if line_tokens[k].text == old else None
    return fault


def swap_ternary(line_tokens, k):
    if line_tokens[k].text != "?":
        return None
    depth = 0
    nested = 0
    colon = None
    j = k + 1
    while j < len(line_tokens):
        text = line_tokens[j].text
        if text in OPEN or text == "'{":
            depth += 1
        elif text in OPEN.values():
            if depth == 0:
                break
            depth -= 1
        elif depth == 0 and text == "?":
            nested += 1
        elif depth == 0 and text == ":":
            if colon is None and nested == 0:
                colon = j
            elif nested:
                nested -= 1
        elif depth == 0 and text in (";", ","):
            break
        j += 1
    else:
        return None
    if colon is None or colon == k + 1 or colon + 1 == j:
        return None
    return [("swap", k, colon, j)]


FAULTS = [
    ("==", binary_swap("==", "!=")),
    ("!=", binary_swap("!=", "==")),
    ("&&", binary_swap("&&", "||")),
    ("||", binary_swap("||", "&&")),
    ("<", binary_swap("<", "<=")),
    ("<=", compare_le),
    (">=", binary_swap(">=", ">")),
    (">", binary_swap(">", ">=")),
    ("+ 1", step("+")),
    ("- 1", step("-")),
    ("~", drop_unary("~")),
    ("!", drop_unary("!")),
    ("1'b1", literal("1'b1", "1'b0")),
    ("1'b0", literal("1'b0", "1'b1")),
    ("?:", swap_ternary),
    ("|", binary_swap("|", "&")),
    ("&", binary_swap("&", "|")),
    ("^", binary_swap("^", "&")),
]


def apply_edits(source_line, line_tokens, edits):
    """Rebuild the line with the edits made at token positions."""
    if edits[0][0] == "swap":
        _, mark, colon, end = edits[0]
        then_start = line_tokens[mark].col + 1
        else_start = line_tokens[colon].col + 1
        else_end = line_tokens[end].col if end < len(line_tokens) else len(source_line.rstrip())
        then_text = source_line[then_start:line_tokens[colon].col].strip()
        else_raw = source_line[else_start:else_end]
        trailing = else_raw[len(else_raw.rstrip()):]
        return (source_line[:then_start] + " " + else_raw.strip() + " : " + then_text + trailing +
                source_line[else_end:])
    pieces = []
    position = 0
    for start, end, text in edits:
        first = line_tokens[start]
        last = line_tokens[end - 1]
        pieces.append(source_line[position:first.col])
        pieces.append(text)
        position = last.col + len(last.text)
    pieces.append(source_line[position:])
    return "".join(pieces)


def line_candidates(path):
    """Yield (line, kind, old, new, fault) for every line that takes a fault."""
    text = path.read_text()
    lines = text.split("\n")
    tokens = tokenize(strip_comments(text))
    Parser(tokens).run()

    by_line = {}
    for tok in tokens:
        by_line.setdefault(tok.line, []).append(tok)

    for number, line_tokens in sorted(by_line.items()):
        if any(t.text == "rst_n" for t in line_tokens):
            # Reset conditions are left alone, because any fault there fails
            # every test in the first cycles and tells us nothing.
            continue
        if any(t.role == "lhs" and t.text.startswith("unused") for t in line_tokens):
            continue
        sites = [t for t in line_tokens if t.role in ("cond", "rhs")]
        if not sites:
            continue
        kind = "control" if any(t.control for t in sites) else "data"
        wanted = kind == "control"
        for name, fault in FAULTS:
            edits = None
            for k, tok in enumerate(line_tokens):
                if tok.role in ("cond", "rhs") and tok.control == wanted:
                    edits = fault(line_tokens, k)
                    if edits:
                        break
            if edits:
                old = lines[number - 1]
                new = apply_edits(old, line_tokens, edits)
                if new != old:
                    yield number, kind, old, new, name
                    break


def unit_tests():
    """The make target that runs each unit's own testbench, else the top-level test."""
    tests = {}
    for unit in UNITS:
        fragment = ROOT / "dv" / "unit" / unit / "unit.mk"
        owners = [fragment] if fragment.is_file() else []
        if not owners:
            # A unit without a testbench of its own is tested where another
            # unit's testbench compiles its RTL (the matcher sits in the table's).
            for other in sorted((ROOT / "dv" / "unit").glob("*/unit.mk")):
                sources = [p for p in other.parent.iterdir() if p.suffix in (".f", ".py", ".mk")]
                if any(f"rtl/{unit}/" in p.read_text() for p in sources):
                    owners.append(other)
        target = TOP_TEST
        for owner in owners:
            match = re.search(r"^(test_unit_\w+)\s*:", owner.read_text(), re.MULTILINE)
            if match:
                target = match.group(1)
                break
        tests[unit] = target
    return tests


def seeded_bytes(seed, size):
    blocks = []
    counter = 0
    while sum(len(b) for b in blocks) < size:
        blocks.append(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
        counter += 1
    return b"".join(blocks)[:size]


def shuffle(items, seed):
    """GNU shuf with a random source made from the seed, so a draw can be repeated."""
    with tempfile.NamedTemporaryFile(prefix="atl_mutants_seed_") as source:
        source.write(seeded_bytes(seed, 1 << 20))
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(items) + "\n",
                                capture_output=True, text=True, check=True)
    return result.stdout.split("\n")[:-1]


def pick(order, candidates, count, taken_units):
    """Take lines in shuffled order, spreading them over the units and kinds."""
    quota = {"control": count // 2, "data": count - count // 2}
    per_unit = Counter(taken_units)
    per_unit_kind = Counter()
    chosen = []

    def take(key, allow):
        unit, kind = candidates[key]["unit"], candidates[key]["kind"]
        if key in chosen or quota[kind] == 0 or not allow(unit, kind):
            return
        chosen.append(key)
        quota[kind] -= 1
        per_unit[unit] += 1
        per_unit_kind[unit, kind] += 1

    passes = [
        lambda unit, kind: per_unit_kind[unit, kind] == 0 and per_unit[unit] < MIN_PER_UNIT,
        lambda unit, kind: per_unit[unit] < MIN_PER_UNIT,
        lambda unit, kind: per_unit[unit] < MAX_PER_UNIT,
        lambda unit, kind: True,
    ]
    for allow in passes:
        for key in order:
            take(key, allow)
    if any(quota.values()):
        sys.exit(f"draw: not enough candidate lines, {quota} still wanted")
    return chosen


def read_table():
    rows = []
    for line in TABLE.read_text().split("\n"):
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields == COLUMNS:
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", default=DEFAULT_SEED)
    parser.add_argument("--add", type=int, metavar="N",
                        help="draw N more rows onto an existing table")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    args = parser.parse_args()

    candidates = {}
    for unit in UNITS:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            relative = path.relative_to(ROOT).as_posix()
            for number, kind, old, new, fault in line_candidates(path):
                candidates[f"{relative}:{number}"] = {
                    "file": relative, "line": number, "unit": unit, "kind": kind,
                    "old": old, "new": new, "fault": fault,
                }

    if args.list:
        for key, row in candidates.items():
            print(f"{key}\t{row['kind']}\t{row['fault']}\t{row['old'].strip()}  ->  {row['new'].strip()}")
        counts = Counter((row["unit"], row["kind"]) for row in candidates.values())
        for unit in UNITS:
            print(f"# {unit}: {counts[unit, 'control']} control, {counts[unit, 'data']} data")
        return 0

    rows = []
    count = DEFAULT_COUNT
    if TABLE.exists():
        if not args.add:
            sys.exit(f"draw: {TABLE.relative_to(ROOT)} exists; rows are only added (--add N)")
        rows = read_table()
        count = args.add
        used = {(row["file"], row["old"]) for row in rows}
        candidates = {key: row for key, row in candidates.items() if (row["file"], row["old"]) not in used}

    order = shuffle(sorted(candidates), args.seed)
    chosen = pick(order, candidates, count, [row["unit"] for row in rows])
    tests = unit_tests()

    # Table rows follow unit and line order
    chosen.sort(key=lambda key: (UNITS.index(candidates[key]["unit"]), candidates[key]["file"],
                                 candidates[key]["line"]))
    first = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for offset, key in enumerate(chosen):
        row = dict(candidates[key])
        if "\t" in row["old"] or "\t" in row["new"]:
            sys.exit(f"draw: tab in {key}")
        row["id"] = f"m{first + offset:02d}"
        row["line"] = str(row["line"])
        row["test"] = tests[row["unit"]]
        rows.append(row)

    lines = [HEADER, f"# drawn with draw.py --seed {args.seed}", "\t".join(COLUMNS)]
    if TABLE.exists():
        lines = [line for line in TABLE.read_text().split("\n") if line.startswith("#")]
        lines.append(f"# rows from m{first:02d} drawn with draw.py --seed {args.seed} --add {count}")
        lines.append("\t".join(COLUMNS))
    lines += ["\t".join(row[column] for column in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")
    print(f"{TABLE.relative_to(ROOT)}: {len(chosen)} rows drawn, {len(rows)} in all")
    return 0


if __name__ == "__main__":
    sys.exit(main())
