"""Hit counts of the cover points sampled by the modules that ran before this one."""

import os

import cocotb
import yaml

import kdb_cover


# Write the counts for make coverage, which merges the runs and judges every bin
@cocotb.test()
async def cover_points(dut):
    path = os.path.join(os.getcwd(), "cover.yml")
    missing = kdb_cover.report(dut._log, path)
    dut._log.info("%d cover points with a bin not hit in this run", len(missing))
    with open(path) as handle:
        counts = yaml.safe_load(handle) or {}
    points = [name for name, item in counts.items() if "bins:_hits" in item]
    assert points, f"no cover point written to {path}"
