#!/usr/bin/env python3
"""Draw and run one-line RTL mutants.

The mutants are deliberate test bugs. Each one is applied to a copy of rtl/
under build/mutants/, never to the shipped sources, and the test named in its
row must fail on it.

  mutants.py draw --unit NAME --kind control|datapath --count K --seed S
                  --test NODEID [--changed-since REV] FILE...
  mutants.py run [--jobs J] [--scope unit|top|all] [ID...]

A mutant whose test is in a test_top_*.py file needs a build of dsc_top of
its own. --scope top runs only those, --scope unit only the others.
"""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
TIMEOUT_S = 1800
# written by dv/dsc_tb/runner.py into its build folder when a Verilator build fails
BUILD_FAILED = "build_failed.txt"
# pytest's exit code when the selection is empty
NO_TESTS_COLLECTED = 5

# fixed operator list: pattern, replacement
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"(?<=\s)<(?=\s)", "<="),
    (r"(?<=\s)>(?=\s)", ">="),
    (r"(?<=\s)>=(?=\s)", ">"),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"~(?=[\w(])", ""),
    (r">>>", ">>"),
    (r"(?<=\s)\^(?=\s)", "&"),
]

SKIP = re.compile(
    r"^\s*(//|`|input\b|output\b|inout\b|wire\b|reg\b|localparam\b|parameter\b"
    r"|module\b|endmodule\b|integer\b|genvar\b|function\b|endfunction\b|for\s*\()"
)


def read_table():
    rows = []
    if TABLE.exists():
        lines = TABLE.read_text().splitlines()
        for line in lines[1:]:
            if line.strip():
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    text = ["\t".join(COLUMNS)]
    text += ["\t".join(row[c] for c in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(text) + "\n")


def seeded_stream(seed, size=1 << 16):
    """A byte stream for shuf's --random-source, fixed by the seed."""
    data = bytearray()
    block = str(seed).encode()
    while len(data) < size:
        block = hashlib.sha256(block).digest()
        data += block
    path = WORK / f"seed_{seed}.bin"
    WORK.mkdir(parents=True, exist_ok=True)
    path.write_bytes(bytes(data))
    return path


def candidates(files):
    found = []
    for name in files:
        path = ROOT / name
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0]
            if not code.strip() or SKIP.match(code):
                continue
            if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                found.append(f"{name}:{number}")
    return found


def changed_lines(files, revision):
    """Lines of the files added or changed since a git revision, as name:number."""
    found = set()
    for name in files:
        diff = subprocess.run(
            ["git", "diff", "-U0", revision, "--", name], cwd=ROOT, capture_output=True, text=True, check=True
        ).stdout
        for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
            for number in range(int(start), int(start) + int(count or 1)):
                found.add(f"{name}:{number}")
    return found


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [c for c in candidates(args.files) if tuple(c.split(":")) not in taken]
    if args.changed_since:
        changed = changed_lines(args.files, args.changed_since)
        pool = [c for c in pool if c in changed]
    source = seeded_stream(args.seed)
    picked = subprocess.run(
        ["shuf", "-n", str(args.count), f"--random-source={source}"],
        input="\n".join(pool) + "\n",
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for index, place in enumerate(picked):
        name, number = place.split(":")
        text = (ROOT / name).read_text().splitlines()[int(number) - 1]
        code = text.split("//")[0]
        usable = [(p, r) for p, r in OPERATORS if re.search(p, code)]
        digest = hashlib.sha256(f"{args.seed}:{place}".encode()).digest()
        pattern, replacement = usable[digest[0] % len(usable)]
        mutated = re.sub(pattern, replacement, code, count=1) + text[len(code):]
        rows.append(
            {
                "id": f"M{next_id + index:02d}",
                "unit": args.unit,
                "kind": args.kind,
                "file": name,
                "line": number,
                "old": text.strip(),
                "new": mutated.strip(),
                "test": args.test,
            }
        )
        print(f"M{next_id + index:02d} {place}: {text.strip()}  ->  {mutated.strip()}")
    write_table(rows)


def apply(row, rtl_copy):
    path = rtl_copy / Path(row["file"]).relative_to("rtl")
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # the file moved on: take the line if its text is still there once
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return False
        number = matches[0]
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def builds_top(row):
    return Path(row["test"].split("::")[0]).name.startswith("test_top_")


def run_one(row):
    work = WORK / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    rtl_copy = work / "rtl"
    shutil.copytree(ROOT / "rtl", rtl_copy)
    if not apply(row, rtl_copy):
        return row["id"], "line gone"
    env = dict(os.environ)
    env["DSC_RTL_ROOT"] = str(rtl_copy)
    env["DSC_BUILD_ROOT"] = str(work / "build")
    # Mutants are built with coverage like the builds of make test, whose objects
    # they then take from the compiler cache. Their coverage data stays in their
    # own build folder.
    # The cases of make test run first. A test that is slow as a whole (test_cpr_160)
    # collects nothing that way and is then run with every case selected.
    deadline = time.monotonic() + TIMEOUT_S
    log = ""
    for selection in ("not slow", ""):
        try:
            result = subprocess.run(
                [sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider",
                 "-m", selection, row["test"]],
                cwd=ROOT,
                env=env,
                capture_output=True,
                text=True,
                timeout=max(deadline - time.monotonic(), 1),
            )
        except subprocess.TimeoutExpired:
            return row["id"], "timed out"
        log += result.stdout + result.stderr
        if result.returncode != NO_TESTS_COLLECTED:
            break
    (work / "pytest.log").write_text(log)
    if (work / "build" / BUILD_FAILED).exists():
        return row["id"], "does not build"
    if result.returncode == 1:
        return row["id"], "killed"
    if result.returncode == 0:
        return row["id"], "survived"
    return row["id"], f"test error {result.returncode}"


def run(args):
    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.scope != "all":
        rows = [row for row in rows if builds_top(row) == (args.scope == "top")]
    if not rows:
        print("no mutant rows to run")
        return 1
    waived = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines()[1:]:
            if line.strip():
                ident, reason = line.split("\t", 1)
                waived[ident] = reason
    # The dsc_top mutants run one after another in one worker, so that every one
    # after the first finds the unchanged objects of its build in the compiler cache.
    top = [row for row in rows if builds_top(row)]
    outcomes = {}
    seconds = {}

    def timed(row):
        start = time.monotonic()
        outcome = run_one(row)
        seconds[row["id"]] = time.monotonic() - start
        return outcome

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        top_lane = pool.submit(lambda: [timed(row) for row in top])
        units = [pool.submit(timed, row) for row in rows if not builds_top(row)]
        outcomes.update(top_lane.result())
        outcomes.update(future.result() for future in units)
    failed = 0
    for row in rows:
        outcome = outcomes[row["id"]]
        note = ""
        if outcome != "killed":
            if outcome == "survived" and row["id"] in waived:
                note = f" (waived: {waived[row['id']]})"
            else:
                failed += 1
        print(f"{row['id']}\t{row['unit']}\t{outcome}{note}\t{seconds[row['id']]:.0f} s\t{row['test']}")
    killed = sum(1 for o in outcomes.values() if o == "killed")
    print(f"mutants: {killed} killed, {failed} not killed, {len(rows)} run")
    # a killed mutant is a passed check
    print(f"mutants: {len(rows) - failed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    sub = parser.add_subparsers(dest="command", required=True)
    drawing = sub.add_parser("draw")
    drawing.add_argument("--unit", required=True)
    drawing.add_argument("--kind", choices=["control", "datapath"], required=True)
    drawing.add_argument("--count", type=int, required=True)
    drawing.add_argument("--seed", required=True)
    drawing.add_argument("--test", required=True)
    drawing.add_argument("--changed-since", help="draw only from lines added or changed since this git revision")
    drawing.add_argument("files", nargs="+")
    running = sub.add_parser("run")
    running.add_argument("--jobs", type=int, default=2)
    running.add_argument("--scope", choices=["unit", "top", "all"], default="all")
    running.add_argument("ids", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
