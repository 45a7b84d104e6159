"""Reset alone, in mid-traffic, and an access on each port right after reset."""

import cocotb
from cocotb.triggers import RisingEdge

import kdb_cf_model as km
from kdb_cf_cases import restart, run_ensembles
from kdb_cf_env import CfEnv, RESET_CYCLES, bit, ensemble_beats, out_count
from kdb_cf_model import rm

OPTIONS = dict(n=6, m=4, beams=2, lines=2, gates=32, window=3, filter=("regression", 1))


@cocotb.test(timeout_time=60, timeout_unit="sec")
async def reset_alone(dut):
    """After a reset with no traffic every register reads its reset value."""
    env = CfEnv(dut, "reset_alone")
    await env.start()
    await env.setup(**OPTIONS)
    await env.write_reg("IRQ_MASK", 0xFFF)
    await env.reset()
    env.host.running = False
    for name in rm.REGISTERS:
        await env.read_reg(name)
    await env.read(rm.coef_address(0, 1, 1))
    model = env.check()
    assert model.regs["CTRL"] == 0 and len(env.resets) == 2


@cocotb.test(timeout_time=120, timeout_unit="sec")
async def reset_in_traffic(dut):
    """Reset while beats come in and go out, then a new set-up is bit-exact."""
    env = CfEnv(dut, "reset_in_traffic")
    await env.start()
    env.set_ready("random", 0.5)
    env.set_gaps("random", 0.8)
    setup = await env.setup(**OPTIONS)
    for _ in range(3):
        env.send(ensemble_beats(env.rng, setup)[0])
    while len(env.outs) < 100:
        await RisingEdge(dut.clk)
    taken_before = len(env.ins)
    await env.reset()
    env.host.running = False
    await run_ensembles(env, OPTIONS, count=2)
    model = env.check()
    dut._log.info("cf: reset after %d beats in and 100 out, then %d ensembles delivered",
                  taken_before, model.regs["ENS_DELIVERED"])
    assert model.regs["ENS_DELIVERED"] == 2


@cocotb.test(timeout_time=60, timeout_unit="sec")
async def access_first_cycle_after_reset(dut):
    """An APB read, an input beat and m_axis_tready in the first cycle after reset ends."""
    env = CfEnv(dut, "access_first_cycle_after_reset")
    await env.start()
    setup = await env.setup(**OPTIONS)
    env.send(ensemble_beats(env.rng, setup)[0][:300])
    await env.cycles(200)

    # Assert reset, queue one beat that waits for the end of reset, and release
    dut.rst_n.value = 0
    env.source.queue.clear()
    await env.cycles(2)
    env.host.running = False
    env.send([(0x1234, 0, 1, 0)])
    await env.cycles(2)
    trace = []
    env.tready_trace = trace
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)

    # Drive the setup phase into the first cycle after reset ends
    await RisingEdge(dut.clk)
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    dut.s_apb_paddr.value = rm.address("ID")
    await RisingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    for _ in range(20):
        await RisingEdge(dut.clk)
        if bit(dut.s_apb_pready) == 1:
            break
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    await env.cycles(10)
    release = env.resets[-1].release
    first_cycle = release + RESET_CYCLES
    done = next((access.cycle for access in env.accesses
                 if access.cycle > release and access.addr == rm.address("ID")), None)
    env.tready_trace = None
    accepted = env.ins[-1].cycle if env.ins and env.ins[-1].data == 0x1234 else None
    idle = await env.read_reg("BEATS_IDLE")
    model = env.check()
    tready_rise = next((cycle for cycle, value in trace if value == 1 and cycle >= release), None)
    dut._log.info("cf: rst_n sampled high in cycle %d, first cycle out of reset %d: APB setup "
                  "there completes in cycle %s, s_axis_tready first high in cycle %d, the beat "
                  "taken in cycle %s, BEATS_IDLE %d", release, first_cycle, done, tready_rise,
                  accepted, idle)
    assert done == first_cycle + 2, "the access did not complete with one wait state"
    assert accepted == first_cycle + 1, "the beat was not taken in the second cycle"
    assert idle == 1
