"""Four-slice chain against the chain model."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from kdb_env import (REGS, SAMPLE_W, KdbEnv, Results, case_seed, check_against_model, cycle_now,
                     flag_mask, flag_names, random_samples, stream_lines)

SLICES = 4
CHANNELS = 64
BEAMS = 4
TAIL = 140


async def make_chain_env(dut, k=10, name="chain"):
    from kdb_host import Beamformer
    from kdb_model import ChainModel

    # Product or layout slices, from the width of the sample port
    channels = len(dut.sample_data) // SAMPLE_W // SLICES
    beams = BEAMS if channels == CHANNELS else 2

    def factory():
        return ChainModel(n=SLICES, channels=channels, beams=beams)

    env = KdbEnv(dut, k=k, seed=case_seed(), model_factory=factory, chain=True, name=name)
    env.host = Beamformer([None] * SLICES, channels=channels, beams=beams)
    env.beams = beams
    env.slice_channels = channels
    env.results = Results(dut._log)
    await env.start(watchdog_cycles=400000)
    env.beams_built = lambda: beams
    return env


async def push_chain_line(env, skip=(), **line_args):
    line_args.setdefault("elements", SLICES * env.slice_channels)
    line_args.setdefault("k", env.k)
    setup = env.host.line(**line_args)
    for position in range(SLICES):
        if position in skip:
            continue
        for addr, value in setup.writes[position]:
            await env.write(addr, value, select=position)
    return setup


@cocotb.test()
async def chain_bit_exact(dut):
    """Two 256-element lines through four slices."""
    env = await make_chain_env(dut, name="chain_bit_exact")
    rng = np.random.default_rng(env.seed + 40)
    args = dict(geom="phased", pitch_mm=0.15, steer_deg=(-20.0, -5.0, 5.0, 20.0), dax=(32, 0.05),
                decim=4)
    await push_chain_line(env, depth=256, line_id=20, **args)
    await push_chain_line(env, depth=256, line_id=21, **dict(args, dax=None))
    await env.run_periods(random_samples(rng, 256, SLICES * CHANNELS), triggers={0: 0})
    await env.run_periods(random_samples(rng, 256 + 512 + TAIL, SLICES * CHANNELS),
                          triggers={0: 0})
    await env.drain()
    for position in range(SLICES):
        await env.read(REGS["FLAGS"], select=position)
        await env.read(REGS["LINES_DONE"], select=position)
    check_against_model(env, "chain", cascade=False)
    env.sync_model()
    words = [(w.tag, int(w.first), int(w.mark), w.sums) for w in env.model.terminal.cascade_out]
    errors = env.compare_cascade(words, "terminal cascade")
    env.results.check(not errors, f"terminal cascade: {len(words)} periods bit-exact", errors)
    env.results.finish()
    env.stop()


@cocotb.test()
async def chain_withheld_descriptor(dut):
    """Slice 0 misses the second line's descriptor, so the line is marked."""
    env = await make_chain_env(dut, name="chain_withheld_descriptor")
    rng = np.random.default_rng(env.seed + 41)
    args = dict(geom="linear", pitch_mm=0.2, steer_deg=(0.0,) * BEAMS, dax=None, decim=4)
    await push_chain_line(env, depth=256, line_id=30, **args)
    await push_chain_line(env, depth=256, line_id=31, skip=(0,), **args)
    await env.run_periods(random_samples(rng, 256, SLICES * CHANNELS), triggers={0: 0})
    await env.run_periods(random_samples(rng, 256 + 512 + TAIL, SLICES * CHANNELS),
                          triggers={0: 0})
    await env.drain()
    flags = []
    for position in range(SLICES):
        value, _ok = await env.read(REGS["FLAGS"], select=position)
        flags.append(value)
    env.log.info("flags per slice: %s", [flag_names(v) for v in flags])
    env.results.check(flags[0] & flag_mask("trig_empty"), "slice 0 saw an empty queue")
    env.results.check(flags[1] & flag_mask("cascade"), "slice 1 flags the cascade disagreement")
    check_against_model(env, "withheld", cascade=False)
    lines = stream_lines(env.seen_beats())
    marks = [record.get("mark") for record in lines]
    env.results.check(marks == [0] * BEAMS + [1] * BEAMS,
                      f"first line clean, second line marked ({marks})")
    env.results.finish()
    env.stop()


@cocotb.test()
async def chain_reset_one_slice(dut):
    """Slice 1 is reset alone while a line streams out, then rejoins for the next line."""
    env = await make_chain_env(dut, name="chain_reset_one_slice")
    rng = np.random.default_rng(env.seed + 42)
    beams = env.beams
    args = dict(geom="phased", pitch_mm=0.15, steer_deg=(-12.0, -4.0, 4.0, 12.0)[:beams],
                dax=None, decim=4)
    holdoff, depth = 512, 256
    reset_period, second_trigger = holdoff + 90, holdoff + 400
    periods = second_trigger + holdoff + depth + TAIL
    beats_per_period = 3 * beams // 2
    await push_chain_line(env, depth=depth, line_id=80, **args)
    runner = cocotb.start_soon(env.run_periods(random_samples(rng, periods, len(dut.sample_data)
                                                              // SAMPLE_W),
                                               triggers={0: 0, second_trigger: 0}))

    # Latency of the terminal cascade from the first output period's enable
    while not env.cascade_monitor.beats:
        await RisingEdge(env.clock)
    latency = env.cascade_monitor.beats[0][0] - env.enable_cycles[holdoff]
    env.log.info("terminal cascade %d cycles after the enable", latency)

    # Reset slice 1 right after it sent the last beat of a period, two hops before the terminal
    while len(env.enable_cycles) <= reset_period:
        await RisingEdge(env.clock)
    last_beat = env.enable_cycles[reset_period] + latency - 4 + beats_per_period - 1
    await ClockCycles(env.clock, last_beat - cycle_now())
    dut.slice_rst_n.value = 0b1101
    env.model_port.log(env.enable_cycles[reset_period] + 1, 0, "reset_slice", 1)
    await ClockCycles(env.clock, 4)
    dut.slice_rst_n.value = 0b1111
    await ClockCycles(env.clock, 3)
    reset_cycle = last_beat + 1
    env.log.info("slice 1 reset in cycle %d, after period %d", reset_cycle, reset_period)

    # Program slice 1 again from its reset values, then push the next line to every slice
    env.host.forget(reset=True, positions=[1])
    await push_chain_line(env, depth=depth, line_id=81, **args)
    pushed = cycle_now()
    await runner
    env.results.check(pushed < env.trigger_cycles[1],
                      f"next line pushed to every slice before its trigger ({pushed} < "
                      f"{env.trigger_cycles[1]})")
    await env.drain()
    flags = []
    for position in range(SLICES):
        value, _ok = await env.read(REGS["FLAGS"], select=position)
        flags.append(value)
        await env.read(REGS["STATUS"], select=position)
        await env.read(REGS["LINES_DONE"], select=position)
    env.log.info("flags per slice: %s", [flag_names(v) for v in flags])
    # Slice 1 after its reset sees slice 0 send the line it lost, slice 2 misses slice 1
    env.results.check(flags[1] == flags[2] == flag_mask("cascade"),
                      "slices 1 and 2 flag the cascade disagreement and nothing else")
    env.results.check(not (flags[0] | flags[3]), "slices 0 and 3 raise no flag")

    # Line in flight marked, next line clean and bit-exact through all four slices
    check_against_model(env, "reset one slice", cascade=False)
    env.sync_model()
    words = [(w.tag, int(w.first), int(w.mark), w.sums) for w in env.model.terminal.cascade_out]
    errors = env.compare_cascade(words, "terminal cascade")
    env.results.check(not errors, f"terminal cascade: {len(words)} periods bit-exact", errors)
    lines = stream_lines(env.seen_beats())
    marks = [record.get("mark") for record in lines]
    env.results.check(marks == [1] * beams + [0] * beams,
                      f"line in flight marked, next line clean ({marks})")
    second = [w for w in env.cascade_monitor.periods(beats_per_period) if w[0] == 81]
    env.results.check(len(second) == depth and not any(w[2] for w in second),
                      f"next line: {len(second)} terminal cascade periods, none marked")
    env.results.finish()
    env.stop()
