# Mutant table and operators shared by draw.py and run.py

import os
import re
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(os.environ.get("MUTANT_TABLE", ROOT / "dv/mutants/table.rst"))
OPERATORS = ROOT / "dv/mutants/operators.txt"
COLUMNS = ["Id", "Draw", "File", "Line", "Class", "Operator", "Old text", "New text", "Test", "Result"]

HEADER = """Mutants
=======

Every row below is a deliberate test bug: a one-line fault in the RTL that a
test must catch. A script draws the lines with ``shuf`` from a fixed seed,
half in control logic and half in the datapath, and picks each fault from the
fixed list in ``dv/mutants/operators.txt``. Mutants are applied only to a copy
of the tree under ``build/mutants/``, never to the product RTL.

``make mutants`` and ``make mutants-ci`` run every row. The first runs each
test target once on the unmutated tree before its mutants, and the second
reads that baseline from the logs of the last ``make test`` and runs it only
for a target that ``make test`` does not run. Both run as many mutants at once as the machine has cores
(``--jobs`` of ``dv/mutants/run.py`` sets another count), print one line per
mutant with its id first, then the count of each result, and end with
``N passed, N failed``. A result of ``killed``
means that the named test target failed on the mutant. ``survived`` means
that it passed. A build error or a wall-clock time-out is never counted as
a kill, and is reported as ``error`` with its reason. Later draws only add
rows, and a row leaves the table only if it does not build or its line is
gone. At most two survivors are waived, with their reasons in
``dv/mutants/waivers.txt``.

"""


TX_HEADER = """Transmit sequencer mutants
==========================

Every row below is a deliberate test bug: a one-line fault in the RTL of the
transmit sequencer that a test must catch. The rules are those of the slice's
mutant table. ``dv/mutants/draw.py --block tx`` draws the lines of
``rtl/tx/`` with ``shuf`` from a fixed seed of the block's own, 15 in control
logic and 15 in the datapath, and picks each fault from the fixed list in
``dv/mutants/operators.txt``. The package and the event page wrapper are not
drawn from, because the package holds only types and constants and the
wrapper's storage is a macro in the product build. Mutants are applied only
to a copy of the tree under the build folder, never to the product RTL.

The test of a row is the unit test of its file, and ``test-tx-smoke`` for the
top level. ``make mutants-tx`` and ``make mutants-tx-ci`` run every row.
The second reads the baselines from the logs of the last ``make test`` and
runs only those that ``make test`` does not run. Both print one line
per mutant with its id first, then the count of each result, and end with
``N passed, N failed``. A result of ``killed`` means that the named test
target failed on the mutant, and ``survived`` means that it passed. A build
error or a wall-clock time-out is never counted as a kill, and is reported as
``error`` with its reason. Later draws only add rows, and a row leaves the
table only if it does not build or its line is gone. At most two survivors
are waived, with their reasons in ``dv/tx/mutants/waivers.txt``.

"""

CF_HEADER = """Color-flow processor mutants
===========================

Every row below is a deliberate test bug: a one-line fault in the RTL of the
color-flow processor that a test must catch. The rules are those of the
slice's mutant table. ``dv/mutants/draw.py --block cf`` draws the lines of
``rtl/cf/`` with ``shuf`` from a fixed seed of the block's own, 15 in control
logic and 15 in the datapath, and picks each fault from the fixed list in
``dv/mutants/operators.txt``. The package is not drawn from, because it holds
only types and constants, and neither is a generated constant table.
Mutants are applied only to a copy of the tree under the build folder, never
to the product RTL.

The test of a row is the unit test of its file, and ``test-cf-smoke`` for the
top level. ``make mutants-cf`` and ``make mutants-cf-ci`` run every row.
The second reads the baselines from the logs of the last ``make test`` and
runs only those that ``make test`` does not run. Both print one line
per mutant with its id first, then the count of each result, and end with
``N passed, N failed``. A result of ``killed`` means that the named test
target failed on the mutant, and ``survived`` means that it passed. A build
error or a wall-clock time-out is never counted as a kill, and is reported as
``error`` with its reason. Later draws only add rows, and a row leaves the
table only if it does not build or its line is gone. At most two survivors
are waived, with their reasons in ``dv/cf/mutants/waivers.txt``.

"""

# Per block: its table, lists, build folder, seed and the RTL it draws from
# The transmit block adds control words of its own, because the slice's list
# misses the sequencer's halt, word and state names.
BLOCKS = {
    "slice": {
        "table": TABLE,
        "header": HEADER,
        "waivers": ROOT / "dv/mutants/waivers.txt",
        "build": ROOT / "build/mutants",
        "seed": "kdb-mutants",
        "rtl": "rtl/kdb_*.sv",
        "excluded": {"kdb_pkg.sv", "kdb_slice.sv", "kdb_slice_layout.sv", "kdb_ram_sp.sv", "kdb_rst_sync.sv"},
        "units": "dv/unit/*/unit.mk",
        "default_test": "test-top",
        "packages": ["rtl/kdb_pkg.sv"],
        "search": ["rtl"],
    },
    "tx": {
        "table": ROOT / "dv/tx/mutants/table.rst",
        "header": TX_HEADER,
        "waivers": ROOT / "dv/tx/mutants/waivers.txt",
        "build": ROOT / "build/tx_mutants",
        "seed": "kdb-tx-mutants",
        "rtl": "rtl/tx/kdb_tx*.sv",
        "excluded": {"kdb_tx_pkg.sv", "kdb_tx_event_ram.sv"},
        "units": "dv/tx/unit/*/unit.mk",
        "default_test": "test-tx-smoke",
        # The slice's list with whole-word tags, because "stage" is a datapath word here
        "generic_words": re.compile(
            r"state|count|cnt|valid|ready|flag|busy|done|start|first|last|full|empty|ptr|pointer|"
            r"pending|mark|\btag\b|enable|_en\b|\bgo|slot|drop|abort|commit|push|pop|owed|sticky|irq|"
            r"running|read_only|hit|sel\b|_sel|select"
        ),
        "control_words": re.compile(
            r"halt|take_|word_|STATE_|cause|decide|launch|clamp|trigger|accept|stop|active|\bidle|armed|"
            r"\blive|finish|continuing|strobe|fault|overrun|range_bad|issuing|\bevt\b|ctrl_i\.run|plane_q|"
            r"timer_|fetched\.|host_use|write_ctrl|write_cmd"
        ),
        "packages": ["rtl/tx/kdb_tx_pkg.sv"],
        "search": ["rtl/tx", "rtl"],
    },
    "cf": {
        "table": ROOT / "dv/cf/mutants/table.rst",
        "header": CF_HEADER,
        "waivers": ROOT / "dv/cf/mutants/waivers.txt",
        "build": ROOT / "build/cf_mutants",
        "seed": "kdb-cf-mutants",
        "rtl": "rtl/cf/kdb_cf*.sv",
        "excluded": {"kdb_cf_pkg.sv", "kdb_cf_log2_rom.sv", "kdb_cf_exp2_rom.sv"},
        "units": "dv/cf/unit/*/unit.mk",
        "default_test": "test-cf-smoke",
        "generic_words": re.compile(
            r"state|count|cnt|valid|ready|flag|busy|done|start|first|last|full|empty|ptr|pointer|"
            r"pending|mark|\btag\b|enable|_en\b|\bgo|slot|drop|abort|commit|push|pop|owed|sticky|irq|"
            r"running|read_only|hit|sel\b|_sel|select"
        ),
        "control_words": re.compile(
            r"credit|claim|release|hold|armed|\bidle|discard|lost|stopped|fault|filling|reading|"
            r"take|round|firing|beam_open|\brun\b|page_use|write_ok|refuse"
        ),
        "packages": ["rtl/cf/kdb_cf_pkg.sv"],
        "search": ["rtl/cf", "rtl"],
    },
}


def read_operators():
    operators = []
    for line in OPERATORS.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, pattern, replacement = line.split("\t")
        operators.append((name, re.compile(pattern), replacement))
    return operators


def apply_operator(operator, text):
    # Return the mutated line, or None where the operator does not apply
    name, pattern, replacement = operator
    match = pattern.search(text)
    if not match:
        return None
    if replacement == "+1":
        width, value = int(match.group(1)), int(match.group(2))
        if value + 1 >= 2**width:
            return None
        new = f"{width}'d{value + 1}"
    elif replacement == "flip":
        new = "1'b" + ("0" if match.group(1) == "1" else "1")
    else:
        new = match.expand(replacement)
    mutated = text[: match.start()] + new + text[match.end() :]
    return mutated if mutated != text else None


def literal(text):
    return "``" + text + "``"


def unliteral(text):
    return text[2:-2] if text.startswith("``") and text.endswith("``") else text


def read_table(path=None):
    path = path or TABLE
    if not path.exists():
        return []
    rows = []
    cells = None
    for line in path.read_text().splitlines():
        if line.startswith("   * - "):
            if cells is not None:
                rows.append(cells)
            cells = [line[7:]]
        elif line.startswith("     - ") and cells is not None:
            cells.append(line[7:])
    if cells is not None:
        rows.append(cells)
    table = []
    for cells in rows[1:]:
        if len(cells) != len(COLUMNS):
            raise SystemExit(f"table row {cells[0]} has {len(cells)} cells, not {len(COLUMNS)}")
        row = dict(zip(COLUMNS, cells))
        for key in ("File", "Old text", "New text", "Test"):
            row[key] = unliteral(row[key])
        row["Line"] = int(row["Line"])
        row["Draw"] = int(row["Draw"])
        table.append(row)
    return table


def write_table(table, path=None, header=HEADER):
    # Keep the text above the table as it stands
    path = path or TABLE
    if path.exists() and ".. list-table::" in path.read_text():
        header = path.read_text().split(".. list-table::")[0]
    out = [header + ".. list-table::", "   :header-rows: 1", ""]
    for index, column in enumerate(COLUMNS):
        out.append(("   * - " if index == 0 else "     - ") + column)
    for row in table:
        for index, column in enumerate(COLUMNS):
            value = row[column]
            if column in ("File", "Old text", "New text", "Test"):
                value = literal(value)
            out.append(("   * - " if index == 0 else "     - ") + str(value))
    path.write_text("\n".join(out) + "\n")
