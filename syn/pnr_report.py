#!/usr/bin/env python3
"""Figures of a finished layout from the flow's reports; a missing or unread report fails."""

import json
import re
import sys
from pathlib import Path

SLACK_ROW = re.compile(r"^(\S+) \((\S+)\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$")
SLACK_OTHER = re.compile(
    r"^(|(max_delay/setup|min_delay/hold) group \S+|\s*Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+|No paths found\.)$"
)


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def slacks(path):
    values = []
    for number, line in enumerate(read(path).splitlines(), 1):
        line = line.rstrip()
        match = SLACK_ROW.match(line)
        if match:
            values.append(float(match.group(5)))
        elif not SLACK_OTHER.match(line):
            raise ReportError(f"{path}:{number}: not understood: {line}")
    return values


def worst(path):
    values = slacks(path)
    if not values:
        raise ReportError(f"{path}: no path")
    return min(values)


def power(path):
    text = read(path)
    start = text.find("report_power")
    if start < 0:
        raise ReportError(f"{path}: no power section")
    totals = {}
    corner = None
    for line in text[start:].splitlines():
        match = re.match(r"^Corner: (\S+)$", line)
        if match:
            corner = match.group(1)
        elif corner and line.startswith("Total"):
            fields = line.split()
            if len(fields) < 5:
                raise ReportError(f"{path}: power total not understood: {line}")
            totals[corner] = float(fields[4])
            corner = None
        elif line.startswith("====="):
            if totals:
                break
    for name in ("WC", "BC"):
        if name not in totals:
            raise ReportError(f"{path}: no power total at {name}")
    return totals


def violations(path):
    count = 0
    for number, line in enumerate(read(path).splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line and not line[0].isspace():
            raise ReportError(f"{path}:{number}: not understood: {line}")
    return count


def metrics(path):
    try:
        return json.loads(read(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}")


def metric(metrics, name):
    if name not in metrics:
        raise ReportError(f"metric {name} missing")
    return metrics[name]


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: pnr_report.py WORK")
    work = Path(sys.argv[1])
    reports = work / "reports/asap7/mpc_top/base"
    logs = work / "logs/asap7/mpc_top/base"
    try:
        setup_wns = worst(reports / "6_setup_wc_worst.rpt")
        setup_tns = sum(min(0.0, value) for value in slacks(reports / "6_setup_wc_failing.rpt"))
        hold_wns = worst(reports / "6_hold_bc_worst.rpt")
        watts = power(reports / "6_finish.rpt")

        drc = violations(reports / "5_route_drc.rpt")
        route = metrics(logs / "5_2_route.json")
        if metric(route, "detailedroute__route__drc_errors") != drc:
            raise ReportError("the DRC report and the route metrics disagree")

        final = metrics(logs / "6_report.json")
        core_area = metric(final, "finish__design__core__area")
        utilization = metric(final, "finish__design__instance__utilization")
        cells = metric(final, "finish__design__instance__count__stdcell")
        taps = metric(final, "finish__design__instance__count__class:tap_cell")
        registers = metric(final, "finish__design__instance__count__class:sequential_cell")
        macros = metric(final, "finish__design__instance__count__macros")
    except ReportError as error:
        sys.exit(f"pnr_report: {error}")

    rows = [
        ("setup WNS at WC", f"{setup_wns:.1f} ps"),
        ("setup TNS at WC", f"{setup_tns:.1f} ps"),
        ("hold WNS at BC", f"{hold_wns:.1f} ps"),
        ("core area", f"{core_area:.0f} um2"),
        ("utilization", f"{100 * utilization:.1f} %"),
        ("cells", f"{cells - taps} without fill and taps, {registers} registers, {macros} macros"),
        ("DRC violations", f"{drc}"),
        ("power at WC", f"{1000 * watts['WC']:.1f} mW"),
        ("power at BC", f"{1000 * watts['BC']:.1f} mW"),
    ]
    for name, value in rows:
        print(f"{name:<18}{value}")


if __name__ == "__main__":
    main()
