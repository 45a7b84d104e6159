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


SHORT_CASES = ((8, 11), (8, 2), (10, 4), (14, 16))
TURN_AFTER = 100


def beam0_latencies(env, start_beat, base, depth, decim):
    """Latencies of beam 0's beats of a line: (regular instants, last instant)."""
    beam0 = [beat for beat in env.beat_monitor.beats[start_beat:] if beat[1] == 0]
    regular = []
    last = None
    for j, beat in enumerate(beam0):
        n = min(j * decim + decim - 1, depth - 1)
        latency = beat[4] - env.enable_cycles[base + n + HOLDOFF]
        if beat[3]:
            last = latency
            break
        regular.append(latency)
    return regular, last


@cocotb.test()
async def latency_short_group_and_turn(dut):
    """Latency of a last group shorter than R and of a dropped line's termination beats."""
    env = await make_env(dut, k=8, name="latency_short_group_and_turn", watchdog_cycles=2500000)
    rng = np.random.default_rng(env.seed + 31)
    table = []
    line_id = 60
    for k, decim in SHORT_CASES:
        found = {"regular": set(), "turn": set()}
        last_by_group = {}
        variants = [("phased", (12.0,), 1, DEPTH + 1), ("linear", (0.0,) * env.beams, env.beams,
                                                        DEPTH + 1)]
        if decim > 2:
            variants.append(("linear", (0.0,) * env.beams, env.beams, DEPTH + decim - 1))
        for geom, steer, beams, depth in variants:
            args = dict(k=k, geom=geom, steer_deg=steer, dax=None, decim=decim, holdoff=HOLDOFF)

            # Line of a depth that is not a multiple of R, closed by a trigger with an empty queue
            await push_line(env, depth=depth, line_id=line_id, **args)
            start_beat = len(env.beat_monitor.beats)
            base = len(env.enable_cycles)
            await env.run_periods(random_samples(rng, depth, env.channels), triggers={0: 0}, k=k)
            await env.run_periods(random_samples(rng, 50, env.channels), triggers={0: 0}, k=k)

            # Line dropped after TURN_AFTER samples, its turn 50 periods after the first's end
            await push_line(env, depth=DEPTH, line_id=line_id + 1, **args)
            turn_base = len(env.enable_cycles)
            await env.run_periods(random_samples(rng, TURN_AFTER, env.channels), triggers={0: 0},
                                  k=k)
            await env.run_periods(random_samples(rng, HOLDOFF + TAIL, env.channels),
                                  triggers={0: 0}, k=k)
            await env.drain(quiet_cycles=200)
            regular, last = beam0_latencies(env, start_beat, base, depth, decim)
            beats = env.beat_monitor.beats[start_beat:]
            ends = [index for index, beat in enumerate(beats) if beat[3]]
            turn = beats[ends[beams - 1] + 1:] if len(ends) >= beams else []
            turn_latency = turn[0][4] - env.enable_cycles[turn_base + HOLDOFF] if turn else None
            env.results.check(turn and tuple(turn[0][:4]) == (0, 0, 3, 1) and last is not None,
                              f"k {k} R {decim} {geom} depth {depth}: last instant and "
                              f"termination beat seen", [f"first beat after the line {turn[:1]}"])
            group = depth % decim
            found["regular"].update(regular)
            found["turn"].add(turn_latency)
            last_by_group.setdefault(group, set()).add(last)
            env.log.info("k %d R %d %s %d beams depth %d (last group %d): instants %s, last instant "
                         "%s, termination %s cycles", k, decim, geom, beams, depth, group,
                         sorted(set(regular)), last, turn_latency)
            line_id += 2
        table.append((k, decim, found, last_by_group))
        for kind, values in found.items():
            env.results.check(len(values) == 1, f"k = {k}, R = {decim}: {kind} latency fixed at "
                              f"{sorted(values, key=str)} cycles")
        for group, values in last_by_group.items():
            env.results.check(len(values) == 1, f"k = {k}, R = {decim}, last group of {group}: "
                              f"latency fixed at {sorted(values, key=str)} cycles")

    # Print the table: k, R, full groups, last group by its length, termination beats
    for k, decim, found, last_by_group in table:
        groups = ", ".join(f"{group}: {sorted(values, key=str)}"
                           for group, values in sorted(last_by_group.items()))
        env.log.info("| %2d | %2d | %s | %s | %s |", k, decim, sorted(found["regular"]), groups,
                     sorted(found["turn"], key=str))
    await read_status(env)
    env.results.finish()
    env.stop()
