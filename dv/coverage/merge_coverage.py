#!/usr/bin/env python3
"""Merge Verilator coverage data and check lines, branches and cover points."""
import argparse
import os
import re
import subprocess
import sys
import tempfile
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
NOT_MEASURED = ("rtl/checkers/", "rtl/pkg/", "rtl/if/")
PLAN = ROOT / "doc" / "verification.rst"
POINT = re.compile(r"^C '(.*)' (\d+)$")


class CoverageError(Exception):
    pass


def relative(name):
    path = Path(name)
    if not path.is_absolute():
        return os.path.normpath(name)
    try:
        return path.resolve().relative_to(ROOT).as_posix()
    except ValueError:
        raise CoverageError(f"{name}: source outside the repository") from None


def read_points(path, points):
    """Add the counts of one data file to POINTS, keyed by source position and name."""
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path}: not a coverage data file")
    for number, line in enumerate(lines[1:], start=2):
        match = POINT.match(line)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line")
        fields = dict(item.partition("\x02")[::2] for item in match.group(1).split("\x01")[1:])
        if not {"f", "l", "t"} <= fields.keys() or not fields["l"].isdigit():
            raise CoverageError(f"{path}:{number}: point without file, line or type")

        # Instances and parameter variants of one module share a source position
        span = set()
        for part in fields.get("S", fields["l"]).split(","):
            first, _, last = part.partition("-")
            if not first.isdigit() or not (last or first).isdigit():
                raise CoverageError(f"{path}:{number}: bad line span '{part}'")
            span.update(range(int(first), int(last or first) + 1))
        key = (relative(fields["f"]), int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
        entry = points.setdefault(key, [0, set()])
        entry[0] += int(match.group(2))
        entry[1] |= span


def read_exclusions(path):
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        columns = [column.strip() for column in line.split("\t")]
        if len(columns) != 3 or not all(columns):
            raise CoverageError(f"{path}:{number}: expected file, lines or /pattern/ or function NAME, reason")
        name, where, _reason = columns
        exclusion = {"file": name, "where": where, "used": 0}
        if len(where) > 2 and where[0] == where[-1] == "/":
            exclusion["pattern"] = re.compile(where[1:-1])
        elif where.startswith("function "):
            exclusion["range"] = function_lines(name, where.split()[1])
        else:
            first, _, last = where.partition("-")
            if not first.isdigit() or not (last or first).isdigit():
                raise CoverageError(f"{path}:{number}: bad line range '{where}'")
            exclusion["range"] = (int(first), int(last or first))
        exclusions.append(exclusion)
    return exclusions


def function_lines(name, function):
    text = (ROOT / name).read_text().splitlines() if (ROOT / name).is_file() else []
    header = re.compile(rf"\bfunction\b.*\b{re.escape(function)}\b")
    for number, line in enumerate(text, start=1):
        if header.search(line):
            for end, closing in enumerate(text[number - 1:], start=number):
                if re.search(r"\bendfunction\b", closing):
                    return (number, end)
    raise CoverageError(f"{name}: no function {function}")


def excluded(exclusions, sources, name, number):
    for exclusion in exclusions:
        if exclusion["file"] != name:
            continue
        if "range" in exclusion:
            first, last = exclusion["range"]
            hit = first <= number <= last
        else:
            if name not in sources:
                sources[name] = (ROOT / name).read_text().splitlines()
            hit = number <= len(sources[name]) and bool(exclusion["pattern"].search(sources[name][number - 1]))
        if hit:
            exclusion["used"] += 1
            return True
    return False


def measure(points, exclusions):
    """Per unit: lines hit, lines, branches hit, branches."""
    sources = {}
    lines = {}
    units = defaultdict(lambda: [0, 0, 0, 0])
    for (name, line, _column, kind, _comment), (count, span) in points.items():
        if kind not in ("line", "branch") or not name.startswith("rtl/") or name.startswith(NOT_MEASURED):
            continue
        if kind == "branch" and not excluded(exclusions, sources, name, line):
            units[name.split("/")[1]][3] += 1
            units[name.split("/")[1]][2] += count > 0
        for number in span:
            lines[(name, number)] = max(lines.get((name, number), 0), count)
    for (name, number), count in lines.items():
        if not excluded(exclusions, sources, name, number):
            units[name.split("/")[1]][1] += 1
            units[name.split("/")[1]][0] += count > 0
    return units


def planned_covers():
    """Cover point names in the cover-point table of the verification plan."""
    text = PLAN.read_text()
    start = text.find("\nCover points\n")
    if start < 0:
        raise CoverageError(f"{PLAN.name}: no Cover points section")
    section = re.split(r"\n\S[^\n]*\n[-=]{3,}\n", text[start + 1:])[0]
    rows = re.findall(r"^   \* - (``c_\w+``.*)$", section, re.MULTILINE)
    names = [name for row in rows for name in re.findall(r"``(c_\w+)``", row)]
    if not names:
        raise CoverageError(f"{PLAN.name}: no cover points listed")
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report(args):
    problems = []
    points = {}
    for target in args.targets:
        if (args.data / f"{target}.failed").exists():
            problems.append(f"{target}: the test target failed")
        files = sorted((args.data / target).glob("*.dat"))
        if not files:
            problems.append(f"{target}: no coverage data")
        for path in files:
            read_points(path, points)

    exclusions = read_exclusions(args.exclusions)
    units = measure(points, exclusions)
    problems += [f"exclusion {item['file']} {item['where']} matches no point" for item in exclusions
                 if not item["used"]]

    print(f"{'unit':<12} {'lines':>19} {'branches':>19}")
    total = [0, 0, 0, 0]
    for unit, counts in sorted(units.items()):
        total = [a + b for a, b in zip(total, counts)]
        print(f"{unit:<12} {counts[0]:>5} of {counts[1]:<5} {percent(*counts[:2]):5.1f}% "
              f"{counts[2]:>5} of {counts[3]:<5} {percent(*counts[2:]):5.1f}%")

    # Every cover point built must be hit, and every planned one must be built
    covers = defaultdict(int)
    files = defaultdict(set)
    for (name, _line, _column, kind, comment), (count, _span) in points.items():
        if kind == "user":
            covers[comment] += count
            files[comment].add(name)
    problems += [f"cover point {name} is in {len(files[name])} files" for name in files if len(files[name]) > 1]
    print(f"\n{'cover point':<36} {'hits':>10}")
    for name in sorted(set(covers) | set(planned_covers())):
        print(f"{name:<36} {covers[name] if name in covers else 'not built':>10}")
        if not covers.get(name):
            problems.append(f"cover point {name} {'never hit' if name in covers else 'is in no test build'}")

    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    if line_percent < args.minimum:
        problems.append(f"line coverage {line_percent:.1f}% is below {args.minimum}%")
    if branch_percent < args.minimum:
        problems.append(f"branch coverage {branch_percent:.1f}% is below {args.minimum}%")
    print()
    for problem in problems:
        print(f"FAIL {problem}")
    hit = sum(1 for name in covers if covers[name])
    print(f"coverage: lines {line_percent:.1f}% branches {branch_percent:.1f}% "
          f"cover points {hit} of {len(set(covers) | set(planned_covers()))}")
    return 1 if problems else 0


def run(args):
    """Run one simulation with its coverage data going to a new file in FOLDER."""
    args.folder.mkdir(parents=True, exist_ok=True)
    handle, name = tempfile.mkstemp(suffix=".dat", prefix=Path(args.command[0]).name + "_", dir=args.folder)
    os.close(handle)
    os.unlink(name)
    return subprocess.call(args.command + [f"+verilator+coverage+file+{name}"])


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(required=True)
    summary = commands.add_parser("report")
    summary.add_argument("--data", type=Path, required=True)
    summary.add_argument("--exclusions", type=Path, default=ROOT / "dv/coverage/exclusions.tsv")
    summary.add_argument("--minimum", type=float, default=90.0)
    summary.add_argument("targets", nargs="+")
    summary.set_defaults(handler=report)
    wrapper = commands.add_parser("run")
    wrapper.add_argument("folder", type=Path)
    wrapper.add_argument("command", nargs=argparse.REMAINDER)
    wrapper.set_defaults(handler=run)

    args = parser.parse_args()
    try:
        return args.handler(args)
    except (CoverageError, OSError) as error:
        print(f"FAIL {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
