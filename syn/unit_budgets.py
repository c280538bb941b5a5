#!/usr/bin/env python3
"""Time the crossings between units from the units' own shares of each port."""

import argparse
import re
import sys
from pathlib import Path

PERIOD = 3000.0


def base(port):
    return re.sub(r"\[\d+\]$", "", port)


def read_ports(timing, unit):
    path = Path(timing) / f"{unit}.ports.tsv"
    if not path.exists():
        sys.exit(f"no port timing of {unit}: {path}")
    delays = {}
    for line in path.read_text().splitlines()[1:]:
        port, direction, delay = line.split("\t")
        delays[port] = None if delay == "untimed" else float(delay)
    return delays


def read_through(timing, unit):
    """Paths from an input straight to an output: (input, output) -> delay."""
    through = {}
    path = Path(timing) / f"{unit}.through.rpt"
    if not path.exists():
        sys.exit(f"no report of paths through {unit}: {path}")
    for line in path.read_text().splitlines():
        match = re.match(r"Endpoint (\S+), slack (\S+), from (\S+)", line)
        if match:
            delay = PERIOD - float(match.group(2))
            key = (match.group(3), match.group(1))
            through[key] = max(delay, through.get(key, 0.0))
    return through


def split(driver, receiver, driver_parts=1, receiver_parts=1):
    """The driver's share in percent: half, or else the one that leaves each unit
    on the path the same margin, in steps of 5% where they fit. A side that
    passes the path through a unit from the one before or after it has two
    parts."""
    if driver_parts == receiver_parts == 1 and driver <= PERIOD / 2 and receiver <= PERIOD / 2:
        return 50
    if driver + receiver > PERIOD:
        return None
    margin = (PERIOD - driver - receiver) / (driver_parts + receiver_parts)
    middle = 100 * (driver + driver_parts * margin) / PERIOD
    for share in sorted(range(5, 100, 5), key=lambda share: abs(share - middle)):
        if driver <= share * PERIOD / 100 and receiver <= (100 - share) * PERIOD / 100:
            return share
    return round(middle)


def merge(paths):
    """Splits that fit the crossings of every build, as rows of the budget table."""
    groups = {}
    for path in paths:
        for line in Path(path).read_text().splitlines()[1:]:
            driver, driver_port, receiver, receiver_port, out_delay, in_delay, driver_parts, receiver_parts = \
                line.split("\t")
            key = (driver, driver_port, receiver, receiver_port)
            old = groups.get(key, (0.0, 0.0, 1, 1))
            groups[key] = (max(old[0], float(out_delay)), max(old[1], float(in_delay)),
                           max(old[2], int(driver_parts)), max(old[3], int(receiver_parts)))
    for key, (out_delay, in_delay, driver_parts, receiver_parts) in sorted(groups.items()):
        share = split(out_delay, in_delay, driver_parts, receiver_parts)
        if share == 50:
            continue
        print(f"  {{{key[0]:<13} {key[1]:<22} {key[2]:<13} {key[3]:<22} {share if share else 'misses':>2}}}")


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

    lines = Path(args.nets).read_text().splitlines()[1:]
    units = set()
    crossings = []
    for line in lines:
        net, drivers, readers = (line.split("\t") + ["", ""])[:3]
        drivers = [d for d in drivers.split() if "/" in d]
        readers = [r for r in readers.split() if "/" in r]
        for driver in drivers:
            for reader in readers:
                crossings.append((driver.split("/", 1), reader.split("/", 1)))
                units.update([driver.split("/")[0], reader.split("/")[0]])
    delays = {unit: read_ports(args.timing, unit) for unit in units}
    through = {unit: read_through(args.timing, unit) for unit in units}

    # A share that a path through the unit sets also carries the share of the
    # unit before it (for an output) or after it (for an input)
    feeders = {}
    readers = {}
    for (driver_unit, driver_port), (reader_unit, reader_port) in crossings:
        feeders.setdefault((reader_unit, reader_port), []).append(delays[driver_unit].get(driver_port) or 0.0)
        readers.setdefault((driver_unit, driver_port), []).append(delays[reader_unit].get(reader_port) or 0.0)
    chain_out = {}
    chain_in = {}
    for unit in through:
        for (source, sink), delay in through[unit].items():
            before = max(feeders.get((unit, source), [0.0]))
            after = max(readers.get((unit, sink), [0.0]))
            if before + delay > chain_out.get((unit, sink), 0.0):
                chain_out[(unit, sink)] = before + delay
            if delay + after > chain_in.get((unit, source), 0.0):
                chain_in[(unit, source)] = delay + after

    # Crossings by interface: driver port to receiver port
    groups = {}
    for (driver_unit, driver_port), (reader_unit, reader_port) in crossings:
        key = (driver_unit, base(driver_port), reader_unit, base(reader_port))
        out_delay = delays[driver_unit].get(driver_port)
        in_delay = delays[reader_unit].get(reader_port)
        group = groups.setdefault(key, {"bits": 0, "driver": 0.0, "receiver": 0.0, "sum": 0.0, "untimed": 0,
                                        "driver_parts": 1, "receiver_parts": 1})
        if out_delay is not None and chain_out.get((driver_unit, driver_port), 0.0) > out_delay - 1:
            out_delay = chain_out[(driver_unit, driver_port)]
            group["driver_parts"] = 2
        if in_delay is not None and chain_in.get((reader_unit, reader_port), 0.0) > in_delay - 1:
            in_delay = chain_in[(reader_unit, reader_port)]
            group["receiver_parts"] = 2
        group["bits"] += 1
        if out_delay is None or in_delay is None:
            group["untimed"] += 1
        group["driver"] = max(group["driver"], out_delay or 0.0)
        group["receiver"] = max(group["receiver"], in_delay or 0.0)
        group["sum"] = max(group["sum"], (out_delay or 0.0) + (in_delay or 0.0))

    print(f"{'driver':<36} {'receiver':<36} {'bits':>5} {'out ps':>7} {'in ps':>7} {'sum ps':>7}  split  path")
    uneven = 0
    for key in sorted(groups):
        group = groups[key]
        share = split(group["driver"], group["receiver"], group["driver_parts"], group["receiver_parts"])
        if share == 50 and not args.all:
            continue
        uneven += share != 50
        verdict = "misses" if share is None else f"{share}/{100 - share}"
        print(f"{key[0] + '/' + key[1]:<36} {key[2] + '/' + key[3]:<36} {group['bits']:>5} "
              f"{group['driver']:>7.0f} {group['receiver']:>7.0f} {group['sum']:>7.0f}  {verdict:<6} "
              f"{'through ' if group['driver_parts'] > 1 else ''}{key[0]}, "
              f"{key[2]}{' and through' if group['receiver_parts'] > 1 else ''}")
    print(f"{len(groups)} interfaces, {uneven} do not fit half and half")
    if args.tsv:
        rows = ["driver\tdriver_port\treceiver\treceiver_port\tout\tin\tdriver_parts\treceiver_parts"]
        for key, group in sorted(groups.items()):
            rows.append("\t".join(key) + f"\t{group['driver']:.1f}\t{group['receiver']:.1f}"
                        f"\t{group['driver_parts']}\t{group['receiver_parts']}")
        Path(args.tsv).write_text("\n".join(rows) + "\n")

    # Paths through a unit, with the shares of the units before and after it
    print()
    print(f"{'unit':<14} {'from':<26} {'to':<26} {'through':>7} {'before':>7} {'after':>7} {'total':>7}")
    worst = {}
    for unit in sorted(through):
        for (source, sink), delay in through[unit].items():
            before = max(feeders.get((unit, source), [0.0]))
            after = max(readers.get((unit, sink), [0.0]))
            key = (unit, base(source), base(sink))
            total = before + delay + after
            if key not in worst or total > worst[key][3]:
                worst[key] = (delay, before, after, total)
    for key in sorted(worst, key=lambda k: -worst[k][3]):
        delay, before, after, total = worst[key]
        print(f"{key[0]:<14} {key[1]:<26} {key[2]:<26} {delay:>7.0f} {before:>7.0f} {after:>7.0f} {total:>7.0f}")


if __name__ == "__main__":
    main()
