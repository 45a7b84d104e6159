"""Start of the synthesized transmit sequencer from unknown register values."""

import cocotb
from cocotb.triggers import RisingEdge, Timer

import kdb_tx_regmap as rm
from kdb_tx_env import TxEnv

CONTROLS = ("s_apb_pready", "s_apb_pslverr", "tx_p", "tx_n", "tx_active", "line_trigger", "sync_out",
            "ready_out", "halt_out", "irq")
READS = ("ID", "VERSION", "CONFIG", "CTRL", "STATUS", "FLAGS", "IRQ_MASK", "HALT_EVENT", "PAGE",
         "FRAME_FIRST", "FRAMES", "ON_TIME", "WAVE_LEN", "EVENTS", "FRAMES_STARTED", "SATURATED", "HALTS")
ELEMENTS = 64
RESET_CYCLES = 8
HALT_FIRST_EDGE = 3
WATCH_CYCLES = 64


def known(value):
    return value.is_resolvable


async def watch_reset(dut, problems):
    """Check every pulser output low at each edge while rst_n is low, and halt_out high from the third.

    The pulser outputs clear at once. halt_out is set by the synchronized reset at the edge after
    the first one that samples rst_n low, so it is sampled high from the third edge on.
    """
    edges = 0
    while edges < RESET_CYCLES:
        await RisingEdge(dut.clk)
        if not (known(dut.rst_n.value) and int(dut.rst_n.value) == 0):
            continue
        edges += 1
        halt, tx_p, tx_n, active = (dut.halt_out.value, dut.tx_p.value, dut.tx_n.value,
                                    dut.tx_active.value)
        if edges >= HALT_FIRST_EDGE and not (known(halt) and int(halt) == 1):
            problems.append(f"in reset, edge {edges}: halt_out = {halt}")
        for name, value in (("tx_p", tx_p), ("tx_n", tx_n), ("tx_active", active)):
            if not (known(value) and int(value) == 0):
                problems.append(f"in reset, edge {edges}: {name} = {value}")


async def watch_controls(dut, cycles, problems):
    """Record every control output that is unknown at an edge after reset is released."""
    seen = 0
    while seen < cycles:
        await RisingEdge(dut.clk)
        if not (known(dut.rst_n.value) and int(dut.rst_n.value)):
            continue
        seen += 1
        for name in CONTROLS:
            value = getattr(dut, name).value
            if not known(value):
                problems.append(f"edge {seen} after reset: {name} = {value}")


async def raw_read(env, addr, timeout=16):
    """Run one APB read and return its response without converting unknown bits."""
    dut = env.dut
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    dut.s_apb_paddr.value = addr
    await RisingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    for _ in range(timeout):
        await RisingEdge(dut.clk)
        ready = dut.s_apb_pready.value
        if not known(ready) or int(ready):
            break
    response = (ready, dut.s_apb_pslverr.value, dut.s_apb_prdata.value)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    return response


def expected_words(master):
    """Reset value of each read from the register map, with the straps and links of the run."""
    words = {}
    for name in READS:
        count = rm.REGISTERS[name]["count"]
        for index in range(count):
            words[(name, index)] = rm.reset_word(name, ELEMENTS, 0, master)
    words[("STATUS", 0)] |= rm.pack("STATUS", ready_in=1)
    return words


@cocotb.test(timeout_time=100, timeout_unit="us")
async def outputs_known_from_unknown_start(dut):
    """halt_out high and the pulsers low in reset, every control known after it, and every
    status read at its reset value, from an all-X start."""
    say = dut._log.info
    env = TxEnv(dut)
    problems = []

    # Confirm that the run starts from unknown values
    await Timer(10, unit="ps")
    unknown_at_start = [name for name in CONTROLS if not known(getattr(dut, name).value)]
    say(f"unknown at the start: {', '.join(unknown_at_start) or 'none'}")
    if not unknown_at_start:
        problems.append("every control output is known before reset, so the run did not start from X")

    # Watch the outputs in reset and after its release
    # The clock starts low, because the cell models take no edge from an unknown level.
    dut.clk.value = 0
    in_reset = cocotb.start_soon(watch_reset(dut, problems))
    after_reset = cocotb.start_soon(watch_controls(dut, WATCH_CYCLES, problems))
    await env.start(reset_cycles=RESET_CYCLES)
    await in_reset
    say(f"tx_p, tx_n and tx_active checked at {RESET_CYCLES} edges in reset, halt_out at the last "
        f"{RESET_CYCLES - HALT_FIRST_EDGE + 1}")
    await after_reset
    say(f"{len(CONTROLS)} control outputs checked at {WATCH_CYCLES} edges after reset")

    # Read the registers and compare them with their reset values
    expected = expected_words(env.master)
    for (name, index), word in expected.items():
        ready, error, data = await raw_read(env, rm.address(name, index))
        label = f"{name}[{index}]" if rm.REGISTERS[name]["count"] > 1 else name
        if not (known(ready) and known(error) and known(data)):
            problems.append(f"{label} read: pready {ready}, pslverr {error}, prdata {data}")
        elif int(ready) != 1 or int(error) != 0 or int(data) != word:
            problems.append(f"{label} read 0x{int(data):08x}, pready {int(ready)}, pslverr "
                            f"{int(error)}, register map reset value 0x{word:08x}")
    say(f"{len(expected)} register reads compared with their reset values")

    for problem in problems[:16]:
        dut._log.error(problem)
    assert not problems, f"{len(problems)} problems after an unknown start"
