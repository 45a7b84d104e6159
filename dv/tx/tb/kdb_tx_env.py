"""Kigoma-DBF transmit sequencer cocotb environment."""

import logging
import sys
from bisect import bisect_right
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import Apb4Bus, ApbMaster

ROOT = Path(__file__).resolve().parents[3]
for folder in ("dv/tx/model", "dv/tx/tb", "sw"):
    if str(ROOT / folder) not in sys.path:
        sys.path.insert(0, str(ROOT / folder))

import kdb_tx_cover  # noqa: E402
import kdb_tx_model as km  # noqa: E402
import kdb_tx_regmap as rm  # noqa: E402

CLOCK_PS = 2500
CLOCK_TASK = None
LOG_NAME = "tx_ports.log"
REPORT_LIMIT = 10
PORTS = ("tx_active", "line_trigger", "line_event", "sync_out", "ready_out", "halt_out", "irq")
LOG_FIELDS = ("tx_p", "tx_n", "tx_active", "line_trigger", "line_event", "sync_out", "sync_in",
              "ready_out", "ready_in", "halt_out", "halt_in", "irq", "rst_n", "hv_fault",
              "position", "sync_master")


BINARY_FIELDS = ("tx_active", "line_trigger", "ready_out", "ready_in", "halt_out", "halt_in", "irq",
                 "rst_n", "hv_fault", "sync_master")
UNKNOWN = -1


def _number(text, base):
    """A logged value, UNKNOWN when any bit is X or Z."""
    if any(bit in text for bit in "xXzZ"):
        return UNKNOWN
    return int(text, base)


def cycle_now():
    return int(get_sim_time("ps")) // CLOCK_PS


# Read the port log
@dataclass
class LoggedAccess:
    setup: int
    addr: int
    write: bool
    data: int
    strb: int
    done: int = None
    rdata: int = 0
    error: bool = False


@dataclass
class PortLog:
    path: Path
    changes: dict = field(default_factory=dict)
    elements: list = field(default_factory=list)
    accesses: list = field(default_factory=list)
    fault_edges: list = field(default_factory=list)
    last_cycle: int = -1

    @classmethod
    def read(cls, path, skip=0):
        """Read a log, leaving out its first skip lines (earlier tests of the run)."""
        log = cls(Path(path))
        log.changes = {name: [] for name in LOG_FIELDS}
        levels = [0] * 64
        log.elements = [[(0, 0)] for _ in range(64)]
        open_access = None
        with open(path, encoding="ascii") as handle:
            for number, line in enumerate(handle):
                if number < skip:
                    continue
                parts = line.split()
                if not parts:
                    continue
                kind, cycle = parts[0], int(parts[1])
                if kind == "F":
                    log.fault_edges.append((cycle, int(parts[2]), _number(parts[3], 2)))
                    continue
                log.last_cycle = max(log.last_cycle, cycle)
                if kind == "P":
                    values = [_number(value, 2 if name in BINARY_FIELDS else 16)
                              for name, value in zip(LOG_FIELDS, parts[2:])]
                    for name, value in zip(LOG_FIELDS, values):
                        trace = log.changes[name]
                        if not trace or trace[-1][1] != value:
                            trace.append((cycle, value))
                    tx_p, tx_n = values[0], values[1]
                    for element in range(64):
                        if tx_p < 0 or tx_n < 0:
                            level = UNKNOWN
                        else:
                            level = ((tx_p >> element) & 1) | ((tx_n >> element) & 1) << 1
                        if level != levels[element]:
                            levels[element] = level
                            trace = log.elements[element]
                            if trace[-1][0] == cycle:
                                trace[-1] = (cycle, level)
                            else:
                                trace.append((cycle, level))
                elif kind == "S":
                    open_access = LoggedAccess(cycle, int(parts[2], 16), parts[3] == "1",
                                               int(parts[4], 16), int(parts[5], 16))
                    log.accesses.append(open_access)
                elif kind == "A":
                    if open_access is None or open_access.done is not None:
                        raise ValueError(f"{path}: access end at cycle {cycle} without a setup")
                    open_access.done = cycle
                    open_access.rdata = int(parts[6], 16)
                    open_access.error = parts[7] == "1"
        return log

    def trace(self, name):
        return self.changes[name]

    def level_spans(self, name, value=1):
        """(first, last) cycles of every run of a one-bit port at value."""
        spans = []
        trace = self.changes[name]
        for number, (cycle, level) in enumerate(trace):
            if level == value:
                end = trace[number + 1][0] - 1 if number + 1 < len(trace) else self.last_cycle
                spans.append((cycle, end))
        return spans

    def fault_pulses(self):
        """(rise, fall) of every hv_fault pulse for the model's fault input.

        A pulse sampled at an edge is taken from the sampled trace. A pulse
        that rose and fell within one cycle, after its opening edge, is
        (cycle, cycle).
        """
        pulses = []
        trace = self.changes["hv_fault"]
        for number, (cycle, level) in enumerate(trace):
            if level == 1:
                pulses.append((cycle, trace[number + 1][0] if number + 1 < len(trace) else None))
        rise = None
        for cycle, offset, level in self.fault_edges:
            if level == 1:
                rise = (cycle, offset)
            elif level == 0 and rise is not None:
                if rise[0] == cycle and rise[1] > 0:
                    pulses.append((cycle, cycle))
                rise = None
        return sorted(pulses, key=lambda pulse: pulse[0])

    def words(self, name="sync_out"):
        """(cycle, word) of every nonzero one-cycle word."""
        return [(cycle, value) for cycle, value in self.changes[name] if value]


# Replay the logged stimulus
LINK_INPUTS = ("sync_in", "ready_in", "halt_in")


class LoggedLinks(km.TxSystem):
    """One instance whose sync_in, ready_in and halt_in follow its port log."""

    def __init__(self, model, log):
        super().__init__([model])
        self.link_traces = [log.trace(name) for name in LINK_INPUTS]
        for name, trace in zip(LINK_INPUTS, self.link_traces):
            unknown = [cycle for cycle, value in trace if value == UNKNOWN]
            if unknown:
                raise ValueError(f"{name} is X or Z in cycle {unknown[0]}, the model cannot take it")

        # Wake the model at every logged change and in every cycle of a word held on sync_in,
        # since it otherwise steps only on its own events
        for trace in self.link_traces:
            for cycle, _ in trace:
                model._wake(cycle)
        words = self.link_traces[0]
        for number, (cycle, value) in enumerate(words):
            end = words[number + 1][0] if number + 1 < len(words) else cycle + 1
            for held in range(cycle, end if value else cycle):
                model._wake(held)

    def _cycle(self, cycle):
        self.models[0]._now = cycle
        super()._cycle(cycle)

    def _inputs(self, position):
        cycle = self.models[position]._now
        alone = super()._inputs(position)
        values = [value_at(trace, cycle) for trace in self.link_traces]
        return tuple(tied if value is None else value for value, tied in zip(values, alone))


def replay(logs, links=False, **options):
    """A model system fed with the logs' resets, faults and accesses.

    logs is one PortLog or a list of them, one per instance, and instance n
    of the system is the one of logs[n], with the straps its log shows. A
    single instance has its links tied as used alone, unless links is set,
    in which case it takes sync_in, ready_in and halt_in from its log.
    """
    logs = logs if isinstance(logs, (list, tuple)) else [logs]
    models = [km.TxModel(position=log.changes["position"][-1][1],
                         master=log.changes["sync_master"][-1][1], **options) for log in logs]
    if links and len(logs) != 1:
        raise ValueError(f"logged links replay one instance, {len(logs)} logs given")
    system = LoggedLinks(models[0], logs[0]) if links else km.TxSystem(models)
    events = []
    for slot, log in enumerate(logs):
        rst = log.changes["rst_n"]
        for number, (cycle, level) in enumerate(rst):
            if level == 0:
                release = rst[number + 1][0] + 2 if number + 1 < len(rst) else 1 << 60
                events.append((cycle, 0, slot, ("reset", cycle, release)))
        for rise, fall in log.fault_pulses():
            events.append((rise, 1, slot, ("fault", rise, fall)))
        for access in log.accesses:
            events.append((access.setup, 2, slot, ("access", access)))
    events.sort(key=lambda item: (item[0], item[1], item[2]))
    mismatches = []
    for _, _, slot, item in events:
        log = logs[slot]
        if item[0] == "reset":
            models[slot].position = value_at(log.changes["position"], item[2])
            models[slot].master = bool(value_at(log.changes["sync_master"], item[2]))
            system.reset(slot, item[1], item[2])
        elif item[0] == "fault":
            system.hv_fault(slot, item[1], item[2])
        else:
            access = item[1]
            result = system.access(slot, access.setup, access.addr, access.write, access.data,
                                   access.strb)
            seen = (access.done, access.error, access.rdata if not access.write else 0)
            expected = (result.done, result.error, result.rdata if not access.write else 0)
            if seen != expected:
                kind = "write" if access.write else "read"
                mismatches.append(
                    f"instance {slot}: APB {kind} 0x{access.addr:03x} data 0x{access.data:08x} "
                    f"set up in cycle {access.setup}: expected (done, pslverr, prdata) = "
                    f"({expected[0]}, {int(expected[1])}, 0x{expected[2]:08x}), seen ({seen[0]}, "
                    f"{int(seen[1])}, 0x{seen[2]:08x})")
    system.run_until(max(log.last_cycle for log in logs) + 1)
    return system, mismatches


def _clip(trace, end):
    return [(cycle, value) for cycle, value in trace if cycle <= end]


def first_difference(expected, seen):
    """First cycle where two change lists give different values, or None."""
    for number in range(max(len(expected), len(seen))):
        left = expected[number] if number < len(expected) else None
        right = seen[number] if number < len(seen) else None
        if left != right:
            cycles = [item[0] for item in (left, right) if item is not None]
            cycle = min(cycles)

            def value_at(trace):
                value = None
                for at, level in trace:
                    if at > cycle:
                        break
                    value = level
                return value
            return cycle, value_at(expected), value_at(seen)
    return None


def compare(model, log, ports=PORTS, elements=True, start=0, end=None):
    """Differences between a model instance and the logged ports, one line each."""
    end = log.last_cycle if end is None else end
    problems = []
    for name in ports:
        expected = [item for item in _clip(model.trace(name), end)]
        seen = _clip(log.trace(name), end)
        if start:
            expected = _from(expected, start)
            seen = _from(seen, start)
        difference = first_difference(expected, seen)
        if difference is not None:
            cycle, want, got = difference
            problems.append(f"{name}: first difference in cycle {cycle}, expected {want}, seen {got}")
    if elements:
        model_elements = model.element_changes()
        for element in range(64):
            expected = _clip(model_elements[element], end)
            seen = _clip(log.elements[element], end)
            if start:
                expected = _from(expected, start)
                seen = _from(seen, start)
            difference = first_difference(expected, seen)
            if difference is not None:
                cycle, want, got = difference
                problems.append(f"element {element}: first difference in cycle {cycle}, "
                                f"expected level {want}, seen {got}")
    return problems


def _from(trace, start):
    """Change list from cycle start, with the value held at start."""
    value = None
    result = []
    for cycle, level in trace:
        if cycle <= start:
            value = level
        else:
            if not result:
                result.append((start, value))
            result.append((cycle, level))
    if not result:
        result.append((start, value))
    return result


def report(log_fn, title, problems, limit=REPORT_LIMIT):
    if not problems:
        log_fn(f"{title}: no difference")
        return
    log_fn(f"{title}: {len(problems)} differences")
    for problem in problems[:limit]:
        log_fn(f"  {problem}")
    if len(problems) > limit:
        log_fn(f"  ... {len(problems) - limit} more")


# Measure the bounded latencies
@dataclass
class FirstRun:
    run_write: int
    prepare: int
    first_start_word: int
    ready_delay: int
    prepare_delay: int


def first_run_timing(log, after=0):
    """Cycles of the first run after cycle after: the CTRL.run write, P and T_0 - 4."""
    ctrl = rm.address("CTRL")
    run_writes = [a for a in log.accesses if a.write and a.addr == ctrl and a.data & 1
                  and not a.error and a.done is not None and a.done >= after]
    if not run_writes:
        return None
    run_write = run_writes[0].done
    words = [(cycle, km.sync_fields(word)[0]) for cycle, word in log.words("sync_out")
             if cycle > run_write]
    prepares = [cycle for cycle, command in words if command == km.SYNC_PREPARE]
    starts = [cycle for cycle, command in words if command == km.SYNC_START]
    if not prepares or not starts:
        return None
    prepare = prepares[0]
    start_word = next(cycle for cycle in starts if cycle > prepare)
    ready_delay = max(start_word - 1 - (prepare + 2), 1)
    return FirstRun(run_write, prepare, start_word, ready_delay, prepare - (run_write + 1))


# Queue host writes on APB
class TxBus:
    """Queues host writes on the APB requester; await drain() to issue them."""

    def __init__(self, apb):
        self.apb = apb
        self.queued = 0

    def write(self, addr, value):
        self.apb.write_nowait(addr, value & 0xFFFFFFFF)
        self.queued += 1
        return None

    async def drain(self):
        if self.queued:
            await self.apb.wait()
            self.queued = 0


class TxEnv:
    """One instance in kdb_tx_tb: clock, straps, links tied as used alone,
    reset, and the APB requester behind ``bus`` for the host call.

    ``cycle()`` after ``await RisingEdge(clk)`` is the cycle that edge opens,
    in the numbering of the port log. ``port_log()`` reads this test's part
    of the log, and ``model_check()`` replays it on the model.
    """

    def __init__(self, dut, position=0, master=1, log_name=LOG_NAME):
        self.dut = dut
        self.position = position
        self.master = master
        self.log_name = log_name
        self.log = logging.getLogger("cocotb.tx_env")
        self.apb = None
        self.bus = None

    async def start(self, reset_cycles=4):
        """Clock, straps and reset, leaving the log of earlier tests out."""
        dut = self.dut
        path = Path(self.log_name)
        self.log_skip = 0
        if path.exists():
            with open(path, encoding="ascii") as handle:
                self.log_skip = sum(1 for _ in handle)
        dut.rst_n.value = 1
        dut.hv_fault.value = 0
        power_up = get_sim_time("ps") == 0
        if power_up:
            self.strap()
        dut.sync_in.value = 0
        dut.ready_in.value = 1
        dut.halt_in.value = 0
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0
        dut.s_apb_paddr.value = 0
        dut.s_apb_pwdata.value = 0
        dut.s_apb_pstrb.value = 0
        dut.s_apb_pprot.value = 0

        # Start the reset synchronizer as after a reset, so that no unit acts on a two-state
        # start value. Its own start value only sets how many edges the power-up window lasts,
        # and a four-state start leaves it unknown, which keeps the units' assertions off.
        # The synthesized netlist keeps no such name, so it starts from the simulator's values.
        chain = getattr(getattr(dut, "u_dut", None), "u_rst_sync", None)
        chain = getattr(chain, "chain", None)
        if power_up and chain is not None and chain.value.is_resolvable:
            chain.value = 3
            await Timer(50, unit="ps")
            chain.value = 0

        # Pull rst_n low through a falling edge before the first clock edge
        dut.rst_n.value = 1
        await Timer(100, unit="ps")
        dut.rst_n.value = 0
        now = int(get_sim_time("ps"))
        await Timer((now // CLOCK_PS + 1) * CLOCK_PS - now, unit="ps")
        global CLOCK_TASK
        if CLOCK_TASK is not None and not CLOCK_TASK.done():
            CLOCK_TASK.cancel()
        CLOCK_TASK = cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        logging.getLogger("cocotb.apb_host.s_apb").addFilter(
            lambda record: record.levelno >= logging.WARNING)
        self.apb = ApbMaster(Apb4Bus.from_prefix(dut, "s_apb"), dut.clk)
        self.bus = TxBus(self.apb)

        # Change the straps only from edge a + 1, once the block is in reset
        await ClockCycles(dut.clk, 2)
        self.strap()
        await ClockCycles(dut.clk, reset_cycles - 2)
        await self.release()

    def strap(self):
        self.dut.position.value = self.position
        self.dut.sync_master.value = self.master

    async def release(self):
        """Raise rst_n after an edge and wait until the block has left reset."""
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await ClockCycles(self.dut.clk, 3)

    async def reset(self, cycles=4):
        """Pull rst_n low just after an edge, hold it for cycles, release."""
        await RisingEdge(self.dut.clk)
        await Timer(100, unit="ps")
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await self.release()

    def cycle(self):
        return cycle_now()

    async def drain(self):
        await self.bus.drain()

    async def wait_until(self, cycle):
        now = cycle_now()
        if cycle > now:
            await ClockCycles(self.dut.clk, cycle - now)

    async def read(self, addr):
        return int.from_bytes(await self.apb.read(addr), "little")

    async def write(self, addr, value, error_expected=False):
        await self.apb.write(addr, value & 0xFFFFFFFF, error_expected=error_expected)

    async def port_log(self, settle=3):
        """This test's part of the log, a few cycles after the last access has ended."""
        await ClockCycles(self.dut.clk, settle)
        return PortLog.read(self.log_name, self.log_skip)


def logged_memory(log, upto):
    """Event memory as the logged COMMIT writes left it before cycle upto."""
    staging = [0] * 8
    memory = {}
    desc = rm.TABLES["DESC"]["offset"]
    for access in log.accesses:
        if access.done is None or access.done >= upto:
            break
        if not access.write or access.error:
            continue
        if desc <= access.addr < desc + 32:
            staging[(access.addr - desc) // 4] = access.data
        elif access.addr == rm.address("COMMIT"):
            memory[((access.data >> 8) & 1, access.data & 0xFF)] = tuple(staging)
        elif access.addr == rm.address("READBACK"):
            staging = list(memory.get(((access.data >> 8) & 1, access.data & 0xFF), (0,) * 8))
    return memory


def fit_ready_delays(log, link="sync_out"):
    """Cycles from each fetch to its delays, per mode, from ready_out.

    A word in cycle c on link names an event fetched in c + 2, and ready_out
    rises in the cycle after its delays are ready.
    """
    rises = [cycle for cycle, value in log.trace("ready_out") if value == 1]
    words = [(cycle, km.sync_fields(word)) for cycle, word in log.words(link)]
    seen = {}
    for number, (cycle, (command, _, page, index)) in enumerate(words):
        if command not in (km.SYNC_PREPARE, km.SYNC_START):
            continue

        # Skip a word in the cycle after a prepare word. It must halt a slave, and a design that
        # takes it instead would otherwise skew the latency of the correct cases.
        previous = words[number - 1] if number else None
        if previous and previous[0] == cycle - 1 and previous[1][0] == km.SYNC_PREPARE:
            continue
        limit = words[number + 1][0] if number + 1 < len(words) else log.last_cycle + 1
        rise = next((r for r in rises if cycle < r <= limit), None)
        if rise is None:
            continue
        descriptor = logged_memory(log, cycle).get((page, index))
        if descriptor is None:
            continue
        mode = descriptor[0] & 3
        seen.setdefault(mode, set()).add(rise - 1 - (cycle + 2))
    problems = []
    delays = {}
    for mode, values in sorted(seen.items()):
        delays[mode] = min(values)
        if len(values) > 1:
            problems.append(f"mode {mode}: delays ready after {sorted(values)} cycles, "
                            f"the model takes one latency per mode")
        if max(values) > km.CALC_LIMIT:
            problems.append(f"mode {mode}: delays ready {max(values)} cycles after the fetch, "
                            f"above the {km.CALC_LIMIT} allowed")
    return delays, problems


def model_check(log, say, view=None, links=False, **options):
    """Replay a whole log on the model and list every difference.

    The two latencies that the specification leaves open (the prepare word
    after the run request, and the delays after a fetch, per mode) are taken
    from the log, after checking them against the specified bounds. view, when
    given, turns the model instance into the ports that the test expects, for
    a rule of the specification that the model does not follow. links feeds
    the logged sync_in, ready_in and halt_in to the model. A slave replayed
    that way takes its words from sync_in and has no prepare word of its own
    to time.
    """
    problems = []
    slave = links and not log.changes["sync_master"][-1][1]
    timing = None if slave else first_run_timing(log)
    if slave:
        say(f"slave replayed with its logged links, {len(log.words('sync_in'))} words on sync_in")
    elif timing is None:
        problems.append("the log holds no run with a prepare and a start word")
    else:
        say(f"first run: CTRL.run written in cycle {timing.run_write}, prepare word in cycle "
            f"{timing.prepare} (w + {timing.prepare - timing.run_write}), first start word in "
            f"cycle {timing.first_start_word}")
        if timing.prepare - timing.run_write != km.PREPARE_DELAY + 1:
            problems.append(f"prepare word in cycle w + {timing.prepare - timing.run_write}, "
                            f"the model assumes w + {km.PREPARE_DELAY + 1}")
        options.setdefault("prepare_delay", timing.prepare - timing.run_write - 1)
    delays, fit_problems = fit_ready_delays(log, "sync_in" if slave else "sync_out")
    problems += fit_problems
    say(f"delays ready after the fetch, cycles per mode (0 focused, 1 plane wave): {delays}")
    options.setdefault("ready_delay", {mode: delays.get(mode, km.READY_DELAY) for mode in (0, 1)})
    system, apb_problems = replay(log, links=links, **options)
    problems += apb_problems
    # Compare from the first cycle in reset, since the ports hold the earlier test's values
    # (or X at power-up) until then
    resets = [cycle for cycle, level in log.trace("rst_n") if level == 0]
    expected = system.models[0] if view is None else view(system.models[0])
    problems += compare(expected, log, start=resets[0] + km.RESET_ENTRY if resets else 0)
    return system, problems


def start_cycles(log):
    """T_k of every start word on the master's sync_out."""
    return [cycle + 4 for cycle, word in log.words("sync_out")
            if km.sync_fields(word)[0] == km.SYNC_START]


def level_runs(trace, start, length):
    """Per-clock levels of one element from cycle start for length clocks."""
    position = max(bisect_right(trace, (start, 99)) - 1, 0)
    value = trace[position][1] if trace and trace[position][0] <= start else 0
    levels = []
    for cycle in range(start, start + length):
        while position < len(trace) and trace[position][0] <= cycle:
            value = trace[position][1]
            position += 1
        levels.append(value)
    return levels


def value_at(trace, cycle):
    """Value of a change list in cycle."""
    position = bisect_right(trace, (cycle, 1 << 62)) - 1
    return trace[position][1] if position >= 0 else None


def cover_check(say, test, points, optional=()):
    """Print every cover point with its count, record it for make coverage, and list the
    required ones missed."""
    missed = kdb_tx_cover.record(test, points, optional)
    for name, count in points.items():
        say(f"cover {name}: {count}")
        if not count and name not in optional:
            missed.append(f"cover point {name} not hit")
    return missed
