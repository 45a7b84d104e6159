#!/usr/bin/env python3
# Summary of a synthesis run: slack, cells, flops and area by unit

import re
import sys
from pathlib import Path

MACROS = ("fakeram7_128x64", "fakeram7_2048x39", "fakeram7_256x256")
SLICE_UNITS = (
    ("delay generator", ("u_delay_gen",)),
    ("context setup", ("u_ctx_setup",)),
    ("line sequencer and registers", ("u_line_seq", "u_regs", "u_control")),
    ("sample buffer", ("u_sample_buf",)),
    ("interpolation", ("u_interp_apod",)),
    ("summation and cascade", ("u_beam_sum",)),
    ("coherence", ("u_coherence",)),
    ("baseband", ("u_baseband",)),
)
TX_UNITS = (
    ("register file and tables", ("u_regs",)),
    ("event pages", ("g_page",)),
    ("sequencer", ("u_sequencer",)),
    ("delay calculator", ("u_delay_calc",)),
    ("fire", ("u_fire",)),
)
CF_UNITS = (
    ("register file and filter pages", ("u_regs",)),
    ("ingest", ("u_ingest",)),
    ("ensemble memory", ("u_ens_mem",)),
    ("clutter filter", ("u_clutter",)),
    ("autocorrelation", ("u_autocorr",)),
    ("estimator", ("u_estimate",)),
    ("output", ("u_out",)),
)
UNITS_BY_TOP = {"kdb_tx": TX_UNITS, "kdb_tx_layout": TX_UNITS, "kdb_cf": CF_UNITS}
UNITS = SLICE_UNITS
OTHER = "reset and top level"
FLOP = re.compile(r"(ASYNC_)?DFF|SDF")

NETLIST_LINE = re.compile(
    r"\s*$|/\*.*\*/$|module |endmodule$|\s+(input|output|inout|wire|assign) |\s+\.|\s+\);$|\s{4}\S")
INSTANCE = re.compile(r"  (\w+) (\\\S+ |[\w$\[\].]+) \($")


def fail(text):
    raise SystemExit(f"synthesis summary: {text}\n0 passed, 1 failed")


def read(folder, name):
    path = folder / name
    if not path.exists() or path.stat().st_size == 0:
        fail(f"{path} is missing or empty")
    return path


def number(text, key):
    match = re.search(rf"^{key}\s+(-?[\d.]+)", text, re.MULTILINE)
    if not match:
        fail(f"no '{key}' in the results")
    return float(match.group(1))


def unit_of(name):
    parts = re.split(r"[./]", name.lstrip("\\"))
    if parts[0] in ("u_slice", "u_tx"):
        parts = parts[1:]
    # Match a generate loop by its block name, without the index
    block = re.sub(r"\[\d+\]$", "", parts[0]) if parts else ""
    for unit, instances in UNITS:
        if block in instances:
            return unit
    return OTHER


def cell_areas(text):
    areas = {}
    for line in text.splitlines():
        if (not line.strip() or line.startswith("===")
                or re.match(r"\s+\d+\s+(-|[\d.]+)\s+(ports|port bits|cells|submodules)$", line)
                or re.match(r"\s+\d+\s+-\s+\S+$", line)
                or re.match(r"\s+(Chip area for (top )?module '.+': |of which used for sequential elements: )[\d.]+", line)):
            continue
        match = re.match(r"\s+(\d+)\s+([\d.]+)\s+(\S+)$", line)
        if not match:
            fail(f"cannot read the cell usage line '{line}'")
        count, area, cell = int(match.group(1)), float(match.group(2)), match.group(3)
        if count:
            areas[cell] = area / count
    return areas


def count_units(path, areas):
    figures = {unit: {"cells": 0, "flops": 0, "macros": 0, "area": 0.0} for unit, _ in UNITS}
    figures[OTHER] = {"cells": 0, "flops": 0, "macros": 0, "area": 0.0}
    with path.open() as netlist:
        for number_, line in enumerate(netlist, 1):
            match = INSTANCE.match(line)
            if not match:
                if not NETLIST_LINE.match(line):
                    fail(f"cannot read line {number_} of {path}: {line[:120]}")
                continue
            cell, name = match.group(1), match.group(2).strip()
            if cell not in areas:
                fail(f"no area for cell {cell} at line {number_} of {path}")
            unit = figures[unit_of(name)]
            unit["cells"] += 1
            unit["area"] += areas[cell]
            unit["flops"] += bool(FLOP.match(cell))
            unit["macros"] += cell in MACROS
    return figures


def worst_by_unit(text):
    worst = {}
    count = 0
    for line in text.splitlines():
        if not line.strip():
            continue
        match = re.match(r"Endpoint (\S+), slack (-?[\d.]+), from (\S+)$", line)
        if not match:
            fail(f"cannot read the endpoint line '{line[:120]}'")
        count += 1
        name, slack = match.group(1), float(match.group(2))
        unit = unit_of(name)
        if unit not in worst or slack < worst[unit][0]:
            worst[unit] = (slack, name, match.group(3))
    if not count:
        fail("no endpoints listed")
    return worst, count, max(float(m) for m in re.findall(r"slack (-?[\d.]+)", text))


def main():
    global UNITS
    folder, top = Path(sys.argv[1]), sys.argv[2]
    UNITS = UNITS_BY_TOP.get(top, SLICE_UNITS)
    results = read(folder, "results.txt").read_text()
    areas = cell_areas(read(folder, "cells.txt").read_text())
    figures = count_units(read(folder, f"{top}.v"), areas)
    worst, listed, highest = worst_by_unit(read(folder, "endpoints.txt").read_text())

    # Check the unit counts against the totals of synthesis
    cells, registers = int(number(results, "cells")), int(number(results, "registers"))
    total_cells = sum(unit["cells"] for unit in figures.values())
    total_flops = sum(unit["flops"] for unit in figures.values())
    if (total_cells, total_flops) != (cells, registers):
        fail(f"the netlist holds {total_cells} cells and {total_flops} flops, "
             f"the results give {cells} and {registers}")

    wns = number(results, "worst slack")
    tns = number(results, "total negative slack")
    print(f"synthesis of {top} at the slow corner, clock 2500 ps")
    print(f"  cells {cells}, registers {registers}, area {number(results, 'area'):.0f} um2")
    print(f"  worst slack {wns:.1f} ps, total negative slack {tns:.1f} ps")
    print(f"  by unit (worst slack among the {listed} worst endpoints, above {highest:.1f} ps where none is listed):")
    print(f"    {'unit':30} {'cells':>9} {'flops':>8} {'macros':>6} {'area um2':>10} {'slack ps':>9}")
    for unit, unit_figures in figures.items():
        slack = f"{worst[unit][0]:.1f}" if unit in worst else f">{highest:.1f}"
        print(f"    {unit:30} {unit_figures['cells']:9d} {unit_figures['flops']:8d} "
              f"{unit_figures['macros']:6d} {unit_figures['area']:10.0f} {slack:>9}")
    print("  worst endpoint by unit (slack ps, endpoint, start):")
    for unit, (slack, name, start) in sorted(worst.items(), key=lambda item: item[1][0]):
        print(f"    {unit:30} {slack:8.1f}  {name}  from {start}")
    met = wns >= 0
    print(f"{1 if met else 0} passed, {0 if met else 1} failed")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
