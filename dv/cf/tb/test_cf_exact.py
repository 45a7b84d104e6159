"""Bit-exact output over directed and random settings, with gaps and backpressure."""

import cocotb
import numpy as np

from kdb_cf_cases import random_filter, random_options, run_ensembles
from kdb_cf_env import CfEnv

DIRECTED = [
    ("smallest", dict(n=2, m=2, beams=1, lines=1, gates=8, window=1, filter=("fir", [1.0])),
     "full", "high", True),
    ("capacity, one long line", dict(n=16, m=16, beams=1, lines=1, gates=1024, window=8,
                                     filter=("fir", [1.0])), "random", "random", True),
    ("throughput settings", dict(n=16, m=14, beams=4, lines=1, gates=256, window=5,
                                 filter=("regression", 2), power_db=40), "half", "random", True),
    ("32 slots", dict(n=4, m=3, beams=4, lines=8, gates=16, window=6, filter=("regression", 0)),
     "random", "random", False),
    ("odd sizes", dict(n=3, m=2, beams=2, lines=3, gates=9, window=7,
                       filter=("fir", [0.5, -0.5])), "full", "random", True),
    ("window past the line", dict(n=8, m=5, beams=3, lines=2, gates=8, window=8,
                                  filter=("regression", 2)), "random", "high", False),
]


@cocotb.test(timeout_time=60, timeout_unit="sec")
async def directed_settings(dut):
    """Corners of N, M, L, B, D and W, two ensembles each with a filter change."""
    env = CfEnv(dut, "directed_settings")
    await env.start()
    for name, options, gaps, ready, interleave in DIRECTED:
        env.set_gaps(gaps, 0.7)
        env.set_ready(ready, 0.6)
        count = 1 if options["n"] * options["lines"] * options["beams"] * options["gates"] > 8192 \
            else 2
        second = random_filter(env.rng, options["n"], options["m"]) if count > 1 else None
        await run_ensembles(env, options, count=count, interleave=interleave, second=second)
        dut._log.info("cf: %s: N %d M %d L %d B %d D %d W %d, %d ensembles sent", name,
                      options["n"], options["m"], options["lines"], options["beams"],
                      options["gates"], options["window"], count)
    env.check()


@cocotb.test(timeout_time=60, timeout_unit="sec")
async def wide_sums(dut):
    """Full-scale input and coefficients of magnitude 2, so that y, R0 and R1 reach their widths."""
    env = CfEnv(dut, "wide_sums")
    await env.start()
    n, m, gates = 16, 16, 32
    shape = (n, 1, 2, gates)
    rounds = np.arange(n)[:, None, None, None]
    sign = np.where(rounds % 2 == 0, 1, -1) * np.ones(shape, dtype=np.int64)
    arrays = [(np.where(sign > 0, 32767, -32768), np.where(sign > 0, -32768, 32767)),
              (np.full(shape, -32768), np.full(shape, -32768))]
    coef = np.where((np.arange(m)[:, None] + np.arange(n)[None, :]) % 2 == 0, -32768, 32767)
    options = dict(n=n, m=m, beams=2, lines=1, gates=gates, window=8, filter=("matrix", coef))
    env.set_ready("random", 0.5)
    await run_ensembles(env, options, count=2, arrays=arrays)
    model = env.check()
    peak = max(int(ens.detail["r0"].max()) for ens in model.ensembles)
    dut._log.info("cf: largest R0 sum 2^%.2f", np.log2(peak))


@cocotb.test(timeout_time=120, timeout_unit="sec")
async def random_settings(dut):
    """Random settings over the whole range on a fixed seed."""
    env = CfEnv(dut, "random_settings")
    await env.start()
    for number in range(int(__import__("os").environ.get("CF_RANDOM_CASES", "8"))):
        options = random_options(env.rng)
        mode = env.rng.choice(["full", "half", "random"])
        env.set_gaps(mode, env.rng.uniform(0.4, 1.0))
        env.set_ready(env.rng.choice(["high", "random"]), env.rng.uniform(0.4, 1.0))
        amplitude = env.rng.choice([1, 300, 4000, 32767])
        await run_ensembles(env, options, count=2, interleave=env.rng.random() < 0.7,
                            amplitude=amplitude,
                            second=random_filter(env.rng, options["n"], options["m"]))
        dut._log.info("cf: case %d: N %d M %d L %d B %d D %d W %d, amplitude %d, %s gaps",
                      number, options["n"], options["m"], options["lines"], options["beams"],
                      options["gates"], options["window"], amplitude, mode)
    env.check()
