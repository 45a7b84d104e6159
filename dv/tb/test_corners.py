"""Corner cases of the requirements, bit-exact against the model."""

import cocotb
import numpy as np

import kdb_scatter
from kdb_env import check_against_model, make_env, push_line, random_samples, read_status

TAIL = 120


async def scatter_line(env, label, depth, seed, **line_args):
    """One line of scatterer echoes with its hold-off from the geometry."""
    setup = await push_line(env, depth=depth, **line_args)
    holdoff = setup.holdoff or 512
    _index, positions, _normals, _present = setup.probe.slice_elements(0, env.channels)
    periods = depth + holdoff + TAIL
    echo = kdb_scatter.cached_echoes(positions, periods, 400.0 / env.k, seed=seed)
    env.log.info("%s: hold-off %d, %d periods", label, holdoff, periods)
    await env.run_periods(echo, triggers={0: 0})
    await env.drain()
    await read_status(env)
    check_against_model(env, label)


@cocotb.test()
async def steer_45_near_field(dut):
    """Beams at -45 and +45 degrees read taps before the trigger as zero."""
    env = await make_env(dut, k=8, name="steer_45_near_field")
    steer = (-45.0, 45.0, -44.0, 44.0)[:env.beams]
    await scatter_line(env, "45 degrees", 512, 11, geom="phased", steer_deg=steer, dax=None,
                       decim=4, holdoff="auto")
    env.results.finish()
    env.stop()


@cocotb.test()
async def single_element_shallow(dut):
    """A fixed aperture narrower than the pitch leaves one element on the beam origin."""
    env = await make_env(dut, k=10, name="single_element_shallow")
    pitch = 0.3
    element = 10
    beam_x = (element - (env.channels - 1) / 2.0) * pitch
    await scatter_line(env, "single element", 256, 12, geom="linear", pitch_mm=pitch,
                       steer_deg=(0.0,), beam_x_mm=[beam_x], aperture_mm=0.5 * pitch, dax=None,
                       decim=16, window="rect")
    env.results.finish()
    env.stop()


@cocotb.test()
async def convex_facing_away(dut):
    """A tight convex array steered hard, so edge elements face away from the focus."""
    env = await make_env(dut, k=10, name="convex_facing_away")
    steer = (-35.0, 35.0, -20.0, 20.0)[:env.beams]
    await scatter_line(env, "convex", 512, 13, geom="convex", radius_mm=10.0, pitch_mm=0.3,
                       steer_deg=steer, beam_x_mm=[0.0] * env.beams, dax=None, decim=8,
                       holdoff="auto")
    env.results.finish()
    env.stop()


@cocotb.test()
async def k_change_between_lines(dut):
    """Back-to-back lines at k = 10 and then k = 8."""
    env = await make_env(dut, k=10, name="k_change_between_lines")
    rng = np.random.default_rng(env.seed + 14)
    depth = 256
    args = dict(geom="phased", steer_deg=(0.0, 10.0, -10.0, 20.0)[:env.beams], dax=None, decim=2)
    await push_line(env, depth=depth, k=10, line_id=1, **args)
    await push_line(env, depth=depth, k=8, line_id=2, **args)
    await env.run_periods(random_samples(rng, depth, env.channels), triggers={0: 0}, k=10)
    await env.run_periods(random_samples(rng, depth + 512 + TAIL, env.channels), triggers={0: 0},
                          k=8)
    await env.drain()
    await read_status(env)
    check_against_model(env, "k change")
    env.results.finish()
    env.stop()


@cocotb.test()
async def coherence_window_at_line_start(dut):
    """Coherence windows of 32 straddle the start and end of back-to-back lines."""
    env = await make_env(dut, k=9, name="coherence_window_at_line_start")
    rng = np.random.default_rng(env.seed + 15)
    depth = 256
    args = dict(geom="phased", steer_deg=(-5.0, 0.0, 5.0, 10.0)[:env.beams], dax=(4, 0.2),
                coh_window=32, decim=4)
    await push_line(env, depth=depth, line_id=3, **args)
    await push_line(env, depth=depth, line_id=4, **dict(args, dax=(1, 0.0), coh_window=4))
    await env.run_periods(random_samples(rng, depth, env.channels, amplitude=8000),
                          triggers={0: 0})
    await env.run_periods(random_samples(rng, depth + 512 + TAIL, env.channels, amplitude=8000),
                          triggers={0: 0})
    await env.drain()
    await read_status(env)
    check_against_model(env, "coherence at line start")
    env.results.finish()
    env.stop()
