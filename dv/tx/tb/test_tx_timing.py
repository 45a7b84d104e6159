"""Event starts, repeats, frame loops and line triggers."""

import cocotb
from cocotb.triggers import ClockCycles

import kdb_tx_host as kh
import kdb_tx_model as km
import kdb_tx_regmap as rm
from kdb_tx_env import TxEnv, cover_check, model_check, report, start_cycles, value_at
from kdb_tx_host import TxHost


def expected_sequence(events, frames, first_index=0):
    """(index, pri, offset or None) of every event in play order."""
    order = []
    for _ in range(frames):
        for index, setup in enumerate(events, first_index):
            fields = setup.fields
            offset = fields["trigger_offset"] if fields["trigger_enable"] else None
            order += [(index, fields["pri"], offset)] * (fields["repeats"] + 1)
    return order


def check_starts(say, log, order, first_start, end):
    """Starts exactly PRI apart and triggers exactly at their offsets."""
    problems = []
    starts = [cycle for cycle in start_cycles(log) if first_start <= cycle < end]
    if len(starts) != len(order):
        problems.append(f"{len(starts)} start words, expected {len(order)}")
    trigger_cycles = {cycle: value_at(log.trace("line_event"), cycle)
                      for first, last in log.level_spans("line_trigger")
                      for cycle in range(first, last + 1)}
    for number, (start, (index, pri, offset)) in enumerate(zip(starts, order)):
        if number + 1 < len(starts) and starts[number + 1] - start != pri:
            problems.append(f"event {number} (index {index}) starts in cycle {start}, the next "
                            f"in {starts[number + 1]}: {starts[number + 1] - start} apart, PRI {pri}")
        if offset is not None:
            cycle = start + offset
            if trigger_cycles.get(cycle) != index:
                problems.append(f"event {number} (index {index}): no line_trigger with index "
                                f"{index} in cycle {cycle} (T + {offset})")
    expected_triggers = sum(1 for _, _, offset in order if offset is not None)
    seen = len([cycle for cycle in trigger_cycles if first_start <= cycle < end])
    if seen != expected_triggers:
        problems.append(f"{seen} line triggers, expected {expected_triggers}")
    say(f"{len(starts)} starts and {seen} line triggers checked against PRI and offsets")
    return problems


@cocotb.test(timeout_time=400, timeout_unit="us")
async def timing_repeats_frames_minimum_pri(dut):
    """Three frames of repeats and back-to-back events at PRI 512, a run stopped by RUN,
    a receive-only event and a PRI equal to the event length."""
    say = dut._log.info
    env = TxEnv(dut)
    await env.start()
    host = TxHost(env.bus)
    host.waveform(0, "pulse", f_mhz=5.0, cycles=1)
    host.waveform(1, "pulse", f_mhz=10.0, cycles=2)

    # Load the frame's events
    probe = dict(geom="phased", pitch_mm=0.2, elements=64, c_mps=1540.0)
    events = [
        host.event(**probe, mode="focused", focus_mm=(60.0, 10.0), waveform=0, repeat=3,
                   pri=1500, trigger_us=0.5, index=0, last_in_frame=False),
        host.event(**probe, mode="plane", steer_deg=2.0, waveform=1, repeat=2, pri=512,
                   trigger_us=511 / 400, index=1, last_in_frame=False),
        host.event(**probe, mode="focused", focus_mm=(200.0, 0.0), waveform=0, repeat=1,
                   pri=512, trigger_us=0.0, index=2, last_in_frame=False),
        host.event(**probe, mode="plane", steer_deg=-1.0, waveform=1, repeat=1, pri=513,
                   trigger_us=None, index=3, last_in_frame=True),
    ]
    host.run(page=0, frame_first=0, frames=3)
    await env.drain()
    first = env.cycle()
    say(f"three frames of four events from cycle {first}")
    order = expected_sequence(events, 3)
    await ClockCycles(dut.clk, sum(pri for _, pri, _ in order) + 1200)
    await env.read(rm.address("EVENTS"))
    await env.read(rm.address("FRAMES_STARTED"))
    await env.read(rm.address("STATUS"))

    # Run until stopped, clearing RUN after two and a half frames
    host.run(page=0, frame_first=1, frames=0)
    await env.drain()
    second = env.cycle()
    say(f"run until stopped from cycle {second}")
    frame = expected_sequence(events[1:], 1, first_index=1)
    await ClockCycles(dut.clk, int(2.5 * sum(pri for _, pri, _ in frame)))
    await env.write(rm.address("CTRL"), 0)
    await ClockCycles(dut.clk, 2 * sum(pri for _, pri, _ in frame) + 600)
    await env.read(rm.address("STATUS"))
    await env.read(rm.address("FLAGS"))
    await env.read(rm.address("EVENTS"))

    # Play a receive-only event, then an event whose PRI equals its length E
    host.waveform(2, "empty")
    host.waveform(3, "pulse", f_mhz=1.0, cycles=1)
    listen = host.event(**probe, mode="plane", steer_deg=0.0, waveform=2, pri=600,
                        trigger_us=0.25, index=8, last_in_frame=False)
    trial = host.event(**probe, mode="plane", steer_deg=8.0, waveform=3, commit=False)
    x_units = [kh.to_units(value) for value in trial.x_mm]
    z_units = [kh.to_units(value) for value in trial.z_mm]
    largest = km.event_delays(km.Descriptor(trial.words), x_units, z_units, [0] * 64, 0).largest
    tight = host.event(**probe, mode="plane", steer_deg=8.0, waveform=3,
                       pri=largest + trial.length, index=9, last_in_frame=False)
    after = host.event(**probe, mode="plane", steer_deg=-8.0, waveform=3, index=10,
                       last_in_frame=True)
    host.run(page=0, frame_first=8, frames=1)
    await env.drain()
    third = env.cycle()
    say(f"receive-only event and PRI {tight.fields['pri']} equal to the event length from cycle {third}")
    order_third = expected_sequence([listen, tight, after], 1, first_index=8)
    await ClockCycles(dut.clk, sum(pri for _, pri, _ in order_third) + 800)

    # Check starts, triggers and ports
    log = await env.port_log()
    problems = check_starts(say, log, order, first, second)
    problems += check_starts(say, log, order_third, third, log.last_cycle + 1)
    starts_second = [cycle for cycle in start_cycles(log) if second <= cycle < third]
    frames_played = len(starts_second) / len(frame)
    say(f"run until stopped: {len(starts_second)} starts, {frames_played} frames")
    if len(starts_second) % len(frame) or len(starts_second) == 0:
        problems.append(f"the stopped run played {len(starts_second)} events, not whole frames "
                        f"of {len(frame)}")
    _, differences = model_check(log, say)

    # Count cover points
    starts = start_cycles(log)
    starts_third = [cycle for cycle in starts if cycle >= third]
    gaps = [b - a for a, b in zip(starts, starts[1:])]
    offsets = [offset for _, _, offset in order]
    trigger_cycles = [c for first, last in log.level_spans("line_trigger") for c in range(first, last + 1)]
    words = [word for _, word in log.words("sync_out")]
    points = {
        "back_to_back_at_pri_512": gaps.count(512),
        "trigger_at_start": offsets.count(0),
        "trigger_at_pri_minus_1": sum(1 for _, pri, offset in order if offset == pri - 1),
        "triggers_in_adjacent_cycles": sum(1 for a, b in zip(trigger_cycles, trigger_cycles[1:]) if b == a + 1),
        "event_without_trigger": offsets.count(None),
        "repeated_event": sum(1 for a, b in zip(order, order[1:]) if a[0] == b[0]),
        "frame_start_words": sum(1 for word in words if word & 0x7 == 0x6),
        "stop_after_run_cleared": sum(1 for word in words if word & 0x3 == 0x3),
        "receive_only_event_with_trigger": sum(
            1 for start in starts_third[:1]
            if all(value_at(log.trace("tx_active"), c) == 0 for c in range(start, start + 600))
            and value_at(log.trace("line_trigger"), start + 100) == 1),
        "tx_active_held_across_a_start": sum(
            1 for start in starts_third[1:] if value_at(log.trace("tx_active"), start - 1) == 1),
    }
    problems += cover_check(say, "timing_repeats_frames_minimum_pri", points)
    report(say, "ports against the model", differences)
    report(say, "starts and triggers", problems)
    assert not problems and not differences
