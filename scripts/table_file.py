"""Write a generated constant table of rtl/include, or check it against its generator."""

import argparse
from pathlib import Path

INCLUDE = Path(__file__).resolve().parents[1] / "rtl" / "include"


def main(description, name, render, script):
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--out", type=Path, default=INCLUDE / name)
    parser.add_argument("--check", action="store_true", help="fail if the file differs from the formula")
    args = parser.parse_args()
    text = render()
    if args.check:
        if not args.out.exists() or args.out.read_text() != text:
            raise SystemExit(f"{args.out} does not match scripts/{script}")
        return
    args.out.write_text(text)
