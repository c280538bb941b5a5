#!/usr/bin/env python3
"""Storage toggles over the idle window, from two Verilator coverage files of the same run."""

import argparse
import json
import re
import sys
from collections import defaultdict

CORE = "u_core."
UNITS = ("u_ort", "u_timeout", "u_rob")

# RAM model arrays that must be in the data, as (instance, signal)
RAM_ARRAYS = (
    ("u_ort.u_ctx", "g_flops.mem"),
    ("u_ort.u_free.u_fifo.u_ram", "g_flops.mem"),
    ("u_timeout.u_timer_ram", "g_flops.mem"),
    ("u_rob.u_rd.u_data", "g_flops.mem"),
    ("u_rob.u_rd.u_slot", "g_flops.mem"),
    ("u_rob.u_rd.u_free.u_ram", "g_flops.mem"),
    ("u_rob.g_list[0].u_list.u_next", "g_flops_padded.mem"),
    ("u_rob.g_list[1].u_list.u_next", "g_flops_padded.mem"),
)

# The timebase divider and the epoch counters run while idle by design, as
# does the clock itself
EXCEPTED = {
    "u_timeout.u_timebase": {"cycle_count", "tick", "tick_count", "epoch_step", "epoch"},
    "u_timeout": {"tick", "epoch"},
}
CLOCK = "clk"

# Nets that move while idle but hold nothing. The AXI ready inputs, and the
# output slice ports they feed, follow the testbench's random ready pattern. The timer's entry age is combinational in
# the epoch counters and the held read word.
NOT_STORAGE = {
    "u_rob": {"b_ready", "r_ready"},
    "u_rob.u_wr": {"b_ready"},
    "u_rob.u_rd": {"r_ready"},
    "u_rob.u_wr.u_b_slice": {"out_ready"},
    "u_rob.u_rd.u_r_slice": {"out_ready"},
    "u_timeout": {"entry_age"},
}

POINT = re.compile(r"^(?P<signal>.*?)(?P<index>(\[\d+\])*):(?P<edge>0->1|1->0)$")


def read_points(path, top):
    """Toggle points of the three units as (instance, signal, index, edge) to count."""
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
            if not fields.get("page", "").startswith("v_toggle/"):
                continue
            hierarchy = fields.get("h", "")
            if not hierarchy.startswith(top):
                continue
            instance = hierarchy[len(top):]
            if instance.split(".")[0] not in UNITS:
                continue
            match = POINT.match(fields.get("o", ""))
            if not match:
                raise ValueError(f"{path}: unexpected toggle point {fields.get('o')!r} in {hierarchy}")
            key = (instance, match["signal"], match["index"], match["edge"])
            points[key] = points.get(key, 0) + int(count)
    return points


def check_array(points, instance, signal):
    """Problems with one RAM array's points: missing words or bits, or never written."""
    cells = set()
    written = 0
    for (point_instance, point_signal, index, _), count in points.items():
        if point_instance == instance and point_signal == signal:
            cells.add(tuple(int(part) for part in re.findall(r"\d+", index)))
            written += count
    if not cells:
        return [f"{instance} {signal}: not in the coverage data"], 0, 0
    words = max(cell[0] for cell in cells) + 1
    bits = max(cell[-1] for cell in cells) + 1
    problems = []
    if any(len(cell) != 2 for cell in cells) or len(cells) != words * bits:
        problems.append(f"{instance} {signal}: {len(cells)} points do not cover {words} words of {bits} bits")
    if not written:
        problems.append(f"{instance} {signal}: never toggled during traffic, so it was not exercised")
    return problems, words, bits


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", default="atl_bridge_top", help="top module of the build")
    parser.add_argument("before", help="coverage at the start of the idle window")
    parser.add_argument("after", help="coverage at its end")
    parser.add_argument("--before-report", required=True, help="window report of the short run")
    parser.add_argument("--after-report", required=True, help="window report of the long run")
    parser.add_argument("--window", type=int, required=True, help="idle cycles the long run must cover")
    args = parser.parse_args()

    # Both runs must reach the window on the same path
    with open(args.before_report, encoding="ascii") as handle:
        short_run = json.load(handle)
    with open(args.after_report, encoding="ascii") as handle:
        long_run = json.load(handle)
    if (short_run["start"], short_run["path"]) != (long_run["start"], long_run["path"]):
        print(f"the runs differ before the window: {short_run} and {long_run}", file=sys.stderr)
        return 1
    if short_run["idle"] or long_run["idle"] < args.window:
        print(f"the runs idled {short_run['idle']} and {long_run['idle']} cycles, not 0 and {args.window}",
              file=sys.stderr)
        return 1

    top = f"{args.top}.{CORE}"
    before = read_points(args.before, top)
    after = read_points(args.after, top)
    if set(before) != set(after):
        print("the two coverage files hold different toggle points", file=sys.stderr)
        return 1

    # Every unit and every RAM array must be there and exercised
    problems = []
    for unit in UNITS:
        count = sum(1 for key in after if key[0].split(".")[0] == unit)
        print(f"{top}{unit}: {count} toggle points")
        if not count:
            problems.append(f"{unit}: not in the coverage data")
    for instance, signal in RAM_ARRAYS:
        found, words, bits = check_array(before, instance, signal)
        problems += found
        if words:
            print(f"  {instance}.{signal}: {words} x {bits}")

    # Toggles inside the window, by signal
    toggles = defaultdict(int)
    excepted = defaultdict(int)
    nets = defaultdict(int)
    for key, count in after.items():
        instance, signal, _, _ = key
        delta = count - before[key]
        if delta < 0:
            problems.append(f"{instance} {signal}: count falls between the runs")
            continue
        if not delta:
            continue
        if signal in EXCEPTED.get(instance, ()) or signal == CLOCK:
            excepted[(instance, signal)] += delta
        elif signal in NOT_STORAGE.get(instance, ()):
            nets[(instance, signal)] += delta
        else:
            toggles[(instance, signal)] += delta

    clock_ports = [key for key in excepted if key[1] == CLOCK]
    print(f"  clock input toggled in {len(clock_ports)} instances")
    for (instance, signal), delta in sorted(excepted.items()):
        if signal != CLOCK:
            print(f"  excepted {delta:8d}  {top}{instance}.{signal}")
    for (instance, signal), delta in sorted(nets.items()):
        print(f"  net      {delta:8d}  {top}{instance}.{signal}")
    for (instance, signal), delta in sorted(toggles.items(), key=lambda item: (-item[1], item[0])):
        print(f"  toggled  {delta:8d}  {top}{instance}.{signal}")
    print(f"idle_target: {sum(toggles.values())} toggles in storage")
    for problem in problems:
        print(problem, file=sys.stderr)
    return 1 if problems or toggles else 0


if __name__ == "__main__":
    sys.exit(main())
