#!/usr/bin/env python3
"""Runs the mutants of one or more tables, each on its own copy of the design."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
PROOFS = ROOT / "dv" / "mutants" / "equiv"
COLUMNS = ["id", "file", "line", "unit", "kind", "old", "new", "test"]
STATUSES = ["killed", "equivalent", "survived", "no-build", "timeout", "gone", "not-run"]
MAX_WAIVERS = 2

# Everything a test reads travels with the copy, since make runs the test there
COPIED = ["Makefile", "tools", "syn", "rtl", "dv", "sw", "doc"]
IGNORED = shutil.ignore_patterns("__pycache__", "*.pyc", "build", "sim_build", "results*.xml")

# A mutant run may take this many times its test's unmodified run, plus a margin in seconds
TIMEOUT_SCALE = 8
TIMEOUT_MARGIN = 180

# cocotb's own line for a finished test that failed
FAILED_TEST = re.compile(r"cocotb\.regression\s+\S+ failed")


def read_rows(path, columns):
    if not path.is_file():
        return []
    return [dict(zip(columns, line.split("\t"))) for line in path.read_text().split("\n")
            if line.strip() and not line.startswith("#") and not line.startswith(columns[0] + "\t")]


def read_tables(paths):
    """Rows of every table, each marked with its table's name; ids must be unique over all of them."""
    rows = []
    for path in paths:
        if not path.is_file():
            sys.exit(f"no mutant table {path}")
        rows += [dict(row, table=path.name) for row in read_rows(path, COLUMNS)]
    seen = set()
    for row in rows:
        if row["id"] in seen:
            sys.exit(f"mutant id {row['id']} is in more than one row")
        seen.add(row["id"])
    return rows


def read_waivers(table_ids):
    waivers = {row["id"]: row.get("reason", "").strip() for row in read_rows(WAIVERS, ["id", "reason"])}
    for name, reason in waivers.items():
        if not reason or name not in table_ids:
            sys.exit(f"waivers: {name} has no reason or is not in the table")
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"waivers: {len(waivers)} waived, at most {MAX_WAIVERS} allowed")
    return waivers


def make_copy(dest):
    shutil.rmtree(dest, ignore_errors=True)
    dest.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, dest / name, ignore=IGNORED)
        elif source.is_file():
            shutil.copy2(source, dest / name)


def apply(row, dest):
    """Patch the copy; returns a note, or None where the line is gone.

    A line that moved is found again by its old text, in its own file first
    and then in the other files of its folder, where a split unit keeps it.
    """
    path = dest / row["file"]
    files = [path] + sorted(other for other in path.parent.glob("*" + path.suffix) if other != path)
    for place in files:
        if not place.is_file():
            continue
        lines = place.read_text().split("\n")
        number = int(row["line"])
        if place != path or not (0 < number <= len(lines) and lines[number - 1] == row["old"]):
            hits = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
            if len(hits) != 1:
                continue
            number = hits[0]
        lines[number - 1] = row["new"]
        place.write_text("\n".join(lines))
        moved = place != path or number != int(row["line"])
        return f"moved to {place.relative_to(dest)}:{number}" if moved else ""
    return None


def stop(process):
    os.killpg(process.pid, signal.SIGTERM)
    try:
        process.wait(timeout=30)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()


def run_test(dest, test, make_args, timeout, log_path, fail_fast=False):
    """Run TEST on the copy; returns make's exit code, None after a time-out, or "failed".

    With fail_fast the run stops at the first test that cocotb reports as
    failed, because that already kills the mutant and a broken design often
    makes every later test wait for its own time limit.
    """
    # The caller's make variables must not reach the copy through MAKEFLAGS
    env = {name: value for name, value in os.environ.items()
           if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    command = ["make", "-C", str(dest), test, f"BUILD={dest / 'build'}", *make_args]
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, cwd=dest, env=env,
                                   start_new_session=True)
    with open(log_path, errors="replace") as reader:
        tail = ""
        while True:
            try:
                return process.wait(timeout=2), time.monotonic() - start
            except subprocess.TimeoutExpired:
                pass
            text = tail + reader.read()
            tail = text[-300:]
            if fail_fast and FAILED_TEST.search(text):
                stop(process)
                return "failed", time.monotonic() - start
            if time.monotonic() - start > timeout:
                stop(process)
                return None, time.monotonic() - start


def judge(code, dest):
    """A failed test, the cycle watchdog included, kills; a build error or a time-out never does."""
    if code is None:
        return "timeout"
    if code == "failed":
        return "killed"
    if code == 0:
        return "survived"
    failed = 0
    for path in dest.rglob("results*.xml"):
        try:
            cases = ET.parse(path).getroot().iter("testcase")
        except ET.ParseError:
            continue
        failed += sum(1 for case in cases if case.find("failure") is not None or case.find("error") is not None)
    return "killed" if failed else "no-build"


def prove_equivalent(row, gold, dest, build_dir, timeout):
    """Runs the row's eqy proof, unmodified copy against the mutant; None when it has none."""
    template = PROOFS / f"{row['id']}.eqy"
    if not template.is_file():
        return None
    work = build_dir / f"{row['id']}_eqy"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    (work / "proof.eqy").write_text(template.read_text().replace("@GOLD@", str(gold)).replace("@GATE@", str(dest)))
    with open(build_dir / f"{row['id']}_eqy.log", "w") as log:
        try:
            return subprocess.run(["eqy", "-f", "proof.eqy"], stdout=log, stderr=subprocess.STDOUT, cwd=work,
                                  timeout=timeout).returncode == 0
        except subprocess.TimeoutExpired:
            return False


def run_baseline(test, build_dir, make_args, timeout):
    dest = build_dir / f"base_{test}"
    make_copy(dest)
    code, seconds = run_test(dest, test, make_args, timeout, build_dir / f"base_{test}.log")
    shutil.rmtree(dest / "build", ignore_errors=True)
    return code, seconds


def run_mutant(row, build_dir, make_args, timeout, waivers):
    dest = build_dir / row["id"]
    make_copy(dest)
    gold = build_dir / f"{row['id']}_gold"
    if (PROOFS / f"{row['id']}.eqy").is_file():
        shutil.rmtree(gold, ignore_errors=True)
        shutil.copytree(dest, gold)

    result = {"id": row["id"], "table": row["table"], "unit": row["unit"], "kind": row["kind"],
              "test": row["test"], "seconds": 0}
    note = apply(row, dest)
    if note is None:
        return dict(result, status="gone", note=f"line gone from {row['file']}")
    code, seconds = run_test(dest, row["test"], make_args, timeout, build_dir / f"{row['id']}.log", fail_fast=True)
    status = judge(code, dest)
    if status == "survived":
        proved = prove_equivalent(row, gold, dest, build_dir, timeout)
        if proved is not None:
            status = "equivalent" if proved else status
            note = "; ".join(filter(None, [note, "eqy proof " + ("passed" if proved else "failed")]))
    if status == "survived" and row["id"] in waivers:
        note = "; ".join(filter(None, [note, f"waived: {waivers[row['id']]}"]))
    shutil.rmtree(dest / "build", ignore_errors=True)
    return dict(result, status=status, seconds=round(seconds), note=note)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="mutant ids; all rows when none is given")
    parser.add_argument("--table", action="append", type=Path, default=[],
                        help="mutant table, may be given more than once; dv/mutants/mutants.tsv when none is")
    parser.add_argument("--unit", action="append", default=[], help="only the rows of this unit")
    parser.add_argument("--build-dir", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("-j", "--jobs", type=int, default=1, help="test runs at once")
    parser.add_argument("--timeout", type=float, default=3600.0, help="wall clock per test run, seconds")
    parser.add_argument("--make-arg", action="append", default=[], help="extra make argument, e.g. SIM=verilator")
    parser.add_argument("--dry-run", action="store_true", help="copy and patch each row, run nothing")
    args = parser.parse_args()

    rows = read_tables([path.resolve() for path in args.table] or [TABLE])
    tables = list(dict.fromkeys(row["table"] for row in rows))
    table_ids = {row["id"] for row in rows}
    unknown = sorted(set(args.ids) - table_ids)
    if unknown:
        sys.exit(f"unknown mutant ids: {' '.join(unknown)}")
    rows = [row for row in rows if (not args.ids or row["id"] in args.ids) and (not args.unit or row["unit"] in args.unit)]
    if not rows:
        sys.exit("no mutant selected")
    waivers = read_waivers(table_ids)
    build_dir = args.build_dir.resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    jobs = max(1, args.jobs)

    if args.dry_run:
        gone = 0
        for row in rows:
            make_copy(build_dir / row["id"])
            note = apply(row, build_dir / row["id"])
            gone += note is None
            print(f"{row['id']}\t{row['file']}:{row['line']}\t{'gone' if note is None else 'applies'}"
                  f"{' (' + note + ')' if note else ''}")
        print(f"{len(rows) - gone} apply, {gone} gone")
        return 1 if gone else 0

    # Parallel runs share the cores between their compiles
    make_args = list(args.make_arg)
    if jobs > 1 and not any(arg.startswith("JOBS=") for arg in make_args):
        make_args.append(f"JOBS={max(1, (os.cpu_count() or 1) // jobs)}")

    # Every test must pass on an unmodified copy, or no kill against it means anything
    tests = sorted({row["test"] for row in rows})
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        baselines = dict(zip(tests, pool.map(lambda test: run_baseline(test, build_dir, make_args, args.timeout),
                                             tests)))
    results = {}
    for test, (code, seconds) in baselines.items():
        state = "passes" if code == 0 else f"fails ({'timeout' if code is None else f'exit {code}'})"
        print(f"{test} {state} on the unmodified copy in {seconds:.0f} s", flush=True)
    for row in rows:
        if baselines[row["test"]][0] != 0:
            results[row["id"]] = {"id": row["id"], "table": row["table"], "unit": row["unit"], "kind": row["kind"],
                                  "test": row["test"], "status": "not-run", "seconds": 0,
                                  "note": "test fails on the unmodified copy"}

    # The mutants of the slowest tests start first
    runnable = sorted((row for row in rows if row["id"] not in results),
                      key=lambda row: -baselines[row["test"]][1])

    def one(row):
        timeout = min(args.timeout, TIMEOUT_SCALE * baselines[row["test"]][1] + TIMEOUT_MARGIN)
        result = run_mutant(row, build_dir, make_args, timeout, waivers)
        print(f"{result['id']}\t{result['unit']}\t{result['test']}\t{result['status']}\t{result['note']}", flush=True)
        return result

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for result in pool.map(one, runnable):
            results[result["id"]] = result

    columns = ["id", "table", "unit", "kind", "test", "status", "seconds", "note"]
    ordered = sorted(results.values(), key=lambda result: (tables.index(result["table"]), result["id"][0],
                                                           int(result["id"][1:])))
    (build_dir / "results.tsv").write_text("\n".join(["\t".join(columns)] + [
        "\t".join(str(result[column]) for column in columns) for result in ordered]) + "\n")

    # Summary, one line per table
    for table in tables:
        part = [result for result in ordered if result["table"] == table]
        counts = {status: sum(1 for result in part if result["status"] == status) for status in STATUSES}
        waived = [result["id"] for result in part if result["status"] == "survived" and result["id"] in waivers]
        print(f"{table}: {counts['killed']} killed, {counts['equivalent']} equivalent, {counts['survived']} "
              f"survived ({len(waived)} waived), {counts['no-build']} no-build, {counts['timeout']} timeout, "
              f"{counts['gone']} gone, {counts['not-run']} not run")
    counts = {status: sum(1 for result in ordered if result["status"] == status) for status in STATUSES}
    waived = [result["id"] for result in ordered if result["status"] == "survived" and result["id"] in waivers]
    for result in ordered:
        name, status = result["id"], result["status"]
        if status in ("gone", "no-build"):
            print(f"{name}: {status}, the row leaves the table (see {build_dir / (name + '.log')})")
        elif status == "timeout":
            print(f"{name}: wall-clock time-out, no kill (see {build_dir / (name + '.log')})")
        elif status == "survived" and name not in waivers:
            print(f"{name}: survived, needs a new test or an equivalence proof")
        elif status == "not-run":
            print(f"{name}: not run, {result['test']} fails on the unmodified copy")
    passed = counts["killed"] + counts["equivalent"] + len(waived)
    print(f"{passed} passed, {len(ordered) - passed} failed")
    return 0 if passed == len(ordered) else 1


if __name__ == "__main__":
    sys.exit(main())
