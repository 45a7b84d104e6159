#!/usr/bin/env python3
"""Model checks of the transmit sync link"""

import argparse
import re
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent

# name, model, constants that differ from the file
CASES = [
    ("sync", "tx_sync.m", {}),
    ("sync-two-halts", "tx_sync.m",
     dict(HITS="2", HIT_WINDOW="2", FRAMES_MAX="0", BAD_MAX="0")),
    ("timeline", "tx_timeline.m", {}),
]


def set_constants(text, constants):
    for name, value in constants.items():
        text, count = re.subn(rf"^(\s*{name}:\s*)[^;]+;", rf"\g<1>{value};",
                              text, count=1, flags=re.M)
        if count != 1:
            raise ValueError(f"constant {name} not found")
    return text


def run(command, log, timeout):
    with open(log, "w") as out:
        return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT,
                              timeout=timeout).returncode


def check(name, model, constants, build, timeout, jobs):
    folder = build / name
    folder.mkdir(parents=True, exist_ok=True)
    source = folder / f"{name.replace('-', '_')}.m"
    source.write_text(set_constants((HERE / model).read_text(), constants))
    verifier = folder / "verifier"

    # Generate and build the verifier
    if run(["rumur", "--threads", str(jobs), "--deadlock-detection", "off",
            "--pack-state", "off", "--output", str(folder / "verifier.c"), str(source)],
           folder / "generate.log", timeout) != 0:
        return False, "model does not compile, see generate.log", {}
    if run(["cc", "-std=c11", "-O2", "-mcx16", "-o", str(verifier),
            str(folder / "verifier.c"), "-lpthread"], folder / "build.log", timeout) != 0:
        return False, "verifier does not build, see build.log", {}

    # Run it under the time limit
    start = time.monotonic()
    try:
        status = run([str(verifier)], folder / "check.log", timeout)
    except subprocess.TimeoutExpired:
        return False, f"no result within {timeout} s", {}
    seconds = time.monotonic() - start
    log = (folder / "check.log").read_text(errors="replace")

    # Read the verdict, the state count and every cover
    explored = re.search(r"(\d+) states, (\d+) rules fired", log)
    covers = re.findall(r'cover "([^"]+)" hit (\d+) times', log)
    stats = {"seconds": round(seconds, 1)}
    if explored:
        stats["states"] = int(explored.group(1))
        stats["rules"] = int(explored.group(2))
    failure = re.search(r"^\s*(Assertion failed.*|invariant .* failed|liveness property .* violated.*)$",
                        log, re.M)
    if failure:
        return False, failure.group(1).strip(), stats
    if status != 0 or "No error found." not in log or not explored:
        return False, f"verifier exit status {status} without a clean summary", stats
    empty = [cover for cover, hits in covers if int(hits) == 0]
    if empty:
        return False, f"cover never reached: {empty[0]}", stats
    if not covers:
        return False, "no cover reported", stats
    return True, "", stats


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, type=Path)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--case", action="append", help="run only the named cases")
    args = parser.parse_args()

    passed = failed = 0
    summary = []
    for name, model, constants in CASES:
        if args.case and name not in args.case:
            continue
        print(f"checking {name} ({model})", flush=True)
        try:
            ok, problem, stats = check(name, model, constants, args.build, args.timeout, args.jobs)
        except (OSError, ValueError, subprocess.TimeoutExpired) as error:
            ok, problem, stats = False, str(error), {}
        detail = ", ".join(f"{key} {value}" for key, value in stats.items())
        if ok:
            passed += 1
            print(f"  pass  model/{name}: {detail}", flush=True)
        else:
            failed += 1
            print(f"  FAIL  model/{name}: {problem} ({detail})", flush=True)
        summary.append(f"{name} {'pass' if ok else 'fail'} {detail} {problem}".rstrip())

    (args.build / "summary.txt").write_text("\n".join(summary) + "\n")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
