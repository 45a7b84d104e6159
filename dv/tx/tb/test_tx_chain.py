"""Four instances, one master, on a 256-element linear probe."""

import os
import random
from dataclasses import dataclass, field, replace

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

import kdb_tx_model as km
import kdb_tx_regmap as rm
from kdb_tx_chain_env import (ALL_FLAGS, CLOCK_PS, ELEMENTS, INSTANCES, PROBE, ChainEnv,
                              ClampedPorts, any_drive, check_fire_times, check_whole_aperture,
                              clear_all, expect_halt, finish, flag_bits, flag_names, outputs, plays,
                              read_all, value_at)

DEAD = (5, 70, 200)
TIMEOUT_US = 2000
LONG_RUNS = [1 << 10 | 1023, 2 << 10 | 1023, 1 << 10 | 1023]
ON_TIME = 2048
TRIGGER_AT = 650
WATCH_BEFORE = 8
WATCH_AFTER = 10
WATCHED = ("line_trigger", "line_event", "sync_out", "ready_out", "halt_out", "irq")
PULSERS = ("tx_p", "tx_n", "tx_active")
WIDTHS = {"line_event": 8, "sync_out": 12, "tx_p": ELEMENTS, "tx_n": ELEMENTS}

# Resets of one instance in the second event of a run: instance, cycles from T_1 to the cycle in
# which rst_n falls (None for the cycle of the next start word, T_2 - 4), edges that sample it low
RESET_CASES = ((2, TRIGGER_AT, 4), (0, TRIGGER_AT, 4), (0, None, 4), (1, TRIGGER_AT, 1))


def frame_events(host, page=0, focus=((40.0, 0.0), (30.0, 12.0)), plane=-8.0, write_table=True):
    """A frame of three events: two focused, one plane wave, the last ends the frame."""
    events = {}
    events[(page, 0)] = host.event(**PROBE, mode="focused", focus_mm=focus[0], waveform=0,
                                   repeat=2, index=0, page=page, last_in_frame=False,
                                   trigger_us=1.0, dead=DEAD, write_table=write_table)
    events[(page, 1)] = host.event(**PROBE, mode="focused", focus_mm=focus[1], fnum=1.5,
                                   waveform=1, index=1, page=page, last_in_frame=False,
                                   dead=DEAD, write_table=write_table)
    events[(page, 2)] = host.event(**PROBE, mode="plane", steer_deg=plane, waveform=0,
                                   index=2, page=page, last_in_frame=True,
                                   dead=DEAD, write_table=False)
    return events


def frame_length(events, page=0):
    return sum(setup.fields["pri"] * (setup.fields["repeats"] + 1)
               for (event_page, _), setup in events.items() if event_page == page)


async def load(env, page=0, **options):
    env.host.waveform(0, "pulse", f_mhz=5.0, cycles=2)
    env.host.waveform(1, "pulse", f_mhz=7.5, cycles=1)
    events = frame_events(env.host, page=page, **options)
    await env.drain()
    return events


def check_plays(env, logs, events, after, end, cuts=(), cut_instance=None):
    """Fire times of every started event and the whole-aperture rule.

    An event whose window holds a cycle of cuts (a halt or a reset) is judged
    by the whole-aperture rule alone.
    """
    say = env.say
    problems = []
    started = plays(logs[0], after)
    for number, (start, page, index) in enumerate(started):
        setup = events.get((page, index))
        if setup is None:
            problems.append(f"event {number} at T = {start} names page {page} index {index}, "
                            f"which the test did not load")
            continue
        stop = started[number + 1][0] if number + 1 < len(started) else end
        cut = any(start - 8 <= cycle < stop for cycle in cuts)
        if not cut:
            problems += check_fire_times(say, logs, setup, start, stop,
                                         f"event {number} (page {page}, index {index})")
        problems += check_whole_aperture(say, logs, env.host, [(start, setup, None)], stop,
                                         cut_instance=cut_instance if cut else None)
    return started, problems


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def chain_fire_times_two_frames(dut):
    """Every element of the 256 at its float64 time, all four instances on the master's T_k."""
    env = ChainEnv(dut)
    await env.start()
    say = env.say
    events = await load(env)
    env.host.run(page=0, frame_first=0, frames=2, irq_mask=0x3FF)
    await env.drain()
    begin = env.cycle()
    say(f"run set on every instance by cycle {begin}, two frames of {frame_length(events)} clocks")
    await env.wait(2 * frame_length(events) + 1000)
    flags = await read_all(env, "FLAGS")
    status = await read_all(env, "STATUS")
    counts = await read_all(env, "EVENTS")

    logs = await env.port_logs()
    end = max(log.last_cycle for log in logs)
    started, problems = check_plays(env, logs, events, env.test_start, end)
    expected_order = [(0, 0)] * 2 + [(0, 1), (0, 2)]
    if [(page, index) for _, page, index in started] != expected_order * 2:
        problems.append(f"play order {[(p, i) for _, p, i in started]}, expected "
                        f"{expected_order * 2}")
    others = []
    for instance in range(INSTANCES):
        if flags[instance] != flag_bits("stopped"):
            others.append(f"instance {instance}: FLAGS {flag_names(flags[instance])}, expected "
                          f"['stopped'] after two frames")
        if status[instance] & 1:
            others.append(f"instance {instance}: STATUS.running still 1 after the last frame")
        if counts[instance] != len(started):
            others.append(f"instance {instance}: EVENTS {counts[instance]}, {len(started)} "
                          f"start words")
    await finish(env, [("fire times and apertures", problems), ("registers", others)])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def chain_run_set_at_different_times(dut):
    """Slaves first then the master, and the master first with the slaves 400 cycles late."""
    env = ChainEnv(dut)
    await env.start()
    say = env.say
    events = await load(env)
    problems = []
    for instance in range(INSTANCES):
        await env.write(instance, "FRAMES", 1)

    # Arm the slaves one by one, far apart, then the master
    for instance, gap in ((3, 150), (1, 300), (2, 100)):
        await env.write(instance, "CTRL", 1)
        await env.wait(gap)
    armed = await read_all(env, "STATUS")
    for instance in (1, 2, 3):
        if rm.unpack("STATUS", armed[instance])["armed"] != 1:
            problems.append(f"slave {instance}: STATUS.armed 0 while waiting for the master")
    first = await env.write(0, "CTRL", 1)
    say(f"slaves armed in turn, master's run written in cycle {first.done}")
    await env.wait(frame_length(events) + 800)

    # Arm the master first and the slaves 400 cycles and more later
    await env.write(0, "CTRL", 1)
    await env.wait(400)
    status = rm.unpack("STATUS", await env.read(0, "STATUS"))
    say(f"master alone for 400 cycles: STATUS {status}")
    if not (status["running"] and status["armed"]) or status["ready_in"]:
        problems.append(f"master with no slave armed: STATUS {status}, expected running, armed "
                        f"and ready_in 0")
    if any(int(dut.tx_p.value) >> (64 * p) & ((1 << 64) - 1) for p in range(INSTANCES)):
        problems.append("an element fires before every slave is armed")
    for instance, gap in ((2, 50), (3, 250), (1, 0)):
        await env.write(instance, "CTRL", 1)
        await env.wait(gap)
    await env.wait(frame_length(events) + 800)

    logs = await env.port_logs()
    end = max(log.last_cycle for log in logs)
    started, aperture = check_plays(env, logs, events, env.test_start, end)
    problems += aperture
    prepares = [cycle for cycle, word in logs[0].words("sync_out")
                if km.sync_fields(word)[0] == km.SYNC_PREPARE and cycle >= env.test_start]
    say(f"prepare words in log cycles {prepares}")
    # Judge the second run in log cycles, which the requester's cycles need not match
    run_writes = [a.done for a in logs[0].accesses if a.write and a.addr == rm.address("CTRL")
                  and a.data & 1 and not a.error]
    if len(run_writes) < 2:
        problems.append(f"{len(run_writes)} run writes on the master in the log, expected 2")
    else:
        slave_writes = [a.done for p in (1, 2, 3) for a in logs[p].accesses if a.write
                        and a.addr == rm.address("CTRL") and a.data & 1 and a.done > run_writes[1]]
        last_slave = max(slave_writes) if slave_writes else None
        early = [cycle for cycle in prepares if run_writes[1] <= cycle <= (last_slave or 0)]
        late_prepares = [cycle for cycle in prepares if cycle > (last_slave or 0)]
        say(f"second run: master armed in log cycle {run_writes[1]}, last slave {last_slave}, "
            f"prepare words after it {late_prepares}")
        if len(slave_writes) != 3:
            problems.append(f"{len(slave_writes)} late slave run writes in the log, expected 3")
        if early:
            problems.append(f"prepare word in cycle {early[0]} before the last slave was armed "
                            f"in cycle {last_slave}")
        if len(late_prepares) != 1:
            problems.append(f"{len(late_prepares)} prepare words after the last slave was armed, "
                            f"expected 1")
    if len(started) != 8:
        problems.append(f"{len(started)} events started, expected two frames of 4")
    await finish(env, [("run order", problems)])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def chain_page_flip_and_stop(dut):
    """Rewrite page 1 while page 0 runs, flip, check that all four change at one event, stop."""
    env = ChainEnv(dut)
    await env.start()
    say = env.say
    host = env.host
    events = await load(env)
    host.run(page=0, frame_first=0, frames=0, irq_mask=0x3FF)
    await env.drain()
    await env.wait(frame_length(events) // 2)
    problems = []

    # Commit new descriptors to the page not in use
    page_one = frame_events(host, page=1, focus=((50.0, -10.0), (20.0, 25.0)), plane=6.0,
                            write_table=False)
    await env.drain()
    events.update(page_one)

    # Commit to the page in use, which must fail and leave it as it was
    for instance in (0, 2):
        await env.write(instance, "COMMIT", rm.pack("COMMIT", index=0, page=0), expect_error=True)
        await env.write(instance, "READBACK", rm.pack("READBACK", index=0, page=0))
        words = [await env.read(instance, rm.table_address("DESC", word)) for word in range(8)]
        if tuple(words) != tuple(events[(0, 0)].words):
            problems.append(f"instance {instance}: page 0 index 0 reads back "
                            f"{[hex(w) for w in words]} after a failed commit")
    for instance in (1, 3):
        await env.write(instance, "CMD", rm.pack("CMD", flip=1), expect_error=True)

    # Flip on the master
    flip = await env.write(0, "CMD", rm.pack("CMD", flip=1))
    pending = rm.unpack("STATUS", await env.read(0, "STATUS"))["flip_pending"]
    say(f"flip written in cycle {flip.done}, flip_pending {pending}")
    await env.wait(2 * frame_length(events, page=1) + 200)
    pages = [rm.unpack("STATUS", word)["page"] for word in await read_all(env, "STATUS")]
    registers = [word & 1 for word in await read_all(env, "PAGE")]
    if pages != [1] * INSTANCES or registers != [1] * INSTANCES:
        problems.append(f"after the flip STATUS.page {pages} and PAGE {registers}, expected 1")

    # Stop at the end of the frame
    stop = await env.write(0, "CTRL", 0)
    await env.wait(frame_length(events, page=1) + 600)
    flags = await read_all(env, "FLAGS")
    status = await read_all(env, "STATUS")
    ctrl = await read_all(env, "CTRL")
    for instance in range(INSTANCES):
        if flags[instance] != flag_bits("stopped") or status[instance] & 1 or ctrl[instance] & 1:
            problems.append(f"instance {instance} after the stop: FLAGS "
                            f"{flag_names(flags[instance])}, STATUS 0x{status[instance]:03x}, "
                            f"CTRL {ctrl[instance]}; expected stopped, idle, run 0")
    if int(dut.halt_out.value):
        problems.append(f"halt_out 0b{int(dut.halt_out.value):04b} after a stop, expected 0")

    logs = await env.port_logs()
    end = max(log.last_cycle for log in logs)
    started, aperture = check_plays(env, logs, events, env.test_start, end)
    problems += aperture
    order = [(page, index) for _, page, index in started]
    say(f"play order {order}")
    changes = [number for number in range(1, len(order)) if order[number][0] != order[number - 1][0]]
    if len(changes) != 1 or order[changes[0]] != (1, 0) or order[changes[0] - 1] != (0, 2):
        problems.append(f"the page changes at plays {changes}, expected once, from the last event "
                        f"of a page-0 frame to the first of page 1")
    if order and order[-1][1] != 2:
        problems.append(f"the run stopped after index {order[-1][1]}, not at a frame end")
    tail = any_drive(logs, started[-1][0] + events[(1, 2)].fields["pri"], end) if started else {}
    if tail:
        problems.append(f"{len(tail)} elements fire after the last event of the stopped run")
    stops = [cycle for cycle, word in logs[0].words("sync_out")
             if km.sync_fields(word)[0] == km.SYNC_STOP]
    say(f"stop cleared in requester cycle {stop.done}, stop word in log cycle {stops}")
    if len(stops) != 1:
        problems.append(f"{len(stops)} stop words, expected 1")
    await finish(env, [("page flip and stop", problems)])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def chain_abort_one_slave(dut):
    """CMD.abort on slave 2 in mid-event, then RUN cleared on active slave 1."""
    env = ChainEnv(dut)
    await env.start()
    say = env.say
    events = await load(env)
    problems = []

    for cause, instance, write in (("abort", 2, ("CMD", rm.pack("CMD", abort=1))),
                                   ("abort", 1, ("CTRL", 0))):
        env.host.run(page=0, frame_first=0, frames=0, irq_mask=0x3FF)
        await env.drain()
        await env.wait(frame_length(events) + 150)
        result = await env.write(instance, write[0], write[1])
        say(f"{write[0]} written on slave {instance}, pready in cycle {result.done}")
        await env.wait(40)
        flags = await read_all(env, "FLAGS")
        ctrl = await read_all(env, "CTRL")
        status = await read_all(env, "STATUS")
        halts = [await env.read(p, "HALTS", km.FLAG[cause if p == instance else "halt_in"])
                 for p in range(INSTANCES)]
        events_seen = await read_all(env, "HALT_EVENT")
        for p in range(INSTANCES):
            flag = cause if p == instance else "halt_in"
            if not flags[p] >> km.FLAG[flag] & 1:
                problems.append(f"instance {p}: FLAGS {flag_names(flags[p])}, expected {flag}")
            if ctrl[p] & 1 or status[p] & 1:
                problems.append(f"instance {p}: CTRL.run {ctrl[p] & 1}, STATUS.running "
                                f"{status[p] & 1} after the halt")
            if halts[p] < 1:
                problems.append(f"instance {p}: HALTS[{flag}] {halts[p]}")
            fields = rm.unpack("HALT_EVENT", events_seen[p])
            if not fields["valid"] or fields["cause"] != km.FLAG[flag]:
                problems.append(f"instance {p}: HALT_EVENT {fields}, expected cause "
                                f"{km.FLAG[flag]}")
        if int(dut.halt_out.value) != 0xF or int(dut.irq.value) != 0xF or int(dut.tx_active.value):
            problems.append(f"after the halt halt_out 0b{int(dut.halt_out.value):04b}, irq "
                            f"0b{int(dut.irq.value):04b}, tx_active "
                            f"0b{int(dut.tx_active.value):04b}; expected 1111, 1111, 0000")
        for p in range(INSTANCES):
            await env.write(p, "FLAGS", 0x3FF)

    logs = await env.port_logs()
    end = max(log.last_cycle for log in logs)
    cuts = [access.done for position in (1, 2) for access in logs[position].accesses
            if access.write and ((access.addr == rm.address("CMD") and access.data & 1)
                                 or (access.addr == rm.address("CTRL") and not access.data & 1))]
    say(f"halting writes in log cycles {cuts}")
    if len(cuts) != 2:
        problems.append(f"{len(cuts)} halting writes found in the slaves' logs, expected 2")
    started, aperture = check_plays(env, logs, events, env.test_start, end, cuts=cuts)
    problems += aperture
    await finish(env, [("abort on one slave", problems)])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def chain_reset_one_slave_then_master(dut):
    """Slave 2 reset alone in mid-traffic, a restart, then the master reset alone."""
    env = ChainEnv(dut)
    await env.start()
    say = env.say
    events = await load(env)
    problems = []
    cuts = []

    env.host.run(page=0, frame_first=0, frames=0, irq_mask=0x3FF)
    await env.drain()
    for instance in (2, 0):
        await env.wait(frame_length(events) + 200)
        low, first = await env.reset_alone(instance, access=(rm.address("ID"), False, 0))
        say(f"instance {instance} reset from cycle {low}; ID read set up in cycle {first.setup} "
            f"gave 0x{first.rdata:08x}, pslverr {int(first.error)}, {first.waits} wait state(s)")
        cuts.append(low)
        if first.error or first.waits != 1 or first.rdata != rm.reset_word("ID"):
            problems.append(f"instance {instance}: access in the first cycle out of reset "
                            f"answered 0x{first.rdata:08x}, pslverr {int(first.error)}, "
                            f"{first.waits} wait states; expected the ID with one wait state")
        await env.wait(frame_length(events))
        flags = await read_all(env, "FLAGS")
        for p in range(INSTANCES):
            if p == instance:
                continue
            if not flags[p] >> km.FLAG["halt_in"] & 1:
                problems.append(f"instance {p}: FLAGS {flag_names(flags[p])} after instance "
                                f"{instance} was reset, expected halt_in")
        if int(dut.halt_out.value) & ~(1 << instance) & 0xF != 0xF & ~(1 << instance):
            problems.append(f"halt_out 0b{int(dut.halt_out.value):04b} after the reset of "
                            f"instance {instance}, the others should stay halted")
        if instance != 2:
            break

        # Restart the others first: the master must wait for the reset slave
        for p in (0, 1, 3):
            await env.write(p, "FLAGS", 0x3FF)
        for p in (1, 3, 0):
            await env.write(p, "CTRL", 1)
        await env.wait(400)
        status = rm.unpack("STATUS", await env.read(0, "STATUS"))
        say(f"master with slave 2 not yet reloaded: STATUS {status}")
        if not status["armed"] or status["ready_in"]:
            problems.append(f"master with slave 2 fresh from reset: STATUS {status}, expected "
                            f"armed with ready_in 0")

        # Reload slave 2 alone and arm it
        for element in range(ELEMENTS):
            for word, value in enumerate(env.host.table[(2, element)]):
                await env.write(2, rm.table_address("ELEM", element, word), value)
        for bank in (0, 1):
            for run, word in enumerate(env.host.wave_words[bank]):
                await env.write(2, rm.table_address("WAVE", run, bank=bank), word)
        await env.write(2, "IRQ_MASK", 0x3FF)
        await env.write(2, "CTRL", 1)

    # Reload every instance after the master's reset and play one frame
    env.host.forget()
    env.host.waveform(0, "pulse", f_mhz=5.0, cycles=2)
    env.host.waveform(1, "pulse", f_mhz=7.5, cycles=1)
    env.host.element_table(events[(0, 0)].x_mm, events[(0, 0)].z_mm, dead=DEAD)
    await env.drain()
    for p in range(INSTANCES):
        await env.write(p, "FLAGS", 0x3FF)

    # Play a clean run after both resets
    env.host.run(page=0, frame_first=0, frames=1, irq_mask=0x3FF)
    await env.drain()
    await env.wait(frame_length(events) + 800)

    logs = await env.port_logs()
    end = max(log.last_cycle for log in logs)
    started = plays(logs[0], env.test_start)
    say(f"{len(started)} events started over the test")

    # Check fire times and apertures, the event cut by a reset with its slack
    resets = [logs[p].changes["rst_n"] for p in (2, 0)]
    reset_cycles = [next(cycle for cycle, level in trace if level == 0 and cycle > env.test_start + 10)
                    for trace in resets]
    for number, (start, page, index) in enumerate(started):
        stop = started[number + 1][0] if number + 1 < len(started) else end
        setup = events[(page, index)]
        cut = None
        for instance, cycle in zip((2, 0), reset_cycles):
            if start <= cycle < stop:
                cut = instance
        if cut is None:
            problems += check_fire_times(say, logs, setup, start, stop,
                                         f"event {number} (page {page}, index {index})")
        problems += check_whole_aperture(say, logs, env.host, [(start, setup, None)], stop,
                                         cut_instance=cut)
    for cycle, instance in zip(reset_cycles, (2, 0)):
        after = [start for start, _, _ in started if start > cycle]
        restart = [a.done for a in logs[0].accesses if a.write and a.addr == rm.address("CTRL")
                   and a.data & 1 and a.done > cycle]
        if after and restart and after[0] < restart[0]:
            problems.append(f"an event starts in cycle {after[0]} after the reset of instance "
                            f"{instance} in cycle {cycle}, before the next run")
    # Check that no prepare word came while slave 2 was fresh from reset
    master_runs = [a.done for a in logs[0].accesses if a.write and a.addr == rm.address("CTRL")
                   and a.data & 1 and reset_cycles[0] < a.done < reset_cycles[1]]
    slave_runs = [a.done for a in logs[2].accesses if a.write and a.addr == rm.address("CTRL")
                  and a.data & 1 and reset_cycles[0] < a.done < reset_cycles[1]]
    prepares = [cycle for cycle, word in logs[0].words("sync_out")
                if km.sync_fields(word)[0] == km.SYNC_PREPARE]
    if len(master_runs) != 1 or len(slave_runs) != 1:
        problems.append(f"run writes between the resets: master {master_runs}, slave 2 "
                        f"{slave_runs}, expected one each")
    else:
        early = [cycle for cycle in prepares if master_runs[0] < cycle <= slave_runs[0]]
        if early:
            problems.append(f"prepare word in cycle {early[0]} while slave 2 was not armed "
                            f"(armed in cycle {slave_runs[0]})")
        if not [cycle for cycle in prepares if slave_runs[0] < cycle < reset_cycles[1]]:
            problems.append("no prepare word after slave 2 was reloaded and armed")
    final = [s for s in started if s[0] > max(reset_cycles)]
    if len(final) != 4:
        problems.append(f"the run after both resets started {len(final)} events, expected 4")
    await finish(env, [("resets of one instance", problems)])


async def next_start_word(env, limit):
    """Cycle of the next start word on the master's sync_out, watched at falling edges."""
    for _ in range(limit):
        await FallingEdge(env.dut.clk)
        word = int(env.dut.sync_out.value) & 0xFFF
        if km.sync_fields(word)[0] == km.SYNC_START:
            return env.cycle()
    return None


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def chain_abort_around_a_start(dut):
    """CMD.abort on slave 2 reaching it in each cycle from T_1 - 6 to T_1 + 1: no partial aperture."""
    env = ChainEnv(dut)
    await env.start()
    say = env.say
    env.host.waveform(0, "pulse", f_mhz=5.0, cycles=1)
    event = env.host.event(**PROBE, mode="plane", steer_deg=3.0, waveform=0, index=0,
                           last_in_frame=True, dead=DEAD)
    await env.drain()
    events = {(0, 0): event}
    pri = event.fields["pri"]
    problems = []
    cuts = []
    for offset in range(-6, 2):
        env.host.run(page=0, frame_first=0, frames=0, irq_mask=0x3FF)
        await env.drain()
        word = await next_start_word(env, 2000)
        if word is None:
            problems.append(f"offset {offset}: no start word after the run was set")
            break

        # Place the abort so that its pulse reaches slave 2 in T_1 + offset
        target = word + 4 + pri + offset
        results = await env.accesses_at((2, rm.address("CMD"), True, rm.pack("CMD", abort=1),
                                         target - 3))
        say(f"offset {offset}: T_0 = {word + 4}, abort pready in cycle {results[0].done}, "
            f"reaching the sequencer in {results[0].done + 1}")
        cuts.append(results[0].done)
        await env.wait(pri + 200)
        for position in range(INSTANCES):
            await env.write(position, "FLAGS", 0x3FF)

    logs = await env.port_logs()
    end = max(log.last_cycle for log in logs)
    started, aperture = check_plays(env, logs, events, env.test_start, end, cuts=cuts)
    problems += aperture
    say(f"{len(started)} events started over {len(cuts)} runs")
    await finish(env, [("abort around a start", problems)])


# Record when outputs change
class ChangeTimes:
    """Simulation time in ps of every change of some top-level vectors, and of every rising edge."""

    def __init__(self, dut, names):
        self.dut = dut
        self.changes = {name: [] for name in names}
        self.edges = set()
        self.tasks = []

    def start(self):
        self.tasks = [cocotb.start_soon(self._edges())]
        self.tasks += [cocotb.start_soon(self._watch(name)) for name in self.changes]

    def stop(self):
        for task in self.tasks:
            task.cancel()

    async def _edges(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.edges.add(int(get_sim_time("ps")))

    async def _watch(self, name):
        signal = getattr(self.dut, name)
        previous = str(signal.value)
        while True:
            await signal.value_change
            value = str(signal.value)
            self.changes[name].append((int(get_sim_time("ps")), previous, value))
            previous = value

    def of_instance(self, name, instance):
        """(time, before, after) of every change of one instance's bits of a vector."""
        width = WIDTHS.get(name, 1)
        result = []
        for time, before, after in self.changes[name]:
            low = len(before) - width * (instance + 1)
            old, new = before[low:low + width], after[low:low + width]
            if old != new:
                result.append((time, old, new))
        return result


@dataclass
class ResetCase:
    instance: int
    low_edges: int
    drives: bool
    watch: ChangeTimes
    fall_ps: int = 0
    before: tuple = ()
    after: tuple = ()

    @property
    def edge(self):
        """Edge a, the first that samples rst_n low, which opens cycle a."""
        return self.fall_ps // CLOCK_PS + 1


async def reset_between_edges(env, instance, fall, low_edges, drives):
    """Drop rst_n of one instance half a clock into cycle fall, raise it after low_edges edges."""
    dut = env.dut
    case = ResetCase(instance, low_edges, drives, ChangeTimes(dut, WATCHED + PULSERS))
    await env.wait_until(fall - WATCH_BEFORE)
    case.watch.start()
    await env.wait_until(fall)
    await Timer(CLOCK_PS // 2, unit="ps")
    case.before = outputs(dut, instance)
    case.fall_ps = int(get_sim_time("ps"))
    env.set_reset([instance], 0)
    await Timer(1, unit="ps")
    case.after = outputs(dut, instance)

    # Raise rst_n half a clock after the last edge that is to sample it low
    await env.wait(low_edges)
    await Timer(CLOCK_PS // 2, unit="ps")
    env.set_reset([instance], 1)
    await env.wait(WATCH_AFTER)
    case.watch.stop()
    return case


async def reload_instance(env, instance):
    """Rewrite the element and waveform tables that a reset cleared, from the host's copy."""
    for element in range(ELEMENTS):
        for word, value in enumerate(env.host.table[(instance, element)]):
            await env.write(instance, rm.table_address("ELEM", element, word), value)
    for bank, words in env.host.wave_words.items():
        for run, word in enumerate(words):
            await env.write(instance, rm.table_address("WAVE", run, bank=bank), word)


def check_reset(logs, case, restart):
    """Port timing of one reset, counted from edge a, up to the next write of CTRL.run."""
    problems = []
    name = f"reset of instance {case.instance} at {case.fall_ps} ps"
    a = case.edge
    high = a + case.low_edges
    others = [p for p in range(INSTANCES) if p != case.instance]
    edges = case.watch.edges

    # Check that the outputs change only at rising edges
    for signal in WATCHED:
        for position in range(INSTANCES):
            off = [time for time, _, _ in case.watch.of_instance(signal, position)
                   if time not in edges]
            if off:
                problems.append(f"{name}: {signal} of instance {position} changes at {off[0]} ps, "
                                f"between rising edges")
    halt = [(time // CLOCK_PS, new)
            for time, _, new in case.watch.of_instance("halt_out", case.instance)]
    if halt != [(a + 1, "1"), (high + 2, "0")]:
        problems.append(f"{name}: halt_out changes at edges {halt}, expected a rise at a + 1 = "
                        f"{a + 1} and a fall at r + 2 = {high + 2}")

    # Check the pulsers of the reset instance from the fall of rst_n
    if case.drives and not ((case.before[0] or case.before[1]) and case.before[2]):
        problems.append(f"{name}: the instance drove nothing before rst_n fell, the clear check "
                        f"is void")
    if case.after != (0, 0, 0):
        problems.append(f"{name}: tx_p {case.after[0]:016x} tx_n {case.after[1]:016x} tx_active "
                        f"{case.after[2]} 1 ps after rst_n fell")
    for signal in PULSERS:
        late = [time for time, _, new in case.watch.of_instance(signal, case.instance)
                if time > case.fall_ps and "1" in new]
        if late:
            problems.append(f"{name}: {signal} of the instance high again at {late[0]} ps")
    fired = any_drive(logs, a - 1, restart, instances=[case.instance])
    if fired or value_at(logs[case.instance].trace("tx_active"), a - 1):
        problems.append(f"{name}: the reset instance drives from cycle {a - 1} to the next run")

    # Check the reset values of the reset instance from a + 1 to r + 1
    log = logs[case.instance]
    for signal, value in (("halt_out", 1), ("line_trigger", 0), ("line_event", 0), ("sync_out", 0),
                          ("ready_out", 0), ("irq", 0)):
        seen = {value_at(log.trace(signal), cycle) for cycle in range(a + 1, high + 2)}
        if seen != {value}:
            problems.append(f"{name}: {signal} takes {sorted(seen)} in cycles {a + 1} to "
                            f"{high + 1}, expected {value}")
    if value_at(log.trace("halt_out"), a) != 0:
        problems.append(f"{name}: halt_out high in cycle a = {a}, before the block is in reset")

    # Check the others: halt_in from a + 1, halted and clamped from a + 3
    active = [p for p in others if value_at(logs[p].trace("tx_active"), a + 2)]
    if case.drives and not active:
        problems.append(f"{name}: no other instance active in cycle a + 2, the clamp check is void")
    for position in others:
        trace = logs[position]
        seen = [value_at(trace.trace("halt_in"), a), value_at(trace.trace("halt_in"), a + 1),
                value_at(trace.trace("halt_out"), a + 2), value_at(trace.trace("halt_out"), a + 3)]
        if seen != [0, 1, 0, 1]:
            problems.append(f"{name}: instance {position} halt_in in a and a + 1 {seen[:2]}, "
                            f"halt_out in a + 2 and a + 3 {seen[2:]}, expected [0, 1] and [0, 1]")
        rises = [cycle for cycle, value in trace.trace("tx_active")
                 if value and a + 3 <= cycle < restart]
        if value_at(trace.trace("tx_active"), a + 3) or rises:
            problems.append(f"{name}: instance {position} tx_active high from cycle a + 3 = {a + 3}")
    fired = any_drive(logs, a + 3, restart, instances=others)
    if fired:
        element = min(fired, key=fired.get)
        problems.append(f"{name}: {len(fired)} elements of the others drive from a + 3 = {a + 3}, "
                        f"element {element} in cycle {fired[element]}")
    return problems


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def chain_reset_between_edges(dut):
    """rst_n of a slave or the master falls half a clock after an edge in mid-event."""
    env = ChainEnv(dut)
    await env.start()
    say = env.say
    env.host.waveform(3, words=LONG_RUNS)
    event = env.host.event(**PROBE, mode="plane", steer_deg=3.0, waveform=3, index=1,
                           last_in_frame=True, dead=DEAD, trigger_us=TRIGGER_AT / 400.0)
    await env.drain()
    events = {(0, 1): event}
    pri = event.fields["pri"]
    problems = []
    cases = []
    halts = [0] * INSTANCES
    for instance, offset, low_edges in RESET_CASES:
        env.host.run(page=0, frame_first=1, frames=0, irq_mask=ALL_FLAGS, on_time=ON_TIME)
        await env.drain()
        word = await next_start_word(env, 2000)
        if word is None:
            problems.append(f"instance {instance}: no start word after the run was set")
            break

        # Reset in event 1, after event 0 has set the on_time flag and so irq
        start = word + 4 + pri
        fall = start + (pri - 4 if offset is None else offset)
        case = await reset_between_edges(env, instance, fall, low_edges, offset is not None)
        cases.append(case)
        say(f"instance {instance}: T_1 = {start}, rst_n fell at {case.fall_ps} ps in cycle "
            f"{case.edge - 1}, sampled low at {low_edges} edge(s) from a = {case.edge}")

        # Check the halt of the others and the cleared registers of the reset instance
        await env.wait(40)
        halts[instance] = 0
        for position in range(INSTANCES):
            if position == instance:
                continue
            halts[position] += 1
            problems += await expect_halt(env, position, "halt_in", halts=halts[position])
        flags = await env.read(instance, "FLAGS")
        ctrl = await env.read(instance, "CTRL")
        if flags or ctrl or int(dut.halt_out.value) >> instance & 1:
            problems.append(f"instance {instance} after its reset: FLAGS {flag_names(flags)}, CTRL "
                            f"{ctrl}, halt_out {int(dut.halt_out.value) >> instance & 1}; expected "
                            f"none, 0, 0")
        await reload_instance(env, instance)
        await clear_all(env)

    # Play one clean frame after the last reload
    env.host.run(page=0, frame_first=1, frames=1, irq_mask=ALL_FLAGS, on_time=ON_TIME)
    await env.drain()
    await env.wait(pri + 800)

    logs = await env.port_logs()
    end = max(log.last_cycle for log in logs)
    runs = [a.done for a in logs[0].accesses if a.write and a.addr == rm.address("CTRL")
            and a.data & 1 and not a.error]
    for case in cases:
        restart = next((done for done in runs if done > case.edge), end)
        problems += check_reset(logs, case, restart)

    # Judge each event by its fire times, or by the whole aperture when a reset cut it
    started = plays(logs[0], env.test_start)
    for number, (start, page, index) in enumerate(started):
        stop = started[number + 1][0] if number + 1 < len(started) else end
        cut = next((case.instance for case in cases if start - 8 <= case.edge - 1 < stop), None)
        if cut is None:
            problems += check_fire_times(say, logs, event, start, stop,
                                         f"event {number} (page {page}, index {index})")
        problems += check_whole_aperture(say, logs, env.host, [(start, event, None)], stop,
                                         cut_instance=cut)
    final = [s for s in started if cases and s[0] > cases[-1].edge + 10]
    if len(final) != 1:
        problems.append(f"the run after the last reload started {len(final)} events, expected 1")
    await finish(env, [("resets between edges", problems)])


# Resets that no edge samples, in the two-frame run of load(): instance, event number and cycles
# from T_k to the cycle of the pulse. Slave 2 is hit while centre elements start and end under
# the clear, and the master in the cycle before its line trigger (None).
PULSE_CASES = ((2, 1, 3985), (0, 4, None))
PLAY_ORDER = [(0, 0)] * 2 + [(0, 1), (0, 2)]
PULSE_FALL_PS = 1500
PULSE_RISE_PS = 2000
CLEAR_CYCLES = 3
APB_READY = tuple(f"s_apb{instance}_pready" for instance in range(INSTANCES))
SAMPLED = ("tx_p", "tx_n", "tx_active", "line_trigger", "line_event", "sync_out", "ready_out",
           "halt_out", "halt_in", "irq")


def port_values(dut):
    """Every output of the four instances as it is now, one dict per instance."""
    words = {name: int(getattr(dut, name).value) for name in SAMPLED}
    values = []
    for instance in range(INSTANCES):
        entry = {}
        for name, word in words.items():
            width = WIDTHS.get(name, 1)
            entry[name] = word >> (width * instance) & ((1 << width) - 1)
        entry["pready"] = int(getattr(dut, APB_READY[instance]).value)
        values.append(entry)
    return values


class ModelPorts:
    """Outputs of the replayed model in one cycle, with the clamped windows laid on top."""

    def __init__(self, system, clamped):
        self.models = system.models
        self.plain = []
        self.clamped = []
        for instance, model in enumerate(self.models):
            view = ClampedPorts(model, clamped.get(instance, []))
            self.plain.append((model.element_changes(), model.trace("tx_active")))
            self.clamped.append((view.element_changes(), view.trace("tx_active")))

    def values(self, cycle, clear=()):
        """Every output in cycle, read through the clamped windows for the instances in clear."""
        halts = [value_at(model.trace("halt_out"), cycle) for model in self.models]
        values = []
        for instance, model in enumerate(self.models):
            elements, active = (self.clamped if instance in clear else self.plain)[instance]
            levels = [value_at(changes, cycle) for changes in elements]
            values.append({
                "tx_p": sum(1 << e for e, level in enumerate(levels) if level == km.LEVEL_POS),
                "tx_n": sum(1 << e for e, level in enumerate(levels) if level == km.LEVEL_NEG),
                "tx_active": value_at(active, cycle),
                "line_trigger": value_at(model.trace("line_trigger"), cycle),
                "line_event": value_at(model.trace("line_event"), cycle),
                "sync_out": value_at(model.trace("sync_out"), cycle),
                "ready_out": value_at(model.trace("ready_out"), cycle),
                "halt_out": halts[instance],
                "halt_in": int(any(halt for other, halt in enumerate(halts) if other != instance)),
                "irq": value_at(model.trace("irq"), cycle),
                "pready": 0,
            })
        return values


@dataclass
class PulseCase:
    instance: int
    cycle: int
    watch: ChangeTimes
    samples: dict = field(default_factory=dict)
    fall_ps: int = 0
    rise_ps: int = 0
    clock: tuple = ()
    before: tuple = ()
    low: list = None
    high: list = None


async def sample_cycles(env, first, last, samples):
    """Every output at the falling edge of each cycle from first to last."""
    while True:
        await FallingEdge(env.dut.clk)
        cycle = env.cycle()
        if cycle > last:
            return
        if cycle >= first:
            samples[cycle] = port_values(env.dut)


async def reset_pulse(env, instance, cycle):
    """Pull rst_n of one instance low and high again within the low phase of clk in cycle."""
    dut = env.dut
    names = WATCHED + PULSERS + ("halt_in",) + APB_READY
    pulse = PulseCase(instance, cycle, ChangeTimes(dut, names))
    # Start the watch in a low phase, so that every change it records has its edge recorded too
    await env.wait_until(cycle - WATCH_BEFORE - 1)
    await FallingEdge(dut.clk)
    pulse.watch.start()
    sampler = cocotb.start_soon(sample_cycles(env, cycle - WATCH_BEFORE, cycle + WATCH_AFTER,
                                              pulse.samples))
    await env.wait_until(cycle)

    # Drop rst_n after the falling edge of clk
    await Timer(PULSE_FALL_PS, unit="ps")
    pulse.before = outputs(dut, instance)
    pulse.fall_ps = int(get_sim_time("ps"))
    fall_clock = int(dut.clk.value)
    env.set_reset([instance], 0)
    await Timer(1, unit="ps")
    pulse.low = port_values(dut)

    # Raise it again before the next rising edge
    await Timer(PULSE_RISE_PS - PULSE_FALL_PS - 1, unit="ps")
    pulse.rise_ps = int(get_sim_time("ps"))
    pulse.clock = (fall_clock, int(dut.clk.value))
    env.set_reset([instance], 1)
    await Timer(1, unit="ps")
    pulse.high = port_values(dut)
    await sampler
    pulse.watch.stop()
    return pulse


def port_differences(label, seen, expected):
    problems = []
    for instance in range(INSTANCES):
        for name, want in expected[instance].items():
            got = seen[instance][name]
            if got != want:
                problems.append(f"{label}: instance {instance} {name} 0x{got:x}, expected "
                                f"0x{want:x}")
    return problems


def check_pulse(pulse, expected):
    """Ports of all four instances around one reset pulse against the model with the clear."""
    problems = []
    name = f"rst_n pulse on instance {pulse.instance} in cycle c = {pulse.cycle}"
    c = pulse.cycle
    edges = pulse.watch.edges
    later = sorted(edge for edge in edges if edge > pulse.rise_ps)
    reload_ps = later[CLEAR_CYCLES - 1] if len(later) >= CLEAR_CYCLES else 0

    # Check that no rising edge can sample the pulse
    inside = pulse.fall_ps // CLOCK_PS == c and pulse.rise_ps // CLOCK_PS == c
    sampled = any(pulse.fall_ps <= edge <= pulse.rise_ps for edge in edges)
    if pulse.clock != (0, 0) or not inside or sampled or not reload_ps:
        problems.append(f"{name}: pulse from {pulse.fall_ps} to {pulse.rise_ps} ps with clk "
                        f"{pulse.clock}, not inside the low phase of cycle c")

    # Check that the pulse meets a playing instance that plays on after the clear
    if not ((pulse.before[0] or pulse.before[1]) and pulse.before[2]):
        problems.append(f"{name}: the instance drove nothing as rst_n fell, the clear check is "
                        f"void")
    reopen = expected.values(c + CLEAR_CYCLES, {pulse.instance})[pulse.instance]
    if not ((reopen["tx_p"] or reopen["tx_n"]) and reopen["tx_active"]):
        problems.append(f"{name}: the model drives nothing in cycle c + {CLEAR_CYCLES}, the "
                        f"release check is void")

    # Check the clear at the fall and that the rise changes nothing
    for label, seen in (("1 ps after rst_n fell", pulse.low),
                        ("1 ps after rst_n rose", pulse.high)):
        problems += port_differences(f"{name}, {label}", seen, expected.values(c, {pulse.instance}))

    # Check every output of every instance in every cycle of the watch
    first = {}
    for cycle, seen in sorted(pulse.samples.items()):
        clear = set() if cycle == c else {pulse.instance}
        for problem in port_differences(f"{name}, cycle c {cycle - c:+d}", seen,
                                        expected.values(cycle, clear)):
            key = problem.split(": ", 1)[1].split(" 0x")[0]
            first.setdefault(key, problem)
    problems += list(first.values())
    if len(pulse.samples) != WATCH_BEFORE + WATCH_AFTER + 1:
        problems.append(f"{name}: {len(pulse.samples)} cycles sampled, expected "
                        f"{WATCH_BEFORE + WATCH_AFTER + 1}")

    # Check that outputs change only at rising edges, apart from the clear itself
    for signal in pulse.watch.changes:
        positions = [0] if signal in APB_READY else range(INSTANCES)
        for position in positions:
            pulsed = signal in PULSERS and position == pulse.instance
            for time, _, new in pulse.watch.of_instance(signal, position):
                if pulsed and time == pulse.fall_ps and "1" not in new:
                    continue
                if time not in edges:
                    problems.append(f"{name}: {signal} of instance {position} changes at {time} "
                                    f"ps, between rising edges")
                elif pulsed and pulse.fall_ps < time < reload_ps:
                    problems.append(f"{name}: {signal} of the instance changes at the edge of "
                                    f"cycle c + {time // CLOCK_PS - c}, while the clear is held")
            still = ("halt_out", "halt_in") + APB_READY
            if signal in still and pulse.watch.of_instance(signal, position):
                problems.append(f"{name}: {signal} of instance {position} moves in the watch")
    return problems


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def chain_reset_pulse_no_edge_samples(dut):
    """rst_n of slave 2, later of the master, pulses low between two edges of a two-frame run."""
    env = ChainEnv(dut)
    await env.start()
    say = env.say
    events = await load(env)
    env.host.run(page=0, frame_first=0, frames=2, irq_mask=ALL_FLAGS)
    await env.drain()
    length = frame_length(events)
    say(f"two frames of {length} clocks set running by cycle {env.cycle()}")
    problems = []
    pulses = []
    starts = []

    # Pulse each instance in its event, counting the start words
    for instance, number, offset in PULSE_CASES:
        while len(starts) <= number:
            word = await next_start_word(env, 2 * length)
            if word is None:
                break
            starts.append(word + 4)
        if len(starts) <= number:
            problems.append(f"{len(starts)} start words seen, event {number} never started")
            break
        setup = events[PLAY_ORDER[number % len(PLAY_ORDER)]]
        delay = setup.fields["trigger_offset"] - 1 if offset is None else offset
        pulse = await reset_pulse(env, instance, starts[number] + delay)
        pulses.append(pulse)
        tx_p, tx_n, active = pulse.before
        say(f"instance {instance}: rst_n low from {pulse.fall_ps} to {pulse.rise_ps} ps in cycle "
            f"{pulse.cycle} (T_{number} + {delay}), {bin(tx_p | tx_n).count('1')} elements "
            f"driven and tx_active {active} before, tx_active {pulse.low[instance]['tx_active']} "
            f"1 ps after the fall")

    # Let the run end with its stop
    if starts:
        await env.wait_until(starts[0] + 2 * length + 600)
    flags = await read_all(env, "FLAGS")
    status = await read_all(env, "STATUS")
    ctrl = await read_all(env, "CTRL")
    counts = await read_all(env, "EVENTS")
    frames = await read_all(env, "FRAMES_STARTED")
    halt_events = await read_all(env, "HALT_EVENT")
    halts = [[await env.read(instance, "HALTS", cause) for cause in range(7)]
             for instance in range(INSTANCES)]
    halt_out = int(dut.halt_out.value)

    # Compare every port with the model, the pulsers held low in each clear
    logs = await env.port_logs()
    clamped = {}
    for pulse in pulses:
        clamped.setdefault(pulse.instance, []).append((pulse.cycle, pulse.cycle + CLEAR_CYCLES))
    system, differences = env.check_model(logs, clamped=clamped)
    expected = ModelPorts(system, clamped)
    for pulse in pulses:
        found = check_pulse(pulse, expected)
        hidden = sum(1 for changes in expected.plain[pulse.instance][0]
                     if any(pulse.cycle < cycle <= pulse.cycle + CLEAR_CYCLES
                            for cycle, _ in changes))
        say(f"instance {pulse.instance}: {len(pulse.samples)} cycles around the pulse, "
            f"{hidden} elements that the model changes under the clear, {len(found)} problems")
        problems += found

    # Check fire times, leaving out the pulsed instance in its event
    end = max(log.last_cycle for log in logs)
    started = plays(logs[0], env.test_start)
    fire = []
    order = [(page, index) for _, page, index in started]
    if order != PLAY_ORDER * 2:
        fire.append(f"play order {order}, expected {PLAY_ORDER * 2}")
    if [start for start, _, _ in started[:len(starts)]] != starts:
        fire.append(f"T_k in the log {[s for s, _, _ in started]}, seen by the test {starts}")
    for number, (start, page, index) in enumerate(started):
        setup = events[(page, index)]
        stop = started[number + 1][0] if number + 1 < len(started) else end
        label = f"event {number} (page {page}, index {index})"
        hit = [pulse.instance for pulse in pulses if start <= pulse.cycle < stop]
        if not hit:
            fire += check_fire_times(say, logs, setup, start, stop, label)
            fire += check_whole_aperture(say, logs, env.host, [(start, setup, None)], stop)
            continue
        active = setup.active.copy()
        for instance in hit:
            active[ELEMENTS * instance:ELEMENTS * (instance + 1)] = False
        fire += check_fire_times(say, logs, replace(setup, active=active), start, stop,
                                 f"{label} without instance {hit}")

    # Check the stop with no halt on every instance
    others = []
    stops = [cycle for cycle, word in logs[0].words("sync_out")
             if km.sync_fields(word)[0] == km.SYNC_STOP and cycle >= env.test_start]
    if len(stops) != 1 or not started or stops[0] < started[-1][0]:
        others.append(f"stop words in cycles {stops}, expected one after the last start")
    for instance in range(INSTANCES):
        fields = rm.unpack("STATUS", status[instance])
        recorded = rm.unpack("HALT_EVENT", halt_events[instance])
        say(f"instance {instance}: FLAGS {flag_names(flags[instance])}, EVENTS "
            f"{counts[instance]}, FRAMES_STARTED {frames[instance]}, HALTS {halts[instance]}")
        if flags[instance] != flag_bits("stopped"):
            others.append(f"instance {instance}: FLAGS {flag_names(flags[instance])}, expected "
                          f"['stopped']")
        if fields["running"] or fields["stopping"] or fields["fault"] or ctrl[instance] & 1:
            others.append(f"instance {instance}: STATUS {fields}, CTRL {ctrl[instance]} after the "
                          f"stop")
        if counts[instance] != len(PLAY_ORDER) * 2 or frames[instance] != 2:
            others.append(f"instance {instance}: EVENTS {counts[instance]}, FRAMES_STARTED "
                          f"{frames[instance]}, expected {len(PLAY_ORDER) * 2} and 2")
        if any(halts[instance]) or recorded["valid"] or halt_out >> instance & 1:
            others.append(f"instance {instance}: HALTS {halts[instance]}, HALT_EVENT {recorded}, "
                          f"halt_out {halt_out >> instance & 1}, expected no halt")
    await finish(env, [("reset pulses", problems), ("fire times", fire), ("end of the run", others),
                       ("ports of the four instances against the model", differences)], model=False)


# Run writes that meet the rise of the hv_fault level: case, instance written, instances armed
# before it, and whether a first level ends just before the meeting
MEETINGS = (("a", 1, (0, 2, 3), False), ("b", 0, (1, 2, 3), False), ("c", 0, (1, 2, 3), True))
MEETING_FRAME_FIRST = 1
MEETING_SETTLE = 40
HALT_CAUSES = 7


@dataclass
class Meeting:
    label: str
    target: int
    armed: tuple
    events: dict = None
    pulses: list = field(default_factory=list)
    driven: list = field(default_factory=list)
    level: list = field(default_factory=list)
    w: int = 0
    write: object = None
    status: object = None
    before: list = None
    after: list = None
    logs: list = None
    start: int = 0
    end: int = 0


def low_phase(generator):
    """Delay from the falling edge of clk to the rise of a pulse, and its width, in ps."""
    after = generator.randrange(50, 600)
    return after, generator.randrange(50, CLOCK_PS // 2 - 100 - after)


def level_of(cycles):
    """(cycle, value) changes of the synchronized level for pulses within the given cycles."""
    changes = [(0, 0)]
    for cycle, kind in km.fault_timeline([(pulse, pulse) for pulse in cycles]):
        if kind in ("fault_on", "fault_off"):
            changes.append((cycle, int(kind == "fault_on")))
    return changes


async def fault_pulse(env, instance, cycle, after_ps, width_ps):
    """Pulse hv_fault in the low phase of cycle and return the times and clk levels of its edges.

    The pulse is placed from the falling edge of clk, because each test starts its own clock and
    the edges need not fall on whole periods of simulated time.
    """
    await env.wait_until(cycle)
    await FallingEdge(env.dut.clk)
    await Timer(after_ps, unit="ps")
    rise = (int(get_sim_time("ps")), int(env.dut.clk.value))
    env.set_fault(instance, 1)
    await Timer(width_ps, unit="ps")
    fall = (int(get_sim_time("ps")), int(env.dut.clk.value))
    env.set_fault(instance, 0)
    return rise, fall


async def run_write_then_status(env, instance, setup):
    """A write of 1 to CTRL.run set up in setup, and a STATUS read set up right after it."""
    if setup <= env.cycle():
        raise ValueError(f"setup cycle {setup} not after cycle {env.cycle()}")
    port = env.ports[instance]
    await env.lock.acquire()
    try:
        await env.wait_until(setup)
        write = await port.access(rm.address("CTRL"), True, 1, aligned=True, serial=False)
        status = await port.access(rm.address("STATUS"), False, aligned=True, serial=False)
    finally:
        env.lock.release()
    env.results += [write, status]
    return write, status


async def halt_registers(env):
    """FLAGS, CTRL, STATUS, HALT_EVENT and every HALTS counter of the four instances."""
    values = []
    for instance in range(INSTANCES):
        entry = {name: await env.read(instance, name)
                 for name in ("FLAGS", "CTRL", "STATUS", "HALT_EVENT")}
        entry["HALTS"] = [await env.read(instance, "HALTS", cause) for cause in range(HALT_CAUSES)]
        values.append(entry)
    return values


async def meet_fault_level(env, generator, label, target, armed, level_first):
    """Arm the instances in armed, then write CTRL.run on target in the cycle w before the level
    rises. With level_first, a first pulse raises a level and the meeting pulse comes in its last
    cycle."""
    say = env.say
    meeting = Meeting(label, target, armed)
    problems = []
    await env.start()
    meeting.start = env.test_start
    meeting.events = await load(env)
    env.host.run(page=0, frame_first=MEETING_FRAME_FIRST, frames=1, irq_mask=ALL_FLAGS,
                 start=False)
    await env.drain()

    # Arm the others and check every state before the meeting
    for instance in armed:
        await env.write(instance, "CTRL", 1)
    await env.wait(4)
    meeting.before = await halt_registers(env)
    for instance, values in enumerate(meeting.before):
        status = rm.unpack("STATUS", values["STATUS"])
        want = int(instance in armed)
        if (status["running"], status["armed"]) != (want, want) or values["FLAGS"]:
            problems.append(f"instance {instance} before the meeting: STATUS {status}, FLAGS "
                            f"{flag_names(values['FLAGS'])}, expected armed {want} and no flag")

    # Plan the pulses from the model's level rules, so that w + 1 opens the last level
    cycles = [env.cycle() + 12]
    if level_first:
        fall = next(cycle for cycle, value in level_of(cycles)[1:] if value == 0)
        cycles.append(fall - 1)
    meeting.level = level_of(cycles)
    meeting.w = w = [cycle for cycle, value in meeting.level if value][-1] - 1
    planned = [value_at(meeting.level, cycle) for cycle in (w, w + 1, w + 2)]
    if planned != [0, 1, 0 if level_first else 1]:
        problems.append(f"the model's level in w, w + 1 and w + 2 is {planned}, the pulses do not "
                        f"give the meeting")
    meeting.pulses = [(cycle, *low_phase(generator)) for cycle in cycles]
    say(f"case {label}: instance {target} written with instances {list(armed)} armed, pulses "
        f"(cycle, ps after the falling edge, width ps) {meeting.pulses}, w = {w}, model level "
        f"{meeting.level[1:]}")

    # Pulse and write together
    tasks = [cocotb.start_soon(fault_pulse(env, target, *pulse)) for pulse in meeting.pulses]
    meeting.write, meeting.status = await run_write_then_status(env, target, w - 2)
    meeting.driven = [await task for task in tasks]
    say(f"case {label}: write pready in {meeting.write.done}, pslverr "
        f"{int(meeting.write.error)}, STATUS sampled in {meeting.status.setup + 1} "
        f"{rm.unpack('STATUS', meeting.status.rdata)}")

    # Let the run play out when it goes ahead
    if level_first:
        frame = [meeting.events[(0, index)] for index in (MEETING_FRAME_FIRST, 2)]
        await env.wait(sum(setup.fields["pri"] * (setup.fields["repeats"] + 1)
                           for setup in frame) + 800)
    else:
        await env.wait(MEETING_SETTLE)
    meeting.after = await halt_registers(env)
    meeting.logs = await env.port_logs()
    meeting.end = max(log.last_cycle for log in meeting.logs)
    for instance, log in enumerate(meeting.logs):
        links = {name: [(f"w + {cycle - w}", value) for cycle, value in log.trace(name)
                        if w < cycle <= w + MEETING_SETTLE]
                 for name in ("ready_out", "halt_out", "halt_in")}
        values = meeting.after[instance]
        say(f"case {label}: instance {instance} {links}, FLAGS {flag_names(values['FLAGS'])}, "
            f"HALTS {values['HALTS']}")

    # Check where the pulses landed
    for (cycle, _, _), (rise, fall) in zip(meeting.pulses, meeting.driven):
        landed = (rise[0] // CLOCK_PS, fall[0] // CLOCK_PS, rise[1], fall[1])
        if landed != (cycle, cycle, 0, 0):
            problems.append(f"pulse planned in cycle {cycle} rose in cycle {landed[0]} with clk "
                            f"{landed[2]} and fell in cycle {landed[1]} with clk {landed[3]}")
    for instance, log in enumerate(meeting.logs):
        edges = [edge for edge in log.fault_edges if edge[0] >= meeting.start]
        expected = []
        if instance == target:
            for rise, fall in meeting.driven:
                expected += [(*divmod(rise[0], CLOCK_PS), 1), (*divmod(fall[0], CLOCK_PS), 0)]
        if edges != expected:
            problems.append(f"instance {instance}: hv_fault changes (cycle, ps, level) {edges} "
                            f"in the log, driven {expected}")
    taken = [pulse for pulse in meeting.logs[target].fault_pulses() if pulse[0] >= meeting.start]
    if taken != [(cycle, cycle) for cycle in cycles]:
        problems.append(f"pulses {taken} reach the model, planned within cycles {cycles}")

    # Compare every port and APB answer with the model
    _, differences = env.check_model(meeting.logs, require_run=False)
    problems += [f"model: {line}" for line in differences]
    problems += env.failed_writes
    env.failed_writes = []
    return meeting, problems


def changes_after(trace, cycle):
    return [(at, value) for at, value in trace if at > cycle]


def link_changes(meeting, instance, name, expected, before):
    """A link output that holds before in w and then changes exactly as expected."""
    trace = meeting.logs[instance].trace(name)
    w = meeting.w
    seen = changes_after(trace, w)
    if value_at(trace, w) != before or seen != expected:
        relative = [(f"w + {cycle - w}", value) for cycle, value in seen]
        return [f"case {meeting.label}: instance {instance} {name} {value_at(trace, w)} in w, "
                f"then {relative}; expected {before}, then "
                f"{[(f'w + {cycle - w}', value) for cycle, value in expected]}"]
    return []


def halts_added(meeting, instance):
    return [after - before for before, after in zip(meeting.before[instance]["HALTS"],
                                                     meeting.after[instance]["HALTS"])]


def halted_once(meeting, instance, flag, event):
    """FLAGS, HALTS, HALT_EVENT, CTRL and STATUS of an instance that halted once, for flag."""
    problems = []
    name = f"case {meeting.label}: instance {instance}"
    values = meeting.after[instance]
    added = halts_added(meeting, instance)
    wanted = [int(cause == km.FLAG[flag]) for cause in range(HALT_CAUSES)]
    recorded = rm.unpack("HALT_EVENT", values["HALT_EVENT"])
    status = rm.unpack("STATUS", values["STATUS"])
    if values["FLAGS"] != flag_bits(flag):
        problems.append(f"{name}: FLAGS {flag_names(values['FLAGS'])}, expected ['{flag}']")
    if added != wanted:
        problems.append(f"{name}: HALTS went up by {added}, expected {wanted}")
    if ((recorded["valid"], recorded["cause"], recorded["page"], recorded["index"])
            != (1, km.FLAG[flag], *event)):
        problems.append(f"{name}: HALT_EVENT {recorded}, expected cause {km.FLAG[flag]} on page "
                        f"{event[0]} index {event[1]}")
    if values["CTRL"] & 1 or status["running"]:
        problems.append(f"{name}: CTRL.run {values['CTRL'] & 1}, STATUS.running "
                        f"{status['running']} after the halt")
    return problems


def not_halted(meeting, instance, flags, running, ctrl):
    """FLAGS, HALTS, HALT_EVENT, CTRL and STATUS of an instance that did not halt."""
    problems = []
    name = f"case {meeting.label}: instance {instance}"
    values = meeting.after[instance]
    added = halts_added(meeting, instance)
    recorded = rm.unpack("HALT_EVENT", values["HALT_EVENT"])
    status = rm.unpack("STATUS", values["STATUS"])
    if values["FLAGS"] != flags:
        problems.append(f"{name}: FLAGS {flag_names(values['FLAGS'])}, expected "
                        f"{flag_names(flags)}")
    if any(added) or recorded["valid"]:
        problems.append(f"{name}: HALTS went up by {added}, HALT_EVENT {recorded}, expected no "
                        f"halt")
    if (status["running"], status["armed"], values["CTRL"] & 1) != (running, running, ctrl):
        problems.append(f"{name}: STATUS {status}, CTRL.run {values['CTRL'] & 1}, expected "
                        f"running and armed {running}, CTRL.run {ctrl}")
    return problems


def run_write_armed(meeting, fault):
    """The write completes in w, and STATUS sampled in w + 2 shows the instance armed."""
    problems = []
    w = meeting.w
    write = meeting.write
    status = rm.unpack("STATUS", meeting.status.rdata)
    if write.done != w or write.error:
        problems.append(f"case {meeting.label}: run write pready in {write.done}, pslverr "
                        f"{int(write.error)}, expected w = {w} without an error")
    seen = (meeting.status.setup + 1 - w, status["running"], status["armed"], status["fault"])
    if seen != (2, 1, 1, fault):
        problems.append(f"case {meeting.label}: STATUS sampled in w + {seen[0]} reads {status}, "
                        f"expected running and armed in w + 2 with fault {fault}")
    return problems


def words_after(meeting):
    return [(cycle, word) for cycle, word in meeting.logs[0].words("sync_out")
            if cycle > meeting.w]


def halt_in_seen(meeting, instance, cycle):
    if value_at(meeting.logs[instance].trace("halt_in"), cycle) != 1:
        return [f"case {meeting.label}: instance {instance} halt_in low in w + "
                f"{cycle - meeting.w}, the check that it is not acted on is void"]
    return []


def nothing_driven(meeting):
    fired = any_drive(meeting.logs, meeting.start, meeting.end + 1)
    active = [instance for instance, log in enumerate(meeting.logs)
              if any(value for cycle, value in log.trace("tx_active") if cycle >= meeting.start)]
    if fired or active:
        return [f"case {meeting.label}: {len(fired)} elements driven, tx_active high on {active}"]
    return []


def check_slave_meeting(meeting):
    """Slave 1 halts for the fault in w + 2, the master after its prepare word, slaves 2 and 3
    when they are active."""
    w = meeting.w
    prepare = w + 3
    problems = run_write_armed(meeting, fault=1)
    problems += link_changes(meeting, 1, "ready_out", [(w + 2, 1), (w + 3, 0)], before=0)
    problems += link_changes(meeting, 1, "halt_out", [(w + 3, 1)], before=0)
    problems += halted_once(meeting, 1, "hv_fault", (0, 0))

    # Check the master's prepare word and its halt in P + 1
    word = km.sync_word(km.SYNC_PREPARE, 0, MEETING_FRAME_FIRST)
    if words_after(meeting) != [(prepare, word)]:
        problems.append(f"case a: master words after w {words_after(meeting)}, expected the "
                        f"prepare word 0x{word:03x} in w + 3 alone")
    problems += link_changes(meeting, 0, "halt_out", [(prepare + 2, 1)], before=0)
    problems += halted_once(meeting, 0, "halt_in", (0, 0))

    # Check slaves 2 and 3, armed in P and P + 1 and active from P + 2
    for instance in (2, 3):
        problems += halt_in_seen(meeting, instance, prepare)
        problems += link_changes(meeting, instance, "ready_out", [(prepare + 1, 0)], before=1)
        problems += link_changes(meeting, instance, "halt_out", [(prepare + 4, 1)], before=0)
        problems += halted_once(meeting, instance, "halt_in", (0, MEETING_FRAME_FIRST))
    return problems + nothing_driven(meeting)


def check_master_meeting(meeting):
    """The master halts for the fault in w + 2 and sends no word, the armed slaves stay armed."""
    w = meeting.w
    problems = run_write_armed(meeting, fault=1)
    problems += link_changes(meeting, 0, "ready_out", [(w + 2, 1), (w + 3, 0)], before=0)
    problems += link_changes(meeting, 0, "halt_out", [(w + 3, 1)], before=0)
    problems += halted_once(meeting, 0, "hv_fault", (0, 0))
    if words_after(meeting):
        problems.append(f"case b: master words after w {words_after(meeting)}, expected none")
    for instance in (1, 2, 3):
        problems += halt_in_seen(meeting, instance, w + 3)
        problems += link_changes(meeting, instance, "ready_out", [], before=1)
        problems += link_changes(meeting, instance, "halt_out", [], before=0)
        problems += not_halted(meeting, instance, 0, running=1, ctrl=1)
    return problems + nothing_driven(meeting)


def check_one_cycle_level(env, meeting):
    """The master armed in w + 2 does not halt, and its run plays one frame and stops."""
    w = meeting.w
    problems = run_write_armed(meeting, fault=0)
    ready = [value_at(meeting.logs[0].trace("ready_out"), cycle) for cycle in (w + 1, w + 2)]
    if ready != [0, 1]:
        problems.append(f"case c: master ready_out {ready} in w + 1 and w + 2, expected [0, 1]")
    for instance in range(INSTANCES):
        problems += link_changes(meeting, instance, "halt_out", [], before=0)
        flags = flag_bits("stopped", "hv_fault") if instance == 0 else flag_bits("stopped")
        problems += not_halted(meeting, instance, flags, running=0, ctrl=0)

    # Check the prepare word in w + 3 and the events of the frame
    words = words_after(meeting)
    word = km.sync_word(km.SYNC_PREPARE, 0, MEETING_FRAME_FIRST)
    if not words or words[0] != (w + 3, word):
        problems.append(f"case c: first master word after w {words[:1]}, expected the prepare "
                        f"word 0x{word:03x} in w + 3")
    started, fire = check_plays(env, meeting.logs, meeting.events, w, meeting.end)
    order = [(page, index) for _, page, index in started]
    if order != [(0, MEETING_FRAME_FIRST), (0, 2)]:
        problems.append(f"case c: play order {order}, expected [(0, 1), (0, 2)]")
    stops = [cycle for cycle, value in words if km.sync_fields(value)[0] == km.SYNC_STOP]
    if len(stops) != 1 or not started or stops[0] < started[-1][0]:
        problems.append(f"case c: stop words in {stops}, expected one after the last start")
    if not any(value for cycle, value in meeting.logs[0].trace("tx_active") if cycle > w):
        problems.append("case c: tx_active of the master never rose, the run did not fire")
    return problems + fire


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def chain_run_write_meets_fault_level(dut):
    """CTRL.run written in the cycle before the hv_fault level rises, on slave 1 and on the master,
    and on the master between two levels, the second one cycle long."""
    env = ChainEnv(dut)
    seed = int(os.environ.get("KDB_SEED", "1"))
    generator = random.Random(seed)
    env.say(f"seed {seed}: pulse phases drawn in the low phase of clk")
    checks = {"a": check_slave_meeting, "b": check_master_meeting,
              "c": lambda meeting: check_one_cycle_level(env, meeting)}
    sections = []
    for label, target, armed, level_first in MEETINGS:
        meeting, problems = await meet_fault_level(env, generator, label, target, armed,
                                                   level_first)
        problems += checks[label](meeting)
        env.say(f"case {label}: {len(problems)} problems")
        sections.append((f"case {label}, run write on instance {target} meeting the level",
                         problems))
    await finish(env, sections, model=False)
