#!/usr/bin/env python3
"""Print the RTL sources of rtl/<name>.f, one path per line, without repeats."""

import sys
from pathlib import Path

RTL = Path(__file__).resolve().parents[1] / "rtl"


def sources(name):
    path = RTL / (name if name.endswith(".f") else name + ".f")
    found = []
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f"):
            found += sources(line[2:].strip())
        elif not line.startswith(("-", "+")):
            found.append(str((RTL / line).relative_to(RTL.parent)))
    return list(dict.fromkeys(found))


if __name__ == "__main__":
    print("\n".join(sources(sys.argv[1])))
