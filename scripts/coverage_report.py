#!/usr/bin/env python3
"""Merge the coverage data of the cocotb runs and print line, branch and cover-point figures of rtl/."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
RTL = ROOT / "rtl"
LIMIT = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER = re.compile(r"^\s*(c_\w+)\s*:\s*\n?\s*cover\s+property", re.M)


def function_lines(name, function):
    """Line numbers of `function` in rtl file `name`, from its header to its endfunction."""
    lines = (ROOT / name).read_text().splitlines()
    header = re.compile(rf"^\s*function\b[^;]*\b{function}\s*;")
    for start, line in enumerate(lines):
        if header.match(line):
            for end in range(start, len(lines)):
                if lines[end].strip().startswith("endfunction"):
                    return set(range(start + 1, end + 2))
    raise SystemExit(f"exclusions: function {function} not found in {name}")


def read_exclusions(path):
    """Map each excluded file to its set of excluded lines, or to None where the whole file is left out.

    The lines are `*` (the whole file), `function NAME,NAME` (the lines of those
    functions) or line ranges such as `28-36,40`.
    """
    excluded = {}
    for raw in path.read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        name, lines, reason = (raw.split("\t") + ["", ""])[:3]
        if not reason.strip():
            raise SystemExit(f"{path.name}: exclusion of {name} has no reason")
        if lines == "*":
            excluded[name] = None
            continue
        chosen = set()
        if lines.startswith("function "):
            for function in lines[len("function "):].split(","):
                chosen |= function_lines(name, function.strip())
        else:
            for part in lines.split(","):
                low, _, high = part.partition("-")
                chosen.update(range(int(low), int(high or low) + 1))
        excluded[name] = (excluded.get(name) or set()) | chosen
    return excluded


def parse_points(path):
    """Every coverage point of a Verilator data file as (fields, count)."""
    points = []
    lines = path.read_text(errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ValueError(f"{path}: not a Verilator coverage file")
    for number, line in enumerate(lines[1:], 2):
        match = POINT.match(line)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if not {"f", "l", "t"} <= fields.keys():
            raise ValueError(f"{path}:{number}: point without file, line or type")
        points.append((fields, int(match.group(2))))
    return points


def parse_info(path):
    """Lines of the lcov file of verilator_coverage as {file: {line: count}}."""
    hits = defaultdict(dict)
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("SF:"):
            current = line[3:]
        elif line.startswith("DA:"):
            if current is None:
                raise ValueError(f"{path}:{number}: DA line outside a file")
            line_no, count = line[3:].split(",")[:2]
            hits[current][int(line_no)] = max(hits[current].get(int(line_no), 0), int(count))
        elif line.startswith(("TN:", "BRDA:", "BRF:", "BRH:", "LF:", "LH:", "FN", "end_of_record")) or not line:
            continue
        else:
            raise ValueError(f"{path}:{number}: unparsed line")
    return hits


def design_file(name):
    """The path of a design source relative to the root, or None for checkers and anything outside rtl/."""
    path = Path(name)
    if not path.is_absolute():
        path = ROOT / path
    try:
        relative = path.resolve().relative_to(RTL)
    except ValueError:
        return None
    if relative.parts[0] == "sva":
        return None
    return "rtl/" + relative.as_posix()


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", default=ROOT / "build" / "coverage", type=Path)
    parser.add_argument("--out", default=ROOT / "build" / "coverage_report", type=Path)
    parser.add_argument("--exclusions", default=ROOT / "dv" / "coverage_exclusions.tsv", type=Path)
    args = parser.parse_args()
    problems = []

    # every started run must have left its data file
    runs = sorted(args.data.glob("*.run"))
    data = sorted(args.data.glob("*.dat"))
    missing = [run.stem for run in runs if not run.with_suffix(".dat").exists()]
    for name in missing:
        problems.append(f"run {name} ({(args.data / (name + '.run')).read_text().strip()}) left no data file")
    if not data:
        raise SystemExit(f"coverage: no data files in {args.data}; run make test first")

    args.out.mkdir(parents=True, exist_ok=True)
    merged = args.out / "merged.dat"
    info = args.out / "merged.info"
    for option, target in (("--write", merged), ("--write-info", info)):
        command = ["verilator_coverage", option, str(target)] + [str(path) for path in data]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0 or not target.exists():
            raise SystemExit(f"coverage: verilator_coverage {option} failed: {result.stderr.strip()}")

    # runs that hit each cover point, named by their record
    hit_by = defaultdict(list)
    for path in data:
        try:
            run_points = parse_points(path)
        except (ValueError, UnicodeDecodeError) as error:
            problems.append(str(error))
            continue
        record = path.with_suffix(".run")
        label = record.read_text().strip() if record.exists() else path.stem
        label = label if len(label) <= 64 else label[:61] + "..."
        for fields, count in run_points:
            if fields["t"] == "user" and count > 0:
                key = (Path(fields["f"]).name, fields.get("o", ""))
                if (path, label) not in hit_by[key]:
                    hit_by[key].append((path, label))
    points = parse_points(merged)
    lines = parse_info(info)
    excluded = read_exclusions(args.exclusions)

    # lines from the lcov output, branches from the branch points of the merged data
    table = defaultdict(lambda: [0, 0, 0, 0])
    for name, counts in lines.items():
        design = design_file(name)
        if design is None or (design in excluded and excluded[design] is None):
            continue
        skip = excluded.get(design) or set()
        for line, count in counts.items():
            if line in skip:
                continue
            table[design][1] += 1
            table[design][0] += count > 0
    # a branch arm is one source location of a branch point, taken when any
    # parameterization of its module took it
    covers = defaultdict(int)
    arms = defaultdict(int)
    for fields, count in points:
        design = design_file(fields["f"])
        if fields["t"] == "user":
            covers[(Path(fields["f"]).name, fields.get("o", ""))] += count
            continue
        if fields["t"] != "branch" or design is None:
            continue
        if design in excluded and (excluded[design] is None or int(fields["l"]) in excluded[design]):
            continue
        arms[(design, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))] += count
    for (design, _, _, _), count in arms.items():
        table[design][3] += 1
        table[design][2] += count > 0

    print(f"{'file':34} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    totals = [0, 0, 0, 0]
    for design in sorted(table):
        row = table[design]
        totals = [a + b for a, b in zip(totals, row)]
        print(f"{design:34} {row[0]:>6}/{row[1]:<6} {percent(row[0], row[1]):6.1f} "
              f"{row[2]:>6}/{row[3]:<6} {percent(row[2], row[3]):6.1f}")
    line_rate, branch_rate = percent(totals[0], totals[1]), percent(totals[2], totals[3])
    print(f"{'total':34} {totals[0]:>6}/{totals[1]:<6} {line_rate:6.1f} {totals[2]:>6}/{totals[3]:<6} {branch_rate:6.1f}")
    print(f"{len(data)} runs merged, {len(excluded)} exclusions from {args.exclusions.name}")

    sources = [path for path in RTL.rglob("*.v") if path.parent.name != "sva"]
    unseen = sorted("rtl/" + path.relative_to(RTL).as_posix() for path in sources
                    if "rtl/" + path.relative_to(RTL).as_posix() not in table
                    and "rtl/" + path.relative_to(RTL).as_posix() not in excluded)
    for name in unseen:
        problems.append(f"{name}: no coverage data from any run")
    if totals[1] == 0 or totals[3] == 0:
        problems.append("no line or branch points of rtl/ in the merged data")
    if line_rate < LIMIT:
        problems.append(f"line coverage {line_rate:.1f} % is below {LIMIT:.0f} %")
    if branch_rate < LIMIT:
        problems.append(f"branch coverage {branch_rate:.1f} % is below {LIMIT:.0f} %")

    # every cover point written in a checker must be hit
    print()
    print(f"{'cover point':30} {'checker':24} {'hits':>7} {'runs':>5}  first run that hit it")
    for checker in sorted((RTL / "sva").glob("*.sv")):
        for name in COVER.findall(checker.read_text()):
            key = (checker.name, name)
            if key not in covers:
                problems.append(f"{checker.name}: {name} was in no build")
                print(f"{name:30} {checker.name:24} {'absent':>7}")
                continue
            runs = hit_by.get(key, [])
            print(f"{name:30} {checker.name:24} {covers[key]:>7} {len(runs):>5}  {runs[0][1] if runs else '-'}")
            if covers[key] == 0:
                problems.append(f"{checker.name}: {name} never hit")

    if problems:
        print()
        for problem in problems:
            print(f"FAIL: {problem}")
        sys.exit(1)
    print("coverage passed")


if __name__ == "__main__":
    main()
