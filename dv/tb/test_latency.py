"""Sample-to-I/Q latency for several k and R."""

import cocotb
import numpy as np

from kdb_env import make_env, push_line, random_samples, read_status

HOLDOFF = 512
DEPTH = 256
TAIL = 120
CASES = ((8, 2), (8, 16), (10, 4), (14, 8), (20, 2))


def latencies(env, start_beat, trigger_period, decim, beams):
    """Cycles from the enable computing output jR + R - 1 to beam 0's beat j."""
    values = []
    beats = env.beat_monitor.beats[start_beat:]
    beam0 = [beat for beat in beats if beat[1] == 0]
    for j, beat in enumerate(beam0):
        n = min(j * decim + decim - 1, DEPTH - 1)
        period = trigger_period + n + HOLDOFF
        values.append(beat[4] - env.enable_cycles[period])
        if beat[3]:
            break
    return values


@cocotb.test()
async def latency(dut):
    env = await make_env(dut, k=8, name="latency", watchdog_cycles=1200000)
    rng = np.random.default_rng(env.seed + 30)
    table = []
    for k, decim in CASES:
        measured = set()
        for variant, (geom, steer, beams) in enumerate((("phased", (12.0,), 1),
                                                         ("linear", (0.0,) * env.beams, env.beams))):
            await push_line(env, depth=DEPTH, k=k, geom=geom, steer_deg=steer, dax=None,
                            decim=decim, holdoff=HOLDOFF, line_id=len(table) * 2 + variant)
            start_beat = len(env.beat_monitor.beats)
            trigger_period = len(env.enable_cycles)
            await env.run_periods(random_samples(rng, DEPTH + HOLDOFF + TAIL, env.channels),
                                  triggers={0: 0}, k=k)
            await env.drain(quiet_cycles=200)
            values = latencies(env, start_beat, trigger_period, decim, beams)
            measured.update(values)
            env.log.info("k %d R %d %s %d beams: %d beats of beam 0, latency %s cycles", k, decim,
                         geom, beams, len(values), sorted(set(values)))
        table.append((k, decim, sorted(measured)))
        env.results.check(len(measured) == 1, f"k = {k}, R = {decim}: latency fixed at "
                          f"{sorted(measured)} cycles")
    env.log.info("latency table (k, R, cycles): %s", table)
    for k, decim, values in table:
        env.log.info("| %2d | %2d | %s |", k, decim, values[0] if len(values) == 1 else values)
    await read_status(env)
    env.results.finish()
    env.stop()
