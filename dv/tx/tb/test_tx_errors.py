"""Every case of the error table, at the top level of four instances."""

import cocotb
from cocotb.triggers import FallingEdge

import kdb_tx_model as km
import kdb_tx_regmap as rm
from kdb_tx_chain_env import (ALL_FLAGS, ELEMENTS, INSTANCES, PROBE, ChainEnv, any_drive,
                              check_whole_aperture, clear_all, drive_count, expect_halt,
                              expected_fire, finish, flag_bits, flag_names, instance_delays,
                              plays, read_all)

TIMEOUT_US = 2000


async def commit_everywhere(env, words, index, page=0, instances=range(INSTANCES)):
    for instance in instances:
        for word, value in enumerate(words):
            await env.write(instance, rm.table_address("DESC", word), value)
        await env.write(instance, "COMMIT", rm.pack("COMMIT", index=index, page=page))


def good_event(host, index, **options):
    """A focused event on elements 100 to 155, across instances 1 and 2, at its shortest PRI."""
    settings = dict(PROBE, mode="focused", focus_mm=(30.0, 0.0), waveform=0, repeat=3,
                    index=index, last_in_frame=False, aperture=(100, 155))
    settings.update(options)
    return host.event(**settings)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def error_descriptor_out_of_range(dut):
    """Mode 2 and 3, PRI 511, offset at the PRI, first above last: halt before the event."""
    env = ChainEnv(dut)
    await env.start()
    say = env.say
    host = env.host
    host.waveform(0, "pulse", f_mhz=5.0, cycles=2)
    good = good_event(host, 0)
    await env.drain()
    fields = dict(good.fields)
    cases = [
        ("mode 2", dict(mode=2)),
        ("mode 3", dict(mode=3)),
        ("PRI 511", dict(pri=511, trigger_offset=0)),
        ("offset equal to the PRI, trigger off", dict(trigger_enable=0,
                                                       trigger_offset=fields["pri"])),
        ("first element above last", dict(first_element=130, last_element=129)),
    ]
    problems = []
    plays_expected = []
    for number, (label, change) in enumerate(cases):
        bad = dict(fields, last_in_frame=1, repeats=0)
        bad.update(change)
        await commit_everywhere(env, km.pack_descriptor(**bad), 1)

        # Play event 0 three times, then the bad event 1
        host.run(page=0, frame_first=0, frames=1, irq_mask=ALL_FLAGS)
        await env.drain()
        await env.wait(3 * fields["pri"] + 900)
        say(f"case {label}")
        for instance in range(INSTANCES):
            problems += await expect_halt(env, instance, "range", event=(0, 1), halts=number + 1)
        await clear_all(env)
        plays_expected += [(0, 0)] * 3

    # Start a run whose first event is bad
    bad = dict(fields, last_in_frame=1, repeats=0, first_element=200, last_element=10)
    await commit_everywhere(env, km.pack_descriptor(**bad), 2)
    first_start = len(plays((await env.port_logs())[0], env.test_start))
    host.run(page=0, frame_first=2, frames=1, irq_mask=ALL_FLAGS)
    await env.drain()
    await env.wait(900)
    for instance in range(INSTANCES):
        problems += await expect_halt(env, instance, "range", event=(0, 2), halts=len(cases) + 1)

    logs = await env.port_logs()
    end = max(log.last_cycle for log in logs)
    started = plays(logs[0], env.test_start)
    order = [(page, index) for _, page, index in started]
    if order != plays_expected:
        problems.append(f"play order {order}, expected {plays_expected}: an out-of-range event "
                        f"started")
    if len(started) != first_start:
        problems.append("an event started in the run whose first descriptor is out of range")
    problems += check_whole_aperture(say, logs, host, [(s, good, None) for s, _, _ in started],
                                     end)
    last = started[-1][0] + fields["pri"] if started else env.test_start
    tail = any_drive(logs, last, end)
    if tail:
        problems.append(f"{len(tail)} elements fire after the last good event")
    await finish(env, [("out-of-range descriptors", problems)])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def error_overrun_plane_wave(dut):
    """256 elements at 0.3 mm, plane wave at 10 degrees, 1,540 m/s, PRI 2,000: no element fires it."""
    env = ChainEnv(dut)
    await env.start()
    say = env.say
    host = env.host
    host.waveform(0, "pulse", f_mhz=5.0, cycles=2)
    lead = host.event(**PROBE, mode="plane", steer_deg=0.0, waveform=0, repeat=2, index=0,
                      last_in_frame=False, pri=2000)
    steep = host.event(**PROBE, mode="plane", steer_deg=10.0, waveform=0, repeat=1, index=1,
                       last_in_frame=True, pri=2000)
    await env.drain()
    problems = []

    # Find the instances that fail the check, from the specified arithmetic
    failing = []
    for position in range(INSTANCES):
        delays = instance_delays(host, steep, position)
        need = delays.largest + steep.length
        say(f"instance {position}: largest delay {delays.largest} + L {steep.length} = {need} "
            f"against PRI 2000")
        if need > 2000:
            failing.append(position)
    spread = max(expected_fire(host, steep).values())
    say(f"delay spread over the probe {spread} clocks")
    if not failing:
        problems.append("the geometry does not overrun, the test is void")

    # Run it after two plays of a good event, and as the first event of a run
    runs = ((0, 2), (1, 0))
    halts = 0
    for frame_first, good_plays in runs:
        host.run(page=0, frame_first=frame_first, frames=1, irq_mask=ALL_FLAGS)
        await env.drain()
        await env.wait(good_plays * 2000 + 1200)
        halts += 1
        for position in range(INSTANCES):
            if position in failing:
                problems += await expect_halt(env, position, "overrun", event=(0, 1), halts=halts)
            else:
                problems += await expect_halt(env, position, "halt_in", halts=halts)
        await clear_all(env)

    logs = await env.port_logs()
    end = max(log.last_cycle for log in logs)
    started = plays(logs[0], env.test_start)
    order = [(page, index) for _, page, index in started]
    if order != [(0, 0)] * 2:
        problems.append(f"play order {order}, expected two plays of index 0 and no index 1")
    problems += check_whole_aperture(say, logs, host, [(s, lead, None) for s, _, _ in started], end)
    last = started[-1][0] + 2000 if started else env.test_start
    tail = any_drive(logs, last, end)
    if tail:
        problems.append(f"{len(tail)} elements fire the overrunning event, first "
                        f"{sorted(tail)[:4]}")
    await finish(env, [("overrun", problems)])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def error_busy_backstop(dut):
    """Slave 2 holds a longer waveform and a longer PRI for the same event: busy at the next start."""
    env = ChainEnv(dut)
    await env.start()
    say = env.say
    host = env.host
    host.waveform(2, "pulse", f_mhz=5.0, cycles=2)
    event = host.event(**PROBE, mode="plane", steer_deg=0.0, waveform=2, repeat=3, index=0,
                       last_in_frame=True, pri=1000)
    await env.drain()

    # Give slave 2 its own copy: 1,200 clocks of waveform and a PRI of 3,000
    long_runs = [1 << 10 | 1023, 2 << 10 | 175, 3 << 10]
    for run, word in enumerate(long_runs):
        await env.write(2, rm.table_address("WAVE", run, bank=2), word)
    length = await env.read(2, "WAVE_LEN", 2)
    own = dict(event.fields, pri=3000)
    await commit_everywhere(env, km.pack_descriptor(**own), 0, instances=[2])
    say(f"slave 2: WAVE_LEN[2] {length}, its copy of event 0 has PRI 3000, the others 1000")

    host.run(page=0, frame_first=0, frames=1, irq_mask=ALL_FLAGS)
    await env.drain()
    await env.wait(3000)
    problems = []
    problems += await expect_halt(env, 2, "busy", event=(0, 0))
    for position in (0, 1, 3):
        problems += await expect_halt(env, position, "halt_in")

    # Check that at most cycle T_1 of the second play reaches the ports
    logs = await env.port_logs()
    end = max(log.last_cycle for log in logs)
    started = plays(logs[0], env.test_start)
    say(f"starts {[s for s, _, _ in started]}")
    if len(started) < 2:
        problems.append(f"{len(started)} events started, the backstop needs a second start")
    else:
        second = started[1][0]
        late = {element: cycle for element, cycle in any_drive(logs, second + 1, end).items()}
        if late:
            problems.append(f"{len(late)} elements drive after cycle T_1 = {second}, first "
                            f"element {min(late)} in cycle {late[min(late)]}")
        if len(started) > 2:
            problems.append(f"{len(started)} events started, the halt at T_1 - 2 must stop the rest")
    await finish(env, [("busy backstop", problems)])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def error_saturation(dut):
    """Delays below 0 and above 65,535 saturate, count per element and the event still fires."""
    env = ChainEnv(dut)
    await env.start()
    say = env.say
    host = env.host
    host.waveform(0, "pulse", f_mhz=5.0, cycles=1)
    low = host.event(**PROBE, mode="focused", focus_mm=(40.0, 0.0), waveform=0, index=0,
                     last_in_frame=True, pri=1000, dead=(3, 130), commit=False)
    low_words = km.pack_descriptor(**dict(low.fields, t_ref=0))
    await commit_everywhere(env, low_words, 0)
    high = host.event(**PROBE, mode="plane", steer_deg=0.0, waveform=0, index=1,
                      aperture=(60, 67), last_in_frame=True, pri=65535 + 80 + 16,
                      dead=(3, 130), commit=False)
    high_words = km.pack_descriptor(**dict(high.fields, t_ref=70000 << 14))
    await commit_everywhere(env, high_words, 1)
    await env.drain()
    problems = []
    expected_counts = [0] * INSTANCES

    # Leave saturate out of irq here, since the specification does not give the cycle it is set in
    for frame_first, words, setup in ((0, low_words, low), (1, high_words, high)):
        host.run(page=0, frame_first=frame_first, frames=1,
                 irq_mask=ALL_FLAGS & ~flag_bits("saturate"))
        await env.drain()
        await env.wait(setup.fields["pri"] + 900)

        # Count twice: the start word of the frame's last event names the next frame's first
        # event, which is fetched and computed before the master decides to stop
        run_counts = []
        for position in range(INSTANCES):
            delays = instance_delays(host, setup, position, words)
            run_counts.append(2 * sum(delays.saturated))
            expected_counts[position] += run_counts[-1]
        counts = await read_all(env, "SATURATED")
        flags = await read_all(env, "FLAGS")
        say(f"frame first {frame_first}: SATURATED {counts}, expected {expected_counts}")
        for position in range(INSTANCES):
            want = flag_bits("stopped") | (flag_bits("saturate") if run_counts[position] else 0)
            if counts[position] != expected_counts[position]:
                problems.append(f"instance {position}: SATURATED {counts[position]}, expected "
                                f"{expected_counts[position]}")
            if flags[position] != want:
                problems.append(f"instance {position}: FLAGS {flag_names(flags[position])}, "
                                f"expected {flag_names(want)}")
        if frame_first == 1:
            break
        await clear_all(env)

    # Check that irq follows the saturate flag once its mask bit is set
    for position in range(INSTANCES):
        await env.write(position, "IRQ_MASK", flag_bits("saturate"))
    await env.wait(3)
    irq = int(dut.irq.value)
    say(f"irq 0b{irq:04b} with only saturate enabled")
    for position in range(INSTANCES):
        if bool(irq >> position & 1) != bool(run_counts[position]):
            problems.append(f"instance {position}: irq {irq >> position & 1} with only the "
                            f"saturate flag enabled, {run_counts[position]} saturations")
    await clear_all(env)

    logs = await env.port_logs()
    end = max(log.last_cycle for log in logs)
    started = plays(logs[0], env.test_start)
    if [(p, i) for _, p, i in started] != [(0, 0), (0, 1)]:
        problems.append(f"play order {[(p, i) for _, p, i in started]}, expected index 0 then 1")
    else:
        problems += check_whole_aperture(say, logs, host, [(started[0][0], low, low_words),
                                                           (started[1][0], high, high_words)], end)
        fired = any_drive(logs, started[1][0], end)
        want = {element: started[1][0] + 65535 for element in range(60, 68)}
        if fired != want:
            problems.append(f"saturated high event: elements fire at {fired}, expected {want}")
    await finish(env, [("saturation", problems)])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def error_on_time_limit(dut):
    """ON_TIME of 25 clocks clamps each element of a 160-clock pulse for the rest of the event."""
    env = ChainEnv(dut)
    await env.start()
    say = env.say
    host = env.host
    host.waveform(0, "pulse", f_mhz=5.0, cycles=2)
    event = host.event(**PROBE, mode="focused", focus_mm=(30.0, 0.0), waveform=0, repeat=1,
                       index=0, last_in_frame=True)
    await env.drain()
    host.run(page=0, frame_first=0, frames=1, irq_mask=ALL_FLAGS, on_time=25)
    await env.drain()
    await env.wait(2 * event.fields["pri"] + 900)
    flags = await read_all(env, "FLAGS")
    problems = []
    for position in range(INSTANCES):
        if flags[position] != flag_bits("on_time", "stopped"):
            problems.append(f"instance {position}: FLAGS {flag_names(flags[position])}, expected "
                            f"on_time and stopped")
    logs = await env.port_logs()
    end = max(log.last_cycle for log in logs)
    started = plays(logs[0], env.test_start)
    for number, (start, _, _) in enumerate(started):
        stop = started[number + 1][0] if number + 1 < len(started) else end
        counts = {}
        for element in range(4 * ELEMENTS):
            trace = logs[element // ELEMENTS].elements[element % ELEMENTS]
            counts.setdefault(drive_count(trace, start, stop), []).append(element)
        say(f"event {number}: clocks driven per element {sorted(counts)}")
        if set(counts) != {25}:
            problems.append(f"event {number}: elements drive {sorted(counts)} clocks, expected 25")
    active = [logs[p].level_spans("tx_active") for p in range(INSTANCES)]
    say(f"tx_active spans {active[0]}")
    await finish(env, [("on-time limit", problems)])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def error_sync_word_to_idle_slave(dut):
    """Slave 3 leaves Armed as the master's prepare word arrives: the word halts it."""
    env = ChainEnv(dut)
    await env.start()
    say = env.say
    host = env.host
    host.waveform(0, "pulse", f_mhz=5.0, cycles=2)
    good_event(host, 0, repeat=1, last_in_frame=True)
    await env.drain()

    # Measure the master's prepare latency on a normal run
    host.run(page=0, frame_first=0, frames=1)
    await env.drain()
    await env.wait(3500)
    logs = await env.port_logs()
    master_run = [a.done for a in logs[0].accesses if a.write and a.addr == rm.address("CTRL")
                  and a.data & 1 and a.done >= env.test_start][-1]
    prepare = [cycle for cycle, word in logs[0].words("sync_out")
               if km.sync_fields(word)[0] == km.SYNC_PREPARE and cycle > master_run][0]
    latency = prepare - master_run
    say(f"prepare word {latency} cycles after the master's run write")
    problems = []
    if latency < 2:
        problems.append(f"prepare word {latency} cycles after the run write, the test needs 2 or more")

    # Arm every slave, then write the master's run and slave 3's clear so that it disarms in P - 1
    for instance in range(INSTANCES):
        await env.write(instance, "FLAGS", ALL_FLAGS)
        await env.write(instance, "IRQ_MASK", ALL_FLAGS)
    for instance in (1, 2, 3):
        await env.write(instance, "CTRL", 1)
    await env.wait(4)
    master_setup = env.cycle() + 2
    slave_setup = master_setup + max(latency - 2, 0)
    say(f"master run set up in cycle {master_setup}, slave 3 clear in cycle {slave_setup}")
    results = await env.accesses_at((0, rm.address("CTRL"), True, 1, master_setup),
                                    (3, rm.address("CTRL"), True, 0, slave_setup))
    await env.wait(600)
    problems += await expect_halt(env, 3, "sync", event=(0, 0))
    for position in (0, 1, 2):
        problems += await expect_halt(env, position, "halt_in")
    say(f"accesses {[(r.instance, r.setup, r.done, r.error) for r in results]}")
    logs = await env.port_logs()
    started = plays(logs[0], env.test_start)
    if len(started) != 1:
        problems.append(f"{len(started)} events started, expected the one of the first run only")
    await finish(env, [("sync word to an idle slave", problems)])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def error_failed_accesses(dut):
    """pslverr cases of the error table, and that a failed access changes nothing."""
    env = ChainEnv(dut)
    await env.start()
    say = env.say
    host = env.host
    problems = []

    # Fail accesses while idle
    await env.write(0, "FRAME_FIRST", 0x21)
    for instance in (0, 2):
        for addr in (0x070, 0x03C, 0x06C, 0x0A0, 0x002, 0x40C, 0x7FC, 0xFFC):
            result = await env.access(instance, addr, True, 0x5A5A5A5A)
            if not result.error:
                problems.append(f"instance {instance}: write to unmapped 0x{addr:03x} did not fail")
            result = await env.access(instance, addr, False)
            if not result.error:
                problems.append(f"instance {instance}: read of unmapped 0x{addr:03x} did not fail")
        for name in ("ID", "CONFIG", "STATUS", "HALT_EVENT", "EVENTS", "SATURATED"):
            await env.write(instance, name, 0xFFFFFFFF, expect_error=True)
        for name in ("CMD", "COMMIT", "READBACK"):
            value = await env.read(instance, name)
            if value:
                problems.append(f"instance {instance}: read of write-only {name} gave 0x{value:x}")
        await env.write(instance, "CMD", rm.pack("CMD", flip=1), expect_error=True)
        await env.write(instance, "CMD", rm.pack("CMD", abort=1))
        await env.write(instance, "FRAME_FIRST", 0x7F, strb=0x3, expect_error=True)
    if await env.read(0, "FRAME_FIRST") != 0x21:
        problems.append("a partial write changed FRAME_FIRST")
    if await env.read(2, "FLAGS") or await env.read(0, "FLAGS"):
        problems.append("CMD.abort while idle set a flag")

    # Fail writes to locked tables, PAGE and the page in use while running
    host.waveform(0, "pulse", f_mhz=5.0, cycles=2)
    event = good_event(host, 0, repeat=1, last_in_frame=True)
    host.waveform(1, "pulse", f_mhz=2.5, cycles=1)
    await env.drain()
    x0 = await env.read(1, rm.table_address("ELEM", 0, 0))
    wave0 = await env.read(1, rm.table_address("WAVE", 0, bank=0))
    host.run(page=0, frame_first=0, frames=0, irq_mask=ALL_FLAGS)
    await env.drain()
    await env.wait(200)
    status = [rm.unpack("STATUS", word) for word in await read_all(env, "STATUS")]
    ctrl = await read_all(env, "CTRL")
    for position in range(INSTANCES):
        if not status[position]["running"] or not ctrl[position] & 1:
            problems.append(f"instance {position}: CTRL {ctrl[position]}, STATUS "
                            f"{status[position]} 200 cycles after the run was set, after "
                            f"failed accesses and an abort while idle")
    await env.write(1, rm.table_address("ELEM", 0, 0), x0 + 1000, expect_error=True)
    await env.write(1, rm.table_address("ELEM", 5, 2), 1, expect_error=True)
    await env.write(1, rm.table_address("WAVE", 0, bank=0), 0x3FF, expect_error=True)
    await env.write(1, "PAGE", 1, expect_error=True)
    await env.write(0, "PAGE", 1, expect_error=True)
    await env.write(1, "COMMIT", rm.pack("COMMIT", index=9, page=0), expect_error=True)
    await env.write(1, "COMMIT", rm.pack("COMMIT", index=9, page=1))
    await env.write(3, "CMD", rm.pack("CMD", flip=1), expect_error=True)
    if await env.read(1, rm.table_address("ELEM", 0, 0)) != x0:
        problems.append("a refused element write changed x of element 0")
    if await env.read(1, rm.table_address("ELEM", 5, 2)) != 0:
        problems.append("a refused element write disabled element 5")
    if await env.read(1, rm.table_address("WAVE", 0, bank=0)) != wave0:
        problems.append("a refused waveform write changed run 0")
    if await env.read(1, "WAVE_LEN", 0) != event.length:
        problems.append("WAVE_LEN changed after a refused waveform write")

    await env.write(0, "CTRL", 0)
    await env.wait(2 * event.fields["pri"] + 200)
    await finish(env, [("failed accesses", problems)])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def error_run_refused_while_stopping(dut):
    """A write of 1 to CTRL.run fails on the master and a slave while they are stopping."""
    env = ChainEnv(dut)
    await env.start()
    say = env.say
    host = env.host

    # Fill the PRI with the waveform, so that Stopping lasts until T_f
    host.waveform(3, words=[1 << 10 | 39, 0 << 10 | 983])
    host.event(**PROBE, mode="plane", steer_deg=0.0, waveform=3, repeat=1, index=0,
               last_in_frame=True, pri=1024)
    await env.drain()
    problems = []
    if await env.read(0, "WAVE_LEN", 3) != 1024:
        problems.append("WAVE_LEN[3] is not 1024, the stopping window is not as planned")
    host.run(page=0, frame_first=0, frames=1, irq_mask=ALL_FLAGS)
    await env.drain()

    # Catch the stop word in T_f - 4 and write in T_f - 2
    stop_seen = None
    for _ in range(3 * 1024 + 800):
        await FallingEdge(dut.clk)
        if km.sync_fields(int(dut.sync_out.value) & 0xFFF)[0] == km.SYNC_STOP:
            stop_seen = env.cycle()
            break
    if stop_seen is None:
        problems.append("no stop word at the end of the one-frame run")
    else:
        results = await env.accesses_at((0, rm.address("CTRL"), True, 1, stop_seen + 1),
                                        (2, rm.address("CTRL"), True, 1, stop_seen + 1),
                                        (1, rm.address("STATUS"), False, 0, stop_seen + 1))
        say(f"stop word in cycle {stop_seen}; accesses "
            f"{[(r.instance, r.setup, r.done, int(r.error), hex(r.rdata)) for r in results]}")
        for result in results[:2]:
            if not result.error:
                problems.append(f"instance {result.instance}: run write in the stopping window "
                                f"(pready in cycle {result.done}) did not fail")
        status = rm.unpack("STATUS", results[2].rdata)
        if not status["stopping"]:
            problems.append(f"slave 1 STATUS in the same cycle {status}, stopping not set")
    await env.wait(400)
    flags = await read_all(env, "FLAGS")
    ctrl = await read_all(env, "CTRL")
    for position in range(INSTANCES):
        if flags[position] != flag_bits("stopped") or ctrl[position] & 1:
            problems.append(f"instance {position}: FLAGS {flag_names(flags[position])}, CTRL "
                            f"{ctrl[position]} after the stop; expected stopped and run 0")
    await finish(env, [("run refused while stopping", problems)])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def error_idle_and_armed_instances(dut):
    """hv_fault while idle and while armed, CMD.abort while armed, RUN cleared while armed."""
    env = ChainEnv(dut)
    await env.start()
    say = env.say
    problems = []
    for position in range(INSTANCES):
        await env.write(position, "IRQ_MASK", ALL_FLAGS)

    # Raise a fault on idle slave 1: the flag is held but nothing halts
    env.set_fault(1, 1)
    await env.wait(6)
    await env.write(1, "FLAGS", ALL_FLAGS)
    await env.write(1, "CTRL", 1, expect_error=True)
    flags = await env.read(1, "FLAGS")
    halts = await env.read(1, "HALTS", km.FLAG["hv_fault"])
    say(f"idle slave 1 under hv_fault: FLAGS {flag_names(flags)}, HALTS[3] {halts}, halt_out "
        f"0b{int(dut.halt_out.value):04b}")
    if flags != flag_bits("hv_fault") or halts or int(dut.halt_out.value):
        problems.append(f"idle slave 1 under hv_fault: FLAGS {flag_names(flags)}, HALTS[3] "
                        f"{halts}, halt_out 0b{int(dut.halt_out.value):04b}; expected the flag "
                        f"alone and no halt")
    env.set_fault(1, 0)
    await env.wait(6)
    await env.write(1, "FLAGS", ALL_FLAGS)

    # Clear RUN on armed slave 2: back to Idle with no halt
    await env.write(2, "CTRL", 1)
    armed = rm.unpack("STATUS", await env.read(2, "STATUS"))
    await env.write(2, "CTRL", 0)
    await env.wait(4)
    status = rm.unpack("STATUS", await env.read(2, "STATUS"))
    flags = await env.read(2, "FLAGS")
    if not armed["armed"] or status["running"] or flags or int(dut.halt_out.value):
        problems.append(f"slave 2 armed then cleared: STATUS {armed} then {status}, FLAGS "
                        f"{flag_names(flags)}, halt_out 0b{int(dut.halt_out.value):04b}; expected "
                        f"armed, then idle with no flag and no halt")

    # Abort armed slave 3: a halt, which the idle instances do not act on
    await env.write(3, "CTRL", 1)
    await env.write(3, "CMD", rm.pack("CMD", abort=1))
    await env.wait(6)
    problems += await expect_halt(env, 3, "abort", event=(0, 0))
    others = [await env.read(position, "FLAGS") for position in (0, 1, 2)]
    if any(others):
        problems.append(f"idle instances 0 to 2 set {[flag_names(f) for f in others]} after slave "
                        f"3 halted, expected nothing")
    await env.write(3, "FLAGS", ALL_FLAGS)

    # Fault the master while it waits armed for the slaves
    await env.write(0, "CTRL", 1)
    status = rm.unpack("STATUS", await env.read(0, "STATUS"))
    if not status["armed"]:
        problems.append(f"master with no slave armed: STATUS {status}, expected armed")
    env.set_fault(0, 1)
    await env.wait(6)
    problems += await expect_halt(env, 0, "hv_fault", event=(0, 0))
    env.set_fault(0, 0)
    await env.wait(6)
    for position in range(INSTANCES):
        await env.write(position, "FLAGS", ALL_FLAGS)
    await finish(env, [("idle and armed instances", problems)], require_run=False)
