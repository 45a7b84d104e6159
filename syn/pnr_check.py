#!/usr/bin/env python3
# Sign-off checks on the layout flow's reports

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
STAGES = (("floorplan", "2_"), ("placement", "3_"), ("clock tree", "4_"), ("global route", "5_1"),
          ("detailed route", "5_2"), ("fill and final report", ("5_3", "6_")))


def fail(text):
    raise SystemExit(f"pnr check: {text}\n0 passed, 1 failed")


def read(path):
    if not path.exists():
        fail(f"{path} is missing")
    return path.read_text()


def figures(path):
    values = {}
    for line in read(path).splitlines():
        match = re.match(r"(\D+?) (-?\d+(?:\.\d+)?)$", line)
        if not match:
            fail(f"cannot read '{line}' in {path}")
        values[match.group(1)] = float(match.group(2))
    return values


def seconds(text, path):
    times = re.findall(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec", text, re.MULTILINE)
    if not times:
        fail(f"no run time in {path}")
    hours, minutes, secs = times[-1]
    return int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)


def main():
    base, design = Path(sys.argv[1]), sys.argv[2]
    clears = [argument.removeprefix("--clear=") for argument in sys.argv[3:] if argument.startswith("--clear=")]
    flow = base / "flow"
    reports = flow / "reports/asap7" / design / "base"
    logs = flow / "logs/asap7" / design / "base"
    signoff = figures(reports / "6_signoff.rpt")
    checks = []

    def check(name, ok, detail):
        checks.append(ok)
        print(f"  {'pass' if ok else 'FAIL'}  {name}: {detail}")

    def value(key):
        if key not in signoff:
            fail(f"no '{key}' in the sign-off report")
        return signoff[key]

    # Check routing
    read(flow / "results/asap7" / design / "base/6_final.v")
    drc_entries = len(re.findall(r"violation type", read(reports / "5_route_drc.rpt"), re.IGNORECASE))
    route_counts = re.findall(r"Number of violations = (\d+)\.", read(logs / "5_2_route.log"))
    if not route_counts:
        fail("no violation count in the detailed route log")
    check("router DRC", drc_entries == 0 and route_counts[-1] == "0",
          f"{route_counts[-1]} violations at the end of routing, {drc_entries} in the report")
    check("routing", value("unrouted nets") == 0, f"{value('unrouted nets'):.0f} signal nets without wires")

    # Check timing at each corner
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = value(f"worst {kind} slack {corner}")
            check(f"{kind} at {corner}", slack >= 0, f"worst slack {slack:.1f} ps")
    for kind in ("setup", "hold"):
        count = value(f"{kind} violations")
        check(f"{kind} endpoints", count == 0, f"{count:.0f} violating at any corner")

    # Check recovery and removal of the reset and of every other named clear
    for corner in CORNERS:
        for kind in ("recovery", "removal"):
            slack = value(f"worst {kind} slack {corner}")
            check(f"{kind} at {corner}", slack >= 0, f"worst slack {slack:.1f} ps")
    sources = ["reset"] + [source for source in clears]
    for source in sources:
        count = value(f"asynchronous pins from {source}")
        check(f"{source} clear timed", count > 0, f"{count:.0f} clear and preset pins")
    count = value("asynchronous pins from other sources")
    check("no other asynchronous source", count == 0, f"{count:.0f} clear and preset pins")

    # Check the equivalence chain, one result line a step
    results = read(base / "equiv" / "results.txt").splitlines()
    if not results:
        fail(f"no result line in {base / 'equiv' / 'results.txt'}")
    for line in results:
        step, _, result = line.partition(": ")
        proved = re.match(r"equivalence: \S+ equivalent after", result) is not None
        check(f"equivalence, {step}", proved, result.removeprefix("equivalence: "))

    # Print figures and run times
    print(f"  cells {value('cells'):.0f}, core area {value('core area'):.0f} um2, "
          f"utilization {value('utilization'):.1f}%")
    steps = figures(base / "times.txt")
    for stage, prefixes in STAGES:
        files = [path for path in sorted(logs.glob("*.log")) if path.name.startswith(prefixes)]
        if not files:
            fail(f"no log of the {stage} step in {logs}")
        steps[stage] = sum(seconds(read(path), path) for path in files)
    print("  run time: " + ", ".join(f"{step} {time:.0f} s" for step, time in steps.items()))

    passed = sum(checks)
    print(f"{passed} passed, {len(checks) - passed} failed")
    return 0 if passed == len(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
