#!/usr/bin/env python3
# Known-issue check of one make target's output

import argparse
import re
import sys
from pathlib import Path

CASE = re.compile(r"^  (pass|FAIL)  (\S+?):?(?:\s|$)")
RESULT = re.compile(r"^(\d+) passed, (\d+) failed$")

# The mutant runner's result line for an id, where it prints no case line
MUTANT = re.compile(r"^(M\d+) (killed|survived|waived|equivalent|error)\b")
MUTANT_PASSES = ("killed", "waived", "equivalent")


def read_list(path, targets):
    # Entries of the CI targets as (target, case) -> reason, and the lines that name no case
    entries = {}
    problems = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        check, _, reason = line.partition("\t")
        words = check.split()
        if not words or words[0] not in targets:
            continue
        if len(words) != 2 or not reason.strip():
            problems.append((words[0], f"line {number} names {check!r}, not a target, one case and a reason"))
            continue
        entries[(words[0], words[1])] = reason.strip()
    return entries, problems


def read_cases(text):
    # Each case by name, failed if any of its lines failed
    cases = {}
    for line in text.splitlines():
        match = CASE.match(line)
        if match:
            cases[match.group(2)] = cases.get(match.group(2), True) and match.group(1) == "pass"
    if not cases:
        for line in text.splitlines():
            match = MUTANT.match(line)
            if match:
                cases[match.group(1)] = match.group(2) in MUTANT_PASSES
    return cases


def main():
    parser = argparse.ArgumentParser(description="Forgive the failing cases named in the known-issue list")
    parser.add_argument("target")
    parser.add_argument("log")
    parser.add_argument("status", type=int, help="exit status of make")
    parser.add_argument("--list", default="dv/known_issues.txt")
    parser.add_argument("--targets", nargs="+", required=True, help="the make targets that CI runs")
    args = parser.parse_args()

    text = Path(args.log).read_text(errors="replace")
    cases = read_cases(text)
    entries, problems = read_list(args.list, args.targets)
    results = [RESULT.match(line) for line in text.splitlines()]
    results = [match for match in results if match]

    # Count the failures: the target's own count, but at least its failed cases
    failing = sorted(name for name, ok in cases.items() if not ok)
    if results:
        passed, failed = int(results[-1].group(1)), int(results[-1].group(2))
    else:
        passed, failed = 0, 0
        print(f"ci: make {args.target} gave no result line")
    failed = max(failed, len(failing))
    if not results or (args.status != 0 and failed == 0):
        failed += 1
        print(f"ci: make {args.target} exited with {args.status} and no failed case")

    # Forgive only the listed cases that failed, and report the listed ones that did not
    forgiven = 0
    for (target, case), reason in sorted(entries.items()):
        if target != args.target:
            continue
        if case in failing:
            forgiven += 1
            print(f"ci: known issue {target} {case}: {reason[:100]}")
        elif case in cases:
            print(f"ci: listed as a known issue but passes, remove it from the list: {target} {case}")
        else:
            print(f"ci: listed as a known issue but not run: {target} {case}")
    # Count a line of this target that names no case, since it forgives nothing
    for target, problem in problems:
        if target == args.target:
            print(f"ci: known-issue list {problem}")
            failed += 1
    for case in failing:
        if (args.target, case) not in entries:
            print(f"ci: new failure {args.target} {case}")

    failed -= forgiven
    print(f"ci: make {args.target}: {passed} passed, {failed} failed, {forgiven} known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
