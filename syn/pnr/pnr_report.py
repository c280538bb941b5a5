#!/usr/bin/env python3
"""Print the sign-off figures of one layout and fail unless it passes."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SLACK_ROW = re.compile(r"^\S+\s+\(\S+\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+\((MET|VIOLATED)\)\s*$")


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
