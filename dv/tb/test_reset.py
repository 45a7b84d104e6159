"""Reset in mid-traffic and accesses in the first cycle after reset."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from kdb_env import (REGS, ChangeTimes, check_against_model, cycle_now, flag_mask,
                     half_period_after_edge, make_env, push_line, random_samples, read_status,
                     whole)
from kdb_map import REGMAP

TAIL = 120
OUTPUTS = ("s_apb_pready", "s_apb_prdata", "s_apb_pslverr", "m_axis_tvalid", "m_axis_tdata",
           "m_axis_tid", "m_axis_tuser", "m_axis_tlast", "cascade_out_valid", "cascade_out_data",
           "cascade_out_tag", "cascade_out_first", "cascade_out_mark", "irq")
VERSION_RESET = REGMAP["VERSION"].reset_value()


def line_args(env, **extra):
    args = dict(geom="phased", steer_deg=tuple(np.linspace(-10, 10, env.beams)), dax=(8, 0.1),
                decim=4)
    args.update(extra)
    return args


async def quiet_outputs(env, cycles):
    """Sample the outputs that must stay low while the slice is in reset."""
    dut = env.dut
    busy = []
    for _ in range(cycles):
        await RisingEdge(env.clock)
        for name in ("s_apb_pready", "m_axis_tvalid", "cascade_out_valid", "irq"):
            signal = getattr(dut, name)
            if not signal.value.is_resolvable or int(signal.value):
                busy.append(f"cycle {cycle_now()}: {name} = {signal.value}")
    return busy


@cocotb.test()
async def reset_mid_line(dut):
    """Reset while a line streams out, then run a fresh line bit-exact."""
    env = await make_env(dut, k=10, name="reset_mid_line")
    rng = np.random.default_rng(env.seed)
    await env.write(REGS["IRQ_MASK"], 0x3FF)
    await push_line(env, depth=256, **line_args(env))
    await env.run_periods(random_samples(rng, 512 + 100, env.channels), triggers={0: 0})
    before = len(env.beat_monitor.beats)
    env.results.check(before > 0, f"beats flow before the reset ({before})")

    # Drop rst_n half a period after an edge, with every output watched
    env.model_port.sync()
    old_expected = env.expected_beats()
    changes = ChangeTimes(env.clock, [(name, getattr(dut, name), whole) for name in OUTPUTS])
    first_low = await half_period_after_edge(env.clock) + 1
    dut.rst_n.value = 0
    env.model_port.log(first_low, 2, "reset")

    # Hold reset with traffic on the inputs and an access waiting, all sampled from edge a + 1 on
    await RisingEdge(env.clock)
    dut.sample_en.value = 1
    dut.trigger.value = 1
    access = cocotb.start_soon(env.apb.access(REGS["ID"], write=False))
    await RisingEdge(env.clock)
    busy = await quiet_outputs(env, 6)
    dut.sample_en.value = 0
    dut.trigger.value = 0
    env.last_enable = None
    dut.rst_n.value = 1
    busy += await quiet_outputs(env, 3)
    env.results.check(not busy, "outputs low from edge a + 1, after the edge a that first samples "
                      "rst_n low, up to edge r + 2 of the release", busy[:8])
    value, error, _cycle, waits = await access
    env.results.check(value == 0x4B444246 and not error,
                      f"access held over reset completes after it ({waits} wait states)")
    changes.stop()
    env.results.check(not changes.off_edge() and any(change[1] == "cascade_out_valid"
                                                      for change in changes.changes),
                      f"{len(changes.changes)} output changes around the reset, each at a rising "
                      f"edge of clk", changes.report())
    cut = len(env.beat_monitor.beats)

    # Old stream is a prefix of the old model's
    seen_old = env.seen_beats()[:cut]
    errors = env.compare_beats(old_expected, seen_old, "before reset", prefix=True)
    env.results.check(not errors, f"{cut} beats before reset bit-exact", errors)

    # Registers are back at reset values, then a new line runs clean
    await read_status(env)
    value, ok = await env.read(REGS["VERSION"])
    env.results.check(ok and value == VERSION_RESET,
                      f"VERSION after reset: 0x{value:08x}, map 0x{VERSION_RESET:08x}")
    for name in ("IRQ_MASK", "HOLDOFF", "DESC_DEPTH", "DESC_LINE"):
        await env.read(REGS[name])
    env.host.forget(reset=True)
    await push_line(env, depth=256, line_id=7, **line_args(env))
    await env.run_periods(random_samples(rng, 256 + 512 + TAIL, env.channels), triggers={0: 0})
    await env.drain()
    await read_status(env)
    env.sync_model()
    errors = env.compare_beats(env.expected_beats(), env.seen_beats(cut), "after reset")
    env.results.check(not errors, "beats after reset bit-exact against a fresh model", errors)
    mismatches = env.apb_errors()
    env.results.check(not mismatches, "APB responses match the model", mismatches[:8])
    env.results.finish()
    env.stop()


@cocotb.test()
async def first_cycle_after_reset(dut):
    """An access and a trigger in the first cycle after reset ends."""
    env = await make_env(dut, k=10, name="first_cycle_after_reset")
    dut.rst_n.value = 0
    await ClockCycles(env.clock, 3)
    env.model_port.log(cycle_now(), 0, "reset")
    dut.rst_n.value = 1
    await ClockCycles(env.clock, 2)

    # Drive both so that edge r + 2, the first that the slice acts on, samples them
    dut.trigger.value = 1
    task = cocotb.start_soon(env.apb.access(REGS["ID"], write=False))
    await RisingEdge(env.clock)
    dut.trigger.value = 0
    env.model_port.log(cycle_now(), 0, "trigger_only")
    value, error, _cycle, waits = await task
    env.results.check(value == 0x4B444246 and not error and waits == 1,
                      f"read of ID right after reset: 0x{value:08x}, {waits} wait states")
    value, ok = await env.read(REGS["VERSION"])
    env.results.check(ok and value == VERSION_RESET,
                      f"read of VERSION after reset: 0x{value:08x}, map 0x{VERSION_RESET:08x}")
    await env.idle_periods(4)
    flags = await env.flags()
    env.results.check(flags & flag_mask("trig_empty"),
                      "trigger in the first cycle after reset is seen (trig_empty)")
    await env.write(REGS["FLAGS"], 0x3FF)

    # A write in the first cycle after a second reset takes effect
    dut.rst_n.value = 0
    await ClockCycles(env.clock, 2)
    env.model_port.log(cycle_now(), 0, "reset")
    dut.rst_n.value = 1
    await ClockCycles(env.clock, 2)
    ok = await env.write(REGS["IRQ_MASK"], 0x155)
    value, _ok = await env.read(REGS["IRQ_MASK"])
    env.results.check(ok and value == 0x155, "write right after reset takes effect")
    await push_line(env, depth=256, **line_args(env))
    rng = np.random.default_rng(env.seed)
    await env.run_periods(random_samples(rng, 256 + 512 + TAIL, env.channels), triggers={0: 0})
    await env.drain()
    await read_status(env)
    check_against_model(env, "after reset", cascade=False)
    env.results.finish()
    env.stop()
