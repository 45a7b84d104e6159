#!/usr/bin/env python3
# Line and branch coverage of the RTL, and the test plan's cover points

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parents[2]
POINT = re.compile(r"^C '(.*)' (\d+)$")
ASSERTION = re.compile(r"\b(assert|assume|cover)\s+(property\b|\()|\$(error|fatal)\b|^\s*else\s+\$")
TYPES = ("line", "branch")


def read_points(path):
    # Verilator's format: C '<\1key\2value...>' count
    points = []
    for text in Path(path).read_text(errors="replace").splitlines():
        match = POINT.match(text)
        if not match:
            continue
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if "\x02" in part)
        points.append((match.group(1), fields, int(match.group(2))))
    return points


def simulation_only_lines(path):
    # Lines under `ifndef SYNTHESIS, or under the `else of `ifdef SYNTHESIS, and assertions
    excluded = set()
    stack = []
    lines = path.read_text(errors="replace").splitlines()
    for number, text in enumerate(lines, 1):
        directive = re.match(r"\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", text)
        if directive:
            word, macro = directive.groups()
            if word in ("ifdef", "ifndef"):
                stack.append([macro == "SYNTHESIS", word == "ifndef"])
            elif word in ("else", "elsif") and stack:
                stack[-1][1] = not stack[-1][1] if word == "else" else False
            elif word == "endif" and stack:
                stack.pop()
            excluded.add(number)
            continue
        if any(synthesis and simulation for synthesis, simulation in stack):
            excluded.add(number)
        elif ASSERTION.search(text):
            excluded.add(number)
    return excluded, lines


def read_waivers(path):
    # File, the exact text of the line, and the reason, separated by tabs
    waivers = []
    problems = []
    for number, text in enumerate(path.read_text().splitlines(), 1) if path.exists() else []:
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            problems.append(f"{path.name}:{number} is not FILE<tab>LINE TEXT<tab>REASON")
            continue
        waivers.append({"file": fields[0].strip(), "text": fields[1].strip(), "reason": fields[2].strip(),
                        "where": f"{path.name}:{number}", "used": 0})
    return waivers, problems


def relative(name):
    path = Path(name)
    if not path.is_absolute():
        path = ROOT / path
    try:
        return str(path.resolve().relative_to(ROOT))
    except ValueError:
        return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="RTL line and branch coverage and cover points")
    parser.add_argument("data", nargs="+", help="coverage files of Verilator runs")
    parser.add_argument("--goal", type=float, required=True, help="percent, for lines and for branches")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--waivers", default="dv/coverage/waivers.txt")
    parser.add_argument("--cover", action="append", default=[], help="cover.yml of a top-level run")
    parser.add_argument("--out", default="build/coverage")
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    passed = failed = 0

    def verdict(ok, name, text):
        nonlocal passed, failed
        if ok:
            passed += 1
            print(f"  pass  {name}: {text}", flush=True)
        else:
            failed += 1
            print(f"  FAIL  {name}: {text}", flush=True)

    # Read every run, keeping the RTL's points only
    merged = {}
    sources = {}
    for name in args.data:
        if not Path(name).is_file() or Path(name).stat().st_size == 0:
            verdict(False, f"data/{name}", "missing or empty")
            continue
        points = read_points(name)
        kept = 0
        for key, fields, count in points:
            file = relative(fields.get("f", ""))
            if fields.get("t") not in TYPES or not file or not file.startswith(args.rtl.rstrip("/") + "/"):
                continue
            ident = (file, int(fields.get("l", 0)), fields.get("n", ""), fields["t"], fields.get("o", ""))
            if ident not in merged:
                merged[ident] = [key, 0]
            merged[ident][1] += count
            kept += 1
        verdict(kept > 0, f"data/{name}", f"{len(points)} points, {kept} in the RTL")

    # Drop simulation-only code and the waived lines
    waivers, problems = read_waivers(ROOT / args.waivers)
    for problem in problems:
        verdict(False, "waivers", problem)
    excluded = {"simulation": 0, "waived": 0}
    totals = defaultdict(lambda: {t: [0, 0] for t in TYPES})
    kept_points = []
    for ident, (key, count) in sorted(merged.items()):
        file, line = ident[0], ident[1]
        if file not in sources:
            sources[file] = simulation_only_lines(ROOT / file) if (ROOT / file).exists() else (set(), [])
        simulation, lines = sources[file]
        if line in simulation:
            excluded["simulation"] += 1
            continue
        text = lines[line - 1].strip() if 0 < line <= len(lines) else ""
        waiver = next((w for w in waivers if w["file"] == file and w["text"] == text), None)
        if waiver:
            waiver["used"] += 1
            excluded["waived"] += 1
            continue
        totals[file][ident[3]][1] += 1
        totals[file][ident[3]][0] += count > 0
        kept_points.append((key, count))
    for waiver in waivers:
        verdict(waiver["used"] > 0, f"waiver/{waiver['file']}", f"{waiver['where']} "
                + (f"excludes {waiver['used']} points" if waiver["used"] else "matches no point"))

    # Per-file figures, lowest first, and the totals against the goal
    print(f"    {'file':34} {'lines':>18} {'branches':>18}")
    order = sorted(totals, key=lambda f: percent(*totals[f]["line"]) + percent(*totals[f]["branch"]))
    for file in order:
        cells = [f"{percent(*totals[file][t]):5.1f}% {totals[file][t][0]:5}/{totals[file][t][1]:<5}" for t in TYPES]
        print(f"    {file:34} {cells[0]:>18} {cells[1]:>18}")
    print(f"    excluded: {excluded['simulation']} points of simulation-only code, "
          f"{excluded['waived']} waived")
    for kind in TYPES:
        hit = sum(totals[f][kind][0] for f in totals)
        total = sum(totals[f][kind][1] for f in totals)
        figure = f"{percent(hit, total):.1f}% ({hit} of {total})"
        verdict(total > 0 and percent(hit, total) >= args.goal, kind,
                f"{figure}, goal {args.goal:g}%")

    # Annotated sources of the RTL alone
    filtered = out / "rtl.dat"
    filtered.write_text("# SystemC::Coverage-3\n" + "".join(f"C '{k}' {c}\n" for k, c in kept_points))
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1",
                    str(filtered)], cwd=ROOT, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)

    # Cover points of the test plan, with their hits summed over the runs
    hits = defaultdict(int)
    for name in args.cover:
        path = Path(name)
        if not path.is_file():
            verdict(False, f"cover/{name}", "missing")
            continue
        for point, item in (yaml.safe_load(path.read_text()) or {}).items():
            for bin_name, count in (item.get("bins:_hits") or {}).items():
                hits[(point, str(bin_name))] += int(count)
    if args.cover and not hits:
        verdict(False, "cover", "no cover point read")
    for (point, bin_name), count in sorted(hits.items()):
        case = f"cover/{point}/{re.sub(r'[^A-Za-z0-9_.+-]', '_', bin_name)}"
        verdict(count > 0, case, f"{count} hit{'s' * (count != 1)}" if count else "no test hits it")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
