#!/usr/bin/env python3
"""Runs the mutants of dv/mutants/mutants.tsv, each on its own copy of the design."""

import argparse
import os
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
COLUMNS = ["id", "file", "line", "unit", "kind", "old", "new", "test"]
RESULT_COLUMNS = ["id", "unit", "kind", "test", "status", "seconds", "note"]
MAX_WAIVERS = 2

# The make files travel with the copy, since make runs the test there
COPIED = ["Makefile", "tools", "syn", "rtl", "dv"]
IGNORED = shutil.ignore_patterns("__pycache__", "*.pyc", "sim_build", "results*.xml")


def read_rows(path, columns):
    rows = []
    if not path.is_file():
        return rows
    for line in path.read_text().split("\n"):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == columns[0]:
            continue
        rows.append(dict(zip(columns, fields)))
    return rows


def read_waivers(table_ids):
    waivers = {}
    for row in read_rows(WAIVERS, ["id", "reason"]):
        if not row.get("reason", "").strip():
            sys.exit(f"waivers: {row['id']} has no reason")
        if row["id"] not in table_ids:
            sys.exit(f"waivers: {row['id']} is not in the table")
        waivers[row["id"]] = row["reason"].strip()
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"waivers: {len(waivers)} waived, at most {MAX_WAIVERS} allowed")
    return waivers


def make_copy(dest):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, dest / name, ignore=IGNORED)
        elif source.is_file():
            shutil.copy2(source, dest / name)


def apply(row, dest):
    """Edit the copy; returns a note, or None where the line is gone."""
    path = dest / row["file"]
    if not path.is_file():
        return None
    lines = path.read_text().split("\n")
    number = int(row["line"])
    note = ""
    if not (0 < number <= len(lines) and lines[number - 1] == row["old"]):
        matches = [i + 1 for i, line in enumerate(lines) if line == row["old"]]
        if len(matches) != 1:
            return None
        number = matches[0]
        note = f"moved to line {number}"
    lines[number - 1] = row["new"]
    path.write_text("\n".join(lines))
    return note


def child_environment():
    # The outer make passes its command-line variables down through MAKEFLAGS.
    # Drop them so that BUILD and friends of the caller never reach the copy.
    env = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        env.pop(name, None)
    return env


def run_test(dest, test, make_args, timeout, log_path):
    """Run TEST on the copy; returns (exit code or None on time-out, seconds)."""
    command = ["make", "-C", str(dest), test, f"BUILD={dest / 'build'}", *make_args]
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, cwd=dest,
                                   env=child_environment(), start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            try:
                process.wait(timeout=30)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
            code = None
    return code, time.monotonic() - start


def failed_testcases(dest):
    """Count the failed testcases in every cocotb results file of the copy."""
    failed = 0
    for path in dest.rglob("results*.xml"):
        try:
            cases = ET.parse(path).getroot().iter("testcase")
        except ET.ParseError:
            continue
        failed += sum(1 for case in cases
                      if case.find("failure") is not None or case.find("error") is not None)
    return failed


def judge(code, dest):
    if code is None:
        return "timeout"
    if code == 0:
        return "survived"
    # A failure that left no failed testcase behind is a build that did not
    # finish, which never counts as a kill.
    return "killed" if failed_testcases(dest) else "no-build"


def write_results(path, results, table_ids):
    merged = {row["id"]: row for row in read_rows(path, RESULT_COLUMNS) if row["id"] in table_ids}
    merged.update(results)
    order = sorted(merged, key=lambda key: int(key[1:]))
    lines = ["\t".join(RESULT_COLUMNS)]
    lines += ["\t".join(str(merged[key].get(column, "")) for column in RESULT_COLUMNS) for key in order]
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="mutant ids; all rows when none is given")
    parser.add_argument("--unit", action="append", default=[], help="only the rows of this unit")
    parser.add_argument("--build-dir", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--timeout", type=float, default=3600.0, help="wall clock per test run, seconds")
    parser.add_argument("--make-arg", action="append", default=[], help="extra make argument, e.g. SIM=verilator")
    parser.add_argument("--dry-run", action="store_true", help="copy and apply each row, run nothing")
    parser.add_argument("--keep", action="store_true", help="keep the build folder of each copy")
    args = parser.parse_args()

    rows = read_rows(TABLE, COLUMNS)
    table_ids = {row["id"] for row in rows}
    unknown = [name for name in args.ids if name not in table_ids]
    if unknown:
        sys.exit(f"unknown mutant ids: {' '.join(unknown)}")
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    if not rows:
        sys.exit("no mutant selected")
    waivers = read_waivers(table_ids)
    build_dir = args.build_dir.resolve()
    build_dir.mkdir(parents=True, exist_ok=True)

    # Dry run
    if args.dry_run:
        gone = 0
        for row in rows:
            dest = build_dir / row["id"]
            make_copy(dest)
            note = apply(row, dest)
            if note is None:
                gone += 1
            status = "gone" if note is None else "applies"
            print(f"{row['id']}\t{row['file']}:{row['line']}\t{status}{' (' + note + ')' if note else ''}")
        print(f"{len(rows) - gone} apply, {gone} gone")
        return 1 if gone else 0

    # Every test must pass on an unmodified copy first, or no kill means anything
    for test in sorted({row["test"] for row in rows}):
        dest = build_dir / f"base_{test}"
        make_copy(dest)
        code, seconds = run_test(dest, test, args.make_arg, args.timeout, build_dir / f"base_{test}.log")
        if not args.keep:
            shutil.rmtree(dest / "build", ignore_errors=True)
        if code != 0:
            print(f"{test} fails on the unmodified copy ({'timeout' if code is None else f'exit {code}'}), "
                  f"see {build_dir / f'base_{test}.log'}")
            return 2
        print(f"{test} passes on the unmodified copy in {seconds:.0f} s")

    # Mutants
    results = {}
    gone = []
    for row in rows:
        dest = build_dir / row["id"]
        make_copy(dest)
        note = apply(row, dest)
        result = {"id": row["id"], "unit": row["unit"], "kind": row["kind"], "test": row["test"]}
        if note is None:
            gone.append(row["id"])
            result.update(status="gone", seconds="0", note=f"line gone from {row['file']}")
        else:
            code, seconds = run_test(dest, row["test"], args.make_arg, args.timeout, build_dir / f"{row['id']}.log")
            status = judge(code, dest)
            if status == "survived" and row["id"] in waivers:
                note = "; ".join(filter(None, [note, f"waived: {waivers[row['id']]}"]))
            result.update(status=status, seconds=f"{seconds:.0f}", note=note)
            if not args.keep:
                shutil.rmtree(dest / "build", ignore_errors=True)
        results[row["id"]] = result
        print(f"{row['id']}\t{row['unit']}\t{row['test']}\t{result['status']}\t{result['note']}", flush=True)
        write_results(build_dir / "results.tsv", results, table_ids)

    # Summary
    counts = {status: sum(1 for r in results.values() if r["status"] == status)
              for status in ("killed", "survived", "no-build", "timeout", "gone")}
    print(f"{counts['killed']} killed, {counts['survived']} survived, {counts['no-build']} no-build, "
          f"{counts['timeout']} timeout")
    for name in gone:
        print(f"{name}: line gone, the row leaves the table")
    for name, result in results.items():
        if result["status"] == "no-build":
            print(f"{name}: does not build, the row leaves the table (see {build_dir / (name + '.log')})")
    print(f"{counts['killed']} passed, {len(results) - counts['killed']} failed")

    open_survivors = [name for name, r in results.items() if r["status"] == "survived" and name not in waivers]
    for name in open_survivors:
        print(f"{name}: survived, needs a new test or an equivalence proof")
    unresolved = counts["timeout"] + counts["no-build"] + counts["gone"]
    return 1 if open_survivors or unresolved else 0


if __name__ == "__main__":
    sys.exit(main())
