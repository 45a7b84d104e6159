"""Reset in mid-traffic and an access in the first cycle after reset."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer

import kdb_tx_model as km
import kdb_tx_regmap as rm
from kdb_tx_env import TxEnv, cover_check, model_check, report, start_cycles, value_at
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
