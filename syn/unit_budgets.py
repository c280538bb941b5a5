#!/usr/bin/env python3
"""Time the crossings between units from the units' own shares of each port."""

import argparse
import re
import sys
from pathlib import Path

PERIOD = 3000.0
BLOCK_BUDGET = 0.4 * PERIOD
TOP_BUDGET = 0.2 * PERIOD

# Time kept free on a path through a unit beyond its own delay. Hold repair
# in the layout pads such a path to at least the spread of the clock tree,
# about 150 ps to 200 ps, and needs room for it within the unit's budgets.
THROUGH_ROOM = 200.0


def base(port):
    return re.sub(r"\[\d+\]$", "", port)


def read_ports(timing, unit):
    """Per port: the unit's share of the worst path through it with the other
    ports at 0, and its share on paths from or to its own registers alone."""
    path = Path(timing) / f"{unit}.ports.tsv"
    if not path.exists():
        sys.exit(f"no port timing of {unit}: {path}")
    ports = {}
    for line in path.read_text().splitlines()[1:]:
        port, direction, delay, own = line.split("\t")
        ports[port] = (direction, None if delay == "untimed" else float(delay),
                       None if own == "untimed" else float(own))
    return ports


def read_through(timing, unit):
    """Paths from an input straight to an output: input -> [(output, delay)]."""
    through = {}
    path = Path(timing) / f"{unit}.through.rpt"
    if not path.exists():
        sys.exit(f"no report of paths through {unit}: {path}")
    for line in path.read_text().splitlines():
        match = re.match(r"Endpoint (\S+), slack (\S+), from (\S+)", line)
        if match:
            through.setdefault(match.group(3), []).append((match.group(1), PERIOD - float(match.group(2))))
    return through


def split(arrival, required, units_before, units_after):
    """The driver's share in percent: half where both sides fit in it, else the
    one that leaves every unit on the worst path the same margin, in steps of 5%
    where they fit."""
    if units_before == units_after == 1 and arrival <= PERIOD / 2 and required <= PERIOD / 2:
        return 50
    if arrival + required > PERIOD:
        return None
    margin = (PERIOD - arrival - required) / max(1, units_before + units_after)
    middle = 100 * (arrival + units_before * margin) / PERIOD
    for share in sorted(range(5, 100, 5), key=lambda share: abs(share - middle)):
        if arrival <= share * PERIOD / 100 and required <= (100 - share) * PERIOD / 100:
            return share
    return round(middle)


class Paths:
    """Latest arrival at each unit output and latest need behind each unit input,
    over the paths that run through units, with the number of units they pass."""

    def __init__(self, ports, through, drivers, readers, room=0.0):
        self.room = room
        self.ports = ports
        self.through = through
        self.into = {}
        for unit, sources in through.items():
            for source, sinks in sources.items():
                for sink, delay in sinks:
                    self.into.setdefault((unit, sink), []).append((source, delay))
        self.drivers = drivers
        self.readers = readers
        self.arrivals = {}
        self.needs = {}

    def arrival(self, unit, output):
        key = (unit, output)
        if key in self.arrivals:
            return self.arrivals[key]
        self.arrivals[key] = (0.0, 1)
        own = self.ports[unit].get(output, (None, None, None))[2] or 0.0
        best = (own, 1)
        for source, delay in self.into.get(key, []):
            time, count = self.input_arrival(unit, source)
            if time + delay + self.room > best[0]:
                best = (time + delay + self.room, count + 1)
        self.arrivals[key] = best
        return best

    def input_arrival(self, unit, port):
        best = (0.0, 0)
        for driver in self.drivers.get((unit, port), []):
            if driver == "block":
                candidate = (BLOCK_BUDGET, 0)
            elif driver == "top":
                candidate = (TOP_BUDGET, 0)
            elif driver == "constant":
                candidate = (0.0, 0)
            else:
                candidate = self.arrival(*driver)
            best = max(best, candidate)
        return best

    def need(self, unit, port):
        key = (unit, port)
        if key in self.needs:
            return self.needs[key]
        self.needs[key] = (0.0, 1)
        own = self.ports[unit].get(port, (None, None, None))[2] or 0.0
        best = (own, 1)
        for sink, delay in self.through.get(unit, {}).get(port, []):
            time, count = self.output_need(unit, sink)
            if time + delay + self.room > best[0]:
                best = (time + delay + self.room, count + 1)
        self.needs[key] = best
        return best

    def output_need(self, unit, port):
        best = (0.0, 0)
        for reader in self.readers.get((unit, port), []):
            candidate = (BLOCK_BUDGET, 0) if reader == "block" else self.need(*reader)
            best = max(best, candidate)
        return best


def share_of(arrival, need, before, after):
    """The driver's share of a crossing in percent, 50 where it need not move,
    or None where the crossing misses the period."""
    if arrival + need > PERIOD:
        return None
    if before == after == 1:
        return split(arrival, need, 1, 1)
    return round(200 * (arrival + PERIOD - need) / 2 / PERIOD) / 2


def merge(paths):
    """Splits that fit the crossings of every build, as rows of the budget table.

    A crossing on a path through a unit is split at the middle of the window
    between its latest arrival and the latest time that still leaves the rest
    of the path its delay. For a path through a unit from one crossing to the
    next, both windows move by at least the unit's delay, so their middles do
    too, and every unit on the path keeps its delay between its port delays."""
    groups = {}
    for path in paths:
        for line in Path(path).read_text().splitlines()[1:]:
            driver, driver_port, receiver, receiver_port, arrival, need, before, after = line.split("\t")
            key = (driver, driver_port, receiver, receiver_port)
            old = groups.get(key, (0.0, 0.0, 1, 1))
            groups[key] = (max(old[0], float(arrival)), max(old[1], float(need)),
                           max(old[2], int(before)), max(old[3], int(after)))
    for key, (arrival, need, before, after) in sorted(groups.items()):
        through = before > 1 or after > 1
        share = share_of(arrival, need, before, after)
        if share == 50 and not through:
            continue
        if through:
            reason = "through"
        else:
            reason = "receiver" if share is not None and share < 50 else "driver"
        share = "misses" if share is None else share
        print(f"  {{{key[0]:<13} {key[1]:<22} {key[2]:<13} {key[3]:<22} {share:>4} {reason}}}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("nets", nargs="?", help="unit_nets.tsv of the build")
    parser.add_argument("timing", nargs="?", help="folder of the units' port timing")
    parser.add_argument("--all", action="store_true", help="list the crossings that fit half and half too")
    parser.add_argument("--tsv", help="file for the crossings by interface")
    parser.add_argument("--merge", nargs="+", metavar="TSV", help="print the splits that fit these builds")
    args = parser.parse_args()
    if args.merge:
        merge(args.merge)
        return
    if not (args.nets and args.timing):
        parser.error("the nets of a build and the folder of its port timing are needed")

    drivers = {}
    readers = {}
    crossings = []
    units = set()
    for line in Path(args.nets).read_text().splitlines()[1:]:
        net, net_drivers, net_readers = (line.split("\t") + ["", ""])[:3]
        sources = [tuple(d.split("/", 1)) if "/" in d else d for d in net_drivers.split()]
        sinks = [tuple(r.split("/", 1)) if "/" in r else r for r in net_readers.split()]
        for sink in sinks:
            if isinstance(sink, tuple):
                drivers.setdefault(sink, []).extend(sources)
                units.add(sink[0])
        for source in sources:
            if isinstance(source, tuple):
                readers.setdefault(source, []).extend(sinks)
                units.add(source[0])
        for source in sources:
            for sink in sinks:
                if isinstance(source, tuple) and isinstance(sink, tuple):
                    crossings.append((source, sink))
    ports = {unit: read_ports(args.timing, unit) for unit in units}
    through = {unit: read_through(args.timing, unit) for unit in units}
    # The most room for hold repair on paths through units that every
    # crossing of the build still allows
    for room in (THROUGH_ROOM, THROUGH_ROOM / 2, 0.0):
        paths = Paths(ports, through, drivers, readers, room)
        if all(paths.arrival(*source)[0] + paths.need(*sink)[0] <= PERIOD for source, sink in crossings):
            break
    print(f"room kept on each path through a unit: {room:.0f} ps")

    groups = {}
    for source, sink in crossings:
        arrival, before = paths.arrival(*source)
        need, after = paths.need(*sink)
        # A port that any path through its unit reaches is split in the
        # middle of its window too, even where that path is not the worst
        if (source[0], source[1]) in paths.into:
            before = max(before, 2)
        if sink[1] in through.get(sink[0], {}):
            after = max(after, 2)
        key = (source[0], base(source[1]), sink[0], base(sink[1]))
        group = groups.setdefault(key, {"bits": 0, "arrival": 0.0, "need": 0.0, "sum": 0.0,
                                        "before": 1, "after": 1})
        group["bits"] += 1
        group["arrival"] = max(group["arrival"], arrival)
        group["need"] = max(group["need"], need)
        if arrival + need >= group["sum"]:
            group["sum"] = arrival + need
            group["before"], group["after"] = before, after

    print(f"{'driver':<36} {'receiver':<36} {'bits':>5} {'out ps':>7} {'in ps':>7} {'sum ps':>7} "
          f"{'units':>5}  split")
    uneven = 0
    for key in sorted(groups):
        group = groups[key]
        share = share_of(group["arrival"], group["need"], group["before"], group["after"])
        uneven += share != 50
        if share == 50 and not args.all:
            continue
        verdict = "misses" if share is None else f"{share}/{100 - share}"
        print(f"{key[0] + '/' + key[1]:<36} {key[2] + '/' + key[3]:<36} {group['bits']:>5} "
              f"{group['arrival']:>7.0f} {group['need']:>7.0f} {group['sum']:>7.0f} "
              f"{group['before'] + group['after']:>5}  {verdict}")
    print(f"{len(groups)} interfaces, {uneven} do not fit half and half")
    print("out: latest arrival at the driver's port from a register, through any units on the way;")
    print("in: latest need behind the receiver's port to a register; units: units that the worst path crosses")

    if args.tsv:
        rows = ["driver\tdriver_port\treceiver\treceiver_port\tarrival\tneed\tbefore\tafter"]
        for key, group in sorted(groups.items()):
            rows.append("\t".join(key) + f"\t{group['arrival']:.1f}\t{group['need']:.1f}"
                        f"\t{group['before']}\t{group['after']}")
        Path(args.tsv).write_text("\n".join(rows) + "\n")

    # Paths through a unit
    if args.tsv:
        rows = ["unit\tfrom\tto\tdelay"]
        for unit, sources in sorted(through.items()):
            pairs = {}
            for source, sinks in sources.items():
                for sink, delay in sinks:
                    key = (base(source), base(sink))
                    pairs[key] = max(pairs.get(key, 0.0), delay)
            rows.extend(f"{unit}\t{a}\t{b}\t{d:.1f}" for (a, b), d in sorted(pairs.items()))
        Path(args.tsv).with_name("through.tsv").write_text("\n".join(rows) + "\n")
    print()
    print(f"{'unit':<14} {'from':<26} {'to':<26} {'through ps':>10}")
    worst = {}
    for unit, sources in through.items():
        for source, sinks in sources.items():
            for sink, delay in sinks:
                key = (unit, base(source), base(sink))
                worst[key] = max(worst.get(key, 0.0), delay)
    for key in sorted(worst, key=lambda k: -worst[k]):
        print(f"{key[0]:<14} {key[1]:<26} {key[2]:<26} {worst[key]:>10.0f}")


if __name__ == "__main__":
    main()
