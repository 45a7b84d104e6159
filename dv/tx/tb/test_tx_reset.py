"""Resets of one instance in mid-traffic."""

import os
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotb.utils import get_sim_time

import kdb_tx_model as km
import kdb_tx_regmap as rm
from kdb_tx_env import (CLOCK_PS, PORTS, UNKNOWN, TxEnv, cover_check, model_check, report,
                        start_cycles, value_at)
from kdb_tx_host import TxHost

PROBE = dict(geom="phased", pitch_mm=0.25, elements=64, c_mps=1500.0)
WATCHDOG_POLLS = 200
VERSION_1_0 = 0x0000_0100


def load(host):
    host.waveform(0, "pulse", f_mhz=2.5, cycles=4)
    return [host.event(**PROBE, mode="focused", focus_mm=(30.0, -20.0 + 20.0 * index),
                       index=index, pri=2400, trigger_us=1.0, last_in_frame=(index == 2))
            for index in range(3)]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def reset_mid_traffic_then_first_cycle_access(dut):
    """rst_n falls while elements drive, then an access starts in the first cycle out of reset."""
    say = dut._log.info
    env = TxEnv(dut)
    await env.start()
    host = TxHost(env.bus)
    events = load(host)
    host.run(frames=0)
    await env.drain()
    say(f"run until stopped from cycle {env.cycle()}")

    # Pull rst_n low between edges while the second event plays
    for _ in range(WATCHDOG_POLLS):
        starts = start_cycles(await env.port_log())
        if len(starts) >= 2:
            break
        await ClockCycles(dut.clk, 50)
    assert len(starts) >= 2, f"watchdog: {len(starts)} events started in {WATCHDOG_POLLS * 53} cycles"
    second = starts[1]
    await env.wait_until(second + 150)
    await Timer(700, unit="ps")
    dut.rst_n.value = 0
    reset_cycle = env.cycle()
    say(f"rst_n low in cycle {reset_cycle}, {reset_cycle - second} cycles after an event start")
    await ClockCycles(dut.clk, 5)

    # Release and queue an ID read one cycle before the block leaves reset
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    release = env.cycle()
    out_of_reset = release + 2
    await RisingEdge(dut.clk)
    await Timer(1000, unit="ps")
    read_id = cocotb.start_soon(env.read(rm.address("ID")))
    await read_id
    version = await env.read(rm.address("VERSION"))
    say(f"ID and VERSION read after the release in cycle {release}, VERSION 0x{version:08x}")
    await ClockCycles(dut.clk, 4)

    # Reload the cleared tables and replay the kept descriptors
    host.forget()
    host.waveform(0, "pulse", f_mhz=2.5, cycles=4)
    x_mm, z_mm = events[0].x_mm, events[0].z_mm
    host.element_table(x_mm, z_mm)
    host.run(frames=1)
    await env.drain()
    await ClockCycles(dut.clk, 3 * 2400 + 800)
    await env.read(rm.address("EVENTS"))

    # Check the pulsers in the cycle rst_n fell, and the other outputs two edges later
    log = await env.port_log()
    problems = []
    entry = reset_cycle + km.RESET_ENTRY
    driving = [e for e in range(64) if value_at(log.elements[e], reset_cycle)]
    if driving:
        problems.append(f"elements {driving[:8]} still driven in the cycle rst_n fell ({reset_cycle})")
    if value_at(log.trace("tx_active"), reset_cycle) != 0:
        problems.append(f"tx_active is 1 in the cycle rst_n fell ({reset_cycle}), expected 0")
    for cycle in range(reset_cycle, entry):
        if value_at(log.trace("halt_out"), cycle) != 0:
            problems.append(f"halt_out is 1 in cycle {cycle}, before the block is in reset "
                            f"({entry})")
    expected = {"sync_out": 0, "ready_out": 0, "halt_out": 1, "irq": 0, "line_trigger": 0}
    for name, value in expected.items():
        seen = value_at(log.trace(name), entry)
        if seen != value:
            problems.append(f"{name} is {seen} in the first cycle in reset ({entry}), expected {value}")
    before = [e for e in range(64) if [v for c, v in log.elements[e] if c <= reset_cycle - 1][-1]]
    say(f"{len(before)} elements drove in the cycle before the reset, {len(driving)} in its cycle")
    points = {"elements_driving_before_reset": len(before),
              "access_in_first_cycle_out_of_reset": int(any(a.setup == out_of_reset for a in log.accesses)),
              "events_from_kept_descriptors": len([c for c in start_cycles(log) if c > out_of_reset])}
    problems += cover_check(say, "reset_mid_traffic_then_first_cycle_access", points)
    access = next((a for a in log.accesses if a.setup >= release), None)
    if access is None or access.setup != out_of_reset:
        problems.append(f"the ID read was set up in cycle {access.setup if access else None}, "
                        f"not in the first cycle out of reset ({out_of_reset})")
    elif (access.done, access.rdata, access.error) != (out_of_reset + 2, 0x4B445458, False):
        problems.append(f"ID read set up in cycle {access.setup}: expected done in "
                        f"{out_of_reset + 2} with 0x4b445458, seen done in {access.done} with "
                        f"0x{access.rdata:08x}, pslverr {int(access.error)}")
    version_read = next((a for a in log.accesses if a.setup > out_of_reset), None)
    if version_read is None or version_read.addr != rm.address("VERSION"):
        problems.append("no VERSION read followed the ID read")
    elif (version_read.rdata, version_read.error) != (VERSION_1_0, False):
        problems.append(f"VERSION read 0x{version_read.rdata:08x}, pslverr {int(version_read.error)}, "
                        f"expected 0x{VERSION_1_0:08x} (major 1, minor 0)")
    halt_drop = [c for c, v in log.trace("halt_out") if v == 0 and c > release]
    if not halt_drop or halt_drop[0] != out_of_reset + 1:
        problems.append(f"halt_out fell in cycle {halt_drop[:1]}, expected {out_of_reset + 1}")
    later = [c for c in start_cycles(log) if c > out_of_reset]
    if len(later) != 3:
        problems.append(f"{len(later)} events after the reset from the kept descriptors, expected 3")
    _, differences = model_check(log, say)
    report(say, "ports against the model", differences)
    report(say, "reset", problems)
    assert not problems and not differences


async def after_edge(dut, delay_ps=100):
    await RisingEdge(dut.clk)
    await Timer(delay_ps, unit="ps")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def fault_pulse_ending_in_reset_and_fault_high_at_release(dut):
    """hv_fault ends while the block is in reset, then is still high one edge after rst_n is
    sampled high."""
    say = dut._log.info
    env = TxEnv(dut)
    await env.start()
    fault_bit = 1 << rm.field("STATUS", "fault")["lsb"]
    flag_bit = 1 << rm.field("FLAGS", "hv_fault")["lsb"]
    problems = []

    # Case 1: a pulse that rises just before rst_n falls and ends after edge a + 1
    await after_edge(dut)
    dut.hv_fault.value = 1
    pulse_rise = env.cycle()
    await Timer(500, unit="ps")
    dut.rst_n.value = 0
    reset_low = env.cycle()
    await ClockCycles(dut.clk, 2)
    await Timer(700, unit="ps")
    dut.hv_fault.value = 0
    await env.release()
    say(f"pulse from cycle {pulse_rise}, rst_n low from cycle {reset_low}, pulse ended in reset, "
        f"released in cycle {env.cycle()}")
    status = await env.read(rm.address("STATUS"))
    flags = await env.read(rm.address("FLAGS"))
    if status & fault_bit or flags & flag_bit:
        problems.append(f"a pulse that ended in reset left STATUS 0x{status:08x}, FLAGS 0x{flags:08x}")

    # Case 2: hv_fault high through the reset and at edge r + 1, low 1 ns later
    # It counts as a pulse that rises in the first cycle after reset, so the level
    # rises at r + 3, the cycle that the read below samples.
    await after_edge(dut)
    dut.rst_n.value = 0
    await after_edge(dut)
    dut.hv_fault.value = 1
    await ClockCycles(dut.clk, 4)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    release = env.cycle()
    await ClockCycles(dut.clk, 1)
    await after_edge(dut, 1000)
    dut.hv_fault.value = 0
    fall = env.cycle()
    status_high = await env.read(rm.address("STATUS"))
    say(f"hv_fault high through the release in cycle {release}, low from cycle {fall}")
    await ClockCycles(dut.clk, 10)

    # Hold hv_fault high across a third release, for a refused CTRL.run write
    await after_edge(dut)
    dut.rst_n.value = 0
    await after_edge(dut)
    dut.hv_fault.value = 1
    await env.release()
    await env.write(rm.address("CTRL"), 1, error_expected=True)
    ctrl = await env.read(rm.address("CTRL"))
    await after_edge(dut)
    dut.hv_fault.value = 0
    await ClockCycles(dut.clk, 10)
    flags_after = await env.read(rm.address("FLAGS"))
    await env.write(rm.address("FLAGS"), flag_bit)
    flags_cleared = await env.read(rm.address("FLAGS"))
    status_low = await env.read(rm.address("STATUS"))
    if not status_high & fault_bit:
        problems.append(f"STATUS 0x{status_high:08x} without the fault level in cycle r + 3")
    if ctrl & 1:
        problems.append("CTRL.run set while the fault level was high")
    if not flags_after & flag_bit or flags_cleared & flag_bit or status_low & fault_bit:
        problems.append(f"after the fault: FLAGS 0x{flags_after:08x}, after the clear 0x{flags_cleared:08x}, "
                        f"STATUS 0x{status_low:08x}")

    # A run from the kept tables afterwards, which also gives the model its latencies
    host = TxHost(env.bus)
    load(host)
    host.run(frames=1)
    await env.drain()
    await ClockCycles(dut.clk, 3 * 2400 + 800)
    await env.read(rm.address("EVENTS"))

    # Compare the ports and every APB response with the model
    log = await env.port_log()
    fault_spans = log.level_spans("hv_fault")
    reset_spans = log.level_spans("rst_n", 0)
    say(f"hv_fault high in cycles {fault_spans}, rst_n low in cycles {reset_spans}")
    ended_in_reset = any(low + 1 <= end <= last for _, end in fault_spans for low, last in reset_spans)
    high_at_release = any(start <= last + 1 <= end for start, end in fault_spans for _, last in reset_spans)
    points = {"fault_ending_in_reset": int(ended_in_reset),
              "fault_high_at_release": int(high_at_release),
              "events_after_the_faults": len(start_cycles(log))}
    problems += cover_check(say, "fault_pulse_ending_in_reset_and_fault_high_at_release", points)
    _, differences = model_check(log, say)
    report(say, "ports against the model", differences)
    report(say, "fault at reset", problems)
    assert not problems and not differences


# Low pulse of rst_n that no edge samples
# The clamp's clear is released at the second edge after rst_n rises and the pulser flops load
# at the edge after that, so the ports stay low in the cycle of the pulse and the two after it.
CLEAR_CYCLES = 3
WATCHED = ("tx_p", "tx_n", "tx_active", "line_trigger", "line_event", "sync_out", "ready_out",
           "halt_out", "irq", "s_apb_pready")
CLEARED = ("tx_p", "tx_n", "tx_active")
ALL_FLAGS = (1 << len(km.FLAG_NAMES)) - 1
WINDOW_BEFORE = 6
WINDOW_AFTER = 12
CHECK_BEFORE = 2
CHECK_AFTER = 8
RUN_FRAMES = 2
FRAME_EVENTS = 2
PULSE_PRI = 2400


def squeeze(points):
    """Change list with one entry per time and no repeated value."""
    merged = []
    for time, value in points:
        if merged and merged[-1][0] == time:
            merged[-1] = (time, value)
        else:
            merged.append((time, value))
        if len(merged) > 1 and merged[-1][1] == merged[-2][1]:
            merged.pop()
    return merged


def read_port(dut, name):
    text = str(getattr(dut, name).value)
    return int(text, 2) if set(text) <= {"0", "1"} else UNKNOWN


def pulsers(dut):
    return tuple(read_port(dut, name) for name in CLEARED)


class PortTimes:
    """Changes of some top-level ports with their times in ps, and the rising edges of clk."""

    def __init__(self, dut, names):
        self.dut = dut
        self.names = names
        self.initial = {}
        self.changes = {name: [] for name in names}
        self.edges = []
        self.tasks = []

    def start(self):
        self.since = int(get_sim_time("ps"))
        self.initial = {name: read_port(self.dut, name) for name in self.names}
        self.tasks = [cocotb.start_soon(self._edges())]
        self.tasks += [cocotb.start_soon(self._watch(name)) for name in self.names]

    def stop(self):
        for task in self.tasks:
            task.cancel()

    async def _edges(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.edges.append(int(get_sim_time("ps")))

    async def _watch(self, name):
        signal = getattr(self.dut, name)
        while True:
            await signal.value_change
            self.changes[name].append((int(get_sim_time("ps")), read_port(self.dut, name)))

    def timeline(self, name, start, end):
        """(time, value) of one port from start to before end."""
        value = self.initial[name]
        points = []
        for time, new in self.changes[name]:
            if time <= start:
                value = new
            elif time < end:
                points.append((time, new))
        return squeeze([(start, value)] + points)


class ClearedView:
    """The model's ports with the pulsers and tx_active held low for CLEAR_CYCLES cycles."""

    def __init__(self, model, first):
        self.model = model
        self.first = first

    def _clear(self, changes):
        end = self.first + CLEAR_CYCLES
        kept = [item for item in changes if item[0] < self.first]
        kept += [(self.first, 0), (end, value_at(changes, end))]
        kept += [item for item in changes if item[0] > end]
        return squeeze(kept)

    def trace(self, name):
        changes = self.model.trace(name)
        return self._clear(changes) if name == "tx_active" else changes

    def element_changes(self):
        return [self._clear(changes) for changes in self.model.element_changes()]


def run_values(model):
    """Value of each watched port in a cycle, as the model gives the run without the pulse."""
    elements = model.element_changes()

    def vector(level):
        return lambda cycle: sum(1 << element for element, changes in enumerate(elements)
                                 if value_at(changes, cycle) == level)

    values = {"tx_p": vector(km.LEVEL_POS), "tx_n": vector(km.LEVEL_NEG)}
    for name in PORTS:
        values[name] = lambda cycle, changes=model.trace(name): value_at(changes, cycle)
    return values


def expected_timeline(values, first, last, pulse_cycle, fall_ps, cleared):
    """(time, value) of one port over cycles first to last around the pulse."""
    points = []
    for cycle in range(first, last + 1):
        if cleared and pulse_cycle < cycle < pulse_cycle + CLEAR_CYCLES:
            continue
        points.append((cycle * CLOCK_PS, values(cycle)))
        if cleared and cycle == pulse_cycle:
            points.append((fall_ps, 0))
    return squeeze(points)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def reset_pulse_between_edges_mid_event(dut):
    """rst_n pulses low inside the low phase of clk while elements drive, with no edge sampling
    it, in the first of two frames."""
    say = dut._log.info
    seed = int(os.environ.get("KDB_SEED", "1"))
    generator = random.Random(seed)
    env = TxEnv(dut)
    await env.start()
    host = TxHost(env.bus)
    host.waveform(0, "pulse", f_mhz=2.5, cycles=4)
    for index in range(FRAME_EVENTS):
        host.event(**PROBE, mode="focused", focus_mm=(30.0, 10.0 * (2 * index - 1)), index=index,
                   pri=PULSE_PRI, trigger_us=1.0, last_in_frame=(index == FRAME_EVENTS - 1))
    host.run(frames=RUN_FRAMES, irq_mask=ALL_FLAGS)
    await env.drain()
    say(f"seed {seed}: run of {RUN_FRAMES} frames of {FRAME_EVENTS} events from cycle {env.cycle()}")

    # Wait for the second event to start
    for _ in range(WATCHDOG_POLLS):
        starts = start_cycles(await env.port_log())
        if len(starts) >= 2:
            break
        await ClockCycles(dut.clk, 50)
    assert len(starts) >= 2, f"watchdog: {len(starts)} events started in {WATCHDOG_POLLS * 53} cycles"

    # Choose the pulse cycle in the event and its fall and rise in the low phase of clk
    offset = generator.randrange(200, 501)
    fall_after = generator.randrange(50, 600)
    width = generator.randrange(50, CLOCK_PS // 2 - 100 - fall_after)
    pulse_cycle = starts[1] + offset
    watch = PortTimes(dut, WATCHED)
    await env.wait_until(pulse_cycle - WINDOW_BEFORE)
    watch.start()
    await env.wait_until(pulse_cycle)
    opening_edge = int(get_sim_time("ps"))

    # Pulse rst_n between the falling edge of clk and the next rising edge
    await Timer(CLOCK_PS // 2 + fall_after, unit="ps")
    clock_at_fall = str(dut.clk.value)
    before = pulsers(dut)
    fall_ps = int(get_sim_time("ps"))
    dut.rst_n.value = 0
    await Timer(1, unit="ps")
    after_fall = pulsers(dut)
    await Timer(width - 1, unit="ps")
    clock_at_rise = str(dut.clk.value)
    rise_ps = int(get_sim_time("ps"))
    dut.rst_n.value = 1
    await Timer(1, unit="ps")
    after_rise = pulsers(dut)
    say(f"rst_n low from {fall_ps} to {rise_ps} ps in cycle {pulse_cycle}, T_1 + {offset}, "
        f"edges at {opening_edge} and {opening_edge + CLOCK_PS} ps")
    await env.wait_until(pulse_cycle + WINDOW_AFTER + 1)
    watch.stop()

    # Let the run end and read its state
    await env.wait_until(starts[0] + RUN_FRAMES * FRAME_EVENTS * PULSE_PRI + 800)
    state = {name: await env.read(rm.address(name))
             for name in ("CTRL", "STATUS", "FLAGS", "HALT_EVENT", "EVENTS", "FRAMES_STARTED")}
    halts = [await env.read(rm.address("HALTS", cause)) for cause in range(7)]
    say("after the run: " + ", ".join(f"{name} 0x{value:08x}" for name, value in state.items())
        + f", HALTS {halts}")

    # Replay the log, which never samples the pulse, on the model
    log = await env.port_log()
    system, differences = model_check(log, say, view=lambda model: ClearedView(model, pulse_cycle))
    values = run_values(system.models[0])
    problems = []
    driven = {cycle - pulse_cycle: bin(values["tx_p"](cycle) | values["tx_n"](cycle)).count("1")
              for cycle in range(pulse_cycle - 1, pulse_cycle + CLEAR_CYCLES + 1)}
    say(f"elements that the run without the pulse drives, by cycle from the pulse: {driven}")

    # Check the clock phase at the pulse and that the log never saw rst_n low
    if clock_at_fall != "0" or clock_at_rise != "0":
        problems.append(f"clk is {clock_at_fall} at the fall and {clock_at_rise} at the rise of "
                        f"rst_n, expected the low phase")
    sampled = [edge for edge in watch.edges if fall_ps <= edge <= rise_ps]
    if opening_edge != pulse_cycle * CLOCK_PS or sampled:
        problems.append(f"edges {sampled} sample the pulse, cycle {pulse_cycle} opens at "
                        f"{opening_edge} ps")
    lows = [cycle for cycle, level in log.trace("rst_n") if level == 0]
    if len(lows) != 1:
        problems.append(f"the port log shows rst_n low from cycles {lows}, expected only the "
                        f"reset at the start")

    # Check that the pulse met a drive that the model continues past the clear
    if not ((before[0] or before[1]) and before[2] == 1):
        problems.append(f"tx_p {before[0]:016x} tx_n {before[1]:016x} tx_active {before[2]} as "
                        f"rst_n fell, the clear check is void")
    hidden = [cycle for cycle in (pulse_cycle - 1, pulse_cycle + 1, pulse_cycle + CLEAR_CYCLES)
              if not (values["tx_p"](cycle) or values["tx_n"](cycle))
              or values["tx_active"](cycle) != 1]
    if hidden:
        problems.append(f"the model drives nothing in cycles {hidden}, the release check is void")
    if after_fall != (0, 0, 0) or after_rise != (0, 0, 0):
        problems.append(f"tx_p, tx_n, tx_active 1 ps after the fall {after_fall}, after the rise "
                        f"{after_rise}, expected zero")

    # Check every port at every edge around the pulse against the model
    first, last = pulse_cycle - CHECK_BEFORE, pulse_cycle + CHECK_AFTER
    for name in WATCHED:
        if name == "s_apb_pready":
            continue
        cleared = name in CLEARED
        for cycle in range(first, last + 1):
            want = 0 if cleared and 0 <= cycle - pulse_cycle < CLEAR_CYCLES else values[name](cycle)
            seen = value_at(log.trace(name), cycle)
            if seen != want:
                problems.append(f"{name} in cycle {cycle} (pulse + {cycle - pulse_cycle}): "
                                f"expected 0x{want:x}, seen 0x{seen:x}")
    accesses = [a.setup for a in log.accesses if first - 2 <= a.setup <= last]
    if accesses:
        problems.append(f"APB accesses set up in cycles {accesses}, the window must be idle")

    # Check when each port changed, the clear at the fall of rst_n and all else at rising edges
    first, last = pulse_cycle - WINDOW_BEFORE + 1, pulse_cycle + WINDOW_AFTER
    for name in WATCHED:
        seen = watch.timeline(name, first * CLOCK_PS, (last + 1) * CLOCK_PS)
        if name == "s_apb_pready":
            want = [(first * CLOCK_PS, 0)]
        else:
            want = expected_timeline(values[name], first, last, pulse_cycle, fall_ps,
                                     name in CLEARED)
        if seen != want:
            problems.append(f"{name} changes at (ps, value) {[(t, hex(v)) for t, v in seen]}, "
                            f"expected {[(t, hex(v)) for t, v in want]}")
        off_edge = [time for time, _ in watch.changes[name] if time > watch.since
                    and time not in watch.edges and not (name in CLEARED and time == fall_ps)]
        if off_edge:
            problems.append(f"{name} changes between rising edges at {off_edge[:4]} ps")

    # Check that the run ended with its stop and no halt
    stopped = 1 << km.FLAG["stopped"]
    words = [km.sync_fields(word)[0] for cycle, word in log.words("sync_out")
             if cycle >= starts[0] - 4]
    if words != [km.SYNC_START] * (RUN_FRAMES * FRAME_EVENTS) + [km.SYNC_STOP]:
        problems.append(f"sync_out commands from the first start {words}, expected "
                        f"{RUN_FRAMES * FRAME_EVENTS} starts and a stop")
    expected_state = {"CTRL": 0, "FLAGS": stopped, "HALT_EVENT": 0,
                      "EVENTS": RUN_FRAMES * FRAME_EVENTS, "FRAMES_STARTED": RUN_FRAMES}
    for name, value in expected_state.items():
        if state[name] != value:
            problems.append(f"{name} reads 0x{state[name]:08x} after the run, expected 0x{value:08x}")
    status = rm.unpack("STATUS", state["STATUS"])
    if status["running"] or status["stopping"] or status["fault"] or status["tx_active"]:
        problems.append(f"STATUS after the run {status}")
    if any(halts):
        problems.append(f"HALTS {halts} after the run, expected none")
    raised = [cycle for cycle, value in log.trace("halt_out") if value == 1 and cycle > starts[0]]
    if raised:
        problems.append(f"halt_out rises in cycles {raised} during the run")

    report(say, "ports against the model", differences)
    report(say, "reset pulse between edges", problems)
    assert not problems and not differences
