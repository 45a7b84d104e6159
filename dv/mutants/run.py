#!/usr/bin/env python3
# Run each mutant against its test target on a copy of the tree

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from mutants import BLOCKS, ROOT, read_table, write_table

BUILD = BLOCKS["slice"]["build"]
WAIVERS = BLOCKS["slice"]["waivers"]
PACKAGES = BLOCKS["slice"]["packages"]
SEARCH = BLOCKS["slice"]["search"]
RESULT = re.compile(r"(\d+) passed, (\d+) failed$", re.MULTILINE)
EQUIV_RESULT = re.compile(r"^equivalence: (.*)$", re.MULTILINE)
EQUIV_PREFIX = "equiv-"
MAX_WAIVERS = 2
COPIED = ["Makefile", "rtl", "dv", "sw", "doc", "tools", "lint", "syn"]


def listed(path):
    # First word of each line that is not a comment, with the rest as reason
    entries = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                word, _, reason = line.partition(" ")
                entries[word] = reason.strip()
    return entries


def copy_tree(folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, folder / name, ignore=shutil.ignore_patterns("__pycache__"))
        elif source.exists():
            shutil.copy2(source, folder / name)


def run_target(tree, target, timeout):
    # Return (status, passed, failed, log); status None on a time-out
    log = tree / f"{target}.log"
    command = ["make", "--no-print-directory", target]

    # An equivalence target compares the copy's RTL with the product RTL
    if target.startswith(EQUIV_PREFIX):
        unit = target[len(EQUIV_PREFIX):]
        command = [
            "make", "--no-print-directory", "-f", "tools/flow.mk", "-f", f"dv/formal/{unit}/equiv.mk",
            target, f"GOLDEN_RTL={ROOT / 'rtl'}",
        ]
    try:
        with log.open("w") as handle:
            status = subprocess.run(
                command, cwd=tree, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout,
            ).returncode
    except subprocess.TimeoutExpired:
        return None, 0, 0, log
    found = RESULT.findall(log.read_text(errors="replace"))
    if not found:
        return status, None, None, log
    return status, int(found[-1][0]), int(found[-1][1]), log


def builds(tree, path):
    # Elaborate the mutated module alone, so that a build error is never taken for a kill
    packages = [tree / name for name in PACKAGES]
    packages += [
        file for folder in SEARCH for file in sorted((tree / folder).glob("kdb_*.sv"))
        if file not in packages and re.search(r"^package ", file.read_text(), re.MULTILINE)
    ]
    search = [word for folder in SEARCH for word in ("-y", str(tree / folder))]
    top = Path(path).stem
    result = subprocess.run(
        ["slang", "-q", *search, "-Y", ".sv", *map(str, packages), str(tree / path), "--top", top],
        capture_output=True, text=True,
    )
    return result.returncode == 0


def judge(target, status, failed, log):
    # Return (word, reason) for a finished run of a mutant
    if target.startswith(EQUIV_PREFIX):
        found = EQUIV_RESULT.findall(log.read_text(errors="replace"))
        verdict = found[-1] if found else f"no result (exit {status})"
        if verdict == "equivalent" and status == 0:
            return "equivalent", "proved equal to the product RTL"
        if verdict.startswith("not equivalent"):
            return "survived", "not equivalent, and no test is named that catches it"
        return "error", verdict
    if failed is None:
        return "error", f"no result line (exit {status})"
    if failed > 0 or status != 0:
        return "killed", ""
    return "survived", ""


def mutate(row, timeout):
    # Return (word, reason) for one mutant on its own copy of the tree
    tree = BUILD / row["Id"] / "tree"
    copy_tree(tree)
    target = tree / row["File"]
    lines = target.read_text().splitlines(keepends=True)
    number = row["Line"]
    if number > len(lines) or lines[number - 1].strip() != row["Old text"]:
        matches = [index + 1 for index, line in enumerate(lines) if line.strip() == row["Old text"]]
        if len(matches) != 1:
            return "error", "line gone, so the row leaves the table"
        number = matches[0]

        # Record a line that moved with its text unchanged
        print(f"{row['Id']}: line {row['Line']} moved to {number}", flush=True)
        row["Line"] = number
    line = lines[number - 1]
    indent = line[: len(line) - len(line.lstrip())]
    lines[number - 1] = indent + row["New text"] + "\n"
    target.write_text("".join(lines))
    if not builds(tree, row["File"]):
        return "error", "build error, so the row leaves the table"
    status, passed, failed, log = run_target(tree, row["Test"], timeout)
    if status is None:
        return "error", f"wall-clock time-out after {timeout} s"
    return judge(row["Test"], status, failed, log)


def baseline_from_log(target, folder):
    # Result of the target in the logs of this run's make test, or None
    log = Path(folder) / f"{target}.log" if folder else None
    if log is None or not log.exists():
        return None
    text = log.read_text(errors="replace")
    found = RESULT.findall(text)
    exited = re.search(rf"^{re.escape(target)}: \d+ s, exit (\d+)$", text, re.MULTILINE)
    print(f"baseline {target}: taken from {log}", flush=True)
    return bool(found) and int(found[-1][1]) == 0 and bool(exited) and exited.group(1) == "0"


def baseline_run(target, timeout):
    tree = BUILD / "baseline" / target
    copy_tree(tree)
    status, _, failed, log = run_target(tree, target, timeout)
    if status is None:
        return False
    if target.startswith(EQUIV_PREFIX):
        return judge(target, status, failed, log)[0] == "equivalent"
    return status == 0 and failed == 0


def core_count():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


def main():
    parser = argparse.ArgumentParser(description="Run mutants on copies of the tree")
    parser.add_argument("--jobs", type=int, default=core_count(), help="mutants run at once (cores by default)")
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds for one run")
    parser.add_argument("--baseline-logs", help="folder of this run's test logs, read in place of baseline runs")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="slice", help="block whose table is run")
    parser.add_argument("--build", help="folder of the copies, in place of the block's own")
    parser.add_argument("ids", nargs="*", help="only these rows")
    args = parser.parse_args()

    # Take the block's table, lists and build folder
    global BUILD, WAIVERS, PACKAGES, SEARCH
    block = BLOCKS[args.block]
    BUILD = Path(args.build).resolve() if args.build else block["build"]
    WAIVERS = block["waivers"]
    PACKAGES, SEARCH = block["packages"], block["search"]
    table = read_table(block["table"])
    if not table:
        print("no mutants drawn yet")
        print("0 passed, 1 failed")
        return 1
    waivers = listed(WAIVERS)
    chosen = [row for row in table if not args.ids or row["Id"] in args.ids]
    unknown = sorted(set(args.ids) - {row["Id"] for row in table})
    if unknown:
        print(f"no such rows: {' '.join(unknown)}")
        print("0 passed, 1 failed")
        return 1
    print(f"{len(chosen)} of {len(table)} mutants chosen, {args.jobs} at once", flush=True)
    started = time.monotonic()

    # Refuse a waiver list over its limit or naming a row that is not in the table
    passed = failed = 0
    if len(waivers) > MAX_WAIVERS:
        print(f"waivers: {len(waivers)} listed, at most {MAX_WAIVERS} allowed")
        failed += 1
    strays = sorted(set(waivers) - {row["Id"] for row in table})
    if strays:
        print(f"waivers: {' '.join(strays)} not in the table")
        failed += 1

    # Check that each target passes on the unmutated tree
    baseline = {}
    pending = []
    for target in sorted({row["Test"] for row in chosen}):
        baseline[target] = baseline_from_log(target, args.baseline_logs)
        if baseline[target] is None:
            pending.append(target)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for target, good in zip(pending, pool.map(lambda target: baseline_run(target, args.timeout), pending)):
            baseline[target] = good
    for target in sorted(baseline):
        print(f"baseline {target}: {'passes' if baseline[target] else 'fails, its mutants are not run'}", flush=True)

    # Run the mutants, each on its own copy
    def one(row):
        if not baseline[row["Test"]]:
            return row, "error", f"{row['Test']} fails on the unmutated tree", 0.0
        print(f"running {row['Id']} on {row['Test']}", flush=True)
        begin = time.monotonic()
        word, reason = mutate(row, args.timeout)
        seconds = time.monotonic() - begin
        if word == "survived" and row["Id"] in waivers:
            word, reason = "waived", waivers[row["Id"]]
        print(f"finished {row['Id']} in {seconds:.0f} s", flush=True)
        return row, word, reason, seconds

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(one, chosen))

    # One line a mutant, its id first, then the counts and the tally
    print("results:")
    counts = {word: 0 for word in ("killed", "equivalent", "waived", "survived", "error")}
    for row, word, reason, seconds in results:
        counts[word] += 1
        row["Result"] = word if word != "error" else f"error: {reason}"
        where = f"{row['Test']}, {row['File']}:{row['Line']} {row['Operator']}, {seconds:.0f} s"
        print(f"{row['Id']} {word} ({where})" + (f": {reason}" if reason else ""))
        if word in ("killed", "waived", "equivalent"):
            passed += 1
        else:
            failed += 1
    write_table(table, block["table"], block["header"])
    print(f"mutants: {len(results)} of {len(table)} rows run: " + ", ".join(f"{count} {word}" for word, count in counts.items()))
    print(f"mutants: {time.monotonic() - started:.0f} s wall clock")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
