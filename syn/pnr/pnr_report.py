#!/usr/bin/env python3
"""Sign-off figures of the unit layouts; fails unless every layout passes."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK_ROW = re.compile(r"^\S+\s+\(\S+\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+\((MET|VIOLATED)\)\s*$")
PORT_ROW = re.compile(r"^(\S+) (input|output|inout)$")
PORT_LIST = re.compile(r"\[get_ports (?:\{([^}]*)\}|(\S+?))\]")
DELAY_KINDS = {"set_input_delay": "input", "set_output_delay": "output"}


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def worst_slack(path):
    slacks = [float(match.group(3)) for line in read_text(path).splitlines()
              if (match := SLACK_ROW.match(line.strip()))]
    if not slacks:
        raise ReportError(f"no timed end in {path}")
    return min(slacks)


def unrouted_nets(path):
    match = re.search(r"^unrouted nets: (\d+)$", read_text(path), re.MULTILINE)
    if not match:
        raise ReportError(f"no unrouted-net count in {path}")
    return int(match.group(1))


def ports(path):
    directions = {}
    for line in read_text(path).splitlines():
        match = PORT_ROW.match(line.strip())
        if not match:
            raise ReportError(f"cannot read port line {line!r} in {path}")
        directions[match.group(1)] = match.group(2)
    if not directions:
        raise ReportError(f"no ports in {path}")
    return directions


def port_delays(path):
    """Return the clock ports and a set of (port, input or output, min or max)."""
    clock_ports = set()
    delays = set()
    for line in read_text(path).splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "create_clock":
            for match in PORT_LIST.finditer(line):
                clock_ports.update((match.group(1) or match.group(2)).split())
            continue
        kind = DELAY_KINDS.get(words[0])
        if kind is None:
            continue
        names = [name for match in PORT_LIST.finditer(line)
                 for name in (match.group(1) or match.group(2)).split()]
        if not names:
            raise ReportError(f"no port in delay line {line!r} of {path}")
        bounds = [bound for bound in ("min", "max") if f"-{bound}" in words] or ["min", "max"]
        delays.update((name, kind, bound) for name in names for bound in bounds)
    if not delays:
        raise ReportError(f"no port delays in {path}")
    return clock_ports, delays


def ports_missing_delays(port_list, delay_file):
    clock_ports, delays = port_delays(delay_file)
    missing = []
    for name, direction in sorted(ports(port_list).items()):
        if name in clock_ports:
            continue
        kinds = ("input", "output") if direction == "inout" else (direction,)
        for kind in kinds:
            for bound in ("min", "max"):
                if (name, kind, bound) not in delays:
                    missing.append(f"{name} ({bound} {kind} delay)")
    return missing


def max_delays(path):
    """Return the clock period and the max delay of each (port, input or output)."""
    period = None
    delays = {}
    for line in read_text(path).splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "create_clock" and words[words.index("-name") + 1] == "clk":
            period = float(words[words.index("-period") + 1])
            continue
        kind = DELAY_KINDS.get(words[0])
        if kind is None or "-min" in words:
            continue
        value = float(words[1])
        for match in PORT_LIST.finditer(line):
            for name in (match.group(1) or match.group(2)).split():
                delays[(name, kind)] = value
    if period is None:
        raise ReportError(f"no period of clk in {path}")
    return period, delays


def port_delay_file(folder, unit):
    """The port delays as the timer holds them: from the sign-off hook, or,
    where a layout ended before it, as the flow wrote them back after
    reading the constraints."""
    folder, _ = layout_folder(folder)
    signoff = folder / "reports" / "asap7" / unit / "base" / "atl_port_delays.sdc"
    if signoff.is_file():
        return signoff
    return folder / "results" / "asap7" / unit / "base" / "1_synth.sdc"


def crossing_misses(nets_path, folders):
    """Check that the two sides of every crossing between units add up to a period.

    folders maps a unit to its layout folder. Returns the number of crossings
    checked and the list of those whose delays fall short.
    """
    sides = {}
    checked = 0
    misses = []
    lines = read_text(nets_path).splitlines()
    if not lines or lines[0].split("\t")[:3] != ["net", "drivers", "readers"]:
        raise ReportError(f"no net list in {nets_path}")
    for line in lines[1:]:
        columns = line.split("\t")
        if len(columns) != 3:
            raise ReportError(f"cannot read net line {line!r} in {nets_path}")
        _, driver, readers = columns
        if "/" not in driver or " " in driver.strip():
            continue
        for reader in readers.split():
            if "/" not in reader:
                continue
            delays = []
            for end, kind in ((driver, "output"), (reader, "input")):
                unit, port = end.split("/", 1)
                if unit not in folders:
                    raise ReportError(f"no layout of {unit} for the crossing {driver} to {reader}")
                if unit not in sides:
                    sides[unit] = max_delays(port_delay_file(folders[unit], unit))
                period, unit_delays = sides[unit]
                if (port, kind) not in unit_delays:
                    raise ReportError(f"no max {kind} delay on {end}")
                delays.append(unit_delays[(port, kind)])
            checked += 1
            if sum(delays) < period:
                misses.append(f"{driver} to {reader}: {delays[0]:.0f} + {delays[1]:.0f} ps")
    if not checked:
        raise ReportError(f"no crossing between units in {nets_path}")
    return checked, misses


def metric(path, key):
    try:
        value = json.loads(read_text(path))[key]
    except (json.JSONDecodeError, KeyError) as error:
        raise ReportError(f"no {key} in {path}") from error
    if not isinstance(value, (int, float)):
        raise ReportError(f"{key} in {path} is not a number: {value!r}")
    return value


def figures(folder, unit):
    """Read the sign-off figures of one unit's layout from its flow folders."""
    reports = folder / "reports" / "asap7" / unit / "base"
    logs = folder / "logs" / "asap7" / unit / "base"
    values = {}
    failures = []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = worst_slack(reports / f"atl_{check}_{corner}.rpt")
            values[f"{check}_{corner}"] = slack
            if slack < 0:
                failures.append(f"negative {check} slack at {corner}")

    missing = ports_missing_delays(reports / "atl_ports.rpt", reports / "atl_port_delays.sdc")
    values["ports_missing_delays"] = len(missing)
    if missing:
        failures.append("ports without a min or max delay: " + ", ".join(missing[:10])
                        + (f" and {len(missing) - 10} more" if len(missing) > 10 else ""))

    values["drc"] = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    values["unrouted"] = unrouted_nets(reports / "atl_unrouted.rpt")
    if values["drc"]:
        failures.append("router DRC violations")
    if values["unrouted"]:
        failures.append("unrouted nets")

    final = logs / "6_report.json"
    values["cells"] = metric(final, "finish__design__instance__count__stdcell")
    values["macros"] = metric(final, "finish__design__instance__count__macros")
    values["core_area"] = metric(final, "finish__design__core__area")
    values["utilisation"] = 100 * metric(final, "finish__design__instance__utilization")
    return values, failures


def unit_summary(args):
    try:
        values, failures = figures(args.folder, args.unit)
    except ReportError as error:
        print(f"FAIL: {error}")
        return 1

    rows = [(f"{check} slack {corner} (ps)", f"{values[f'{check}_{corner}']:.1f}")
            for corner in CORNERS for check in ("setup", "hold")]
    rows += [
        ("port delays missing", str(values["ports_missing_delays"])),
        ("router DRC violations", str(values["drc"])),
        ("unrouted nets", str(values["unrouted"])),
        ("cells", str(values["cells"])),
        ("macros", str(values["macros"])),
        ("core area (um2)", f"{values['core_area']:.0f}"),
        ("utilisation (%)", f"{values['utilisation']:.1f}"),
    ]
    width = max(len(name) for name, _ in rows)
    for name, value in rows:
        print(f"{name:<{width}}  {value}")
    for failure in failures:
        print(f"FAIL: {failure}")
    if not failures:
        print("PASS")
    return 1 if failures else 0


def layout_folder(folder):
    """A unit shared by both builds is laid out once; its bridge folder names that layout."""
    shared = folder / "shared_with"
    if shared.is_file():
        return Path(shared.read_text().strip()), True
    return folder, False


def early_end(folder):
    """The first error of a layout that ended before its reports, if any."""
    log = folder / "flow.log"
    if not log.is_file():
        return None
    for line in log.read_text(errors="replace").splitlines():
        if line.startswith("Error") or "[ERROR" in line:
            return f"layout ended early: {line.strip()}"
    return None


def table(args):
    budgets = []
    header = ["unit", "build", "cells", "macros", "core um2",
              "setup WC", "hold WC", "setup BC", "hold BC", "DRC", "unrouted", "result"]
    lines = []
    failed = 0
    for row in args.rows:
        try:
            build, unit, folder = row.split(":", 2)
        except ValueError:
            print(f"FAIL: cannot read row {row!r}")
            return 1
        folder, shared = layout_folder(Path(folder))
        name = f"{build} (shared)" if shared else build
        try:
            values, failures = figures(folder, unit)
        except ReportError as error:
            lines.append([unit, name] + ["-"] * 9 + [f"FAIL: {early_end(folder) or error}"])
            failed += 1
            continue
        lines.append([
            unit, name, str(values["cells"]), str(values["macros"]), f"{values['core_area']:.0f}",
            f"{values['setup_WC']:.1f}", f"{values['hold_WC']:.1f}",
            f"{values['setup_BC']:.1f}", f"{values['hold_BC']:.1f}",
            str(values["drc"]), str(values["unrouted"]),
            "FAIL: " + "; ".join(failures) if failures else "pass",
        ])
        failed += bool(failures)

    budget_failed = False
    for build, nets in args.nets:
        folders = {}
        for row in args.rows:
            row_build, unit, folder = row.split(":", 2)
            if row_build == build:
                folders[unit] = Path(folder)
        try:
            checked, misses = crossing_misses(Path(nets), folders)
        except ReportError as error:
            budgets.append(f"{build}: FAIL: crossings not checked: {error}")
            budget_failed = True
            continue
        budgets.append(f"{build}: {checked - len(misses)} of {checked} crossings between units "
                       "have output and input delays adding up to the period")
        budgets.extend(f"  FAIL: {miss}" for miss in misses[:20])
        if len(misses) > 20:
            budgets.append(f"  and {len(misses) - 20} more")
        budget_failed |= bool(misses)

    widths = [max(len(line[column]) for line in [header] + lines) for column in range(len(header) - 1)]
    print("Slacks in ps, worst end of each corner, from the routed and extracted layout")
    for line in [header] + lines:
        print("  ".join(f"{cell:<{width}}" for cell, width in zip(line, widths)) + "  " + line[-1])
    print(f"{len(lines) - failed} of {len(lines)} unit layouts pass")
    for line in budgets:
        print(line)
    return 1 if failed or budget_failed else 0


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
    return unit_summary(args) if args.command == "unit" else table(args)


if __name__ == "__main__":
    sys.exit(main())
