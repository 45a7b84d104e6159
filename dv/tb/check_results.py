#!/usr/bin/env python3
"""Turn a cocotb results file and the simulator's exit status into a verdict."""

import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def main(folder, required=()):
    folder = Path(folder)
    passed = 0
    failed = 0

    # Check the files that the run must leave behind
    for name in required:
        if not (folder / name).exists() or (folder / name).stat().st_size == 0:
            print(f"FAIL {name} missing or empty in {folder}")
            failed += 1

    # Read the simulator's own exit status
    status_file = folder / "sim.rc"
    if not status_file.exists():
        print(f"FAIL no exit status in {folder}")
        failed += 1
    else:
        status = status_file.read_text().strip()
        if status != "0":
            print(f"FAIL the simulator exited with status {status}")
            failed += 1

    # Read every test case
    results = folder / "results.xml"
    cases = []
    if results.exists() and results.stat().st_size > 0:
        try:
            cases = list(ElementTree.parse(results).getroot().iter("testcase"))
        except ElementTree.ParseError as error:
            print(f"FAIL results file unreadable: {error}")
            failed += 1
    else:
        print(f"FAIL results file missing or empty: {results}")
        failed += 1
    if results.exists() and not cases:
        print("FAIL results file lists no test")
        failed += 1

    for case in cases:
        name = f"{case.get('classname')}.{case.get('name')}"
        problem = case.find("failure")
        if problem is None:
            problem = case.find("error")
        if case.find("skipped") is not None:
            print(f"FAIL {name} was skipped")
            failed += 1
        elif problem is not None:
            print(f"FAIL {name}: {problem.get('message', '')[:300]}")
            failed += 1
        else:
            print(f"PASS {name}")
            passed += 1

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2:]))
