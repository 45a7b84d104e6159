"""Four-slice chain against the chain model."""

import cocotb
import numpy as np

from kdb_env import (REGS, KdbEnv, Results, case_seed, check_against_model, flag_mask, flag_names,
                     random_samples, stream_lines)

SLICES = 4
CHANNELS = 64
BEAMS = 4
TAIL = 140


async def make_chain_env(dut, k=10, name="chain"):
    from kdb_host import Beamformer
    from kdb_model import ChainModel

    def factory():
        return ChainModel(n=SLICES, channels=CHANNELS, beams=BEAMS)

    env = KdbEnv(dut, k=k, seed=case_seed(), model_factory=factory, chain=True, name=name)
    env.host = Beamformer([None] * SLICES, channels=CHANNELS, beams=BEAMS)
    env.beams = BEAMS
    env.results = Results(dut._log)
    await env.start(watchdog_cycles=400000)
    env.beams_built = lambda: BEAMS
    return env


async def push_chain_line(env, skip=(), **line_args):
    line_args.setdefault("elements", SLICES * CHANNELS)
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
