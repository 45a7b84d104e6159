"""Cover points reached by the modules that ran before this one."""

import os

import cocotb

import kdb_cover


@cocotb.test()
async def cover_points(dut):
    missing = kdb_cover.report(dut._log, os.path.join(os.getcwd(), "cover.yml"))
    for line in missing:
        dut._log.error("cover point not reached: %s", line)
    dut._log.info("%d cover points missing bins", len(missing))
    assert not missing, "; ".join(missing)
