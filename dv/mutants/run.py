#!/usr/bin/env python3
# Run each mutant against its test target on a copy of the tree

import argparse
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from mutants import ROOT, read_table, write_table

BUILD = ROOT / "build/mutants"
CI_TARGETS = ROOT / "dv/mutants/ci_targets.txt"
WAIVERS = ROOT / "dv/mutants/waivers.txt"
RESULT = re.compile(r"(\d+) passed, (\d+) failed$", re.MULTILINE)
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
    try:
        with log.open("w") as handle:
            status = subprocess.run(
                ["make", "--no-print-directory", target], cwd=tree, stdout=handle,
                stderr=subprocess.STDOUT, timeout=timeout,
            ).returncode
    except subprocess.TimeoutExpired:
        return None, 0, 0, log
    found = RESULT.findall(log.read_text(errors="replace"))
    if not found:
        return status, None, None, log
    return status, int(found[-1][0]), int(found[-1][1]), log


def builds(tree, path):
    # Elaborate the mutated module alone, so that a build error is never taken for a kill
    rtl = tree / "rtl"
    packages = [str(rtl / "kdb_pkg.sv")] + [
        str(file) for file in sorted(rtl.glob("kdb_*.sv"))
        if file.name != "kdb_pkg.sv" and re.search(r"^package ", file.read_text(), re.MULTILINE)
    ]
    top = Path(path).stem
    result = subprocess.run(
        ["slang", "-q", "-y", str(rtl), "-Y", ".sv", *packages, str(tree / path), "--top", top],
        capture_output=True, text=True,
    )
    return result.returncode == 0


def mutate(row, timeout):
    tree = BUILD / row["Id"] / "tree"
    copy_tree(tree)
    target = tree / row["File"]
    lines = target.read_text().splitlines(keepends=True)
    number = row["Line"]
    if number > len(lines) or lines[number - 1].strip() != row["Old text"]:
        matches = [index + 1 for index, line in enumerate(lines) if line.strip() == row["Old text"]]
        if len(matches) != 1:
            return "line gone"
        number = matches[0]
    line = lines[number - 1]
    indent = line[: len(line) - len(line.lstrip())]
    lines[number - 1] = indent + row["New text"] + "\n"
    target.write_text("".join(lines))
    if not builds(tree, row["File"]):
        return "build error"
    status, passed, failed, log = run_target(tree, row["Test"], timeout)
    if status is None:
        return "time-out"
    if failed is None:
        return f"no result (exit {status})"
    if failed > 0 or status != 0:
        return "killed"
    return "survived"


def main():
    parser = argparse.ArgumentParser(description="Run mutants on copies of the tree")
    parser.add_argument("--all", action="store_true", help="every row, not only the CI targets")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock seconds for one run")
    parser.add_argument("--baseline-logs", help="folder of this run's test logs, read in place of baseline runs")
    parser.add_argument("ids", nargs="*", help="only these rows")
    args = parser.parse_args()

    table = read_table()
    if not table:
        print("no mutants drawn yet")
        print("0 passed, 1 failed")
        return 1
    ci_targets = listed(CI_TARGETS)
    waivers = listed(WAIVERS)
    chosen = [row for row in table if (args.all or row["Test"] in ci_targets) and (not args.ids or row["Id"] in args.ids)]
    print(f"{len(chosen)} of {len(table)} mutants chosen")

    # Check that each target passes on the unmutated tree
    baseline = {}
    for target in sorted({row["Test"] for row in chosen}):
        log = Path(args.baseline_logs or "/nonexistent") / f"{target}.log"
        if log.exists():
            found = RESULT.findall(log.read_text(errors="replace"))
            exited = re.search(rf"^{re.escape(target)}: \d+ s, exit (\d+)$", log.read_text(errors="replace"), re.MULTILINE)
            baseline[target] = bool(found) and int(found[-1][1]) == 0 and bool(exited) and exited.group(1) == "0"
            print(f"baseline {target}: taken from {log}")
        else:
            tree = BUILD / "baseline" / target
            copy_tree(tree)
            status, passed, failed, _ = run_target(tree, target, args.timeout)
            baseline[target] = status == 0 and failed == 0
        print(f"baseline {target}: {'passes' if baseline[target] else 'fails, its mutants are not run'}")

    runnable = [row for row in chosen if baseline[row["Test"]]]

    def one(row):
        result = mutate(row, args.timeout)
        print(f"{row['Id']} {row['File']}:{row['Line']} {row['Operator']} {row['Test']}: {result}", flush=True)
        return row, result

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(one, runnable))

    passed = failed = 0
    for row, result in results:
        row["Result"] = result
        if result == "killed":
            passed += 1
        elif result == "survived" and row["Id"] in waivers:
            row["Result"] = "survived, waived"
            print(f"{row['Id']}: survived, waived: {waivers[row['Id']]}")
            passed += 1
        else:
            failed += 1
    for row in chosen:
        if not baseline[row["Test"]]:
            row["Result"] = "not run, test fails"
            failed += 1
    write_table(table)
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
