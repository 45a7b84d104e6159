"""Smoke tests of the slice against the bit-exact model."""

import cocotb
import numpy as np

from kdb_env import check_against_model, make_env, push_line, random_samples, read_status

HOLDOFF = 512
TAIL = 120


async def one_line(env, label, depth, samples=None, **line_args):
    """Push one line, trigger it at period 0 and run it to the end."""
    rng = np.random.default_rng(env.seed)
    await push_line(env, depth=depth, **line_args)
    periods = depth + HOLDOFF + TAIL
    if samples is None:
        samples = random_samples(rng, periods, env.channels)
    env.log.info("%s: running %d periods", label, periods)
    await env.run_periods(samples, triggers={0: 0})
    await env.drain()
    await read_status(env)
    check_against_model(env, label)


@cocotb.test()
async def integer_delay_one_beam(dut):
    """One beam, all elements at the origin, so every read position is an integer."""
    env = await make_env(dut, k=10, name="integer_delay_one_beam")
    await one_line(env, "integer delay", 256, geom="phased", pitch_mm=0.0, steer_deg=(0.0,),
                   window="rect", dax=None, fir="pass", decim=2, f_demod_mhz=0.0)
    env.results.finish()
    env.stop()


@cocotb.test()
async def fractional_delay_one_beam(dut):
    """One steered beam of a phased array, with a half-sample start offset."""
    env = await make_env(dut, k=10, name="fractional_delay_one_beam")
    await one_line(env, "fractional delay", 512, geom="phased", steer_deg=(12.0,), t_start=0.5,
                   window="hann", dax=None, decim=4)
    env.results.finish()
    env.stop()


@cocotb.test()
async def four_beams_coherence(dut):
    """Four beams with dual apodization and coherence weighting on."""
    env = await make_env(dut, k=10, name="four_beams_coherence")
    beams = env.beams
    steer = (-1.5, -0.5, 0.5, 1.5)[:beams]
    await one_line(env, "four beams", 512, geom="phased", steer_deg=steer, dax=(16, 0.05),
                   decim=4, nco_phase=[0x12345678 * (b + 1) for b in range(beams)])
    env.results.finish()
    env.stop()


@cocotb.test()
async def back_to_back_lines(dut):
    """Three back-to-back lines of one beam count with random backpressure."""
    env = await make_env(dut, k=9, name="back_to_back_lines", tready_low=0.3)
    rng = np.random.default_rng(env.seed + 5)
    depth = 256
    for line in range(3):
        await push_line(env, depth=depth, geom="linear", steer_deg=(0.0,) * env.beams, dax=None,
                        decim=2, line_id=10 + line)
        if line == 1:
            # Run the first line while the rest are staged
            await env.run_periods(random_samples(rng, depth, env.channels), triggers={0: -3})
    await env.run_periods(random_samples(rng, depth, env.channels), triggers={0: 0})
    await env.run_periods(random_samples(rng, depth + HOLDOFF + TAIL, env.channels),
                          triggers={0: -1})
    await env.drain()
    await read_status(env)
    check_against_model(env, "back to back")
    env.results.finish()
    env.stop()
