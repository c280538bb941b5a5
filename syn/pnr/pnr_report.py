#!/usr/bin/env python3
"""Sign-off figures of the unit layouts; fails unless every layout passes."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK_ROW = re.compile(r"^\S+\s+\(\S+\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+\((MET|VIOLATED)\)\s*$")
PORT_LIST = re.compile(r"\[get_ports (?:\{([^}]*)\}|(\S+?))\]")
DELAY_KINDS = {"set_input_delay": "input", "set_output_delay": "output"}


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def metric(path, key):
    try:
        value = json.loads(read_text(path))[key]
    except (json.JSONDecodeError, KeyError) as error:
        raise ReportError(f"no {key} in {path}") from error
    if not isinstance(value, (int, float)):
        raise ReportError(f"{key} in {path} is not a number: {value!r}")
    return value


def constraints(path):
    """The period of clk, the clock ports, and the delay of each (port, input or
    output, min or max), as the timer writes its constraints back out."""
    period, clock_ports, delays = None, set(), {}
    for line in read_text(path).splitlines():
        words = line.split() or [""]
        names = [name for match in PORT_LIST.finditer(line) for name in (match.group(1) or match.group(2)).split()]
        if words[0] == "create_clock":
            clock_ports.update(names)
            if "-name" in words and words[words.index("-name") + 1] == "clk":
                period = float(words[words.index("-period") + 1])
        elif words[0] in DELAY_KINDS:
            try:
                value = float(words[1]) if names else None
            except (IndexError, ValueError):
                value = None
            if value is None:
                raise ReportError(f"cannot read delay line {line!r} of {path}")
            for bound in [bound for bound in ("min", "max") if f"-{bound}" in words] or ["min", "max"]:
                delays.update({(name, DELAY_KINDS[words[0]], bound): value for name in names})
    if not delays or period is None:
        raise ReportError(f"no {'port delays' if period else 'period of clk'} in {path}")
    return period, clock_ports, delays


def layout_folder(folder):
    """A unit shared by both builds is laid out once; its bridge folder names that layout."""
    shared = folder / "shared_with"
    return (Path(shared.read_text().strip()), True) if shared.is_file() else (folder, False)


def figures(folder, unit):
    """The sign-off figures of one unit's layout, and what fails in them."""
    reports = folder / "reports" / "asap7" / unit / "base"
    logs = folder / "logs" / "asap7" / unit / "base"
    values = {}
    for corner in CORNERS:
        for check in ("setup", "hold"):
            path = reports / f"atl_{check}_{corner}.rpt"
            slacks = [float(match.group(3)) for line in read_text(path).splitlines()
                      if (match := SLACK_ROW.match(line.strip()))]
            if not slacks:
                raise ReportError(f"no timed end in {path}")
            values[f"{check} {corner}"] = min(slacks)
    failures = [f"negative {key.replace(' ', ' slack at ')}" for key, slack in values.items() if slack < 0]

    # Every port but the clock has a min and a max delay
    _, clock_ports, delays = constraints(reports / "atl_port_delays.sdc")
    ports = read_text(reports / "atl_ports.rpt").splitlines()
    if not ports:
        raise ReportError(f"no ports in {reports / 'atl_ports.rpt'}")
    missing = []
    for line in ports:
        if not (match := re.fullmatch(r"(\S+) (input|output|inout)", line.strip())):
            raise ReportError(f"cannot read port line {line!r} in {reports / 'atl_ports.rpt'}")
        name, direction = match.groups()
        missing += [f"{name} ({bound} {kind} delay)" for kind in ("input", "output") if direction in (kind, "inout")
                    for bound in ("min", "max") if name not in clock_ports and (name, kind, bound) not in delays]
    if missing:
        failures.append("ports without a min or max delay: " + ", ".join(missing[:10])
                        + (f" and {len(missing) - 10} more" if len(missing) > 10 else ""))

    match = re.search(r"^unrouted nets: (\d+)$", read_text(reports / "atl_unrouted.rpt"), re.MULTILINE)
    if not match:
        raise ReportError(f"no unrouted-net count in {reports / 'atl_unrouted.rpt'}")
    values["unrouted"] = int(match.group(1))
    values["drc"] = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    failures += [text for key, text in (("drc", "router DRC violations"), ("unrouted", "unrouted nets")) if values[key]]
    for key, name in (("cells", "instance__count__stdcell"), ("macros", "instance__count__macros"),
                      ("core", "core__area"), ("utilisation", "instance__utilization")):
        values[key] = metric(logs / "6_report.json", f"finish__design__{name}")
    return values, failures


def crossing_misses(nets_path, folders):
    """Crossings between units checked, and those whose driver's output delay and
    receiver's input delay add up to less than a period. folders maps a unit to its layout."""
    lines = read_text(nets_path).splitlines()
    if not lines or lines[0].split("\t")[:3] != ["net", "drivers", "readers"]:
        raise ReportError(f"no net list in {nets_path}")
    sides, checked, misses = {}, 0, []
    for line in lines[1:]:
        if len(columns := line.split("\t")) != 3:
            raise ReportError(f"cannot read net line {line!r} in {nets_path}")
        _, driver, readers = columns
        if "/" not in driver or " " in driver.strip():
            continue
        for reader in [reader for reader in readers.split() if "/" in reader]:
            delays = []
            for end, kind in ((driver, "output"), (reader, "input")):
                unit, port = end.split("/", 1)
                if unit not in folders:
                    raise ReportError(f"no layout of {unit} for the crossing {driver} to {reader}")
                if unit not in sides:
                    # The timer's delays from the sign-off hook, or where a layout ended
                    # before it, as the flow wrote them after reading the constraints
                    folder = layout_folder(folders[unit])[0]
                    path = folder / "reports" / "asap7" / unit / "base" / "atl_port_delays.sdc"
                    if not path.is_file():
                        path = folder / "results" / "asap7" / unit / "base" / "1_synth.sdc"
                    sides[unit] = constraints(path)
                if (port, kind, "max") not in sides[unit][2]:
                    raise ReportError(f"no max {kind} delay on {end}")
                delays.append(sides[unit][2][(port, kind, "max")])
            checked += 1
            if sum(delays) < sides[unit][0]:
                misses.append(f"{driver} to {reader}: {delays[0]:.0f} + {delays[1]:.0f} ps")
    if not checked:
        raise ReportError(f"no crossing between units in {nets_path}")
    return checked, misses


def table(rows, nets):
    lines = [["unit", "build", "cells", "macros", "core um2", "util %", "setup WC", "hold WC", "setup BC", "hold BC",
              "DRC", "unrouted", "result"]]
    failed, folders = 0, {}
    for row in rows:
        if row.count(":") < 2:
            print(f"FAIL: cannot read row {row!r}")
            return 1
        build, unit, folder = row.split(":", 2)
        folders.setdefault(build, {})[unit] = Path(folder)
        folder, shared = layout_folder(Path(folder))
        name = f"{build} (shared)" if shared else build
        try:
            values, failures = figures(folder, unit)
            lines.append([unit, name, str(values["cells"]), str(values["macros"]), f"{values['core']:.0f}",
                          f"{100 * values['utilisation']:.1f}"]
                         + [f"{values[f'{check} {corner}']:.1f}" for corner in CORNERS for check in ("setup", "hold")]
                         + [str(values["drc"]), str(values["unrouted"]),
                            "FAIL: " + "; ".join(failures) if failures else "pass"])
            failed += bool(failures)
        except ReportError as error:
            # The first error of a layout that ended before its reports
            log = folder / "flow.log"
            early = [line.strip() for line in (log.read_text(errors="replace").splitlines() if log.is_file() else [])
                     if line.startswith("Error") or "[ERROR" in line]
            lines.append([unit, name] + ["-"] * 10 + [f"FAIL: {'layout ended early: ' + early[0] if early else error}"])
            failed += 1

    widths = [max(len(line[column]) for line in lines) for column in range(len(lines[0]) - 1)]
    print("Slacks in ps, worst end of each corner, from the routed and extracted layout")
    for line in lines:
        print("  ".join(f"{cell:<{width}}" for cell, width in zip(line, widths)) + "  " + line[-1])
    print(f"{len(lines) - 1 - failed} of {len(lines) - 1} unit layouts pass")

    for build, path in nets:
        try:
            checked, misses = crossing_misses(Path(path), folders.get(build, {}))
        except ReportError as error:
            print(f"{build}: FAIL: crossings not checked: {error}")
            failed += 1
            continue
        print(f"{build}: {checked - len(misses)} of {checked} crossings between units "
              "have output and input delays adding up to the period")
        for miss in misses[:20]:
            print(f"  FAIL: {miss}")
        if len(misses) > 20:
            print(f"  and {len(misses) - 20} more")
        failed += bool(misses)
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    unit = commands.add_parser("unit", help="figures of one layout")
    unit.add_argument("folder", type=Path, help="the layout folder of the unit")
    unit.add_argument("unit", help="the unit's module")
    rows = commands.add_parser("table", help="one table of every layout")
    rows.add_argument("rows", nargs="+", help="BUILD:UNIT:FOLDER of each layout")
    rows.add_argument("--nets", action="append", default=[], type=lambda text: text.split("=", 1),
                      metavar="BUILD=FILE", help="nets between the units of a build, from synthesis")
    args = parser.parse_args()
    if args.command == "unit":
        return table([f"layout:{args.unit}:{args.folder}"], [])
    return table(args.rows, args.nets)


if __name__ == "__main__":
    sys.exit(main())
