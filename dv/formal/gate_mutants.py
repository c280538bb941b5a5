#!/usr/bin/env python3
"""Runs the gate-decode bugs of dv/formal/gate_mutants.tsv, each on its own copy."""

import argparse
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "formal" / "gate_mutants.tsv"
COLUMNS = ["id", "task", "file", "line", "old", "new", "check"]

FAILED = re.compile(r"summary:\s+failed assertion (\S+)")


def read_rows():
    rows = []
    for line in TABLE.read_text().split("\n"):
        if not line.strip() or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"{TABLE.name}: bad row: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def patch(row, copy):
    """Replace the old line by the new one; the line is found again by its text if it moved."""
    path = copy / row["file"]
    if not path.is_file():
        return "file gone"
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1] == row["old"]):
        hits = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
        if len(hits) != 1:
            return "line gone" if not hits else "line not unique"
        number = hits[0]
    lines[number - 1] = row["new"]
    path.write_text("\n".join(lines))
    return None


def run(row, build, timeout):
    copy = build / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    (copy / "dv").mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    shutil.copytree(ROOT / "dv" / "formal", copy / "dv" / "formal")
    problem = patch(row, copy)
    if problem:
        return row, "not-applied", problem
    log = copy / "sby.log"
    try:
        with log.open("w") as out:
            result = subprocess.run(
                ["sby", "-f", "-d", str(copy / "run"), f"atl_{row['task']}.sby"],
                cwd=copy / "dv" / "formal", stdout=out, stderr=subprocess.STDOUT,
                timeout=timeout, check=False)
    except subprocess.TimeoutExpired:
        return row, "timeout", f"no answer in {timeout} s"
    text = log.read_text()
    failed = FAILED.findall(text)
    if result.returncode == 0 and "DONE (PASS" in text:
        return row, "survived", "proof passed"
    if result.returncode != 2 or "DONE (FAIL" not in text or not failed:
        return row, "error", f"status {result.returncode} without a failed assertion"
    # Only a failure of the row's own check counts, so a bug caught elsewhere is reported
    if not any(re.search(rf"\.\\?({row['check']})\.", name) for name in failed):
        return row, "other-check", ", ".join(failed)
    return row, "caught", ", ".join(failed)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="rows to run, all by default")
    parser.add_argument("--build-dir", type=Path, default=ROOT / "build" / "formal" / "gate_mutants")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("-j", "--jobs", type=int, default=1)
    args = parser.parse_args()

    rows = [row for row in read_rows() if not args.ids or row["id"] in args.ids]
    if not rows:
        sys.exit("no rows to run")
    args.build_dir.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run(row, args.build_dir, args.timeout), rows))

    caught = 0
    for row, status, note in results:
        caught += status == "caught"
        print(f"{row['id']}\t{row['task']}\t{status}\t{note}")
    print(f"caught {caught} of {len(results)}")
    return 0 if caught == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
