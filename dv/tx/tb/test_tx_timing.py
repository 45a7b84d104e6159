"""Event starts, repeats, frame loops, line triggers and slave sync words."""

import cocotb
from cocotb.triggers import ClockCycles, Timer

import kdb_tx_host as kh
import kdb_tx_model as km
import kdb_tx_regmap as rm
from kdb_tx_env import TxEnv, cover_check, model_check, report, start_cycles, value_at
from kdb_tx_host import TxHost

SLAVE_POSITION = 1
SLAVE_PAGE = 1
SLAVE_EVENTS = (3, 4, 5)
SLAVE_PROBE = dict(geom="phased", pitch_mm=0.25, elements=128, c_mps=1500.0)
SLAVE_PRI = 3000
START_AFTER = 600
CASE_TAIL = 40
ALL_FLAGS = (1 << len(km.FLAG_NAMES)) - 1
HALT_CAUSES = rm.REGISTERS["HALTS"]["count"]
PREPARE_WORD = km.sync_word(km.SYNC_PREPARE, SLAVE_PAGE, SLAVE_EVENTS[0])
START_WORD = km.sync_word(km.SYNC_START, SLAVE_PAGE, SLAVE_EVENTS[1], frame=1)
STOP_WORD = km.sync_word(km.SYNC_STOP)
SECOND_WORDS = (
    ("nothing", 0),
    ("prepare of the same index", PREPARE_WORD),
    ("prepare of another index", km.sync_word(km.SYNC_PREPARE, SLAVE_PAGE, SLAVE_EVENTS[2])),
    ("start", START_WORD),
    ("stop", STOP_WORD),
)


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


# Drive the slave's links
async def send_word(env, cycle, word):
    """Put word on sync_in in cycle, just after the edge that opens it."""
    await env.wait_until(cycle)
    await Timer(100, unit="ps")
    env.dut.sync_in.value = word


async def read_registers(env):
    values = {name: await env.read(rm.address(name))
              for name in ("CTRL", "STATUS", "FLAGS", "HALT_EVENT", "EVENTS")}
    values["HALTS"] = [await env.read(rm.address("HALTS", cause)) for cause in range(HALT_CAUSES)]
    return values


def describe(values):
    status = rm.unpack("STATUS", values["STATUS"])
    event = rm.unpack("HALT_EVENT", values["HALT_EVENT"])
    flags = [name for bit, name in enumerate(km.FLAG_NAMES) if values["FLAGS"] >> bit & 1]
    return (f"CTRL.run {values['CTRL'] & 1}, running {status['running']}, armed "
            f"{status['armed']}, FLAGS {flags}, HALT_EVENT valid {event['valid']} cause "
            f"{event['cause']} page {event['page']} index {event['index']}, EVENTS "
            f"{values['EVENTS']}, HALTS {values['HALTS']}")


async def second_word_case(env, host, say, label, second, first_case):
    """One case from reset: the prepare word in P, second in P + 1, a start and a stop later."""
    if not first_case:
        await env.reset()
        host.forget()

    # Load three events and arm the slave
    host.waveform(0, "pulse", f_mhz=2.5, cycles=4)
    for number, index in enumerate(SLAVE_EVENTS):
        host.event(**SLAVE_PROBE, mode="focused", focus_mm=(30.0, -20.0 + 20.0 * number),
                   index=index, page=SLAVE_PAGE, pri=SLAVE_PRI, trigger_us=1.0,
                   last_in_frame=(index == SLAVE_EVENTS[-1]))
    host.run(page=SLAVE_PAGE, frames=0, irq_mask=ALL_FLAGS)
    await env.drain()
    before = await read_registers(env)

    # Send the prepare word and the second word, with a STATUS read that samples P + 1
    prepare = env.cycle() + 6
    await env.wait_until(prepare - 1)
    status_read = cocotb.start_soon(env.read(rm.address("STATUS")))
    await send_word(env, prepare, PREPARE_WORD)
    await send_word(env, prepare + 1, second)
    await send_word(env, prepare + 2, 0)
    await status_read

    # Send a start word and a stop word one PRI later
    start = prepare + START_AFTER
    stop = start + SLAVE_PRI
    await send_word(env, start, START_WORD)
    await send_word(env, start + 1, 0)
    await send_word(env, stop, STOP_WORD)
    await send_word(env, stop + 1, 0)
    await env.wait_until(stop + CASE_TAIL)
    after = await read_registers(env)
    end = env.cycle()
    say(f"case {label}: P = {prepare}, second word 0x{second:03x}, start word in P + "
        f"{START_AFTER}, stop word in P + {START_AFTER + SLAVE_PRI}, then {describe(after)}")
    return dict(label=label, second=second, prepare=prepare, start=start, stop=stop, end=end,
                before=before, after=after)


# Check one case against the specified outcome
def driven_cycles(log, first, last):
    return sorted({cycle for trace in log.elements for cycle, level in trace
                   if level and first <= cycle <= last})


def changes_within(trace, first, last):
    return [(cycle, value) for cycle, value in trace if first <= cycle <= last]


def check_second_word_case(log, model, case):
    problems = []
    label = case["label"]
    prepare, start, stop, end = case["prepare"], case["start"], case["stop"], case["end"]
    before, after = case["before"], case["after"]
    halted = case["second"] != 0
    name = f"case {label}"

    # Check the words that reached sync_in
    planned = [(prepare, PREPARE_WORD), (start, START_WORD), (stop, STOP_WORD)]
    if halted:
        planned.insert(1, (prepare + 1, case["second"]))
    trace = log.trace("sync_in")
    seen = [(cycle, value_at(trace, cycle)) for cycle in range(prepare, end + 1)
            if value_at(trace, cycle)]
    if seen != planned:
        problems.append(f"{name}: sync_in words {seen}, planned {planned}")

    # Check STATUS sampled in P + 1 and ready_out around the prepare word
    sampled = [access for access in log.accesses
               if not access.write and access.addr == rm.address("STATUS")
               and access.setup + 1 == prepare + 1]
    if not sampled:
        problems.append(f"{name}: no STATUS read sampled P + 1")
    elif (rm.unpack("STATUS", sampled[0].rdata)["armed"], sampled[0].rdata & 1) != (1, 1):
        problems.append(f"{name}: STATUS in P + 1 reads {rm.unpack('STATUS', sampled[0].rdata)}, "
                        f"expected running and armed")
    ready = [value_at(log.trace("ready_out"), cycle) for cycle in (prepare, prepare + 1)]
    if ready != [1, 0]:
        problems.append(f"{name}: ready_out {ready} in P and P + 1, expected [1, 0]")

    # Compare the model's halts and starts of the case with the specified ones
    model_halts = [(cycle - prepare, cause) for cycle, cause in model.halts
                   if prepare <= cycle <= end]
    model_starts = [(started.cycle - prepare, started.page, started.index)
                    for started in model.starts if prepare <= started.cycle <= end]
    wanted_halts = [(2, "sync")] if halted else []
    wanted_starts = [] if halted else [(START_AFTER + 4, SLAVE_PAGE, SLAVE_EVENTS[0])]
    if (model_halts, model_starts) != (wanted_halts, wanted_starts):
        problems.append(f"{name}: model halts {model_halts} and starts {model_starts} relative "
                        f"to P, expected {wanted_halts} and {wanted_starts}")

    added = [late - early for early, late in zip(before["HALTS"], after["HALTS"])]
    event = rm.unpack("HALT_EVENT", after["HALT_EVENT"])
    status = rm.unpack("STATUS", after["STATUS"])
    driven = driven_cycles(log, prepare, end)
    if halted:
        # Check the halt in P + 2, then that the later words are ignored
        halt_out = changes_within(log.trace("halt_out"), prepare, end)
        if value_at(log.trace("halt_out"), prepare + 2) != 0 or halt_out != [(prepare + 3, 1)]:
            problems.append(f"{name}: halt_out changes {halt_out} from P, expected a rise in "
                            f"P + 3 = {prepare + 3} and no fall")
        if changes_within(log.trace("ready_out"), prepare + 2, end):
            problems.append(f"{name}: ready_out moved after P + 1 on a halted slave")
        if after["FLAGS"] != 1 << km.FLAG["sync"]:
            problems.append(f"{name}: FLAGS 0x{after['FLAGS']:03x}, expected sync alone")
        wanted = [int(cause == km.FLAG["sync"]) for cause in range(HALT_CAUSES)]
        if added != wanted:
            problems.append(f"{name}: HALTS went up by {added}, expected {wanted}")
        if (event["valid"], event["cause"], event["page"], event["index"]) != (
                1, km.FLAG["sync"], SLAVE_PAGE, SLAVE_EVENTS[0]):
            problems.append(f"{name}: HALT_EVENT {event}, expected sync on page {SLAVE_PAGE} "
                            f"index {SLAVE_EVENTS[0]}")
        if after["CTRL"] & 1 or status["running"] or after["EVENTS"] != before["EVENTS"]:
            problems.append(f"{name}: CTRL.run {after['CTRL'] & 1}, running "
                            f"{status['running']}, EVENTS {after['EVENTS']} after the halt")
        if driven or changes_within(log.trace("tx_active"), prepare, end):
            problems.append(f"{name}: elements driven in {len(driven)} cycles from P + "
                            f"{driven[0] - prepare if driven else '-'}, expected none")
        if changes_within(log.trace("line_trigger"), prepare, end):
            problems.append(f"{name}: line_trigger pulsed after the halt")
        return problems

    # Check that the control case fires its event at T = start + 4 and stops
    if changes_within(log.trace("halt_out"), prepare, end):
        problems.append(f"{name}: halt_out moved, expected no halt")
    if not driven or driven[0] < start + 4:
        problems.append(f"{name}: first element drive "
                        f"{driven[0] - prepare if driven else None} cycles after P, expected "
                        f"at or after T = P + {START_AFTER + 4}")
    if any(added) or event["valid"] or after["FLAGS"] != 1 << km.FLAG["stopped"]:
        problems.append(f"{name}: HALTS went up by {added}, HALT_EVENT {event}, FLAGS "
                        f"0x{after['FLAGS']:03x}, expected stopped alone and no halt")
    if after["EVENTS"] - before["EVENTS"] != 1 or status["running"]:
        problems.append(f"{name}: EVENTS went up by {after['EVENTS'] - before['EVENTS']}, "
                        f"running {status['running']}, expected one event and a stop")
    return problems


@cocotb.test(timeout_time=400, timeout_unit="us")
async def slave_second_word_after_prepare(dut):
    """A lone slave gets a second word in the cycle after its first prepare word: nothing, a
    prepare of the same or another index, a start or a stop, then a start and a stop."""
    say = dut._log.info
    env = TxEnv(dut, position=SLAVE_POSITION, master=0)
    await env.start()
    host = TxHost(env.bus, positions=[SLAVE_POSITION])
    cases = []
    for number, (label, second) in enumerate(SECOND_WORDS):
        cases.append(await second_word_case(env, host, say, label, second, number == 0))

    # Replay with the logged links and check each case
    log = await env.port_log()
    system, differences = model_check(log, say, links=True)
    problems = []
    for case in cases:
        found = check_second_word_case(log, system.models[0], case)
        say(f"case {case['label']}: {len(found)} problems")
        problems += found
    report(say, "ports against the model", differences)
    report(say, "second word after the prepare word", problems)
    assert not problems and not differences
