"""Longest line of full-scale DC through the baseband, against the bit-exact model."""

import cocotb
import numpy as np

from kdb_env import check_against_model, make_env, push_line, read_status

DEPTH = 16384
HOLDOFF = 512
TAIL = 200
FULL_SCALE = (1 << 13) - 1


@cocotb.test()
async def full_scale_dc_longest_line(dut):
    """k = 20 at 20 MHz demodulation holds the NCO still, so the CIC integrates a constant."""
    env = await make_env(dut, k=20, name="full_scale_dc_longest_line", watchdog_cycles=900000)

    # Stage one unsteered beam with every read position on an integer sample
    await push_line(env, depth=DEPTH, k=20, geom="phased", pitch_mm=0.0, steer_deg=(0.0,),
                    window="rect", dax=None, fir="pass", decim=16, f_demod_mhz=20.0,
                    nco_phase=0, holdoff=HOLDOFF)

    # Drive full-scale DC on every channel for the whole line
    periods = DEPTH + HOLDOFF + TAIL
    samples = np.full((periods, env.channels), FULL_SCALE, dtype=np.int64)
    env.log.info("running %d periods of full-scale DC", periods)
    await env.run_periods(samples, triggers={0: 0}, k=20)
    await env.drain()
    await read_status(env)

    # Compare every beat, the cascade and the status with the model
    expected, seen = check_against_model(env, "full-scale DC")
    env.results.check(len(seen) == DEPTH // 16, f"{len(seen)} beats for {DEPTH // 16} outputs")
    env.results.finish()
    env.stop()
