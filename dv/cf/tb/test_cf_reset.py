"""Reset alone, in mid-traffic, between clock edges, and an access on each port right after
reset."""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

import kdb_cf_model as km
from kdb_cf_cases import restart, run_ensembles
from kdb_cf_env import CLOCK_PS, CfEnv, RESET_CYCLES, bit, ensemble_beats, out_count
from kdb_cf_model import rm

OPTIONS = dict(n=6, m=4, beams=2, lines=2, gates=32, window=3, filter=("regression", 1))

WATCHED = ("s_axis_tready", "m_axis_tvalid", "m_axis_tdata", "m_axis_tid", "m_axis_tuser",
           "m_axis_tlast", "s_apb_pready", "s_apb_prdata", "s_apb_pslverr", "irq")
LOW_IN_RESET = ("s_axis_tready", "m_axis_tvalid", "s_apb_pready", "irq")
BUSY = ("s_axis_tvalid", "s_axis_tready", "m_axis_tvalid", "s_apb_pready", "irq")
READS = ("ID", "CONFIG")
IDLE_BEAT = (0, 0, 0, 0)

# Pulses: name, fall after an edge, edges sampled low, rise after the last of them or after
# the first edge when none, in ps
HALFWAY = ("halfway, four edges low", CLOCK_PS // 2, 4, CLOCK_PS // 2)
ONE_EDGE = ("one edge low", CLOCK_PS // 2, 1, CLOCK_PS // 2)
UNSAMPLED = ("between two edges", 500, 0, 2000)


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
    await env.cycles(3)
    env.host.running = False
    env.send([(0x1234, 0, 1, 0)])
    await env.cycles(1)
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


def now():
    return int(get_sim_time("ps"))


class ChangeLog:
    """Time of every value change of the watched outputs and of every rising edge of clk."""

    def __init__(self, env):
        self.dut = env.dut
        self.edges = {}
        self.changes = {name: [] for name in WATCHED}
        self.reported = 0
        env.cycle_hooks.append(self._edge)
        self.tasks = [cocotb.start_soon(self._watch(name)) for name in WATCHED]

    def _edge(self, cycle):
        time = now()
        if not self.edges:
            for name in WATCHED:
                self.changes[name].append((time, str(getattr(self.dut, name).value)))
        self.edges[cycle] = time

    async def _watch(self, name):
        handle = getattr(self.dut, name)
        while True:
            await handle.value_change
            if self.edges:
                self.changes[name].append((now(), str(handle.value)))

    def off_edge(self):
        """Changes since the last call that fall at no rising edge."""
        edges = set(self.edges.values())
        found = sorted((time, name, value) for name, changes in self.changes.items()
                       for time, value in changes[1:] if time not in edges)
        new, self.reported = found[self.reported:], len(found)
        return new

    def value_after(self, name, time):
        return [value for when, value in self.changes[name] if when <= time][-1]

    def between(self, name, start, end):
        return [(when, value) for when, value in self.changes[name] if start < when < end]


async def read_loop(env, running):
    """Back-to-back reads of constant registers until running() is false or the requester's
    own reset, which takes effect one edge after rst_n is first sampled low."""
    dut = env.dut
    number = 0
    setup = True
    low_before = False
    while True:
        if setup:
            if not running():
                break
            dut.s_apb_paddr.value = rm.address(READS[number % len(READS)])
            dut.s_apb_pwrite.value = 0
            dut.s_apb_psel.value = 1
            dut.s_apb_penable.value = 0
            number += 1
        else:
            dut.s_apb_penable.value = 1
        await RisingEdge(dut.clk)
        if low_before:
            break
        low_before = bit(dut.rst_n) != 1
        setup = not setup and bit(dut.s_apb_pready) == 1
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0


async def pulse(env, fall_ps, edges, rise_ps):
    """Wait for a cycle with a transfer offered on every port and irq high, then pulse rst_n
    low. Returns the times of the fall and the rise."""
    dut = env.dut
    for _ in range(400):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if all(bit(getattr(dut, name)) == 1 for name in BUSY):
            break
    else:
        raise AssertionError("no cycle with traffic on every port and irq high in 400 cycles")
    start = now()
    await Timer(fall_ps, unit="ps")
    dut.rst_n.value = 0
    fall = now()
    for _ in range(edges):
        await RisingEdge(dut.clk)
    base = now() if edges else start
    await Timer(base + rise_ps - now(), unit="ps")
    dut.rst_n.value = 1
    return fall, now()


def check_reset(env, changes, event):
    """Outputs held still from edge a + 1 to edge r + 2, and the transfers around them."""
    problems = []
    held = []
    a, r = event.cycle, event.release
    start, end = changes.edges[a + 1], changes.edges[r + 2]

    # Check every watched output over the reset
    for name in WATCHED:
        for when, value in changes.between(name, start, end):
            problems.append(f"{name} changed to {value} at {when} ps, inside the reset from "
                            f"edge {a + 1} ({start} ps) to edge {r + 2} ({end} ps)")
        value = changes.value_after(name, start)
        known = set(value) <= {"0", "1"}
        if (name in LOW_IN_RESET and value != "0") or not known:
            problems.append(f"{name} is {value} after edge {a + 1}")
        held.append(f"{name} {int(value, 2):#x}" if known else f"{name} {value}")
    env.log.info("cf: held from edge %d to edge %d: %s", a + 1, r + 2, ", ".join(held))

    # Check the transfers at edges a and a + 1 and none in reset
    if not any(item.cycle == a for item in env.ins):
        problems.append(f"no input beat taken at edge {a}, where s_axis_tvalid and "
                        f"s_axis_tready were high")
    if not any(item.cycle == a for item in env.accesses):
        problems.append(f"no APB access completed at edge {a}, where s_apb_pready was high")
    for kind, items in (("input beat", env.ins + env.dropped), ("output beat", env.outs),
                        ("APB access", env.accesses)):
        for item in items:
            if a + 2 <= item.cycle <= r + 2:
                problems.append(f"{kind} at edge {item.cycle}, inside the reset")
    return problems


async def traffic(env):
    """Set up, send three ensembles behind a beat that starts no line and only sets a flag
    for irq, wait for 30 output beats and start APB reads. Returns the setup, the output count
    before it and the reader's stop."""
    base = len(env.outs)
    await env.write_reg("IRQ_MASK", 0xFFF)
    setup = await env.setup(**OPTIONS)
    env.send([IDLE_BEAT])
    for _ in range(3):
        env.send(ensemble_beats(env.rng, setup)[0])
    while len(env.outs) < base + 30:
        await RisingEdge(env.dut.clk)
    reading = [True]
    reader = cocotb.start_soon(read_loop(env, lambda: reading[0]))

    async def stop():
        reading[0] = False
        await reader

    return setup, base, stop


async def pulse_in_traffic(env, changes, name, fall_ps, edges, rise_ps):
    """One pulse of rst_n with traffic on every port, checked. Returns the problems found."""
    dut = env.dut
    setup, base, stop = await traffic(env)
    count = len(env.resets)

    # Pulse rst_n
    fall, rise = await pulse(env, fall_ps, edges, rise_ps)
    await env.cycles(RESET_CYCLES + 12)
    await stop()
    found = [f"{signal} changed to {value} at {time} ps, off every rising edge"
             for time, signal, value in changes.off_edge()]

    # Check the outcome
    if edges == 0:
        if len(env.resets) != count:
            found.append(f"a pulse between two edges was sampled low at edge "
                         f"{env.resets[-1].cycle}")
        dut._log.info("cf: pulse %s: rst_n low from %d to %d ps, no edge in between, "
                      "%d problems", name, fall, rise, len(found))
    else:
        event = env.resets[-1]
        if len(env.resets) != count + 1 or event.release - event.cycle != edges:
            found.append(f"rst_n low from {fall} to {rise} ps was not sampled low at exactly "
                         f"{edges} edges")
        else:
            found += check_reset(env, changes, event)
        a = event.cycle
        dut._log.info("cf: pulse %s: rst_n low from %d to %d ps, sampled low at edges %d to %d, "
                      "beats taken at edge a %d, at edge a + 1 %d (lost to the reset), output "
                      "beats at a and a + 1 %d, %d problems", name, fall, rise, a,
                      event.release - 1, sum(item.cycle == a for item in env.ins),
                      sum(item.cycle == a + 1 for item in env.dropped),
                      sum(a <= item.cycle <= a + 1 for item in env.outs), len(found))
    for line in found:
        dut._log.error("cf: %s", line)

    # Let the ensembles out, or read back the reset state and reload
    if edges == 0:
        await env.outputs(base + 3 * out_count(setup), limit=20_000)
        await env.quiet()
        await env.read_reg("ENS_DELIVERED")
    else:
        env.host.running = False
        await env.cycles(10)
        status = await env.read_reg("STATUS")
        for register in rm.REGISTERS:
            await env.read_reg(register)
        if not status & 1:
            found.append(f"STATUS 0x{status:08x} after the reset is not idle")
            dut._log.error("cf: %s", found[-1])
        await run_ensembles(env, OPTIONS, count=1)
    return found


async def run_pulses(dut, name, pulses):
    env = CfEnv(dut, name)
    await env.start()
    env.set_ready("random", 0.5)
    env.set_gaps("random", 0.8)
    changes = ChangeLog(env)
    problems = []
    for pulse_name, fall_ps, edges, rise_ps in pulses:
        problems += await pulse_in_traffic(env, changes, pulse_name, fall_ps, edges, rise_ps)
    model = env.check()
    dut._log.info("cf: %s: %d ensembles delivered in the last epoch, %d problems over the "
                  "pulses", name, model.regs["ENS_DELIVERED"], len(problems))
    assert not problems, problems[0]


@cocotb.test(timeout_time=120, timeout_unit="sec")
async def reset_between_edges(dut):
    """rst_n falls and rises halfway between edges with traffic on every port, then a pulse
    that no edge samples. Outputs change only at edges and hold still, with the handshakes and
    irq low, from the edge after the first low sample. The next ensemble is bit-exact, and the
    pulse that no edge samples changes nothing."""
    await run_pulses(dut, "reset_between_edges", (HALFWAY, UNSAMPLED))


@cocotb.test(timeout_time=120, timeout_unit="sec")
async def reset_pulse_one_edge(dut):
    """A pulse of rst_n that exactly one edge samples low, with traffic on every port, is a
    whole reset of two cycles, and the next ensemble is bit-exact."""
    await run_pulses(dut, "reset_pulse_one_edge", (ONE_EDGE,))
