"""Four back-to-back ensembles at the throughput settings."""

from math import ceil

import cocotb

from kdb_cf_cases import restart
from kdb_cf_env import CfEnv, ensemble_beats, out_count

SETTINGS = dict(n=16, m=14, beams=4, lines=1, gates=256, window=5, filter=("regression", 2),
                power_db=30)


async def four_ensembles(env, gaps, hold=None, count=4):
    await restart(env)
    base = len(env.outs)
    first_in = len(env.ins)
    setup = await env.setup(hold=hold, **SETTINGS)
    env.set_gaps(gaps)
    for _ in range(count):
        beats, _, _ = ensemble_beats(env.rng, setup, amplitude=20000)
        env.send(beats)
    await env.input_done()
    await env.outputs(base + count * out_count(setup))
    return setup, first_in


@cocotb.test(timeout_time=300, timeout_unit="sec")
async def half_rate_with_backpressure(dut):
    """One beat every two cycles, m_axis_tready low 30% of cycles: s_axis_tready never low."""
    env = CfEnv(dut, "half_rate_with_backpressure")
    await env.start()
    env.set_ready("random", 0.7)
    env.watch_tready = True
    low_before = env.tready_low_with_valid
    await four_ensembles(env, "half")
    low = env.tready_low_with_valid - low_before
    env.watch_tready = False
    model = env.check()
    delivered = model.regs["ENS_DELIVERED"]
    dut._log.info("cf: %d input beats at one every two cycles, %d output beats, s_axis_tready "
                  "low with a beat waiting in %d cycles, %d ensembles delivered", len(env.ins),
                  len(env.outs), low, delivered)
    assert delivered == 4
    assert low == 0, f"s_axis_tready low in {low} cycles with a beat waiting"


@cocotb.test(timeout_time=300, timeout_unit="sec")
async def full_rate_hold_off(dut):
    """One beat a cycle: no hold-off for ensembles 0 and 1, N(S - 1)ceil((W - 1)/2) + 2 cycles
    for ensemble 2 and the steady H = N(S - 1)ceil((W - 1)/2) + max(N ceil((W - 1)/2), M) + 2
    for ensembles 3 and 4, so that a growth after the fourth shows."""
    env = CfEnv(dut, "full_rate_hold_off")
    await env.start()
    env.set_ready("high")
    env.watch_tready = True
    setup, first_in = await four_ensembles(env, "full", hold=1024, count=5)
    env.watch_tready = False
    model = env.check()
    stalls = [(event.cycle, event.stall) for event in env.ins[first_in:] if event.stall]
    dut._log.info("cf: s_axis_tready low with a beat waiting in %d cycles, stalls (cycle, "
                  "length) %s, ensemble starts %s", env.tready_low_with_valid, stalls[:8],
                  [(item["cycle"], item["busy"]) for item in model.holds[-4:]])
    s = setup.settings
    tail = ceil((s.window - 1) / 2)
    first = s.rounds * (s.slots - 1) * tail + 2
    steady = s.rounds * (s.slots - 1) * tail + max(s.rounds * tail, s.rows) + 2
    stated = [0, 0, first, steady, steady]
    holds = [item["waited"] for item in model.holds[-5:]]
    later = [item["stalls"][:3] for item in model.holds[-5:]]
    dut._log.info("cf: s_axis_tready low after the first two beats of ensembles 0 to 4: %s cycles, "
                  "stated %s; stalls of the second to fourth beats %s", holds, stated, later)
    assert [item["kept"] for item in model.holds[-5:]] == [True] * 5
    assert holds == stated, f"hold-offs {holds}, stated {stated}"
