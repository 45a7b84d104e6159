#!/usr/bin/env python3
# Summary of a synthesis run: slack, worst endpoint by unit, cells and macros

import re
import sys
from pathlib import Path

MACROS = ("fakeram7_128x64", "fakeram7_2048x39")


def read(folder, name):
    path = folder / name
    if not path.exists() or path.stat().st_size == 0:
        raise SystemExit(f"synthesis summary: {path} is missing or empty\n0 passed, 1 failed")
    return path.read_text()


def number(text, key):
    match = re.search(rf"^{key}\s+(-?[\d.]+)", text, re.MULTILINE)
    if not match:
        raise SystemExit(f"synthesis summary: no '{key}' in the results\n0 passed, 1 failed")
    return float(match.group(1))


def main():
    folder, top = Path(sys.argv[1]), sys.argv[2]
    results = read(folder, "results.txt")
    cells = read(folder, "cells.txt")
    endpoints = read(folder, "endpoints.txt")
    read(folder, f"{top}.v")

    # Worst endpoint of each unit, by the first level of the flattened name
    worst = {}
    for line in endpoints.splitlines():
        match = re.match(r"Endpoint (\S+), slack (-?[\d.]+), from (\S+)", line)
        if not match:
            continue
        name, slack = match.group(1), float(match.group(2))
        unit = name.split(".")[0] if "." in name else "(top)"
        if re.match(r"u_slice$", unit) and name.count(".") > 1:
            unit = name.split(".")[1]
        if unit not in worst or slack < worst[unit][0]:
            worst[unit] = (slack, name, match.group(3))
    if not worst:
        raise SystemExit("synthesis summary: no endpoints parsed\n0 passed, 1 failed")

    macro_counts = {}
    for macro in MACROS:
        found = re.search(rf"^\s*(\d+)\s+[\d.]+\s+{macro}\s*$", cells, re.MULTILINE)
        macro_counts[macro] = int(found.group(1)) if found else 0

    wns = number(results, "worst slack")
    tns = number(results, "total negative slack")
    print(f"synthesis of {top} at the slow corner, clock 2500 ps")
    print(f"  cells {int(number(results, 'cells'))}, registers {int(number(results, 'registers'))}, "
          f"area {number(results, 'area'):.0f} um2")
    for macro, count in macro_counts.items():
        print(f"  {macro}: {count}")
    print(f"  worst slack {wns:.1f} ps, total negative slack {tns:.1f} ps")
    count = sum(1 for line in endpoints.splitlines() if line.startswith("Endpoint "))
    print(f"  worst endpoint by unit among the {count} worst endpoints (slack ps, endpoint, start):")
    for unit, (slack, name, start) in sorted(worst.items(), key=lambda item: item[1][0]):
        print(f"    {unit:24} {slack:8.1f}  {name}  from {start}")
    met = wns >= 0
    print(f"{1 if met else 0} passed, {0 if met else 1} failed")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
