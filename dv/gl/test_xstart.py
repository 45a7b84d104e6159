"""Start of the synthesized netlist from unknown register values."""

import cocotb
from cocotb.triggers import RisingEdge

from kdb_env import REGS, KdbEnv, Results, case_seed, cycle_now, slice_sizes
from kdb_map import REGMAP

CONTROLS = ("m_axis_tvalid", "cascade_out_valid", "s_apb_pready", "s_apb_pslverr", "irq")
STATUS_REGISTERS = ("ID", "VERSION", "CONFIG", "STATUS", "FLAGS", "SETUP_CYCLES", "LINES_DONE",
                    "LINES_ABORTED", "TRIG_IGNORED", "LINES_OUT", "LINES_MARKED", "LINES_DROPPED")
WATCH_CYCLES = 64


async def watch_controls(dut, cycles, unknown):
    """Record every control output that is unknown at an edge after reset is released."""
    seen = 0
    while seen < cycles:
        await RisingEdge(dut.clk)
        if not (dut.rst_n.value.is_resolvable and int(dut.rst_n.value)):
            continue
        seen += 1
        for name in CONTROLS:
            value = getattr(dut, name).value
            if not value.is_resolvable:
                unknown.append(f"cycle {cycle_now()}: {name} = {value}")


async def raw_read(env, addr, timeout=16):
    """Run one APB read and return its response without converting unknown bits."""
    apb = env.apb
    apb.psel.value = 1
    apb.penable.value = 0
    apb.pwrite.value = 0
    apb.paddr.value = addr
    await RisingEdge(env.clock)
    apb.penable.value = 1
    for _ in range(timeout):
        await RisingEdge(env.clock)
        ready = apb.pready.value
        if not ready.is_resolvable or int(ready):
            break
    response = (ready, apb.pslverr.value, apb.prdata.value)
    apb.idle()
    return response


@cocotb.test()
async def controls_known_after_reset(dut):
    """Control outputs and status reads are known once reset is released from an all-X start."""
    channels, beams = slice_sizes(dut)
    seed = case_seed()

    def factory():
        from kdb_model import SliceModel

        return SliceModel(channels=channels, beams=beams, position=0, terminal=True)

    env = KdbEnv(dut, seed=seed, model_factory=factory, name="controls_known_after_reset")
    env.results = Results(dut._log)
    results = env.results

    # Watch the controls from the first edge with reset released
    unknown = []
    watcher = cocotb.start_soon(watch_controls(dut, WATCH_CYCLES, unknown))
    await env.start()
    await watcher
    results.check(not unknown, f"{', '.join(CONTROLS)} known in the {WATCH_CYCLES} cycles after reset",
                  unknown[:8])

    # Read the identification and status registers
    values = {}
    for name in STATUS_REGISTERS:
        ready, error, data = await raw_read(env, REGS[name])
        known = ready.is_resolvable and error.is_resolvable and data.is_resolvable
        results.check(known, f"{name} read: pready {ready}, pslverr {error}, prdata {data}")
        if known:
            env.model_port.log(cycle_now(), 1, "read", REGS[name], int(data), int(error), True, None)
            values[name] = int(data)

    # Check the version against the register map
    version = REGMAP["VERSION"].reset_value()
    results.check(values.get("VERSION") == version,
                  f"VERSION reads {values.get('VERSION')}, the register map gives {version}")
    mismatches = env.apb_errors()
    results.check(not mismatches, "status reads match the model's reset values", mismatches)
    results.finish()
    env.stop()
