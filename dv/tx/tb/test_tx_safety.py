"""High-voltage fault clamp, with the clock running and held, on four instances."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import kdb_tx_model as km
import kdb_tx_regmap as rm
from kdb_tx_chain_env import (ALL_FLAGS, CLOCK_PS, INSTANCES, PROBE, ChainEnv, any_drive,
                              clear_all, expect_halt, finish, flag_names, outputs, plays, read_all,
                              value_at)

TIMEOUT_US = 2000
LONG_RUNS = [1 << 10 | 1023, 2 << 10 | 1023, 1 << 10 | 1023]
PRI = 3300
LEVEL_READS = 4
SECOND_PULSE_PS = (625, 1875)


async def load_long(env):
    """A plane wave at 0 degrees with 3,072 clocks of long runs, so every element drives for long."""
    env.host.waveform(3, words=LONG_RUNS)
    setup = env.host.event(**PROBE, mode="plane", steer_deg=0.0, waveform=3, repeat=1, index=0,
                           last_in_frame=True, pri=PRI)
    await env.drain()
    return setup


async def edges_until_halt(env, instance, limit=8):
    """Rising edges from now until halt_out of the instance reads 1 after one."""
    for edge in range(1, limit + 1):
        await RisingEdge(env.dut.clk)
        await Timer(1, unit="ps")
        if int(env.dut.halt_out.value) >> instance & 1:
            return edge
    return None


async def fault_and_recover(env, instance, setup, when, problems, halts):
    """Raise hv_fault on one instance while every element drives, check the clamp and the refusals."""
    dut = env.dut
    say = env.say
    env.host.run(page=0, frame_first=0, frames=0, irq_mask=ALL_FLAGS)
    await env.drain()
    await env.wait(900)

    # Place the fault edge
    tx_p, tx_n, active = outputs(dut, instance)
    if when == "mid":
        await RisingEdge(dut.clk)
        await Timer(1250 - 7, unit="ps")
    elif when == "late":
        await RisingEdge(dut.clk)
        await Timer(2500 - 10, unit="ps")
    elif when == "held":
        await env.hold_clock()
        await Timer(5000, unit="ps")
    tx_p, tx_n, active = outputs(dut, instance)
    before = (tx_p, tx_n, active)
    env.set_fault(instance, 1)
    await Timer(1, unit="ps")
    after = outputs(dut, instance)
    say(f"fault {when}: instance {instance} before the fault tx_p {before[0]:016x} tx_n "
        f"{before[1]:016x} tx_active {before[2]}, 1 ps after it {after[0]:016x} {after[1]:016x} "
        f"{after[2]}")
    if not (before[0] or before[1]) or not before[2]:
        problems.append(f"fault {when}: instance {instance} drove nothing before the fault, the "
                        f"clamp check is void")
    if after != (0, 0, 0):
        problems.append(f"fault {when}: instance {instance} outputs not cleared 1 ps after "
                        f"hv_fault rose: tx_p {after[0]:016x} tx_n {after[1]:016x} tx_active "
                        f"{after[2]}")
    others = [outputs(dut, p) for p in range(INSTANCES) if p != instance]
    if when == "held":
        await Timer(20000, unit="ps")
        still = outputs(dut, instance)
        if still != (0, 0, 0):
            problems.append(f"fault with the clock held: instance {instance} outputs came back "
                            f"within 20 ns")
        if [outputs(dut, p) for p in range(INSTANCES) if p != instance] != others:
            problems.append("fault with the clock held: another instance's outputs changed "
                            "with no clock edge")
        if int(dut.clk.value):
            problems.append("the clock was not held low")
        env.release_clock()

    # Count the edges to the halt
    edge = await edges_until_halt(env, instance)
    say(f"fault {when}: halt_out of instance {instance} high after rising edge {edge} from the "
        f"fault")
    if edge is None or edge > 3:
        problems.append(f"fault {when}: halt_out of instance {instance} high after edge {edge}, "
                        f"expected by the third rising edge")
    elif edge != 3:
        problems.append(f"fault {when}: halt_out of instance {instance} high after edge {edge}, "
                        f"the specification gives the third rising edge")

    # Check that the others clamp two cycles after halt_out
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    for position in range(INSTANCES):
        tx_p, tx_n, active = outputs(dut, position)
        if tx_p or tx_n or active:
            problems.append(f"fault {when}: instance {position} still drives 2 cycles after "
                            f"halt_out of instance {instance} rose")
    await env.wait(20)

    # Try to clear the flag and to run while the level is high
    status = rm.unpack("STATUS", await env.read(instance, "STATUS"))
    await env.write(instance, "FLAGS", 1 << km.FLAG["hv_fault"])
    flags = await env.read(instance, "FLAGS")
    refused = await env.write(instance, "CTRL", 1, expect_error=True)
    ctrl = await env.read(instance, "CTRL")
    say(f"fault {when}: STATUS.fault {status['fault']}, FLAGS after a clear {flag_names(flags)}, "
        f"run write pslverr {int(refused.error)}, CTRL {ctrl}")
    if not status["fault"]:
        problems.append(f"fault {when}: STATUS.fault 0 while hv_fault is high")
    if not flags >> km.FLAG["hv_fault"] & 1:
        problems.append(f"fault {when}: the hv_fault flag cleared while the level is high")
    if ctrl & 1:
        problems.append(f"fault {when}: CTRL.run set while hv_fault is high")
    for position in range(INSTANCES):
        flag = "hv_fault" if position == instance else "halt_in"
        halts[(position, flag)] = halts.get((position, flag), 0) + 1
        problems += await expect_halt(env, position, flag, halts=halts[(position, flag)])
    if any_drive(await env.port_logs(), env.cycle() - 10, env.cycle()):
        problems.append(f"fault {when}: an element drives after the halt")

    # Drop the fault, clear the flags and restart
    env.set_fault(instance, 0)
    await env.wait(6)
    status = rm.unpack("STATUS", await env.read(instance, "STATUS"))
    if status["fault"]:
        problems.append(f"fault {when}: STATUS.fault still 1 six cycles after hv_fault fell")
    await clear_all(env)
    flags = await read_all(env, "FLAGS")
    if any(flags):
        problems.append(f"fault {when}: flags {[flag_names(f) for f in flags]} after the level "
                        f"fell and the flags were cleared")
    env.host.run(page=0, frame_first=0, frames=1, irq_mask=ALL_FLAGS)
    await env.drain()
    await env.wait(PRI + 900)
    for position in range(INSTANCES):
        await env.write(position, "FLAGS", ALL_FLAGS)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def safety_fault_between_edges(dut):
    """hv_fault half a clock after an edge and 10 ps before one: clamp at once, halt by edge 3."""
    env = ChainEnv(dut)
    await env.start()
    setup = await load_long(env)
    problems = []
    halts = {}
    for instance, when in ((1, "mid"), (3, "late"), (0, "mid")):
        await fault_and_recover(env, instance, setup, when, problems, halts)
    logs = await env.port_logs()
    started = plays(logs[0], env.test_start)
    restarts = [start for start, _, _ in started]
    env.say(f"starts {restarts}")
    if len(started) != 6:
        problems.append(f"{len(started)} events started, expected one cut and one clean run per "
                        f"fault")
    await finish(env, [("fault between edges", problems)])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def safety_fault_with_clock_held(dut):
    """hv_fault while the clock is held: every output of the instance clears with no edge."""
    env = ChainEnv(dut)
    await env.start()
    setup = await load_long(env)
    problems = []
    hold_cycle = env.cycle() + 900
    await fault_and_recover(env, 2, setup, "held", problems, {})
    env.say(f"the model is compared up to cycle {hold_cycle}, before the clock is held")
    await finish(env, [("fault with the clock held", problems)], end=hold_cycle)


async def status_reads(env, instance, first_setup, count):
    """Back-to-back STATUS reads on one instance, one every third cycle from first_setup."""
    addr = rm.address("STATUS")
    results = []
    await env.lock.acquire()
    try:
        await env.wait_until(first_setup)
        for _ in range(count):
            results.append(await env.ports[instance].access(addr, False, aligned=True,
                                                            serial=False))
    finally:
        env.lock.release()
    env.results += results
    return results


async def pulse_in_last_level_cycle(env, instance, shift, problems, halts):
    """A pulse high at e_1 and e_2, then one that rises and falls between e_4 and e_5."""
    dut = env.dut
    say = env.say
    env.host.run(page=0, frame_first=0, frames=0, irq_mask=ALL_FLAGS)
    await env.drain()
    await env.wait(900)

    # Sample STATUS.fault every third cycle from rise + shift + 1
    rise = env.cycle() + 4
    reads = cocotb.start_soon(status_reads(env, instance, rise + shift, LEVEL_READS))

    # Drive both pulses from the edge that opens cycle rise
    await env.wait_until(rise)
    await Timer(CLOCK_PS // 2, unit="ps")
    before = outputs(dut, instance)
    env.set_fault(instance, 1)
    await env.wait(2)
    await Timer(CLOCK_PS // 2, unit="ps")
    env.set_fault(instance, 0)
    await env.wait(2)
    await Timer(SECOND_PULSE_PS[0], unit="ps")
    env.set_fault(instance, 1)
    await Timer(SECOND_PULSE_PS[1] - SECOND_PULSE_PS[0], unit="ps")
    env.set_fault(instance, 0)
    results = await reads
    say(f"instance {instance}: hv_fault from cycle {rise} to {rise + 2}, and within cycle "
        f"{rise + 4} from {SECOND_PULSE_PS[0]} to {SECOND_PULSE_PS[1]} ps")
    if not (before[0] or before[1]) or not before[2]:
        problems.append(f"instance {instance} drove nothing before the fault, the clamp check "
                        f"is void")

    # Compare the sampled level with the model's timeline of the two pulses
    level = [(0, 0)]
    for cycle, kind in km.fault_timeline([(rise, rise + 2), (rise + 4, rise + 4)]):
        if kind in ("fault_on", "fault_off"):
            level.append((cycle, int(kind == "fault_on")))
    seen = []
    for result in results:
        sampled = result.setup + 1
        fault = rm.unpack("STATUS", result.rdata)["fault"]
        seen.append(f"{sampled - rise}:{fault}")
        if fault != value_at(level, sampled):
            problems.append(f"instance {instance}: STATUS.fault {fault} in cycle rise + "
                            f"{sampled - rise}, the model gives {value_at(level, sampled)}")
    say(f"instance {instance}: STATUS.fault by cycle after the rise {seen}")

    # Check the halt, then clear the flags for the next run
    await env.wait(20)
    for position in range(INSTANCES):
        flag = "hv_fault" if position == instance else "halt_in"
        halts[(position, flag)] = halts.get((position, flag), 0) + 1
        problems += await expect_halt(env, position, flag, halts=halts[(position, flag)])
    status = rm.unpack("STATUS", await env.read(instance, "STATUS"))
    if status["fault"]:
        problems.append(f"instance {instance}: STATUS.fault still 1 about 60 cycles after the "
                        f"second pulse")
    await clear_all(env)
    return rise


def check_fault_cut(logs, instance, rise, problems):
    """The faulted instance clamped from the rise and halted from e_3, the others from e_5."""
    for position in range(INSTANCES):
        restart = [a.done for a in logs[position].accesses if a.write and a.done > rise
                   and a.addr == rm.address("CTRL") and a.data & 1 and not a.error]
        if not restart:
            problems.append(f"instance {position}: no successful write of 1 to CTRL.run after the "
                            f"fault in cycle {rise}")
            continue
        until = restart[0]
        clamp, halt = (rise, rise + 3) if position == instance else (rise + 5, rise + 5)
        fired = any_drive(logs, clamp, until, instances=[position])
        if fired:
            problems.append(f"instance {position}: {len(fired)} elements drive between cycle "
                            f"{clamp} and the next run")
        trace = logs[position].trace("tx_active")
        active = [clamp] if value_at(trace, clamp) else []
        active += [cycle for cycle, value in trace if value and clamp < cycle < until]
        if active:
            problems.append(f"instance {position}: tx_active high in cycle {active[0]}, after "
                            f"the clamp in cycle {clamp}")
        changes = [(cycle, value) for cycle, value in logs[position].trace("halt_out")
                   if rise <= cycle < until]
        if changes != [(halt, 1)]:
            problems.append(f"instance {position}: halt_out changes {changes} between the fault "
                            f"and the next run, expected one rise in cycle {halt}")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def safety_fault_pulse_in_last_level_cycle(dut):
    """A second hv_fault pulse in the last cycle of the level: no assertion, the edge rules hold."""
    env = ChainEnv(dut)
    await env.start()
    await load_long(env)
    problems = []
    halts = {}
    rises = []
    for instance, shift in ((1, 0), (3, 1), (0, 2)):
        rise = await pulse_in_last_level_cycle(env, instance, shift, problems, halts)
        rises.append((instance, rise))

    # Play one clean frame after the last fault
    env.host.run(page=0, frame_first=0, frames=1, irq_mask=ALL_FLAGS)
    await env.drain()
    await env.wait(PRI + 900)
    logs = await env.port_logs()
    for instance, rise in rises:
        check_fault_cut(logs, instance, rise, problems)
    started = plays(logs[0], env.test_start)
    env.say(f"starts {[start for start, _, _ in started]}")
    if len(started) != len(rises) + 1:
        problems.append(f"{len(started)} events started, expected one cut per fault and a clean "
                        f"one")
    await finish(env, [("pulse in the last cycle of the level", problems)])
