#!/usr/bin/env python3
"""Counts cocotb results: `test_summary.py RESULTS TARGET...`, `--check FILE.xml` or
`--collect STAMP DEST ROOT...`."""
import re
import shutil
import sys
import xml.etree.ElementTree as ET
from pathlib import Path


def read_cases(path):
    """Return (name, passed) per testcase of one cocotb results file."""
    cases = []
    for case in ET.parse(path).getroot().iter("testcase"):
        failed = case.find("failure") is not None or case.find("error") is not None
        cases.append((f"{case.get('classname')}.{case.get('name')}", not failed))
    return cases


def check(path):
    path = Path(path)
    if not path.is_file():
        print(f"{path}: no results, the simulation did not finish")
        return 1
    cases = read_cases(path)
    failed = [name for name, ok in cases if not ok]
    for name in failed:
        print(f"FAIL {name}")
    if not cases:
        print(f"{path}: no test ran")
        return 1
    return 1 if failed else 0


def build_name(path):
    """Name of the build that wrote a results file.

    cocotb_run writes results.xml into a folder named after its run, and the
    Python runners write results_<name>.xml.
    """
    if path.name == "results.xml":
        return path.parent.name
    return path.stem.removeprefix("results_")


def collect(stamp, dest, roots):
    """Copy the cocotb results files written since STAMP under ROOTS into DEST,
    each named after its build."""
    since = Path(stamp).stat().st_mtime
    dest = Path(dest).resolve()
    found = sorted({p.resolve() for root in roots for p in Path(root).rglob("results*.xml")})
    taken = set()
    for path in found:
        if ".git" in path.parts or dest in path.parents:
            continue
        if path.stat().st_mtime <= since:
            continue
        name = build_name(path)
        copy = 1
        while name in taken:
            copy += 1
            name = f"{build_name(path)}_{copy}"
        taken.add(name)
        shutil.copy(path, dest / f"{name}.xml")
    return 0


KNOWN_ISSUES = Path(__file__).resolve().parents[1] / "doc" / "known_issues.rst"


def table_rows(section):
    """Rows of the list-table in SECTION, as lists of cell texts, header
    rows left out."""
    rows = []
    header_rows = 0
    for line in section.splitlines():
        option = re.match(r"^   :header-rows: (\d+)$", line)
        if option:
            header_rows = int(option.group(1))
        elif line.startswith("   * -"):
            rows.append([line[len("   * -"):].strip()])
        elif line.startswith("     -") and rows:
            rows[-1].append(line[len("     -"):].strip())
        elif line.startswith("       ") and rows:
            rows[-1][-1] = f"{rows[-1][-1]} {line.strip()}".strip()
    return rows[header_rows:]


def known_failures():
    """(build, test) pairs listed in the failing-tests table of the known-issues
    list, and the rows that could not be read.

    A row names a build and a test, each as a literal. A row with an empty test
    cell names a make target that fails without a failing test.
    """
    if not KNOWN_ISSUES.is_file():
        return set(), []
    text = KNOWN_ISSUES.read_text()
    start = text.find("\nFailing tests\n")
    if start < 0:
        return set(), []
    end = text.find("\n\n\n", start)
    section = text[start:] if end < 0 else text[start:end]
    listed, unreadable = set(), []
    literal = r"``([\w.\-]+)``"
    for cells in table_rows(section):
        build = re.fullmatch(literal, cells[0])
        test = re.fullmatch(literal, cells[1]) if len(cells) > 1 else None
        if len(cells) != 3 or not build or not (test or cells[1] == ""):
            unreadable.append(" | ".join(cells))
            continue
        listed.add((build.group(1), test.group(1) if test else ""))
    return listed, unreadable


def stamps(results, target):
    """Start and end times of one target, or None."""
    start, end = results / f"{target}.start", results / f"{target}.end"
    if not (start.exists() and end.exists()):
        return None
    return start.stat().st_mtime, end.stat().st_mtime


def summarize(results, targets):
    passed = failed = known = 0
    listed, unreadable = known_failures()
    for row in unreadable:
        print(f"FAIL {KNOWN_ISSUES.name}: unreadable row of Failing tests: {row}")
        failed += 1
    rows = []
    for target in targets:
        files = sorted((results / target).glob("*.xml"))
        target_failed = (results / f"{target}.failed").exists()
        counts = [0, 0]
        counted_failure = False
        for path in files:
            build = path.stem
            try:
                cases = read_cases(path)
            except ET.ParseError:
                print(f"FAIL {target} {build}: unreadable {path.name}")
                failed += 1
                counts[1] += 1
                counted_failure = True
                continue
            for name, ok in cases:
                if ok:
                    passed += 1
                    counts[0] += 1
                    if (build, name) in listed:
                        print(f"PASS {target} {build}: {name} passes but is listed as failing")
                elif (build, name) in listed:
                    print(f"KNOWN FAIL {target} {build}: {name}")
                    known += 1
                    counts[1] += 1
                    counted_failure = True
                else:
                    print(f"FAIL {target} {build}: {name}")
                    failed += 1
                    counts[1] += 1
                    counted_failure = True

        # A target that failed without a failing test (build error, crash, an
        # assertion that the simulator reports apart from cocotb) counts as one
        # failure, and so does a target that left no results at all
        if not counted_failure and (target_failed or not files):
            reason = "target failed" if target_failed else "no results"
            counts[1] += 1
            if (target, "") in listed:
                print(f"KNOWN FAIL {target}: {reason}")
                known += 1
            else:
                print(f"FAIL {target}: {reason}")
                failed += 1
        rows.append((target, counts, stamps(results, target)))

    width = max((len(target) for target in targets), default=6)
    for target, (target_passed, target_failed), times in rows:
        shown = "" if times is None else f"{times[1] - times[0]:8.0f} s"
        print(f"  {target:<{width}}  {target_passed:4d} passed  {target_failed:3d} failed {shown}")
    spans = [span for _, _, span in rows if span]
    if spans:
        wall = max(end for _, end in spans) - min(start for start, _ in spans)
        print(f"  {'elapsed':<{width}}  {wall / 60:.1f} min")
    if passed + failed == 0:
        print("no tests ran")
        failed = 1
    if known:
        print(f"{known} known failures, each listed in doc/known_issues.rst")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) == 3 and sys.argv[1] == "--check":
        sys.exit(check(sys.argv[2]))
    if len(sys.argv) >= 5 and sys.argv[1] == "--collect":
        sys.exit(collect(sys.argv[2], sys.argv[3], sys.argv[4:]))
    if len(sys.argv) >= 2:
        sys.exit(summarize(Path(sys.argv[1]), sys.argv[2:]))
    sys.exit(__doc__)
