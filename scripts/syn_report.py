#!/usr/bin/env python3
"""Collect worst slack, cells and area of every unit in syn/units.tsv into one table.

Exits non-zero if a unit's run left no report or a report line cannot be read.
"""

import argparse
import re
import sys
from pathlib import Path

TIMING_KEYS = {
    "unit": str,
    "worst_slack_ps": float,
    "total_negative_slack_ps": float,
    "failing_endpoints": int,
}
SECTION = re.compile(r"^=== (.+) ===$")
CELLS = re.compile(r"^\s+(\d+)\s+\S+\s+cells$")
AREA = re.compile(r"^\s*Chip area for (?:top )?module '\\(\w+)': ([0-9.]+)$")
SEQUENTIAL = re.compile(r"^\s*of which used for sequential elements: ([0-9.]+) \(([0-9.]+)%\)$")
USAGE = re.compile(r"^Elapsed time: ([0-9:.]+)\[h:\]min:sec\. .* Peak memory: (\d+)KB\.$")


class ReportError(Exception):
    pass


def read_units(path):
    units = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 6 or not fields[5].isdigit():
            raise ReportError(f"{path}: expected six fields in {line!r}")
        units.append(dict(zip(("unit", "top", "filelist", "parameters", "scope", "copies"), fields)))
    return units


def read_keyed(path, top, keys):
    """A report of one 'key value' line per key of `keys`, for the unit `top`."""
    if not path.exists():
        raise ReportError(f"missing {path}")
    values = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        if key not in keys:
            raise ReportError(f"{path}: unparsed line {line!r}")
        try:
            values[key] = keys[key](value)
        except ValueError:
            raise ReportError(f"{path}: unparsed value in {line!r}") from None
    if set(values) != set(keys):
        raise ReportError(f"{path}: missing {sorted(set(keys) - set(values))}")
    if values["unit"] != top:
        raise ReportError(f"{path}: report is for {values['unit']}, not {top}")
    return values


def read_stat(path, top):
    """Cells and area of the whole hierarchy under top."""
    if not path.exists():
        raise ReportError(f"missing {path}")
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        match = SECTION.match(line.strip())
        if match:
            name = match.group(1)
            sections[name] = {}
            continue
        if name is None:
            continue
        for key, pattern in (("cells", CELLS), ("area", AREA), ("sequential", SEQUENTIAL)):
            match = pattern.match(line)
            if match and key not in sections[name]:
                sections[name][key] = match.groups()
    section = sections.get("design hierarchy") or sections.get(top)
    if not section or "cells" not in section or "area" not in section:
        raise ReportError(f"{path}: no cell count or area for {top}")
    if section["area"][0] != top:
        raise ReportError(f"{path}: area is for {section['area'][0]}, not {top}")
    result = {"cells": int(section["cells"][0]), "area": float(section["area"][1])}
    result["sequential"] = float(section["sequential"][1]) if "sequential" in section else None
    return result


def read_usage(log_dir):
    """Run time in seconds and peak memory in GB over the synthesis steps."""
    logs = sorted(log_dir.glob("1_*yosys*.log"))
    if not logs:
        raise ReportError(f"no synthesis logs in {log_dir}")
    seconds = 0.0
    peak_kb = 0
    for log in logs:
        found = [USAGE.match(line) for line in log.read_text().splitlines()]
        found = [match for match in found if match]
        if not found:
            raise ReportError(f"{log}: no run time and memory line")
        clock, memory = found[-1].groups()
        parts = [float(part) for part in clock.split(":")]
        while len(parts) < 3:
            parts.insert(0, 0.0)
        seconds += parts[0] * 3600 + parts[1] * 60 + parts[2]
        peak_kb = max(peak_kb, int(memory))
    return seconds, peak_kb / 2**20


def format_rst(table):
    widths = [max(len(row[i]) for row in table) for i in range(len(table[0]))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(cell.ljust(width) for cell, width in zip(table[0], widths)).rstrip(), rule]
    for row in table[1:]:
        lines.append("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    lines.append(rule)
    return lines


def format_markdown(table):
    lines = ["| " + " | ".join(table[0]) + " |", "|" + "|".join("---" for _ in table[0]) + "|"]
    lines += ["| " + " | ".join(row) + " |" for row in table[1:]]
    return lines


def format_list_table(table):
    lines = [".. list-table::", "   :header-rows: 1", ""]
    for row in table:
        lines += [f"   * - {row[0]}"] + [f"     - {cell}" for cell in row[1:]]
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", type=Path)
    parser.add_argument("build", type=Path)
    parser.add_argument("--output", type=Path, help="table file, build/summary.rst unless given")
    parser.add_argument("--format", choices=("rst", "list-table", "markdown"), default="rst")
    args = parser.parse_args()

    rows = []
    errors = []
    for unit in read_units(args.units):
        work = args.build / unit["unit"]
        base = Path("asap7") / unit["top"] / "base"
        try:
            timing = read_keyed(work / "timing.txt", unit["top"], TIMING_KEYS)
            stat = read_stat(work / "reports" / base / "synth_stat.txt", unit["top"])
            seconds, memory = read_usage(work / "logs" / base)
        except ReportError as error:
            errors.append(f"{unit['unit']}: {error}")
            continue
        rows.append((unit, timing, stat, seconds, memory))

    header = ("unit", "scope", "worst slack (ps)", "failing endpoints", "cells", "area (um2)",
              "sequential (%)", "copies", "full size (um2)", "synthesis (s)", "peak memory (GB)")
    table = [header]
    for unit, timing, stat, seconds, memory in rows:
        sequential = "" if stat["sequential"] is None else f"{stat['sequential']:.0f}"
        copies = int(unit["copies"])
        table.append((unit["unit"], unit["scope"], f"{timing['worst_slack_ps']:.1f}",
                      str(timing["failing_endpoints"]), str(stat["cells"]), f"{stat['area']:.0f}",
                      sequential, str(copies), f"{stat['area'] * copies:.0f}", f"{seconds:.0f}",
                      f"{memory:.1f}"))
    formats = {"rst": format_rst, "list-table": format_list_table, "markdown": format_markdown}
    lines = formats[args.format](table)
    total = sum(stat["area"] * int(unit["copies"]) for unit, _, stat, *_ in rows)
    lines.append(f"\nfull-size area of the units listed: {total / 1e6:.2f} mm2")
    missing = [error.split(":", 1)[0] for error in errors]
    if missing:
        lines.append(f"\nunits without a complete run: {' '.join(missing)}")
    text = "\n".join(lines) + "\n"
    output = args.output or args.build / "summary.rst"
    output.write_text(text)
    print(text, end="")

    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    failing = [unit["unit"] for unit, timing, *_ in rows if timing["worst_slack_ps"] < 0]
    if failing:
        print(f"negative slack: {' '.join(failing)}", file=sys.stderr)
    return 1 if errors or failing else 0


if __name__ == "__main__":
    sys.exit(main())
