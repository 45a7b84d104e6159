"""Clamp and saturate flags provoked at the ports."""

import math

import cocotb
import numpy as np

import kdb_cover
from cocotb.triggers import ClockCycles, RisingEdge

from kdb_env import (REGS, check_against_model, cycle_now, flag_mask, flag_names, make_env,
                     push_line, random_samples, read_status)
from kdb_model import CascadeWord

TAIL = 120
DEPTH = 256
# Register stages of one cascade hop, from the specification's Cascade section
HOP_CYCLES = 3
FULL_SCALE = 8191

# Every element at the origin: D(n) = 8n, so P(n) = t + 16n and the phase is t mod 16
POINT_ARRAY = dict(geom="phased", pitch_mm=0.0, dax=None, f_demod_mhz=0.0, fir="pass")


async def run_line(env, label, samples, **line_args):
    """Push one line, run it with its trigger in period 0 and drain it."""
    setup = await push_line(env, depth=DEPTH, **line_args)
    env.results.check(not setup.failed, f"{label}: every register write accepted")
    await env.run_periods(samples, triggers={0: 0})
    await env.drain()
    return setup


async def flags_and_clear(env, label, wanted, points=None):
    """Read FLAGS, check them and the model's saturated narrowings, then clear them."""
    value, _ok = await env.read(REGS["FLAGS"])
    kdb_cover.flags_seen(value)
    env.sync_model()
    env.results.check(value == wanted, f"{label}: flags {flag_names(value)}",
                      [f"wanted {flag_names(wanted)}"])
    if points is not None:
        seen = env.model.saturated_at
        env.results.check(seen == set(points), f"{label}: model saturates at {sorted(seen)}",
                          [f"wanted {sorted(points)}"])
        seen.clear()
    await env.write(REGS["FLAGS"], 0x3FF)


def edge_samples(env, periods, shift=0):
    """Full-scale pairs of equal sign, so that a half-sample read sees -s, s, s, -s."""
    pattern = np.array([1, 1, -1, -1])[(np.arange(periods) + shift) % 4]
    return np.repeat((FULL_SCALE * pattern)[:, None], env.channels, axis=1)


@cocotb.test()
async def clamp_at_window_edges(dut):
    """Read positions exactly on and one step beyond each edge of the buffer window."""
    env = await make_env(dut, k=8, name="clamp_at_window_edges")
    rng = np.random.default_rng(env.seed + 60)
    beams = env.beams
    clear = 0
    clamp = flag_mask("clamp")

    # Top edge at hold-off 256: P_hi = 16(n + 246) + 15 is reached by t = 3951
    top = 16 * (256 - 10) + 15
    for label, t_raw, wanted in (("top edge", top, clear), ("one above the top", top + 1, clamp)):
        await run_line(env, label, random_samples(rng, DEPTH + 256 + TAIL, env.channels),
                       steer_deg=(0.0,) * beams, t_start=t_raw / 16.0, holdoff=256, decim=4,
                       **POINT_ARRAY)
        await flags_and_clear(env, label, wanted)

    # Bottom edge at hold-off 1,014: P_lo = 16n is reached by t = 0
    for label, t_raw, wanted in (("bottom edge", 0, clear), ("one below the bottom", -1, clamp)):
        await run_line(env, label, random_samples(rng, DEPTH + 1014 + TAIL, env.channels),
                       steer_deg=(0.0,) * beams, t_start=t_raw / 16.0, holdoff=1014, decim=4,
                       **POINT_ARRAY)
        await flags_and_clear(env, label, wanted)
    await read_status(env)
    check_against_model(env, "clamp")
    env.results.finish()
    env.stop()


@cocotb.test()
async def saturate_interpolation(dut):
    """Half-sample reads of full-scale edges overshoot into the term narrowings."""
    env = await make_env(dut, k=8, name="saturate_interpolation")
    beams = env.beams
    periods = DEPTH + 256 + TAIL
    args = dict(POINT_ARRAY, steer_deg=(0.0,) * beams, t_start=0.5, holdoff=256, decim=4,
                gain_shift=15)

    # Lagrange overshoot of 1.25 times a window weight near two saturates the main term
    await run_line(env, "main term", edge_samples(env, periods), win_bank=1,
                   window=np.full(128, 0xFFFF, dtype=np.int64), **args)
    await flags_and_clear(env, "main term", flag_mask("saturate"), points={"main"})

    # Coefficients -0.5, 1, 1, -0.5 give y = 6s, above 16 bits
    sharp = [[-8192, 16384, 16384, -8192] for _ in range(16)]
    await run_line(env, "interpolation", edge_samples(env, periods), coef=sharp, **args)
    await flags_and_clear(env, "interpolation", flag_mask("saturate"), points={"interp"})
    await read_status(env)
    check_against_model(env, "interpolation")
    env.results.finish()
    env.stop()


@cocotb.test()
async def saturate_baseband(dut):
    """A negative DC input driven into the gain, CIC and FIR narrowings one at a time."""
    env = await make_env(dut, k=8, name="saturate_baseband")
    beams = env.beams
    level = -100
    periods = DEPTH + 256 + TAIL
    samples = np.full((periods, env.channels), level)
    extra = int(math.log2(env.channels // 16))
    args = dict(POINT_ARRAY, steer_deg=(0.0,) * beams, holdoff=256, window="rect")
    steep_fir = [32767 if tap == 15 else 0 for tap in range(31)]

    # The main sum is 512 times the sample per channel: -819,200 on 16 channels
    cases = (("gain", dict(gain_shift=0 + extra, decim=4, cic_shift=6)),
             ("cic", dict(gain_shift=10 + extra, decim=16, cic_shift=0)),
             ("fir", dict(gain_shift=3 + extra, decim=4, cic_shift=6, fir=steep_fir)))
    for point, extra_args in cases:
        await run_line(env, point, samples, **dict(args, **extra_args))
        await flags_and_clear(env, point, flag_mask("saturate"), points={point})
    await read_status(env)
    check_against_model(env, "baseband")
    env.results.finish()
    env.stop()


async def drive_upstream(env, cycle, word):
    """Drive one period of upstream beats so that the first is sampled in cycle."""
    dut = env.dut
    if cycle - 1 > cycle_now():
        await ClockCycles(env.clock, cycle - 1 - cycle_now())
    for beat, data in enumerate(word.beats()):
        dut.cascade_in_valid.value = 1
        dut.cascade_in_data.value = data
        dut.cascade_in_tag.value = word.tag
        dut.cascade_in_first.value = int(word.first)
        dut.cascade_in_mark.value = int(word.mark)
        await RisingEdge(env.clock)
    dut.cascade_in_valid.value = 0
    dut.cascade_in_first.value = 0


async def upstream_line(env, samples, holdoff, line_id, sums, lead):
    """Run a line's periods and feed one upstream word per output period."""
    base = len(env.enable_cycles)
    runner = cocotb.start_soon(env.run_periods(samples, triggers={0: 0}))
    fed = 0
    while not runner.done():
        await RisingEdge(env.clock)
        while base + holdoff + fed < len(env.enable_cycles) and fed < DEPTH:
            enable = env.enable_cycles[base + holdoff + fed]
            word = CascadeWord(holdoff + fed, line_id, fed == 0, False, list(sums))
            env.model_port.upstream[enable] = word
            cocotb.start_soon(drive_upstream(env, enable + lead, word))
            fed += 1
    await runner
    return fed


@cocotb.test()
async def saturate_cascade(dut):
    """A terminal slice at position 1 adds large upstream sums and narrows A and B."""
    env = await make_env(dut, k=8, name="saturate_cascade", position=1, terminal=True)
    rng = np.random.default_rng(env.seed + 61)
    beams = env.beams
    holdoff = 256
    periods = DEPTH + holdoff + TAIL
    args = dict(geom="linear", steer_deg=(0.0,) * beams, holdoff=holdoff, decim=4,
                elements=2 * env.channels, gain_shift=15)

    # Find the cycle of the own beats with the upstream silent
    await push_line(env, depth=DEPTH, line_id=70, dax=None, **args)
    await env.run_periods(random_samples(rng, periods, env.channels), triggers={0: 0})
    await env.drain()
    await flags_and_clear(env, "silent upstream", flag_mask("cascade"))
    first = [beat for beat in env.cascade_monitor.beats if beat[3]]
    lead = None
    if first:
        lead = first[0][0] - env.enable_cycles[holdoff] - HOP_CYCLES
        env.log.info("own beats %d cycles after the enable, upstream beats %d", lead + HOP_CYCLES,
                     lead)
    env.results.check(lead is not None and lead >= HOP_CYCLES, f"upstream lead found ({lead})")
    if lead is None or lead < HOP_CYCLES:
        env.results.finish()
        return

    # Main sums 16 below the top of 32 bits: the cascade add saturates
    words = 3 * env.beams_built()
    big_main = [((1 << 31) - 16) if index % 3 == 0 else 0 for index in range(words)]
    await push_line(env, depth=DEPTH, line_id=71, dax=None, **args)
    fed = await upstream_line(env, random_samples(rng, periods, env.channels), holdoff, 71,
                              big_main, lead)
    await env.drain()
    await flags_and_clear(env, f"cascade add ({fed} upstream periods)", flag_mask("saturate"),
                          points={"cascade"})

    # A and B sums of 2^24 in magnitude: the narrowing before coherence saturates
    big_ab = [(0, 1 << 24, -(1 << 24))[index % 3] for index in range(words)]
    await push_line(env, depth=DEPTH, line_id=72, dax=(8, 0.0), **args)
    fed = await upstream_line(env, random_samples(rng, periods, env.channels), holdoff, 72,
                              big_ab, lead)
    await env.drain()
    await flags_and_clear(env, f"coherence narrowing ({fed} upstream periods)",
                          flag_mask("saturate"), points={"coherence"})
    await read_status(env)
    check_against_model(env, "cascade")
    env.results.finish()
    env.stop()
