"""Velocity sign and scale, and the latency from the last input beat to the first output beat."""

from math import ceil, pi

import cocotb
import numpy as np

import kdb_cf_arith as ka
import kdb_cf_flowsim as fs
from kdb_cf_cases import restart, run_ensembles
from kdb_cf_env import CfEnv, out_count

PHASES = (0.01, 0.3, 1.0, 2.0, 3.1)
VELOCITY_BOUND = 16
FIXED_DEPTH = 52


@cocotb.test(timeout_time=60, timeout_unit="sec")
async def velocity_sign_and_scale(dut):
    """A slow-time phase advance of phi per round reads phi/pi x 32768, both signs."""
    env = CfEnv(dut, "velocity_sign_and_scale")
    await env.start()
    n, gates = 8, 16
    options = dict(n=n, m=n, beams=2, lines=1, gates=gates, window=3, filter=("fir", [1.0]))
    phases = [sign * phi for phi in PHASES for sign in (1, -1)]
    arrays = []
    for phi in phases:
        rounds = np.arange(n)[:, None, None, None]
        amplitude = np.array([3000.0, 1000.0])[None, None, :, None]
        x = amplitude * np.exp(1j * (phi * rounds + 0.7)) * np.ones((1, 1, 2, gates))
        arrays.append(fs.quantize(x))
    start = len(env.outs)
    worst = 0
    for number in range(0, len(arrays), 2):
        await run_ensembles(env, options, count=2, arrays=arrays[number:number + 2])
    model = env.check()
    per = model.ensembles[0].settings.slots * gates
    for index, phi in enumerate(phases):
        expected = phi / pi * 32768
        beats = env.outs[start + index * per:start + (index + 1) * per]
        errors = [abs(((ka.unpack_out(beat.data)["velocity"] - expected) + 32768) % 65536 - 32768)
                  for beat in beats]
        worst = max(worst, max(errors))
        dut._log.info("cf: phase %+.2f rad per round reads %d, expected %.1f, worst error %.1f LSB",
                      phi, ka.unpack_out(beats[0].data)["velocity"], expected, max(errors))
        assert max(errors) <= VELOCITY_BOUND, f"phase {phi}: velocity error {max(errors):.1f} LSB"
    dut._log.info("cf: worst velocity error %.1f LSB, bound %d (2^-12 of full scale)", worst,
                  VELOCITY_BOUND)


LATENCY_CASES = [
    dict(n=2, m=2, beams=1, lines=1, gates=8, window=1, filter=("fir", [1.0])),
    dict(n=16, m=14, beams=4, lines=1, gates=256, window=5, filter=("regression", 2)),
    dict(n=8, m=3, beams=2, lines=2, gates=64, window=8, filter=("regression", 4)),
    dict(n=5, m=5, beams=1, lines=3, gates=20, window=2, filter=("fir", [1.0])),
    dict(n=2, m=2, beams=4, lines=8, gates=32, window=8, filter=("fir", [1.0])),
]


@cocotb.test(timeout_time=60, timeout_unit="sec")
async def latency(dut):
    """Last input beat to first output beat with the reader idle, against the stated formula."""
    env = CfEnv(dut, "latency")
    await env.start()
    results = []
    for options in LATENCY_CASES:
        for repeat in range(2):
            base_in, base_out = len(env.ins), len(env.outs)
            await run_ensembles(env, options, count=1)
            last_in = env.ins[-1].cycle
            first_out = env.outs[base_out].offer
            measured = first_out - last_in
            n, m, w = options["n"], options["m"], options["window"]
            stated = n * (1 + ceil((w - 1) / 2)) + m + FIXED_DEPTH
            results.append((options, measured, stated))
            dut._log.info("cf: latency N %d M %d W %d L %d B %d D %d: %d cycles, stated %d",
                          n, m, w, options["lines"], options["beams"], options["gates"],
                          measured, stated)
    env.check()
    wrong = [item for item in results if item[1] != item[2]]
    assert not wrong, (f"{len(wrong)} latencies differ from N(1 + ceil((W-1)/2)) + M + {FIXED_DEPTH}, first "
                       f"{wrong[0][1]} against {wrong[0][2]}")
