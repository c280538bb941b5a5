#!/usr/bin/env python3
"""Print the sign-off figures of one layout and fail unless it passes."""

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


def metric(path, key):
    try:
        value = json.loads(read_text(path))[key]
    except (json.JSONDecodeError, KeyError) as error:
        raise ReportError(f"no {key} in {path}") from error
    if not isinstance(value, (int, float)):
        raise ReportError(f"{key} in {path} is not a number: {value!r}")
    return value


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("reports", type=Path, help="the flow's reports folder of the build")
    parser.add_argument("logs", type=Path, help="the flow's logs folder of the build")
    args = parser.parse_args()

    try:
        rows = []
        failures = []
        for corner in CORNERS:
            for check in ("setup", "hold"):
                slack = worst_slack(args.reports / f"atl_{check}_{corner}.rpt")
                rows.append((f"{check} slack {corner} (ps)", f"{slack:.1f}"))
                if slack < 0:
                    failures.append(f"negative {check} slack at {corner}")

        missing = ports_missing_delays(args.reports / "atl_ports.rpt",
                                       args.reports / "atl_port_delays.sdc")
        rows.append(("port delays missing", str(len(missing))))
        if missing:
            failures.append("ports without a min or max delay: " + ", ".join(missing[:10])
                            + (f" and {len(missing) - 10} more" if len(missing) > 10 else ""))

        drc = metric(args.logs / "5_2_route.json", "detailedroute__route__drc_errors")
        unrouted = unrouted_nets(args.reports / "atl_unrouted.rpt")
        rows.append(("router DRC violations", str(drc)))
        rows.append(("unrouted nets", str(unrouted)))
        if drc:
            failures.append("router DRC violations")
        if unrouted:
            failures.append("unrouted nets")

        final = args.logs / "6_report.json"
        rows.append(("cells", str(metric(final, "finish__design__instance__count"))))
        rows.append(("area (um2)", f"{metric(final, 'finish__design__instance__area'):.0f}"))
        rows.append(("utilisation (%)",
                     f"{100 * metric(final, 'finish__design__instance__utilization'):.1f}"))
    except ReportError as error:
        print(f"FAIL: {error}")
        return 1

    width = max(len(name) for name, _ in rows)
    for name, value in rows:
        print(f"{name:<{width}}  {value}")
    for failure in failures:
        print(f"FAIL: {failure}")
    if not failures:
        print("PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
