#!/usr/bin/env python3
"""Collect the layout results of every unit in syn/pnr_units.tsv into one table.

Exits non-zero if a unit's run left no report, a report line cannot be read,
or a unit has negative setup or hold slack at either corner, a router DRC
violation, an antenna violation or an unrouted net.
"""

import argparse
import json
import re
import sys
from pathlib import Path

from syn_report import ReportError, format_list_table, format_markdown, format_rst, read_keyed, read_units

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SIGNOFF_KEYS = {"unit": str, "unrouted_nets": int}
for corner in CORNERS:
    for check in CHECKS:
        SIGNOFF_KEYS[f"{corner}_{check}_worst_slack_ps"] = float
        SIGNOFF_KEYS[f"{corner}_{check}_total_negative_slack_ps"] = float
METRICS = {
    "6_report.json": {
        "cells": "finish__design__instance__count__stdcell",
        "area": "finish__design__instance__area__stdcell",
    },
    "5_2_route.json": {
        "drc": "detailedroute__route__drc_errors",
        "antenna": "detailedroute__antenna__violating__nets",
    },
}
WALL = re.compile(r"^\s*Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([0-9:.]+)$")
MEMORY = re.compile(r"^\s*Maximum resident set size \(kbytes\): (\d+)$")


def read_metrics(log_dir):
    values = {}
    for name, keys in METRICS.items():
        path = log_dir / name
        if not path.exists():
            raise ReportError(f"missing {path}")
        try:
            data = json.loads(path.read_text())
        except json.JSONDecodeError as error:
            raise ReportError(f"{path}: {error}") from None
        for key, metric in keys.items():
            if metric not in data:
                raise ReportError(f"{path}: no {metric}")
            value = data[metric]
            if not isinstance(value, (int, float)) or value < 0:
                raise ReportError(f"{path}: unexpected {metric} = {value!r}")
            values[key] = value
    return values


def read_usage(path):
    """Wall time in seconds and peak resident memory in GB of the flow run."""
    if not path.exists():
        raise ReportError(f"missing {path}")
    wall = memory = None
    for line in path.read_text().splitlines():
        match = WALL.match(line)
        if match:
            parts = [float(part) for part in match.group(1).split(":")]
            wall = sum(part * 60**index for index, part in enumerate(reversed(parts)))
        match = MEMORY.match(line)
        if match:
            memory = int(match.group(1)) / 2**20
    if wall is None or memory is None:
        raise ReportError(f"{path}: no wall time or memory line")
    return wall, memory


def failures(signoff, metrics):
    found = []
    for corner in CORNERS:
        for check in CHECKS:
            slack = signoff[f"{corner}_{check}_worst_slack_ps"]
            if slack < 0:
                found.append(f"{check} slack {slack:.1f} ps at {corner}")
    for key, label in (("drc", "router DRC violations"), ("antenna", "antenna violations")):
        if metrics[key]:
            found.append(f"{metrics[key]} {label}")
    if signoff["unrouted_nets"]:
        found.append(f"{signoff['unrouted_nets']} unrouted nets")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", type=Path)
    parser.add_argument("build", type=Path)
    parser.add_argument("--units", dest="names", nargs="*", help="only these units")
    parser.add_argument("--output", type=Path, help="table file, build/pnr/summary.rst unless given")
    parser.add_argument("--format", choices=("rst", "list-table", "markdown"), default="rst")
    args = parser.parse_args()

    units = read_units(args.units)
    known = {unit["unit"] for unit in units}
    if args.names:
        unknown = sorted(set(args.names) - known)
        if unknown:
            print(f"error: not in {args.units}: {' '.join(unknown)}", file=sys.stderr)
            return 1
        units = [unit for unit in units if unit["unit"] in args.names]

    rows = []
    errors = []
    for unit in units:
        work = args.build / unit["unit"]
        base = Path("asap7") / unit["top"] / "base"
        try:
            signoff = read_keyed(work / "signoff.txt", unit["top"], SIGNOFF_KEYS)
            metrics = read_metrics(work / "logs" / base)
            wall, memory = read_usage(work / "usage.txt")
        except ReportError as error:
            errors.append(f"{unit['unit']}: {error}")
            continue
        rows.append((unit, signoff, metrics, wall, memory))

    header = ("unit", "scope", "cells", "area (um2)", "WC setup (ps)", "WC hold (ps)",
              "BC setup (ps)", "BC hold (ps)", "DRC", "antenna", "unrouted")
    table = [header]
    usage = [("unit", "flow (min)", "peak memory (GB)")]
    for unit, signoff, metrics, wall, memory in rows:
        slacks = [f"{signoff[f'{corner}_{check}_worst_slack_ps']:.1f}"
                  for corner in CORNERS for check in CHECKS]
        table.append((unit["unit"], unit["scope"], str(metrics["cells"]), f"{metrics['area']:.0f}",
                      *slacks, str(metrics["drc"]), str(metrics["antenna"]),
                      str(signoff["unrouted_nets"])))
        usage.append((unit["unit"], f"{wall / 60:.0f}", f"{memory:.1f}"))
    formats = {"rst": format_rst, "list-table": format_list_table, "markdown": format_markdown}
    lines = formats[args.format](table) if rows else ["no unit has a complete run"]
    if rows:
        lines += ["", *formats[args.format](usage)]
    missing = [error.split(":", 1)[0] for error in errors]
    if missing:
        lines.append(f"\nunits without a complete run: {' '.join(missing)}")
    text = "\n".join(lines) + "\n"
    output = args.output or args.build / "summary.rst"
    output.parent.mkdir(parents=True, exist_ok=True)
    output.write_text(text)
    print(text, end="")

    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    failing = 0
    for unit, signoff, metrics, *_ in rows:
        found = failures(signoff, metrics)
        if found:
            failing += 1
            print(f"fail: {unit['unit']}: {', '.join(found)}", file=sys.stderr)
    return 1 if errors or failing else 0


if __name__ == "__main__":
    sys.exit(main())
