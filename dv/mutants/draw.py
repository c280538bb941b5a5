#!/usr/bin/env python3
"""Draws one-line RTL mutants into dv/mutants/mutants.tsv."""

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

# The matcher is built inside the table's testbench, and the registers have none of their own
TESTS = {"rsp_match": "test_unit_ort", "regs": "test_regs"}

CONTROL_WORDS = {"state", "phase", "valid", "vld", "ready", "rdy", "en", "enable", "ptr", "pointer",
                 "cnt", "count", "counter", "credit", "credits"}

# Faults in order of preference: the first that fits the expression is taken
FAULTS = [
    (r"(?<![=!<>])==(?!=)", "!="),
    (r"!=(?!=)", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<])<(?![<=])", "<="),
    (r"(?<![<>=!])<=", "<"),
    (r"(?<![>])>=", ">"),
    (r"(?<![->])>(?![>=])", ">="),
    (r"(?<![A-Z0-9_] \+ )(?<=\+ )(1'b1|1)(?![\w'])", "2'b10"),
    (r"(?<![A-Z0-9_] - )(?<=- )(1'b1|1)(?![\w'])", "2'b10"),
    (r"~(?=[\w({])", ""),
    (r"!(?=[\w({])", ""),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![|])\|(?![|=>])", "&"),
    (r"(?<![&])&(?![&=])", "|"),
    (r"(?<![~])\^(?![~=])", "&"),
]

SKIPPED = re.compile(r"^\s*(`|import\b|localparam\b|parameter\b|typedef\b|input\b|output\b|inout\b|logic\b|"
                     r"wire\b|genvar\b|module\b|function\b|task\b|for\b|\.|\)|assert\b|assume\b|cover\b|\$)")
BLOCKS = {"property": "endproperty", "sequence": "endsequence", "covergroup": "endgroup"}
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case)\s*\((?P<expr>.*)\)\s*(begin)?\s*$")
ASSIGNMENT = re.compile(r"^\s*(assign\s+)?(?P<target>[\w\[\]:.+\-' ]+?)\s*(<=|=)\s*(?P<expr>.+);\s*$")


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", lambda match: re.sub(r"[^\n]", " ", match.group(0)), text, flags=re.DOTALL)
    return re.sub(r"//.*", "", text)


def is_control(target):
    return any(word in CONTROL_WORDS for word in re.split(r"[^a-z0-9]+", target.lower()))


def mutate(line, start, end):
    """The line with the first fitting fault applied between columns START and END."""
    for pattern, replacement in FAULTS:
        found = re.compile(pattern).search(line, start, end)
        if found:
            return line[:found.start()] + replacement + line[found.end():]
    return None


def line_candidates(path):
    """Yield (line, kind, old, new) for every condition or assignment that takes a fault."""
    lines = path.read_text().split("\n")
    code = strip_comments("\n".join(lines)).split("\n")
    block_end = None
    for number, text in enumerate(code, 1):
        word = text.split()[0] if text.split() else ""
        if block_end:
            block_end = None if word == block_end else block_end
            continue
        if word in BLOCKS:
            block_end = BLOCKS[word]
            continue
        # Faults in a reset condition fail every test at once and tell us nothing
        if not text.strip() or SKIPPED.match(text) or "rst_n" in text or "unused" in text:
            continue
        condition = CONDITION.match(text)
        assignment = None if condition else ASSIGNMENT.match(text)
        if condition:
            kind, match = "control", condition
        elif assignment:
            kind, match = ("control" if is_control(assignment.group("target")) else "data"), assignment
        else:
            continue
        new = mutate(lines[number - 1], match.start("expr"), match.end("expr"))
        if new is not None and new != lines[number - 1]:
            yield number, kind, lines[number - 1], new


def shuffle(items, seed):
    """GNU shuf with a random source made from the seed, so a draw can be repeated."""
    data = b"".join(hashlib.sha256(f"{seed}:{index}".encode()).digest() for index in range(1 << 15))
    with tempfile.NamedTemporaryFile(prefix="atl_mutants_seed_") as source:
        source.write(data)
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(items) + "\n",
                                capture_output=True, text=True, check=True)
    return result.stdout.split("\n")[:-1]


def pick(order, candidates, count, taken_units):
    """Half control and half data, with every unit given its minimum first."""
    quota = {"control": count // 2, "data": count - count // 2}
    per_unit = Counter(taken_units)
    chosen = []
    for first_pass in (True, False):
        for key in order:
            unit, kind = candidates[key]["unit"], candidates[key]["kind"]
            if key in chosen or quota[kind] == 0 or (first_pass and per_unit[unit] >= MIN_PER_UNIT):
                continue
            chosen.append(key)
            quota[kind] -= 1
            per_unit[unit] += 1
    if any(quota.values()):
        sys.exit(f"draw: not enough candidate lines, {quota} still wanted")
    return chosen


def read_table():
    lines = TABLE.read_text().split("\n")
    rows = [dict(zip(COLUMNS, line.split("\t"))) for line in lines
            if line and not line.startswith("#") and not line.startswith("id\t")]
    return [line for line in lines if line.startswith("#")], rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", default=DEFAULT_SEED)
    parser.add_argument("--add", type=int, metavar="N", help="draw N more rows onto the existing table")
    args = parser.parse_args()

    comments, rows, count = [HEADER], [], DEFAULT_COUNT
    if TABLE.exists():
        if not args.add:
            sys.exit(f"draw: {TABLE.relative_to(ROOT)} exists, rows are only added (--add N)")
        comments, rows = read_table()
        count = args.add
    used = {(row["file"], row["old"]) for row in rows}

    candidates = {}
    for unit in UNITS:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            relative = path.relative_to(ROOT).as_posix()
            for number, kind, old, new in line_candidates(path):
                if (relative, old) not in used and "\t" not in old:
                    candidates[f"{relative}:{number}"] = {"file": relative, "line": str(number), "unit": unit,
                                                          "kind": kind, "old": old, "new": new}

    chosen = pick(shuffle(sorted(candidates), args.seed), candidates, count, [row["unit"] for row in rows])
    chosen.sort(key=lambda key: (UNITS.index(candidates[key]["unit"]), candidates[key]["file"],
                                 int(candidates[key]["line"])))
    first = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for offset, key in enumerate(chosen):
        row = dict(candidates[key], id=f"m{first + offset:02d}")
        row["test"] = TESTS.get(row["unit"], f"test_unit_{row['unit']}")
        rows.append(row)

    note = f"# drawn with draw.py --seed {args.seed}" + (f", rows from m{first:02d} with --add {count}" if args.add else "")
    lines = comments + [note, "\t".join(COLUMNS)] + ["\t".join(row[column] for column in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")
    print(f"{TABLE.relative_to(ROOT)}: {len(chosen)} rows drawn, {len(rows)} in all")
    return 0


if __name__ == "__main__":
    sys.exit(main())
