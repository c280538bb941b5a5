#!/usr/bin/env python3
"""Runs the mutants of dv/mutants/mutants.tsv, each on its own copy of the design."""

import argparse
import concurrent.futures
import os
import re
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
PROOFS = ROOT / "dv" / "mutants" / "equiv"
COLUMNS = ["id", "file", "line", "unit", "kind", "old", "new", "test"]
RESULT_COLUMNS = ["id", "unit", "kind", "test", "status", "seconds", "note"]
MAX_WAIVERS = 2

# Everything a test reads travels with the copy, since make runs the test there
COPIED = ["Makefile", "tools", "syn", "rtl", "dv", "sw", "doc"]
IGNORED = shutil.ignore_patterns("__pycache__", "*.pyc", "build", "sim_build", "results*.xml")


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


def find_line(path, text):
    """Line number of the one line equal to TEXT in PATH, or None."""
    matches = [i + 1 for i, line in enumerate(path.read_text().split("\n")) if line == text]
    return matches[0] if len(matches) == 1 else None


def locate(row, dest):
    """Find the row's line in the copy; returns (path, line, note) or None where it is gone."""
    path = dest / row["file"]
    number = int(row["line"])
    if path.is_file():
        lines = path.read_text().split("\n")
        if 0 < number <= len(lines) and lines[number - 1] == row["old"]:
            return path, number, ""
        found = find_line(path, row["old"])
        if found:
            return path, found, f"moved to line {found}"

    # A unit that was split keeps the line in another file of its own folder
    folder = path.parent
    if not folder.is_dir():
        return None
    hits = []
    for other in sorted(folder.glob("*" + path.suffix)):
        if other == path:
            continue
        found = find_line(other, row["old"])
        if found:
            hits.append((other, found))
    if len(hits) != 1:
        return None
    other, found = hits[0]
    return other, found, f"moved to {other.relative_to(dest)}:{found}"


def apply(row, dest):
    """Edit the copy; returns a note, or None where the line is gone."""
    place = locate(row, dest)
    if place is None:
        return None
    path, number, note = place
    lines = path.read_text().split("\n")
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


# cocotb's own line for a finished test that failed
FAILED_TEST = re.compile(r"cocotb\.regression\s+\S+ failed")
FAILED_EARLY = "failed"


def stop(process):
    os.killpg(process.pid, signal.SIGTERM)
    try:
        process.wait(timeout=30)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()


def run_test(dest, test, make_args, timeout, log_path, fail_fast=False):
    """Run TEST on the copy and return (code, seconds).

    The code is make's exit code, None after a time-out, or FAILED_EARLY. With
    fail_fast the run stops at the first test that cocotb reports as failed,
    because one failed test already kills the mutant and a broken design often
    makes every later test wait for its own time limit.
    """
    command = ["make", "-C", str(dest), test, f"BUILD={dest / 'build'}", *make_args]
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, cwd=dest,
                                   env=child_environment(), start_new_session=True)
    with open(log_path, errors="replace") as reader:
        tail = ""
        while True:
            try:
                code = process.wait(timeout=2)
                break
            except subprocess.TimeoutExpired:
                pass
            text = tail + reader.read()
            tail = text[-300:]
            if fail_fast and FAILED_TEST.search(text):
                stop(process)
                code = FAILED_EARLY
                break
            if time.monotonic() - start > timeout:
                stop(process)
                code = None
                break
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
    if code == FAILED_EARLY:
        return "killed"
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


def run_baseline(test, build_dir, make_args, timeout, keep):
    dest = build_dir / f"base_{test}"
    make_copy(dest)
    code, seconds = run_test(dest, test, make_args, timeout, build_dir / f"base_{test}.log")
    if not keep:
        shutil.rmtree(dest / "build", ignore_errors=True)
    return code, seconds


def prove_equivalent(row, dest, build_dir, timeout):
    """Run the row's equivalence proof, unmodified design against the mutant; True when it holds."""
    template = PROOFS / f"{row['id']}.eqy"
    if not template.is_file():
        return None
    gold = build_dir / f"{row['id']}_gold"
    work = build_dir / f"{row['id']}_eqy"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    config = template.read_text().replace("@GOLD@", str(gold)).replace("@GATE@", str(dest))
    (work / "proof.eqy").write_text(config)
    with open(build_dir / f"{row['id']}_eqy.log", "w") as log:
        process = subprocess.Popen(["eqy", "-f", "proof.eqy"], stdout=log, stderr=subprocess.STDOUT,
                                   cwd=work, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code == 0


def run_mutant(row, build_dir, make_args, timeout, keep, waivers):
    dest = build_dir / row["id"]
    make_copy(dest)

    # The proof compares against the same copy before the patch, in case the
    # tree changes while the test runs
    if (PROOFS / f"{row['id']}.eqy").is_file():
        gold = build_dir / f"{row['id']}_gold"
        shutil.rmtree(gold, ignore_errors=True)
        shutil.copytree(dest, gold)

    note = apply(row, dest)
    result = {"id": row["id"], "unit": row["unit"], "kind": row["kind"], "test": row["test"]}
    if note is None:
        result.update(status="gone", seconds="0", note=f"line gone from {row['file']}")
        return result
    code, seconds = run_test(dest, row["test"], make_args, timeout, build_dir / f"{row['id']}.log",
                             fail_fast=True)
    status = judge(code, dest)
    if status == "survived":
        proved = prove_equivalent(row, dest, build_dir, timeout)
        if proved is not None:
            status = "equivalent" if proved else "survived"
            note = "; ".join(filter(None, [note, "eqy proof " + ("passed" if proved else "failed")]))
    if status == "survived" and row["id"] in waivers:
        note = "; ".join(filter(None, [note, f"waived: {waivers[row['id']]}"]))
    result.update(status=status, seconds=f"{seconds:.0f}", note=note)
    if not keep:
        shutil.rmtree(dest / "build", ignore_errors=True)
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="mutant ids; all rows when none is given")
    parser.add_argument("--unit", action="append", default=[], help="only the rows of this unit")
    parser.add_argument("--build-dir", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("-j", "--jobs", type=int, default=1, help="test runs at once")
    parser.add_argument("--timeout", type=float, default=3600.0, help="wall clock per test run, seconds")
    parser.add_argument("--timeout-scale", type=float, default=8.0,
                        help="a mutant run may take this many times its test's unmodified run, "
                             "plus three minutes, up to --timeout")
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
    jobs = max(1, args.jobs)

    # Parallel runs share the cores between their compiles
    make_args = list(args.make_arg)
    if jobs > 1 and not any(arg.startswith("JOBS=") for arg in make_args):
        make_args.append(f"JOBS={max(1, (os.cpu_count() or 1) // jobs)}")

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

    # Every test must pass on an unmodified copy first, or no kill against it
    # means anything, so the rows of a failing test are not run. A test's
    # mutants queue up as soon as its own run has passed, and the free slot
    # always takes the mutant with the longest test.
    waiting = {}
    for row in rows:
        waiting.setdefault(row["test"], []).append(row)
    base_queue = sorted(waiting)
    ready = []
    base_seconds = {}
    results = {}
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        while base_queue or ready or running:
            while len(running) < jobs and (base_queue or ready):
                if base_queue:
                    test = base_queue.pop(0)
                    future = pool.submit(run_baseline, test, build_dir, make_args, args.timeout, args.keep)
                    running[future] = ("base", test)
                else:
                    ready.sort(key=lambda row: base_seconds[row["test"]])
                    row = ready.pop()
                    timeout = min(args.timeout, args.timeout_scale * base_seconds[row["test"]] + 180)
                    future = pool.submit(run_mutant, row, build_dir, make_args, timeout, args.keep, waivers)
                    running[future] = ("mutant", row["id"])
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, name = running.pop(future)
                if kind == "base":
                    code, seconds = future.result()
                    if code != 0:
                        print(f"{name} fails on the unmodified copy ({'timeout' if code is None else f'exit {code}'}), "
                              f"see {build_dir / f'base_{name}.log'}", flush=True)
                        for row in waiting[name]:
                            results[row["id"]] = {"id": row["id"], "unit": row["unit"], "kind": row["kind"],
                                                  "test": name, "status": "not-run", "seconds": "0",
                                                  "note": "test fails on the unmodified copy"}
                        write_results(build_dir / "results.tsv", results, table_ids)
                        continue
                    base_seconds[name] = seconds
                    ready.extend(waiting[name])
                    print(f"{name} passes on the unmodified copy in {seconds:.0f} s", flush=True)
                else:
                    result = future.result()
                    results[result["id"]] = result
                    print(f"{result['id']}\t{result['unit']}\t{result['test']}\t{result['status']}\t"
                          f"{result['note']}", flush=True)
                    write_results(build_dir / "results.tsv", results, table_ids)
    # Summary
    ids = [row["id"] for row in rows]
    counts = {status: sum(1 for r in results.values() if r["status"] == status)
              for status in ("killed", "equivalent", "survived", "no-build", "timeout", "gone", "not-run")}
    waived = [name for name in ids if results[name]["status"] == "survived" and name in waivers]
    print(f"{counts['killed']} killed, {counts['equivalent']} equivalent, {counts['survived']} survived "
          f"({len(waived)} waived), {counts['no-build']} no-build, {counts['timeout']} timeout, "
          f"{counts['gone']} gone, {counts['not-run']} not run")
    for name in ids:
        status = results[name]["status"]
        if status == "gone":
            print(f"{name}: line gone, the row leaves the table")
        elif status == "no-build":
            print(f"{name}: does not build, the row leaves the table (see {build_dir / (name + '.log')})")
        elif status == "timeout":
            print(f"{name}: wall-clock time-out, no kill (see {build_dir / (name + '.log')})")
        elif status == "survived" and name not in waivers:
            print(f"{name}: survived, needs a new test or an equivalence proof")
        elif status == "not-run":
            print(f"{name}: not run, {results[name]['test']} fails on the unmodified copy")
    passed = counts["killed"] + counts["equivalent"] + len(waived)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
