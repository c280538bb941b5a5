#!/usr/bin/env python3
"""Toggles in the storage hierarchies between two Verilator coverage files of the same run."""

import argparse
import re
import sys
from collections import defaultdict

STORAGE_UNITS = ("u_ort", "u_timeout", "u_rob")
# The timebase and the epoch counters run freely, so their toggles are expected
EXCEPTED = re.compile(r"timebase|epoch", re.IGNORECASE)


def read_points(path):
    """Toggle points of a coverage file as (hierarchy, signal) to count."""
    points = {}
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, _, count = line.rstrip("\n").rpartition("' ")
            fields = {}
            for item in body[3:].split("\x01"):
                key, _, value = item.partition("\x02")
                if key:
                    fields[key] = value
            if not fields.get("page", "").startswith("v_toggle"):
                continue
            key = (fields.get("h", ""), fields.get("o", ""))
            points[key] = points.get(key, 0) + int(count)
    return points


def storage_of(hierarchy):
    parts = hierarchy.split(".")
    for unit in STORAGE_UNITS:
        if unit in parts:
            return unit
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("before", help="coverage at the start of the idle window")
    parser.add_argument("after", help="coverage at its end")
    parser.add_argument("--show", type=int, default=20)
    args = parser.parse_args()

    before = read_points(args.before)
    after = read_points(args.after)
    seen_units = defaultdict(int)
    toggles = defaultdict(int)
    excepted = 0
    for key, count in after.items():
        hierarchy, signal = key
        unit = storage_of(hierarchy)
        if unit is None:
            continue
        seen_units[unit] += 1
        delta = count - before.get(key, 0)
        if delta < 0:
            print(f"coverage point {hierarchy} {signal} counts down between the runs", file=sys.stderr)
            return 2
        if not delta:
            continue
        if EXCEPTED.search(hierarchy) or EXCEPTED.search(signal):
            excepted += delta
            continue
        toggles[(hierarchy, signal)] += delta

    missing = [unit for unit in STORAGE_UNITS if not seen_units[unit]]
    for unit in STORAGE_UNITS:
        print(f"{unit}: {seen_units[unit]} toggle points")
    total = sum(toggles.values())
    for (hierarchy, signal), delta in sorted(toggles.items(), key=lambda item: -item[1])[: args.show]:
        print(f"  {delta:8d}  {hierarchy} {signal}")
    print(f"timebase and epoch toggles (excepted): {excepted}")
    print(f"idle_target: {total} toggles in storage")
    if missing:
        print(f"no toggle data for {', '.join(missing)}", file=sys.stderr)
        return 1
    return 1 if total else 0


if __name__ == "__main__":
    sys.exit(main())
