#!/usr/bin/env python3
"""Merges Verilator coverage data and checks line, branch and cover-point coverage of the RTL."""
import argparse
import os
import re
import shutil
import subprocess
import sys
import tempfile
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
MEASURED = "rtl/"
NOT_MEASURED = ("rtl/checkers/", "rtl/pkg/", "rtl/if/")
CHECKERS = "rtl/checkers/"
POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER = re.compile(r"\bcover\s+property\b")
LABEL = re.compile(r"^\s*(\w+)\s*:\s*$")


class CoverageError(Exception):
    pass


def relative(name):
    path = Path(name)
    if path.is_absolute():
        try:
            return path.resolve().relative_to(ROOT).as_posix()
        except ValueError:
            raise CoverageError(f"{name}: source outside the repository") from None
    return os.path.normpath(name)


def read_points(path, points):
    """Add the points of one data file to POINTS, keyed by source position."""
    text = path.read_text()
    lines = text.splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path}: not a coverage data file")
    for number, line in enumerate(lines[1:], start=2):
        match = POINT.match(line)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line")

        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if "f" not in fields or "l" not in fields or "t" not in fields:
            raise CoverageError(f"{path}:{number}: point without file, line or type")

        # Instances and parameter variants of one module share a source position
        key = (relative(fields["f"]), int(fields["l"]), fields.get("n", ""),
               fields["t"], fields.get("o", ""))
        span = set()
        for part in fields.get("S", fields["l"]).split(","):
            first, _, last = part.partition("-")
            if not first.isdigit() or (last and not last.isdigit()):
                raise CoverageError(f"{path}:{number}: bad line span '{part}'")
            span.update(range(int(first), int(last or first) + 1))
        entry = points.setdefault(key, [0, set()])
        entry[0] += int(match.group(2))
        entry[1] |= span


def read_exclusions(path):
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        columns = line.split("\t")
        if len(columns) != 3 or not all(column.strip() for column in columns):
            raise CoverageError(f"{path}:{number}: expected file, lines or /pattern/, reason")
        name, where, reason = (column.strip() for column in columns)
        if where.startswith("/") and where.endswith("/") and len(where) > 2:
            exclusions.append({"file": name, "pattern": re.compile(where[1:-1]),
                               "reason": reason, "where": where, "used": 0})
        elif where.startswith("function "):
            exclusions.append({"file": name, "range": function_lines(name, where.split()[1]),
                               "reason": reason, "where": where, "used": 0})
        else:
            first, _, last = where.partition("-")
            if not first.isdigit() or (last and not last.isdigit()):
                raise CoverageError(f"{path}:{number}: bad line range '{where}'")
            exclusions.append({"file": name, "range": (int(first), int(last or first)),
                               "reason": reason, "where": where, "used": 0})
    return exclusions


def function_lines(name, function):
    """Lines of one function, from its header to its endfunction."""
    path = ROOT / name
    text = path.read_text().splitlines() if path.is_file() else []
    header = re.compile(rf"\bfunction\b.*\b{re.escape(function)}\b")
    for number, line in enumerate(text, start=1):
        if header.search(line):
            for end, closing in enumerate(text[number - 1:], start=number):
                if re.search(r"\bendfunction\b", closing):
                    return (number, end)
    raise CoverageError(f"{name}: no function {function}")


class Sources:
    def __init__(self):
        self.cache = {}

    def line(self, name, number):
        if name not in self.cache:
            path = ROOT / name
            self.cache[name] = path.read_text().splitlines() if path.is_file() else []
        text = self.cache[name]
        return text[number - 1] if 0 < number <= len(text) else ""


def excluded(exclusions, sources, name, number):
    for exclusion in exclusions:
        if exclusion["file"] != name:
            continue
        if "range" in exclusion:
            first, last = exclusion["range"]
            hit = first <= number <= last
        else:
            hit = bool(exclusion["pattern"].search(sources.line(name, number)))
        if hit:
            exclusion["used"] += 1
            return True
    return False


def unit_of(name):
    return name.split("/")[1]


def measure(points, exclusions):
    """Return per-unit [lines hit, lines, branches hit, branches]."""
    sources = Sources()
    line_counts = {}
    branches = []
    for (name, line, _column, kind, _comment), (count, span) in points.items():
        if not name.startswith(MEASURED) or name.startswith(NOT_MEASURED):
            continue
        if kind == "branch":
            if not excluded(exclusions, sources, name, line):
                branches.append((name, count))
        if kind in ("line", "branch"):
            for number in span:
                position = (name, number)
                line_counts[position] = max(line_counts.get(position, 0), count)

    units = defaultdict(lambda: [0, 0, 0, 0])
    for (name, number), count in line_counts.items():
        if excluded(exclusions, sources, name, number):
            continue
        units[unit_of(name)][1] += 1
        units[unit_of(name)][0] += count > 0
    for name, count in branches:
        units[unit_of(name)][3] += 1
        units[unit_of(name)][2] += count > 0
    return units, line_counts


def expected_covers():
    """Every cover property written in the checkers, as (file, line, label)."""
    covers = []
    for path in sorted((ROOT / CHECKERS).glob("*.sv")):
        text = path.read_text().splitlines()
        for number, line in enumerate(text, start=1):
            if COVER.search(line.split("//")[0]):
                label = LABEL.match(text[number - 2]) if number > 1 else None
                covers.append((path.relative_to(ROOT).as_posix(), number,
                               label.group(1) if label else ""))
    return covers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(args):
    problems = []

    # Data of every test target
    points = {}
    for target in args.targets:
        folder = args.data / target
        if (args.data / f"{target}.failed").exists():
            problems.append(f"{target}: the test target failed")
        files = sorted(folder.glob("*.dat")) if folder.is_dir() else []
        if not files:
            problems.append(f"{target}: no coverage data, the tests did not run")
        for path in files:
            read_points(path, points)

    exclusions = read_exclusions(args.exclusions)
    units, _ = measure(points, exclusions)
    for exclusion in exclusions:
        if not exclusion["used"]:
            problems.append(f"exclusion {exclusion['file']} {exclusion['where']} matches no point")

    # Per unit
    print(f"{'unit':<12} {'lines':>15} {'branches':>17}")
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        line_hit, lines, branch_hit, branch_count = units[unit]
        total = [a + b for a, b in zip(total, units[unit])]
        print(f"{unit:<12} {line_hit:>5}/{lines:<5} {percent(line_hit, lines):5.1f}% "
              f"{branch_hit:>5}/{branch_count:<5} {percent(branch_hit, branch_count):5.1f}%")
    if not units:
        problems.append("no RTL coverage points")

    # Cover properties, matched by checker file and line
    user_counts = defaultdict(int)
    seen = set()
    for (name, line, _column, kind, _comment), (count, _span) in points.items():
        if kind == "user":
            user_counts[(name, line)] += count
            seen.add((name, line))
    print()
    print(f"{'cover point':<40} {'hits':>10}")
    for name, line, label in expected_covers():
        title = f"{Path(name).stem}.{label or line}"
        if (name, line) not in seen:
            print(f"{title:<40} {'not built':>10}")
            problems.append(f"cover point {title} is in no test build")
        else:
            print(f"{title:<40} {user_counts[(name, line)]:>10}")
            if not user_counts[(name, line)]:
                problems.append(f"cover point {title} never hit")

    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    if line_percent < args.minimum:
        problems.append(f"line coverage {line_percent:.1f}% is below {args.minimum}%")
    if branch_percent < args.minimum:
        problems.append(f"branch coverage {branch_percent:.1f}% is below {args.minimum}%")

    print()
    for problem in problems:
        print(f"FAIL {problem}")
    print(f"coverage: lines {line_percent:.1f}% branches {branch_percent:.1f}%")
    return 1 if problems else 0


def missed(args):
    """List the RTL lines and branches that no test reached."""
    points = {}
    for path in args.files:
        read_points(path, points)
    exclusions = read_exclusions(args.exclusions)
    sources = Sources()
    _, line_counts = measure(points, exclusions)
    for (name, number), count in sorted(line_counts.items()):
        if not count and not excluded(exclusions, sources, name, number):
            print(f"line   {name}:{number}: {sources.line(name, number).strip()}")
    for (name, line, _column, kind, comment), (count, _span) in sorted(points.items()):
        if (kind == "branch" and not count and name.startswith(MEASURED)
                and not name.startswith(NOT_MEASURED)
                and not excluded(exclusions, sources, name, line)):
            print(f"branch {name}:{line} {comment}: {sources.line(name, line).strip()}")
    return 0


def run(args):
    """Run one simulation and write its coverage data to a new file in FOLDER."""
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    args.folder.mkdir(parents=True, exist_ok=True)
    handle, name = tempfile.mkstemp(suffix=".dat", prefix=Path(command[0]).name + "_",
                                    dir=args.folder)
    os.close(handle)
    os.unlink(name)
    return subprocess.call(command + [f"+verilator+coverage+file+{name}"])


def collect(args):
    """Move the data files written since STAMP under the build folders into DEST."""
    since = args.stamp.stat().st_mtime
    args.dest.mkdir(parents=True, exist_ok=True)
    found = sorted({path.resolve() for folder in args.folders if folder.is_dir()
                    for path in folder.rglob("*.dat")})
    for number, path in enumerate(found):
        if args.dest.resolve() in path.parents or path.name.endswith("verFiles.dat"):
            continue
        if path.stat().st_mtime > since:
            shutil.move(path, args.dest / f"{number:03d}_{path.name}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command_name", required=True)

    summary = commands.add_parser("report")
    summary.add_argument("--data", type=Path, required=True)
    summary.add_argument("--exclusions", type=Path, default=ROOT / "dv/coverage/exclusions.tsv")
    summary.add_argument("--minimum", type=float, default=90.0)
    summary.add_argument("targets", nargs="+")
    summary.set_defaults(handler=report)

    listing = commands.add_parser("missed")
    listing.add_argument("--exclusions", type=Path, default=ROOT / "dv/coverage/exclusions.tsv")
    listing.add_argument("files", type=Path, nargs="+")
    listing.set_defaults(handler=missed)

    wrapper = commands.add_parser("run")
    wrapper.add_argument("folder", type=Path)
    wrapper.add_argument("command", nargs=argparse.REMAINDER)
    wrapper.set_defaults(handler=run)

    gather = commands.add_parser("collect")
    gather.add_argument("stamp", type=Path)
    gather.add_argument("dest", type=Path)
    gather.add_argument("folders", type=Path, nargs="+")
    gather.set_defaults(handler=collect)

    args = parser.parse_args()
    try:
        return args.handler(args)
    except CoverageError as error:
        print(f"FAIL {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
