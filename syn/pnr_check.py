#!/usr/bin/env python3
# Sign-off checks on the layout flow's reports

import re
import sys
from pathlib import Path


def main():
    base = Path(sys.argv[1])
    design = sys.argv[2]
    results = base / "results/asap7" / design / "base"
    reports = base / "reports/asap7" / design / "base"
    passed = failed = 0

    def check(name, ok, detail):
        nonlocal passed, failed
        print(f"  {'pass' if ok else 'FAIL'}  {name}: {detail}")
        passed += ok
        failed += not ok

    final = results / "6_final.v"
    check("routed netlist", final.exists(), str(final))

    drc = reports / "5_route_drc.rpt"
    if drc.exists():
        count = len(re.findall(r"violation type", drc.read_text(), re.IGNORECASE))
        check("router DRC", count == 0, f"{count} violations")
    else:
        check("router DRC", False, f"{drc} is missing")

    finish = reports / "6_finish.rpt"
    text = finish.read_text() if finish.exists() else ""
    for name, key in (("setup", "setup violation count"), ("hold", "hold violation count")):
        match = re.search(rf"^{key}\s+(\d+)", text, re.MULTILINE)
        if match:
            check(f"{name} at all corners", match.group(1) == "0", f"{match.group(1)} violating endpoints")
        else:
            check(f"{name} at all corners", False, f"no '{key}' in {finish}")
    match = re.search(r"^worst slack max\s+(-?[\d.]+)", text, re.MULTILINE)
    check("worst setup slack", bool(match) and float(match.group(1)) >= 0, f"{match.group(1) if match else 'missing'} ps")

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
