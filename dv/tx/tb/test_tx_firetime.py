"""Fire time of every active element against the float64 geometry."""

import os
import random

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge, Timer

import kdb_tx_geom as kg
import kdb_tx_regmap as rm
from kdb_tx_env import TxEnv, cover_check, model_check, report, start_cycles
from kdb_tx_host import TxHost

EVENT_COUNT = int(os.environ.get("TX_FIRETIME_EVENTS", "100"))
EVENTS_PER_PROBE = 10
DELAY_LIMIT = 65000
MISS_LIMIT = 20


def random_probe(generator):
    geom = generator.choice(["phased", "linear", "convex"])
    elements = generator.choice([64, 128, 256])
    radius = generator.uniform(10.0, 80.0) if geom == "convex" else None
    pitch = {"phased": generator.uniform(0.1, 0.3), "linear": generator.uniform(0.2, 0.5),
             "convex": generator.uniform(0.2, 0.6)}[geom]
    if geom == "convex":
        pitch = min(pitch, 2.4 * radius / elements)
    position = generator.randrange(elements // 64)
    dead = tuple(sorted(generator.sample(range(elements), generator.choice([0, 0, 1, 3]))))
    return dict(geom=geom, pitch_mm=pitch, elements=elements, radius_mm=radius), position, dead


def random_event(generator, probe):
    options = dict(probe, c_mps=generator.uniform(1400.0, 1650.0))
    if generator.random() < 0.5:
        options.update(mode="focused", focus_mm=(generator.uniform(5.0, 200.0),
                                                 generator.uniform(-45.0, 45.0)))
        if generator.random() < 0.4:
            options["fnum"] = generator.uniform(0.5, 4.0)
    else:
        options.update(mode="plane", steer_deg=generator.uniform(-45.0, 45.0))
    if "fnum" not in options and generator.random() < 0.3:
        first = generator.randrange(probe["elements"])
        options["aperture"] = (first, generator.randrange(first, probe["elements"]))
    if generator.random() < 0.5:
        options["trigger_us"] = generator.uniform(0.0, 1.2)
    return options


@cocotb.test(timeout_time=200 + 40 * EVENT_COUNT, timeout_unit="us")
async def fire_time_random_events(dut):
    """Random phased, linear and convex events, focused and plane wave, one probe per run."""
    say = dut._log.info
    total = EVENT_COUNT
    seed = int(os.environ.get("KDB_SEED", "1"))
    generator = random.Random(seed)
    env = TxEnv(dut)
    await env.start()
    host = TxHost(env.bus)
    plan = []
    done = 0
    while done < total:
        probe, position, dead = random_probe(generator)

        # Set this probe's strap while the block is in reset
        await RisingEdge(dut.clk)
        await Timer(500, unit="ps")
        dut.rst_n.value = 0
        dut.position.value = position
        await ClockCycles(dut.clk, 3)
        await env.release()
        host = TxHost(env.bus, positions=[position])
        host.waveform(0, "pulse", f_mhz=generator.uniform(2.0, 12.0), cycles=1)

        # Load this probe's events as one frame
        count = min(EVENTS_PER_PROBE, total - done)
        events = []
        while len(events) < count:
            options = random_event(generator, probe)
            setup = host.event(**options, dead=dead, index=len(events),
                               last_in_frame=(len(events) == count - 1),
                               write_table=not events)
            if setup.active.any() and np.max(setup.exact.times[setup.active]) > DELAY_LIMIT:
                continue
            events.append((setup, options))
        host.run(frames=1)
        await env.drain()
        first = env.cycle()
        await ClockCycles(dut.clk, sum(s.fields["pri"] for s, _ in events) + 700)
        await env.read(rm.address("EVENTS"))
        plan.append((first, position, events))
        done += count
        say(f"{done} of {total} events: {probe['geom']}, {probe['elements']} elements, "
            f"position {position}, {len(dead)} dead")

    # Check the fire clock of every active element
    log = await env.port_log()
    starts = start_cycles(log)
    checked = 0
    boundary = 0
    misses = []
    problems = []
    for number, (first, position, events) in enumerate(plan):
        end = plan[number + 1][0] if number + 1 < len(plan) else log.last_cycle + 1
        mine = [cycle for cycle in starts if first <= cycle < end]
        if len(mine) != len(events):
            problems.append(f"run from cycle {first}: {len(mine)} starts for {len(events)} events")
            continue
        for number, (start, (setup, options)) in enumerate(zip(mine, events)):
            times, active = setup.instance_times(position)
            end = start + setup.fields["pri"]
            for element in np.flatnonzero(active):
                checked += 1
                fraction = times[element] % 1.0
                boundary += int(abs(fraction - 0.5) < kg.BOUNDARY_WINDOW)
                trace = log.elements[element]
                fire = next((cycle for cycle, level in trace if start <= cycle < end and level), None)
                if fire is None or not kg.check_fire(times[element], fire - start):
                    misses.append(f"event at cycle {start} ({options['geom']}, {options['mode']}, "
                                  f"c {options['c_mps']:.1f}): element {64 * position + element} "
                                  f"exact {times[element]:.4f} clocks, fired at "
                                  f"{None if fire is None else fire - start}")
    # Count cover points
    played = [(position, setup, options) for _, position, events in plan for setup, options in events]
    points = {f"{geom}_{mode}": sum(1 for _, _, o in played if o["geom"] == geom and o["mode"] == mode)
              for geom in ("phased", "linear", "convex") for mode in ("focused", "plane")}
    points.update({
        "steer_beyond_40_deg": sum(1 for _, _, o in played
                                   if abs(o.get("steer_deg", o.get("focus_mm", (0, 0))[1])) > 40),
        "focus_within_10_mm": sum(1 for _, _, o in played if o["mode"] == "focused" and o["focus_mm"][0] < 10),
        "sound_speed_below_1450": sum(1 for _, _, o in played if o["c_mps"] < 1450),
        "sound_speed_above_1600": sum(1 for _, _, o in played if o["c_mps"] > 1600),
        "partial_aperture": sum(1 for _, s, _ in played if not s.active.all()),
        "position_above_0": sum(1 for p, _, _ in played if p > 0),
        "time_within_1_64_of_a_boundary": boundary,
    })
    problems += cover_check(say, "fire_time_random_events", points,
                            optional=("time_within_1_64_of_a_boundary",))
    for miss in misses[:MISS_LIMIT]:
        say(f"miss: {miss}")
    say(f"fire time: {total} events, {checked} elements checked, {len(misses)} misses")
    _, differences = model_check(log, say)
    report(say, "ports against the model", differences)
    report(say, "fire time", problems)
    assert checked > 0 and not misses and not problems and not differences
