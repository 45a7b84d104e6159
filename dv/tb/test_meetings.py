"""APB accesses in the cycle in which a trigger takes effect."""

import copy

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import kdb_cover
from kdb_env import (REGS, TABLES, check_against_model, cycle_now, flag_mask, flag_names, make_env,
                     push_line, random_samples, read_status)

SWEEP = range(-2, 3)
LINE = dict(geom="linear", dax=None, decim=4, window="hann", fir="comp")


class IrqTrace:
    """Value of irq sampled at every clock edge."""

    def __init__(self, env):
        self.env = env
        self.values = {}
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.env.clock)
            self.values[cycle_now()] = int(self.env.dut.irq.value)

    def first_high(self, start, stop):
        for cycle in range(start, stop):
            if self.values.get(cycle):
                return cycle
        return None

    def high_count(self, start, stop):
        return sum(self.values.get(cycle, 0) for cycle in range(start, stop))


async def wait_until(env, cycle):
    """Return right after the clock edge of cycle."""
    if cycle > cycle_now():
        await ClockCycles(env.clock, cycle - cycle_now())


async def trigger_in(env, cycle):
    """Drive a trigger that is sampled in cycle."""
    await wait_until(env, cycle - 1)
    env.dut.trigger.value = 1
    await RisingEdge(env.clock)
    env.dut.trigger.value = 0
    env.trigger_cycles.append(cycle_now())
    env.model_port.log(cycle_now(), 0, "trigger_only")


async def access_in(env, cycle, addr, data=0, write=True):
    """Run an APB access whose pready is high in cycle."""
    await wait_until(env, cycle - 3)
    rdata, error, done, waits = await env.apb.access(addr, data, write)
    env.wait_states.append(waits)
    return rdata, error, done


async def trigger_effect_latency(env, trace):
    """Cycles from a trigger to the cycle in which its flag is set.

    A clear that completes after the set leaves the flag set for as many
    cycles as it came later, and irq is high for exactly those cycles
    whatever its own delay, so the pulse width places the set.
    """
    await env.write(REGS["IRQ_MASK"], flag_mask("trig_empty"))
    start = cycle_now() + 4
    await trigger_in(env, start)
    await ClockCycles(env.clock, 6)
    _rdata, error, done = await access_in(env, cycle_now() + 3, REGS["FLAGS"], 0x3FF)
    await ClockCycles(env.clock, 6)
    width = trace.high_count(start, cycle_now() + 1)
    rise = trace.first_high(start, cycle_now() + 1)
    env.model_port.log(done, 1, "write", REGS["FLAGS"], 0x3FF, 0xF, error, None)
    if rise is None or width == 0:
        return None, None
    env.log.info("trig_empty set %d cycles after the trigger, irq seen %d cycles after the set",
                 done - width - start, rise - (done - width))
    return done - width - start, rise - (done - width)


async def sweep_trial(env, offset, latency, addr, data=0, write=True):
    """Trigger, then complete an access offset cycles after the trigger takes effect.

    The model takes the access before the trigger when it completes in or
    before that cycle, as the specification's rows of meeting requests say.
    """
    trigger_cycle = cycle_now() + 8
    effect = trigger_cycle + latency
    pulse = cocotb.start_soon(trigger_in(env, trigger_cycle))
    rdata, error, done = await access_in(env, effect + offset, addr, data, write)
    await pulse

    # A write acts in its last cycle, a read takes its value in the cycle before
    acts = done if write else done - 1
    priority = -1 if acts <= effect else 2
    if write:
        env.model_port.log(trigger_cycle, priority, "write", addr, data, 0xF, error, None)
    else:
        env.model_port.log(trigger_cycle, priority, "read", addr, rdata, error, True, None)
    return rdata, error, done, trigger_cycle, effect


@cocotb.test()
async def flag_set_meets_clear(dut):
    """Clear trig_empty in the cycles around the one in which a trigger sets it."""
    env = await make_env(dut, k=10, name="flag_set_meets_clear")
    trace = IrqTrace(env)
    latency, irq_delay = await trigger_effect_latency(env, trace)
    env.results.check(latency is not None and latency >= 0,
                      f"trigger sets trig_empty {latency} cycles after it is sampled")
    if latency is None or latency < 0:
        env.results.finish()
        return
    clear = flag_mask("trig_empty")

    # Read FLAGS around the set: a read takes its value in its first access cycle
    seen = []
    for offset in SWEEP:
        value, error, done, _trigger, effect = await sweep_trial(
            env, offset, latency, REGS["FLAGS"], write=False)
        seen.append((done - effect, bool(value & clear)))
        await env.write(REGS["FLAGS"], 0x3FF)
        await ClockCycles(env.clock, 4)
    env.log.info("FLAGS read around the set (pready cycle from the set, flag seen): %s", seen)
    env.results.check(all(state == (offset > 1) for offset, state in seen),
                      "a FLAGS read shows the flag once its first access cycle follows the set")

    # Clear it around the set: irq shows whether the flag was ever visible
    for offset in SWEEP:
        _rdata, error, done, trigger_cycle, effect = await sweep_trial(
            env, offset, latency, REGS["FLAGS"], clear)
        await ClockCycles(env.clock, 4)
        pulses = trace.high_count(trigger_cycle, cycle_now() + 1)
        value, _ok = await env.read(REGS["FLAGS"])
        kdb_cover.flags_seen(value)
        kdb_cover.sample_meeting("flag set and clear", done - effect)
        stays = bool(value & clear)
        env.results.check(not error and stays == (done <= effect),
                          f"clear {done - effect:+d} cycles from the set: flag "
                          f"{'stays set' if stays else 'cleared'}, irq high {pulses} cycles")
        env.results.check(stays or pulses > 0,
                          f"clear {done - effect:+d}: a cleared flag was seen on irq first")
        await env.write(REGS["FLAGS"], 0x3FF)
        await ClockCycles(env.clock, 4)
    await read_status(env)
    check_against_model(env, "flag meets clear", cascade=False)
    env.results.finish()
    env.stop()


@cocotb.test()
async def counter_increment_meets_read(dut):
    """Read TRIG_IGNORED in the cycles around the one in which a trigger counts."""
    env = await make_env(dut, k=10, name="counter_increment_meets_read")
    trace = IrqTrace(env)
    latency, irq_delay = await trigger_effect_latency(env, trace)
    env.results.check(latency is not None and latency >= 0,
                      f"trigger sets trig_empty {latency} cycles after it is sampled")
    if latency is None or latency < 0:
        env.results.finish()
        return
    for offset in SWEEP:
        before, _ok = await env.read(REGS["TRIG_IGNORED"])
        value, error, done, _trigger, effect = await sweep_trial(
            env, offset, latency, REGS["TRIG_IGNORED"], write=False)
        kdb_cover.sample_meeting("counter and read", done - 1 - effect)
        sampled = done - 1
        wanted = before if sampled <= effect else before + 1
        env.results.check(not error and value == wanted,
                          f"read sampled {sampled - effect:+d} cycles from the increment returns "
                          f"{value}, {'the value before' if sampled <= effect else 'the new value'} "
                          f"is {wanted}")
        await env.write(REGS["FLAGS"], 0x3FF)
    await read_status(env)
    check_against_model(env, "counter meets read", cascade=False)
    env.results.finish()
    env.stop()


@cocotb.test()
async def table_write_meets_release(dut):
    """Write window bank 1 around the trigger that removes its only holder."""
    env = await make_env(dut, k=10, name="table_write_meets_release")
    trace = IrqTrace(env)
    latency, irq_delay = await trigger_effect_latency(env, trace)
    env.results.check(latency is not None and latency >= 0,
                      f"trigger sets trig_empty {latency} cycles after it is sampled")
    if latency is None or latency < 0:
        env.results.finish()
        return
    await env.write(REGS["IRQ_MASK"], flag_mask("abort"))
    window = TABLES["WIN"]
    bank_one = window["offset"] + window["bank_stride"]
    steer = (0.0,) * env.beams
    for index, offset in enumerate(SWEEP):
        # Queue a line on window bank 1 and one on bank 0, then commit the first
        await push_line(env, depth=256, line_id=2 * index, win_bank=1, steer_deg=steer, **LINE)
        await push_line(env, depth=256, line_id=2 * index + 1, win_bank=0, steer_deg=steer, **LINE)
        await trigger_in(env, cycle_now() + 4)
        status, _ok = await env.read(REGS["STATUS"])
        env.results.check((status >> 9) & 3 == 3, f"both window banks held (STATUS 0x{status:x})")

        # Clear the abort of the previous trial's last line, removed by this trigger
        await env.write(REGS["FLAGS"], 0x3FF)

        # The second trigger removes the bank 1 line, which acquired nothing
        addr = bank_one + 4 * (index + 1)
        data = 1000 + index
        _rdata, error, done, trigger_cycle, effect = await sweep_trial(
            env, offset, latency, addr, data)
        await ClockCycles(env.clock, 4)
        rise = trace.first_high(trigger_cycle, cycle_now() + 1)
        kdb_cover.sample_meeting("table write and release", done - effect)
        env.results.check(rise is not None and rise - irq_delay == effect,
                          f"abort seen on irq {None if rise is None else rise - trigger_cycle} "
                          f"cycles after the trigger, as trig_empty")
        env.results.check(bool(error) == (done <= effect),
                          f"table write {done - effect:+d} cycles from the removal "
                          f"{'fails' if error else 'completes'}")
        value, _ok = await env.read(addr)
        env.results.check((value == data) == (not error), f"table entry reads {value}")
        flags = await env.flags()
        env.log.info("flags %s", flag_names(flags))
        await env.write(REGS["FLAGS"], 0x3FF)
        await ClockCycles(env.clock, 4)
    await read_status(env)
    check_against_model(env, "table write meets release", cascade=False)
    env.results.finish()
    env.stop()


def free_period(env, line_id):
    """Period in whose enable the model frees the line's table entry, stepping a copy of it."""
    env.sync_model()
    scratch = copy.deepcopy(env.model)
    while any(line.line_id == line_id for line in scratch.table):
        scratch.period(np.zeros(env.channels, dtype=int))
    return scratch.count - 1


@cocotb.test()
async def table_write_meets_free(dut):
    """Write window bank 1 around the cycle in which its holder's line table entry is freed."""
    env = await make_env(dut, k=10, name="table_write_meets_free")
    rng = np.random.default_rng(env.seed + 50)
    window = TABLES["WIN"]
    bank_one = window["offset"] + window["bank_stride"]
    steer = (0.0,) * env.beams
    for index, offset in enumerate((-1, 0, 1)):
        line_id = 40 + index
        await push_line(env, depth=256, holdoff=256, line_id=line_id, win_bank=1, steer_deg=steer,
                        **LINE)
        start = len(env.enable_cycles)
        runner = cocotb.start_soon(env.run_periods(random_samples(rng, 590, env.channels),
                                                   triggers={0: 0}))
        while len(env.enable_cycles) <= start:
            await RisingEdge(env.clock)
        freed = free_period(env, line_id)
        env.log.info("line %d triggered in period %d, entry freed in period %d", line_id, start,
                     freed)

        # Place the write around the free, two cycles after its period's enable
        while len(env.enable_cycles) < freed:
            await RisingEdge(env.clock)
        free_cycle = env.enable_cycles[freed - 1] + env.k + 2
        addr = bank_one + 4 * (index + 1)
        data = 2000 + index
        _rdata, error, done = await access_in(env, free_cycle + offset, addr, data)
        env.results.check(env.enable_cycles[freed] + 2 == free_cycle,
                          f"enable of period {freed} in cycle {env.enable_cycles[freed]}")
        kdb_cover.sample_meeting("table write and free", done - free_cycle)
        if done <= free_cycle:
            env.model_port.log(env.enable_cycles[freed], -1, "write", addr, data, 0xF, error, None)
        else:
            env.model_port.log(done, 1, "write", addr, data, 0xF, error, None)
        env.results.check(bool(error) == (done <= free_cycle),
                          f"table write {done - free_cycle:+d} cycles from the free "
                          f"{'fails' if error else 'completes'}")
        value, _ok = await env.read(addr)
        env.results.check((value == data) == (not error), f"table entry reads {value}")
        await env.read(REGS["STATUS"])
        await runner
    await env.drain()
    await read_status(env)
    check_against_model(env, "table write meets free", cascade=False)
    env.results.finish()
    env.stop()
