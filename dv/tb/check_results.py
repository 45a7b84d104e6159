#!/usr/bin/env python3
"""Turn a cocotb results file and the simulator's exit status into a verdict."""

import argparse
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def main(folder, required=(), case="run"):
    folder = Path(folder)
    passed = 0
    failed = 0

    def verdict(ok, name, problem=""):
        nonlocal passed, failed
        if ok:
            print(f"  pass  {case}/{name}")
            passed += 1
        else:
            print(f"  FAIL  {case}/{name}: {problem}")
            failed += 1

    # Check the files that the run must leave behind
    for name in required:
        present = (folder / name).exists() and (folder / name).stat().st_size > 0
        verdict(present, name, f"missing or empty in {folder}")

    # Read the simulator's own exit status
    status_file = folder / "sim.rc"
    status = status_file.read_text().strip() if status_file.exists() else "unknown"
    verdict(status == "0", "simulator", f"exit status {status}")

    # Read every test case
    results = folder / "results.xml"
    tests = []
    problem = ""
    if not results.exists() or results.stat().st_size == 0:
        problem = f"{results} missing or empty"
    else:
        try:
            tests = list(ElementTree.parse(results).getroot().iter("testcase"))
        except ElementTree.ParseError as error:
            problem = f"unreadable: {error}"
        if not problem and not tests:
            problem = "lists no test"
    verdict(not problem, "results", problem)

    for test in tests:
        name = f"{test.get('classname')}.{test.get('name')}"
        problem = test.find("failure")
        if problem is None:
            problem = test.find("error")
        if test.find("skipped") is not None:
            verdict(False, name, "skipped")
        elif problem is not None:
            verdict(False, name, problem.get("message", "")[:300].replace("\n", " "))
        else:
            verdict(True, name)

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder")
    parser.add_argument("required", nargs="*", help="files the run must leave, not empty")
    parser.add_argument("--case", default="run", help="prefix of the case names, the make target")
    args = parser.parse_args()
    sys.exit(main(args.folder, args.required, args.case))
