#!/usr/bin/env python3
"""Time the crossings between units from the units' own shares of each port."""

import argparse
import re
import sys
from pathlib import Path

PERIOD = 3000.0
OUTSIDE = {"block": 0.4 * PERIOD, "top": 0.2 * PERIOD}

# Time kept free on a path through a unit beyond its own delay. Hold repair
# in the layout pads such a path to at least the spread of the clock tree,
# about 150 ps to 200 ps, and needs room for it within the unit's budgets.
THROUGH_ROOM = 200.0


def base(port):
    return re.sub(r"\[\d+\]$", "", port)


def read_timing(folder, unit):
    """The unit's own share of each port, and its paths from an input straight to an output."""
    ports, through = {}, {}
    try:
        for line in (Path(folder) / f"{unit}.ports.tsv").read_text().splitlines()[1:]:
            port, _, _, own = line.split("\t")
            ports[port] = 0.0 if own == "untimed" else float(own)
        for line in (Path(folder) / f"{unit}.through.rpt").read_text().splitlines():
            if match := re.match(r"Endpoint (\S+), slack (\S+), from (\S+)", line):
                through.setdefault(match.group(3), []).append((match.group(1), PERIOD - float(match.group(2))))
    except (OSError, ValueError) as error:
        sys.exit(f"no port timing of {unit}: {error}")
    return ports, through


class Paths:
    """Latest arrival at each unit output and latest need behind each unit input,
    over the paths that run through units, with the number of units they pass."""

    def __init__(self, timing, drivers, readers, room):
        self.timing, self.room = timing, room
        self.steps = {"arrival": {}, "need": {}}
        for unit, (_, through) in timing.items():
            for source, sinks in through.items():
                for sink, delay in sinks:
                    self.steps["arrival"].setdefault((unit, sink), []).append((source, delay))
                    self.steps["need"].setdefault((unit, source), []).append((sink, delay))
        self.ends = {"arrival": drivers, "need": readers}
        self.known = {}

    def time(self, kind, unit, port):
        key = (kind, unit, port)
        if key not in self.known:
            self.known[key] = (0.0, 1)
            best = (self.timing[unit][0].get(port, 0.0), 1)
            for other, delay in self.steps[kind].get((unit, port), []):
                time, count = max([(0.0, 0)] + [self.time(kind, *end) if isinstance(end, tuple)
                                                 else (OUTSIDE.get(end, 0.0), 0)
                                                 for end in self.ends[kind].get((unit, other), [])])
                if time + delay + self.room > best[0]:
                    best = (time + delay + self.room, count + 1)
            self.known[key] = best
        return self.known[key]


def share_of(arrival, need, before, after):
    """The driver's share of a crossing in percent, or None where it misses the period.

    Half where both sides fit in it, else the share that leaves both the same
    margin, in steps of 5% where they fit. A crossing on a path through a unit
    is split at the middle of the window between its latest arrival and the
    latest time that still leaves the rest of the path its delay, so every
    unit on the path keeps its delay between its port delays."""
    if arrival + need > PERIOD:
        return None
    if before > 1 or after > 1:
        return round(200 * (arrival + PERIOD - need) / 2 / PERIOD) / 2
    if arrival <= PERIOD / 2 and need <= PERIOD / 2:
        return 50
    middle = 100 * (arrival + (PERIOD - arrival - need) / 2) / PERIOD
    for share in sorted(range(5, 100, 5), key=lambda share: abs(share - middle)):
        if arrival <= share * PERIOD / 100 and need <= (100 - share) * PERIOD / 100:
            return share
    return round(middle)


def merge(paths):
    """Splits that fit the crossings of every build, as rows of the budget table."""
    groups = {}
    for path in paths:
        for line in Path(path).read_text().splitlines()[1:]:
            *key, arrival, need, before, after = line.split("\t")
            old = groups.get(tuple(key), (0.0, 0.0, 1, 1))
            groups[tuple(key)] = (max(old[0], float(arrival)), max(old[1], float(need)),
                                  max(old[2], int(before)), max(old[3], int(after)))
    for key, (arrival, need, before, after) in sorted(groups.items()):
        share = share_of(arrival, need, before, after)
        if share == 50 and before == after == 1:
            continue
        reason = "through" if before > 1 or after > 1 else "receiver" if share is not None and share < 50 else "driver"
        share = "misses" if share is None else share
        print(f"  {{{key[0]:<13} {key[1]:<22} {key[2]:<13} {key[3]:<22} {share:>4} {reason}}}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("nets", nargs="?", help="unit_nets.tsv of the build")
    parser.add_argument("timing", nargs="?", help="folder of the units' port timing")
    parser.add_argument("--tsv", type=Path, help="file for the crossings by interface")
    parser.add_argument("--merge", nargs="+", metavar="TSV", help="print the splits that fit these builds")
    args = parser.parse_args()
    if args.merge:
        return merge(args.merge)
    if not (args.nets and args.timing):
        parser.error("the nets of a build and the folder of its port timing are needed")

    # Ends of every net; a unit port is a pair of unit and port
    drivers, readers, crossings = {}, {}, []
    for line in Path(args.nets).read_text().splitlines()[1:]:
        ends = [[tuple(end.split("/", 1)) if "/" in end else end for end in column.split()]
                for column in (line.split("\t") + ["", ""])[1:3]]
        for sink in ends[1]:
            drivers.setdefault(sink, []).extend(ends[0])
        for source in ends[0]:
            readers.setdefault(source, []).extend(ends[1])
            crossings += [(source, sink) for sink in ends[1] if isinstance(source, tuple) and isinstance(sink, tuple)]
    units = {end[0] for end in list(drivers) + list(readers) if isinstance(end, tuple)}
    timing = {unit: read_timing(args.timing, unit) for unit in sorted(units)}

    # The most room for hold repair on paths through units that every
    # crossing of the build still allows
    for room in (THROUGH_ROOM, THROUGH_ROOM / 2, 0.0):
        paths = Paths(timing, drivers, readers, room)
        if all(paths.time("arrival", *source)[0] + paths.time("need", *sink)[0] <= PERIOD
               for source, sink in crossings):
            break
    print(f"room kept on each path through a unit: {room:.0f} ps")

    # Crossings by interface. A port that any path through its unit reaches
    # is split in the middle of its window too, even where that path is not
    # the worst.
    groups = {}
    for source, sink in crossings:
        arrival, before = paths.time("arrival", *source)
        need, after = paths.time("need", *sink)
        if source in paths.steps["arrival"]:
            before = max(before, 2)
        if sink in paths.steps["need"]:
            after = max(after, 2)
        group = groups.setdefault((source[0], base(source[1]), sink[0], base(sink[1])),
                                  {"bits": 0, "arrival": 0.0, "need": 0.0, "sum": 0.0, "before": 1, "after": 1})
        group["bits"] += 1
        group["arrival"] = max(group["arrival"], arrival)
        group["need"] = max(group["need"], need)
        if arrival + need >= group["sum"]:
            group.update(sum=arrival + need, before=before, after=after)

    print(f"{'driver':<36} {'receiver':<36} {'bits':>5} {'out ps':>7} {'in ps':>7} {'sum ps':>7} "
          f"{'units':>5}  split")
    uneven = 0
    for key, group in sorted(groups.items()):
        share = share_of(group["arrival"], group["need"], group["before"], group["after"])
        uneven += share != 50
        if share != 50:
            verdict = "misses" if share is None else f"{share}/{100 - share}"
            print(f"{key[0] + '/' + key[1]:<36} {key[2] + '/' + key[3]:<36} {group['bits']:>5} "
                  f"{group['arrival']:>7.0f} {group['need']:>7.0f} {group['sum']:>7.0f} "
                  f"{group['before'] + group['after']:>5}  {verdict}")
    print(f"{len(groups)} interfaces, {uneven} do not fit half and half")
    print("out: latest arrival at the driver's port from a register, through any units on the way;")
    print("in: latest need behind the receiver's port to a register; units: units that the worst path crosses")

    if args.tsv:
        args.tsv.write_text("driver\tdriver_port\treceiver\treceiver_port\tarrival\tneed\tbefore\tafter\n" + "".join(
            "\t".join(key) + f"\t{group['arrival']:.1f}\t{group['need']:.1f}\t{group['before']}\t{group['after']}\n"
            for key, group in sorted(groups.items())))


if __name__ == "__main__":
    main()
