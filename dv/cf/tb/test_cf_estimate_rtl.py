"""Estimates of simulated flow through the design against the float64 chain."""

import cocotb
import numpy as np

import kdb_cf_arith as ka
import kdb_cf_flowsim as fs
from kdb_cf_cases import run_ensembles
from kdb_cf_env import CfEnv

CASES = [
    ("M = 2, W = 1 at the power floor", dict(n=3, m=2, beams=2, lines=1, gates=64, window=1,
                                            filter=("regression", 0)),
     fs.Scene(clutter_db=58, flow_rms=40, flow_phase=2.5, vessel_gates=40, noise_rms=1.0,
              clutter_phase=0.0)),
    ("throughput settings", dict(n=16, m=14, beams=4, lines=1, gates=128, window=5,
                                 filter=("regression", 2)),
     fs.Scene(clutter_db=50, flow_rms=60, flow_phase=-2.0, vessel_gates=40, noise_rms=2.0)),
    ("N = 2", dict(n=2, m=2, beams=1, lines=2, gates=64, window=3, filter=("fir", [1.0])),
     fs.Scene(clutter_db=0, flow_rms=200, flow_phase=0.8, vessel_gates=50, noise_rms=4.0)),
]


@cocotb.test(timeout_time=120, timeout_unit="sec")
async def estimates_against_float_chain(dut):
    """Bit-exact output, and the estimates within the targets for gates at or above 2^10 LSB^2."""
    env = CfEnv(dut, "estimates_against_float_chain")
    await env.start()
    generator = np.random.default_rng(env.rng.randrange(1 << 30))
    runs = []
    for name, options, scene in CASES:
        arrays = []
        for _ in range(2):
            x, _ = fs.simulate(generator, options["n"], options["lines"], options["beams"],
                               options["gates"], scene)
            arrays.append(fs.quantize(x))
        setups, sent = await run_ensembles(env, options, count=2, arrays=arrays)
        runs.append((name, setups, sent))
    model = env.check()
    misses, compared = [], 0
    start = 0
    for name, setups, sent in runs:
        for setup, (x_i, x_q) in zip(setups, sent):
            s = setup.settings
            count = s.slots * s.gates
            beats = env.outs[start:start + count]
            start += count
            fields = {key: np.array([ka.unpack_out(beat.data)[key] for beat in beats]).reshape(
                s.slots, s.gates) for key in ("velocity", "power", "variance")}
            s_i, s_q = fs.stored(x_i, x_q)
            reference = fs.float_chain(s_i, s_q, setup.float_matrix[:s.rows, :s.rounds], s.window)
            errors = fs.compare(fields, reference)
            mask = errors["mask"]
            compared += int(mask.sum())
            for key, bound in (("velocity", fs.VELOCITY_BOUND), ("power", fs.POWER_BOUND),
                               ("variance", fs.VARIANCE_BOUND)):
                worst = float(errors[key][mask].max()) if mask.any() else 0.0
                for slot, gate in np.argwhere(mask & (errors[key] > bound)):
                    misses.append(f"{name}: slot {slot} gate {gate} {key} error "
                                  f"{errors[key][slot, gate]:.3g}")
                dut._log.info("cf: %s: %d gates compared, worst %s error %.3f of the bound",
                              name, int(mask.sum()), key, worst / bound)
    for line in misses[:20]:
        dut._log.info("cf: miss %s", line)
    dut._log.info("cf: %d gates compared, %d misses", compared, len(misses))
    assert compared > 0
    assert not misses, f"{len(misses)} misses, first {misses[0]}"
