"""Short back-to-back run at the fastest sample rate."""

import cocotb
import numpy as np

from kdb_env import (check_against_model, flag_names, make_env, push_line,
                     random_samples, read_status)

K = 8
DEPTH = 256
LINES = 3
DECIM = 2
HOLDOFF = 256
TREADY_LOW = 0.3
TAIL = 120


@cocotb.test()
async def back_to_back_k8(dut):
    """Lines at k = 8 and R = 2 on every beam, cascade periods every k cycles."""
    env = await make_env(dut, k=K, name="back_to_back_k8", tready_low=TREADY_LOW)
    rng = np.random.default_rng(env.seed + 30)
    beams = env.beams
    args = dict(geom="phased", steer_deg=tuple(np.linspace(-20, 20, beams)), dax=None,
                decim=DECIM, holdoff=HOLDOFF)

    # Queue two lines, stream the first and push the rest while it runs
    await push_line(env, depth=DEPTH, line_id=50, **args)
    await push_line(env, depth=DEPTH, line_id=51, **args)
    for line in range(LINES):
        await env.run_periods(random_samples(rng, DEPTH, env.channels), triggers={0: 0})
        if line + 2 < LINES:
            await push_line(env, depth=DEPTH, line_id=52 + line, **args)
    await env.run_periods(random_samples(rng, HOLDOFF + TAIL, env.channels))
    env.set_backpressure(0.0)
    await env.drain()
    status = await read_status(env)

    # No beat lost and no error
    env.results.check(status["FLAGS"] == 0, f"no flag ({flag_names(status['FLAGS'])})")
    env.results.check(status["LINES_OUT"] == LINES and status["LINES_MARKED"] == 0,
                      f"{LINES} lines delivered unmarked")
    _expected, seen = check_against_model(env, "back to back k = 8")
    wanted = LINES * beams * (DEPTH // DECIM)
    env.results.check(len(seen) == wanted, f"{len(seen)} beats of {wanted}")

    # One cascade period per enable from the first output to the last
    cascade = env.cascade_monitor.periods(3 * env.beams_built() // 2)
    firsts = [index for index, period in enumerate(cascade) if period[1]]
    run = cascade[firsts[0]:firsts[0] + LINES * DEPTH] if firsts else []
    steps = sorted(set(int(s) for s in np.diff([p[4] for p in run])))
    boundaries = [int(cascade[i][4] - cascade[i - 1][4]) for i in firsts[1:]]
    env.log.info("cascade: %d periods from the first output, cycle steps %s, across the line "
                 "boundaries %s", len(run), steps, boundaries)
    env.results.check(len(run) == LINES * DEPTH and steps == [K],
                      f"cascade words every {K} cycles for {LINES * DEPTH} periods")
    env.results.check(len(firsts) == LINES and boundaries == [K] * (LINES - 1),
                      f"first outputs of {LINES} lines, {K} cycles after the previous period")
    env.log.info("stream: %d beats, %d stall cycles", len(seen), env.beat_monitor.stall_cycles)
    env.results.finish()
    env.stop()
