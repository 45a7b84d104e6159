"""Kigoma-DBF four-instance transmit testbench environment."""

import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

ROOT = Path(__file__).resolve().parents[3]
for folder in ("dv/tx/model", "dv/tx/tb", "sw"):
    if str(ROOT / folder) not in sys.path:
        sys.path.insert(0, str(ROOT / folder))

import kdb_tx_geom as kg  # noqa: E402
import kdb_tx_model as km  # noqa: E402
import kdb_tx_regmap as rm  # noqa: E402
from kdb_tx_env import (PortLog, compare, logged_memory, report,  # noqa: E402
                        value_at)
from kdb_tx_host import TxHost  # noqa: E402

CLOCK_PS = 2500
INSTANCES = 4
ELEMENTS = 64
LOG_NAME = "tx_ports_{}.log"


def cycle_now():
    return int(get_sim_time("ps")) // CLOCK_PS


def flag_bits(*names):
    return sum(1 << km.FLAG[name] for name in names)


def flag_names(word):
    return [name for name, bit in km.FLAG.items() if word >> bit & 1]


def outputs(dut, instance):
    """tx_p, tx_n and tx_active of one instance, as they are now."""
    mask = (1 << ELEMENTS) - 1
    tx_p = int(dut.tx_p.value) >> (ELEMENTS * instance) & mask
    tx_n = int(dut.tx_n.value) >> (ELEMENTS * instance) & mask
    active = int(dut.tx_active.value) >> instance & 1
    return tx_p, tx_n, active


# Drive a clock that a test can stop in its low phase
class HeldClock:
    def __init__(self, signal):
        self.signal = signal
        self.hold = False

    async def run(self):
        high = Timer(CLOCK_PS // 2, unit="ps")
        low = Timer(CLOCK_PS - CLOCK_PS // 2, unit="ps")
        while True:
            if not self.hold:
                self.signal.value = 1
            await high
            self.signal.value = 0
            await low


@dataclass
class Result:
    instance: int
    addr: int
    write: bool
    data: int
    setup: int = None
    done: int = None
    rdata: int = 0
    error: bool = False
    waits: int = 0


# Request APB4 accesses on one instance
class ApbPort:
    def __init__(self, dut, instance, clock, lock):
        prefix = f"s_apb{instance}_"
        self.instance = instance
        self.clock = clock
        self.lock = lock
        self.psel = getattr(dut, prefix + "psel")
        self.penable = getattr(dut, prefix + "penable")
        self.pwrite = getattr(dut, prefix + "pwrite")
        self.paddr = getattr(dut, prefix + "paddr")
        self.pwdata = getattr(dut, prefix + "pwdata")
        self.pstrb = getattr(dut, prefix + "pstrb")
        self.pprot = getattr(dut, prefix + "pprot")
        self.prdata = getattr(dut, prefix + "prdata")
        self.pready = getattr(dut, prefix + "pready")
        self.pslverr = getattr(dut, prefix + "pslverr")
        self.idle()

    def idle(self):
        self.psel.value = 0
        self.penable.value = 0
        self.pwrite.value = 0
        self.paddr.value = 0
        self.pwdata.value = 0
        self.pstrb.value = 0
        self.pprot.value = 0

    async def access(self, addr, write, data=0, strb=0xF, aligned=False, serial=True, limit=64):
        """One access, its setup phase in the cycle after the next rising edge.

        With aligned set, the caller has just awaited a rising edge and the
        setup phase is the cycle that edge opened.
        """
        if serial:
            await self.lock.acquire()
        try:
            if not aligned:
                await RisingEdge(self.clock)
            result = Result(self.instance, addr, write, data & 0xFFFFFFFF)
            result.setup = cycle_now()

            # Drive the setup phase
            self.psel.value = 1
            self.penable.value = 0
            self.pwrite.value = int(write)
            self.paddr.value = addr
            self.pwdata.value = data & 0xFFFFFFFF if write else 0
            self.pstrb.value = strb if write else 0
            await RisingEdge(self.clock)

            # Hold the access phase until pready
            self.penable.value = 1
            while True:
                await FallingEdge(self.clock)
                if int(self.pready.value):
                    break
                result.waits += 1
                if result.waits > limit:
                    raise TimeoutError(f"instance {self.instance}: pready low for {limit} cycles "
                                       f"on 0x{addr:03x}")
            result.done = cycle_now()
            result.error = bool(int(self.pslverr.value))
            result.rdata = int(self.prdata.value) if not write else 0
            await RisingEdge(self.clock)
            self.idle()
            return result
        finally:
            if serial:
                self.lock.release()


class Lock:
    """First come, first served across the four buses."""

    def __init__(self):
        self.busy = False
        self.waiters = []

    async def acquire(self):
        while self.busy:
            event = Event()
            self.waiters.append(event)
            await event.wait()
        self.busy = True

    def release(self):
        self.busy = False
        if self.waiters:
            self.waiters.pop(0).set()


# Queue host writes and issue them in order
class ChainBus:
    def __init__(self, env, instance):
        self.env = env
        self.instance = instance

    def write(self, addr, value):
        self.env.queue.append((self.instance, addr, value & 0xFFFFFFFF))
        return None


class ChainEnv:
    def __init__(self, dut):
        self.dut = dut
        self.say = dut._log.info
        self.clock = HeldClock(dut.clk)
        self.lock = Lock()
        self.ports = []
        self.queue = []
        self.failed_writes = []
        self.buses = [ChainBus(self, instance) for instance in range(INSTANCES)]
        self.host = TxHost(self.buses, positions=list(range(INSTANCES)), master=0)
        self.test_start = 0
        self.results = []
        self.reset_level = [1] * INSTANCES
        self.log_skip = [0] * INSTANCES

    async def start(self, reset_cycles=4):
        """Clock and a reset of every instance, leaving the log of earlier tests out."""
        dut = self.dut
        for instance in range(INSTANCES):
            path = Path(LOG_NAME.format(instance))
            if path.exists():
                with open(path, encoding="ascii") as handle:
                    self.log_skip[instance] = sum(1 for _ in handle)
        dut.hv_fault.value = 0
        self.host.forget()
        self.queue = []
        self.failed_writes = []
        if not self.ports and cocotb.SIM_NAME.lower().startswith("verilator"):
            # Let the reset synchronizer rise first, since two-state flops start at 0 and the
            # units see reset only on a falling edge of its output
            self.set_reset(range(INSTANCES), 1)
            self.ports = [ApbPort(dut, instance, dut.clk, self.lock) for instance in range(INSTANCES)]
            cocotb.start_soon(self.clock.run())
            await self.wait(4)
            await Timer(100, unit="ps")
            self.set_reset(range(INSTANCES), 0)
            fall = cycle_now()
            await RisingEdge(dut.clk)
        elif not self.ports:
            # Hold reset from time 0 and give it a falling edge before the first clock edge
            dut.clk.value = 0
            self.set_reset(range(INSTANCES), 0)
            self.ports = [ApbPort(dut, instance, dut.clk, self.lock) for instance in range(INSTANCES)]
            await Timer(CLOCK_PS // 2, unit="ps")
            self.set_reset(range(INSTANCES), 1)
            await Timer(CLOCK_PS // 4, unit="ps")
            self.set_reset(range(INSTANCES), 0)
            fall = cycle_now()
            await Timer(CLOCK_PS - CLOCK_PS // 2 - CLOCK_PS // 4, unit="ps")
            cocotb.start_soon(self.clock.run())
            await RisingEdge(dut.clk)
        else:
            self.clock.hold = False
            for port in self.ports:
                port.idle()
            await RisingEdge(dut.clk)
            await Timer(100, unit="ps")
            self.set_reset(range(INSTANCES), 0)
            fall = cycle_now()

        # Start the test at the first cycle in reset, since until then the ports hold the earlier
        # test's values, or X at power-up
        self.test_start = fall + km.RESET_ENTRY
        await self.wait(reset_cycles)
        await RisingEdge(dut.clk)
        self.set_reset(range(INSTANCES), 1)
        await self.wait(3)

    # Count cycles
    def cycle(self):
        return cycle_now()

    async def wait(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def wait_until(self, cycle):
        while cycle_now() < cycle:
            await RisingEdge(self.dut.clk)

    # Reset or fault one instance
    def set_reset(self, instances, level):
        for instance in instances:
            self.reset_level[instance] = level
        self.dut.rst_n.value = sum(bit << number for number, bit in enumerate(self.reset_level))

    def set_fault(self, instance, level):
        value = int(self.dut.hv_fault.value)
        value = value | (1 << instance) if level else value & ~(1 << instance)
        self.dut.hv_fault.value = value

    async def reset_alone(self, instance, cycles=4, access=None):
        """Reset one instance; access, if given, is set up in its first cycle out of reset.

        rst_n is raised just after a rising edge e, sampled high at e + 1 and
        released by the synchronizer at e + 2, which opens the first cycle
        out of reset.
        """
        await RisingEdge(self.dut.clk)
        await Timer(100, unit="ps")
        self.set_reset([instance], 0)
        low = cycle_now()
        await self.wait(cycles)
        self.set_reset([instance], 1)
        await self.wait(2)
        result = None
        if access is not None:
            addr, write, data = access
            await self.lock.acquire()
            try:
                result = await self.ports[instance].access(addr, write, data, aligned=True,
                                                           serial=False)
            finally:
                self.lock.release()
            self.results.append(result)
        return low, result

    # Access registers
    async def read(self, instance, name_or_addr, index=0):
        result = await self.access(instance, name_or_addr, False, 0, index=index)
        return result.rdata

    async def access(self, instance, name_or_addr, write, data=0, index=0, strb=0xF):
        addr = rm.address(name_or_addr, index) if isinstance(name_or_addr, str) else name_or_addr
        result = await self.ports[instance].access(addr, write, data, strb)
        self.results.append(result)
        return result

    async def write(self, instance, name_or_addr, data, index=0, expect_error=False, strb=0xF):
        result = await self.access(instance, name_or_addr, True, data, index, strb)
        if result.error != expect_error:
            self.failed_writes.append(
                f"instance {instance}: write 0x{data:08x} to 0x{result.addr:03x} answered "
                f"pslverr {int(result.error)}, expected {int(expect_error)}")
        return result

    async def drain(self):
        """Issue every queued host write, one after the other."""
        while self.queue:
            instance, addr, value = self.queue.pop(0)
            result = await self.ports[instance].access(addr, True, value)
            self.results.append(result)
            if result.error:
                self.failed_writes.append(
                    f"instance {instance}: host write 0x{value:08x} to 0x{addr:03x} answered pslverr")

    async def accesses_at(self, *accesses):
        """Accesses (instance, addr, write, data, setup cycle) on several buses at once."""

        async def one(instance, addr, write, data, setup):
            await self.wait_until(setup)
            return await self.ports[instance].access(addr, write, data, aligned=True, serial=False)

        now = cycle_now()
        if any(access[4] <= now for access in accesses):
            raise ValueError(f"setup cycles {[a[4] for a in accesses]} not after cycle {now}")
        await self.lock.acquire()
        try:
            tasks = [cocotb.start_soon(one(*access)) for access in accesses]
            results = [await task for task in tasks]
        finally:
            self.lock.release()
        self.results += results
        return results

    # Hold the clock
    async def hold_clock(self):
        """Stop the clock in its low phase, after a falling edge."""
        await FallingEdge(self.dut.clk)
        self.clock.hold = True

    def release_clock(self):
        self.clock.hold = False

    # Read the port logs and compare with the model
    async def port_logs(self, settle=3):
        """This test's part of the four logs, a few cycles after the last access."""
        if not self.clock.hold:
            await self.wait(settle)
        return [PortLog.read(LOG_NAME.format(instance), self.log_skip[instance])
                for instance in range(INSTANCES)]

    def check_model(self, logs=None, start=None, end=None, say=None, require_run=True,
                    clamped=None, **options):
        """Replay the four logs on the model and compare every port from start to end.

        clamped maps an instance to windows (first, end) of cycles in which its
        tx_p, tx_n and tx_active are expected low on top of the model, for a
        clear that the log cannot show (a pulse of rst_n that no edge samples).
        """
        say = say or self.say
        if logs is None:
            raise ValueError("check_model needs the logs of this test")
        start = self.test_start if start is None else start
        problems = []
        prepare_delay = measured_prepare_delay(logs[0])
        if prepare_delay is not None:
            options.setdefault("prepare_delay", prepare_delay)
        elif require_run:
            problems.append("no run in the master's log to measure the prepare latency on")
        fitted = {}
        for instance, log in enumerate(logs):
            for mode, values in measured_ready_delays(log, instance == 0).items():
                fitted.setdefault(mode, set()).update(values)
        for mode, values in sorted(fitted.items()):
            if len(values) > 1:
                problems.append(f"mode {mode}: delays ready after {sorted(values)} cycles across "
                                f"events and instances, the model takes one latency per mode")
            if max(values) > km.CALC_LIMIT:
                problems.append(f"mode {mode}: delays ready {max(values)} cycles after the fetch, "
                                f"above the {km.CALC_LIMIT} allowed")
        ready = {mode: min(fitted.get(mode, {km.READY_DELAY})) for mode in (0, 1)}
        options.setdefault("ready_delay", ready)
        say(f"model timing: prepare delay {options.get('prepare_delay')}, delays ready per mode "
            f"{ready} cycles after the fetch")
        system, access_problems = replay_chain(logs, **options)
        problems += [problem for cycle, problem in access_problems
                     if cycle >= start and (end is None or cycle < end)]
        for instance in range(INSTANCES):
            model = system.models[instance]
            if clamped and clamped.get(instance):
                model = ClampedPorts(model, clamped[instance])
            for problem in compare(model, logs[instance], start=start, end=end):
                problems.append(f"instance {instance}: {problem}")
        return system, problems

    async def overlaps(self):
        return int(self.dut.overlaps.value)


# Clear the pulsers of a model instance in windows of cycles
def clamp_changes(changes, windows, level=0):
    """A (cycle, value) change list held at level in every window [first, end)."""
    result = list(changes)
    for first, end in sorted(windows):
        after = value_at(result, end)
        merged = [item for item in result if item[0] < first]
        merged += [(first, level), (end, after)]
        merged += [item for item in result if item[0] > end]
        result = []
        for cycle, value in merged:
            if not result or result[-1][1] != value:
                result.append((cycle, value))
    return result


class ClampedPorts:
    """A model instance whose tx_p, tx_n and tx_active read low in some windows of cycles."""

    def __init__(self, model, windows):
        self.model = model
        self.windows = list(windows)

    def trace(self, name):
        trace = self.model.trace(name)
        return clamp_changes(trace, self.windows) if name == "tx_active" else trace

    def element_changes(self):
        return [clamp_changes(changes, self.windows, km.LEVEL_CLAMP)
                for changes in self.model.element_changes()]


def measured_prepare_delay(log):
    """Cycles from w + 1 of the master's first run write to its prepare word, or None.

    Taken only where ready_in was already high, so that the wait for the
    slaves is not counted.
    """
    ctrl = rm.address("CTRL")
    words = [cycle for cycle, word in log.words("sync_out")
             if km.sync_fields(word)[0] == km.SYNC_PREPARE]
    for access in log.accesses:
        if not (access.write and access.addr == ctrl and access.data & 1 and not access.error):
            continue
        prepare = next((cycle for cycle in words if cycle > access.done), None)
        if prepare is not None and value_at(log.trace("ready_in"), access.done) == 1:
            return prepare - access.done - 1
    return None


def measured_ready_delays(log, master):
    """Cycles from each fetch (a word's cycle + 2) to the delays being ready, per mode.

    ready_out rises in the cycle after the delays are ready. A word that meets
    a halted instance, or whose instance halts before ready_out rises, is left
    out.
    """
    name = "sync_out" if master else "sync_in"
    rises = [cycle for cycle, value in log.trace("ready_out") if value == 1]
    halts = [cycle for cycle, value in log.trace("halt_out") if value == 1]
    words = [(cycle, km.sync_fields(word)) for cycle, word in log.words(name)]
    seen = {}
    for number, (cycle, (command, _, page, index)) in enumerate(words):
        if command not in (km.SYNC_PREPARE, km.SYNC_START):
            continue
        limit = words[number + 1][0] if number + 1 < len(words) else log.last_cycle + 1
        rise = next((r for r in rises if cycle + 2 < r <= limit), None)
        if (rise is None or value_at(log.trace("halt_out"), cycle) != 0
                or any(cycle < halt <= rise for halt in halts)):
            continue
        descriptor = logged_memory(log, cycle).get((page, index))
        if descriptor is None:
            continue
        seen.setdefault(descriptor[0] & 3, set()).add(rise - 1 - (cycle + 2))
    return seen


# Replay the four logs, with accesses on several buses in cycle order
def replay_chain(logs, **options):
    models = [km.TxModel(position=instance, master=(instance == 0), **options)
              for instance in range(INSTANCES)]
    system = km.TxSystem(models)
    events = []
    for instance, log in enumerate(logs):
        rst = log.changes["rst_n"]
        for number, (cycle, level) in enumerate(rst):
            if level == 0:
                release = rst[number + 1][0] + 2 if number + 1 < len(rst) else 1 << 60
                events.append((cycle, 0, instance, ("reset", cycle, release)))
        for rise, fall in log.fault_pulses():
            events.append((rise, 1, instance, ("fault", rise, fall)))
        for access in log.accesses:
            events.append((access.setup, 2, instance, ("access", access)))
    events.sort(key=lambda item: (item[0], item[1], item[2]))
    pending = []
    for cycle, _, instance, item in events:
        if item[0] == "reset":
            system.reset(instance, item[1], item[2])
        elif item[0] == "fault":
            system.hv_fault(instance, item[1], item[2])
        else:
            pending.append(_replay_access(system, instance, item[1]))
    end = max(log.last_cycle for log in logs) + 1
    system.run_until(end)
    problems = []
    for instance, access, request in pending:
        seen = (access.done, access.error, access.rdata if not access.write else 0)
        expected = (request.done, request.error, request.rdata if not access.write else 0)
        if seen != expected:
            kind = "write" if access.write else "read"
            problems.append((access.setup,
                             f"instance {instance}: APB {kind} 0x{access.addr:03x} data "
                             f"0x{access.data:08x} set up in cycle {access.setup}: expected "
                             f"(done, pslverr, prdata) = ({expected[0]}, {int(expected[1])}, "
                             f"0x{expected[2]:08x}), seen ({seen[0]}, {int(seen[1])}, "
                             f"0x{seen[2]:08x})"))
    return system, problems


def _replay_access(system, instance, access):
    """Schedule one access without running past it, so that another bus can overlap it."""
    request = km.Access(access.setup, access.addr, access.write, access.data, access.strb)
    model = system.models[instance]
    first = access.setup + 1
    system.run_until(first)
    if model.in_reset:
        request.done = None
        request.error = True
        return instance, access, request
    done = first + 1
    if access.write and access.addr in (rm.address("COMMIT"), rm.address("READBACK")):
        prepared = model.prepared
        if prepared is not None and prepared.fetch == first and prepared.page == (access.data >> 8) & 1:
            done += 1
    request.done = done
    if access.write:
        system.writes[(instance, done)] = request
    else:
        model._now = first
        model.inputs = system._inputs(instance)
        request.rdata, request.error = model.read_value(access.addr)
    return instance, access, request


# Find event starts and element firing at the ports
def first_drive(trace, start, end):
    """First cycle in [start, end) with the element driven, or None."""
    level = 0
    for cycle, value in trace:
        if cycle <= start:
            level = value
        elif cycle < end:
            if level:
                return start
            if value:
                return cycle
        else:
            break
    return start if level else None


def plays(log, after=0):
    """(T, page, index) of every event started from cycle after, as the master's words name them."""
    started = []
    named = None
    for cycle, word in log.words("sync_out"):
        if cycle < after:
            continue
        command, _, page, index = km.sync_fields(word)
        if command == km.SYNC_START and named is not None:
            started.append((cycle + 4, named[0], named[1]))
        if command in (km.SYNC_PREPARE, km.SYNC_START):
            named = (page, index)
        else:
            named = None
    return started


def drive_count(trace, start, end):
    """Cycles in [start, end) with the element driven."""
    count = 0
    level = 0
    previous = start
    for cycle, value in trace:
        if cycle <= start:
            level = value
            continue
        top = min(cycle, end)
        if level:
            count += top - previous
        previous = top
        level = value
        if cycle >= end:
            level = 0
            break
    if level and end > previous:
        count += end - previous
    return count


def element_trace(logs, element):
    position, local = divmod(element, ELEMENTS)
    return logs[position].elements[local]


def any_drive(logs, start, end, instances=range(INSTANCES)):
    """(element, cycle) of the first drive of every element in [start, end)."""
    fired = {}
    for instance in instances:
        for local in range(ELEMENTS):
            cycle = first_drive(logs[instance].elements[local], start, end)
            if cycle is not None:
                fired[ELEMENTS * instance + local] = cycle
    return fired


def instance_delays(host, setup, position, words=None):
    """Specified delays of one instance's elements for an event, from the host's tables."""
    table = [host.table.get((position, element), (0, 0, 0)) for element in range(ELEMENTS)]
    x = [entry[0] for entry in table]
    z = [entry[1] for entry in table]
    disable = [entry[2] for entry in table]
    desc = km.Descriptor(tuple(words or setup.words))
    return km.event_delays(desc, x, z, disable, position)


def expected_fire(host, setup, words=None):
    """Global element -> delay in clocks for every element the event drives."""
    if setup.length == 0:
        return {}
    expected = {}
    for position in range(INSTANCES):
        delays = instance_delays(host, setup, position, words)
        for local in range(ELEMENTS):
            if delays.enabled[local]:
                expected[ELEMENTS * position + local] = delays.delay[local]
    return expected


def check_fire_times(say, logs, setup, start, end, label):
    """Each driven element's first drive against its float64 time, one cycle base."""
    problems = []
    exact = setup.exact.times - setup.exact.t_ref + setup.fields["t_ref"] / 2.0 ** 14
    checked = 0
    for element in range(len(exact)):
        if not setup.active[element]:
            continue
        cycle = first_drive(element_trace(logs, element), start, end)
        checked += 1
        if cycle is None:
            problems.append(f"{label}: element {element} does not fire (exact time "
                            f"{exact[element]:.4f} clocks after T = {start})")
            continue
        allowed = kg.allowed_clocks(float(exact[element]))
        if cycle - start not in allowed:
            problems.append(f"{label}: element {element} fires at T + {cycle - start}, exact "
                            f"time {exact[element]:.4f} allows {sorted(allowed)}")
    say(f"{label}: {checked} elements against their float64 time, {len(problems)} misses")
    return problems


def check_whole_aperture(say, logs, host, started, end, cut_instance=None, cut_slack=4):
    """Every event fires on every driven element of all four instances, or is cut at one cycle.

    started: list of (T, setup, words) in start order. An element that fires
    must start at T + its specified delay; an event cut short must be cut at
    one cycle C for the whole probe, so that every element due before C has
    fired and none due at C or later has. The instance reset alone may be cut
    up to cut_slack cycles earlier than the others: its pulsers clear as rst_n
    falls in cycle a - 1, and the others clamp from a + 3.
    """
    problems = []
    for number, (start, setup, words) in enumerate(started):
        stop = started[number + 1][0] if number + 1 < len(started) else end
        expected = expected_fire(host, setup, words)
        fired = any_drive(logs, start, stop)
        label = f"event {number} (T = {start})"
        extra = sorted(set(fired) - set(expected))
        if extra:
            problems.append(f"{label}: {len(extra)} elements fire outside the driven set, "
                            f"first {extra[:4]}")
        wrong = [element for element in fired if element in expected
                 and fired[element] != start + expected[element]]
        if wrong:
            element = wrong[0]
            problems.append(f"{label}: {len(wrong)} elements fire off their delay, element "
                            f"{element} at T + {fired[element] - start}, specified "
                            f"T + {expected[element]}")

        # Require one cut for the whole probe
        def cut_of(instances):
            due = [start + expected[e] for e in expected if e // ELEMENTS in instances
                   and e not in fired]
            done = [start + expected[e] for e in expected if e // ELEMENTS in instances
                    and e in fired]
            return (min(due) if due else None), (max(done) if done else None)

        others = [p for p in range(INSTANCES) if p != cut_instance]
        first_missing, last_fired = cut_of(others)
        if first_missing is not None and last_fired is not None and last_fired >= first_missing:
            problems.append(f"{label}: partial aperture, an element due at {first_missing} "
                            f"did not fire while one due at {last_fired} did")
        if cut_instance is not None:
            own_missing, own_fired = cut_of([cut_instance])
            if own_missing is not None and last_fired is not None and last_fired >= own_missing + cut_slack:
                problems.append(f"{label}: instance {cut_instance} cut at {own_missing}, others "
                                f"still fired an element due at {last_fired}")
            if own_fired is not None and first_missing is not None and own_fired >= first_missing:
                problems.append(f"{label}: instance {cut_instance} fired an element due at "
                                f"{own_fired} after the others were cut at {first_missing}")
        fired_instances = sorted({e // ELEMENTS for e in fired if e in expected})
        say(f"{label}: {len(fired)} of {len(expected)} driven elements fire, instances "
            f"{fired_instances}")
    return problems


def report_all(say, sections):
    """Print each section's problems and return them all."""
    problems = []
    for title, items in sections:
        report(say, title, items)
        problems += items
    return problems


# Check what every test checks
PROBE = dict(geom="linear", pitch_mm=0.3, elements=256, c_mps=1540.0)
ALL_FLAGS = (1 << len(km.FLAG)) - 1


async def finish(env, sections, start=None, model=True, require_run=True, **options):
    """Model comparison, pulser code check and the verdict of one test."""
    logs = await env.port_logs()
    if model:
        _, differences = env.check_model(logs, start=start, require_run=require_run, **options)
        sections.append(("ports of the four instances against the model", differences))
    overlaps = await env.overlaps()
    sections.append(("pulser code", [f"{overlaps} clock edges with tx_p and tx_n both high"]
                     if overlaps else []))
    sections.append(("APB answers", list(env.failed_writes)))
    problems = report_all(env.say, sections)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


async def read_all(env, name, index=0):
    return [await env.read(instance, name, index) for instance in range(INSTANCES)]


async def expect_halt(env, instance, flag, event=None, halts=1):
    """Flag, HALTS, HALT_EVENT, CTRL, STATUS and the link ports of a halted instance."""
    problems = []
    flags = await env.read(instance, "FLAGS")
    count = await env.read(instance, "HALTS", km.FLAG[flag])
    recorded = rm.unpack("HALT_EVENT", await env.read(instance, "HALT_EVENT"))
    ctrl = await env.read(instance, "CTRL")
    status = rm.unpack("STATUS", await env.read(instance, "STATUS"))
    name = f"instance {instance} ({flag})"
    if not flags >> km.FLAG[flag] & 1:
        problems.append(f"{name}: FLAGS {flag_names(flags)}, {flag} not set")
    if count != halts:
        problems.append(f"{name}: HALTS[{km.FLAG[flag]}] {count}, expected {halts}")
    if not recorded["valid"] or recorded["cause"] != km.FLAG[flag]:
        problems.append(f"{name}: HALT_EVENT {recorded}, expected cause {km.FLAG[flag]}")
    if event is not None and (recorded["page"], recorded["index"]) != event:
        problems.append(f"{name}: HALT_EVENT names page {recorded['page']} index "
                        f"{recorded['index']}, expected page {event[0]} index {event[1]}")
    if ctrl & 1 or status["running"]:
        problems.append(f"{name}: CTRL.run {ctrl & 1}, STATUS.running {status['running']}")
    halt_out = int(env.dut.halt_out.value) >> instance & 1
    irq = int(env.dut.irq.value) >> instance & 1
    active = int(env.dut.tx_active.value) >> instance & 1
    if not halt_out or not irq or active:
        problems.append(f"{name}: halt_out {halt_out}, irq {irq}, tx_active {active}; "
                        f"expected 1, 1, 0")
    env.say(f"{name}: FLAGS {flag_names(flags)}, HALTS {count}, HALT_EVENT {recorded}")
    return problems


async def clear_all(env):
    for instance in range(INSTANCES):
        await env.write(instance, "FLAGS", ALL_FLAGS)
