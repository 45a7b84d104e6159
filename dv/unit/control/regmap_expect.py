#!/usr/bin/env python3
"""Write the register expectations of the register testbench from the Python register map."""

import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[3] / "sw"))
import kdb_regmap  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--channels", type=int, default=64)
    parser.add_argument("--beams", type=int, default=4)
    parser.add_argument("--position", type=int, default=2)
    parser.add_argument("--terminal", type=int, default=1)
    parser.add_argument("output")
    args = parser.parse_args()

    access_code = {"RO": 0, "RW": 1, "W1C": 2, "WO": 3}
    rows = []
    for name, reg in kdb_regmap.REGISTERS.items():
        mask = 0
        for field in reg["fields"]:
            mask |= ((1 << field["width"]) - 1) << field["lsb"]
        for index in range(reg["count"]):
            reset = kdb_regmap.reset_word(name, args.channels, args.beams, args.position,
                                          args.terminal)
            if reg["access"] == "WO":
                reset = 0
            rows.append((kdb_regmap.address(name, index), access_code[reg["access"]], reset, mask,
                         f"{name}[{index}]" if reg["count"] > 1 else name))

    lines = ["// Register expectations, generated from the Python register map", ""]
    lines.append(f"localparam int REGS = {len(rows)};")
    for label, column, width in (("REG_ADDR", 0, 12), ("REG_ACCESS", 1, 2), ("REG_RESET", 2, 32),
                                 ("REG_MASK", 3, 32)):
        values = ", ".join(f"{width}'h{row[column]:X}" for row in rows)
        lines.append(f"localparam logic [{width - 1}:0] {label} [REGS] = '{{{values}}};")
    names = ", ".join(f'"{row[4]}"' for row in rows)
    lines.append(f"localparam string REG_NAME [REGS] = '{{{names}}};")
    pathlib.Path(args.output).write_text("\n".join(lines) + "\n", encoding="utf-8")
    print(f"wrote {len(rows)} register expectations")


if __name__ == "__main__":
    main()
