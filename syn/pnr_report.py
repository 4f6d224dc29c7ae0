#!/usr/bin/env python3
"""Figures of a finished layout from the flow's reports. A missing or unread report fails, and so
do negative setup or hold slack at either corner, a router DRC violation and a cell of the
platform's do-not-use list in the routed netlist."""

import json
import math
import os
import re
import subprocess
import sys
from fnmatch import fnmatchcase
from pathlib import Path

SLACK_ROW = re.compile(r"^(\S+) \((\S+)\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$")
INSTANCE = re.compile(r"^\s*([A-Za-z_]\w*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
HOLD_INSERTED = re.compile(r"^\[INFO RSZ-0032\] Inserted (\d+) hold buffers\.$")
HOLD_CLEAN = re.compile(r"^\[INFO RSZ-0033\] No hold violations found\.$")
SLACK_OTHER = re.compile(
    r"^(|(max_delay/setup|min_delay/hold) group \S+|\s*Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+|No paths found\.)$"
)


CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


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


def total(path):
    return sum(min(0.0, value) for value in slacks(path))


def negative(value):
    # the reports round to 0.01 ps, so a slack printed as -0.00 is still negative
    return value < 0 or math.copysign(1.0, value) < 0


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


def hold_buffers(logs):
    total = 0
    stated = False
    for path in sorted(logs.glob("*.log")):
        for line in read(path).splitlines():
            match = HOLD_INSERTED.match(line)
            if match:
                total += int(match.group(1))
                stated = True
            elif HOLD_CLEAN.match(line):
                stated = True
    if not stated:
        raise ReportError(f"{logs}: no stage log states the hold buffers inserted")
    return total


def metrics(path):
    try:
        return json.loads(read(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}")


def metric(metrics, name):
    if name not in metrics:
        raise ReportError(f"metric {name} missing")
    return metrics[name]


def dont_use_patterns(work):
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        raise ReportError("FLOW_HOME is not set, so the platform's do-not-use list cannot be read")
    config = Path(__file__).resolve().parent / "config.mk"
    command = ["make", "--no-print-directory", "-s", "-f", f"{flow}/Makefile",
               f"DESIGN_CONFIG={config}", f"WORK_HOME={work.resolve()}", "print-DONT_USE_CELLS"]
    result = subprocess.run(command, capture_output=True, text=True)
    lines = [line for line in result.stdout.splitlines() if line.startswith("DONT_USE_CELLS:")]
    if result.returncode != 0 or len(lines) != 1:
        raise ReportError(f"the flow did not print DONT_USE_CELLS: {result.stderr.strip()}")
    return lines[0].split(":", 1)[1].split()


def cell_counts(path):
    counts = {}
    for line in read(path).splitlines():
        match = INSTANCE.match(line)
        if match and match.group(1) != "module":
            counts[match.group(1)] = counts.get(match.group(1), 0) + 1
    if not counts:
        raise ReportError(f"{path}: no cell instance")
    return counts


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: pnr_report.py WORK")
    work = Path(sys.argv[1])
    reports = work / "reports/asap7/mpc_top/base"
    logs = work / "logs/asap7/mpc_top/base"
    results = work / "results/asap7/mpc_top/base"
    try:
        timing = {}
        for check in CHECKS:
            for corner in CORNERS:
                prefix = f"6_{check}_{corner.lower()}"
                timing[check, corner] = (worst(reports / f"{prefix}_worst.rpt"),
                                         total(reports / f"{prefix}_failing.rpt"))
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
        hold = hold_buffers(logs)

        patterns = dont_use_patterns(work)
        counts = cell_counts(results / "6_final.v")
        dont_use = {name: count for name, count in sorted(counts.items())
                    if any(fnmatchcase(name, pattern) for pattern in patterns)}
    except ReportError as error:
        sys.exit(f"pnr_report: {error}")

    rows = []
    failures = []
    for check in CHECKS:
        for corner in CORNERS:
            wns, tns = timing[check, corner]
            rows.append((f"{check} WNS at {corner}", f"{wns:.1f} ps"))
            rows.append((f"{check} TNS at {corner}", f"{tns:.1f} ps"))
            if negative(wns):
                failures.append(f"{check} WNS at {corner} is {wns:.1f} ps")
    if drc:
        failures.append(f"{drc} DRC violations after routing")
    if dont_use:
        listed = ", ".join(f"{name} {count}" for name, count in dont_use.items())
        failures.append(f"the routed netlist holds cells of the platform's do-not-use list: {listed}")

    rows += [
        ("core area", f"{core_area:.0f} um2"),
        ("utilization", f"{100 * utilization:.1f} %"),
        ("cells", f"{cells - taps} without fill and taps, {registers} registers, {macros} macros"),
        ("hold buffers", f"{hold} inserted by hold repair"),
        ("DRC violations", f"{drc}"),
        ("power at WC", f"{1000 * watts['WC']:.1f} mW"),
        ("power at BC", f"{1000 * watts['BC']:.1f} mW"),
        ("do-not-use cells", f"{sum(dont_use.values())}"),
    ]
    for name, value in rows:
        print(f"{name:<18}{value}")
    sys.stdout.flush()
    for failure in failures:
        print(f"pnr_report: {failure}", file=sys.stderr)
    if failures:
        sys.exit(1)


if __name__ == "__main__":
    main()
