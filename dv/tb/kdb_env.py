"""Kigoma-DBF top-level cocotb environment."""

import logging
import os
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
import yaml
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiStreamBus, AxiStreamSink

ROOT = Path(__file__).resolve().parents[2]
for folder in ("dv/model", "dv/scatter", "dv/ref", "dv/tb"):
    if str(ROOT / folder) not in sys.path:
        sys.path.insert(0, str(ROOT / folder))

CLOCK_NS = 2.5
CLOCK_PS = 2500
SAMPLE_W = 14
MIN_PERIOD = 8
WORDS_PER_BEAM = 3
REPORT_LIMIT = 8


# Register map from its one source
def load_regmap():
    with open(ROOT / "sw" / "kdb_regmap.yaml", encoding="utf-8") as handle:
        source = yaml.safe_load(handle)
    registers = {}
    for register in source["registers"]:
        count = register.get("count", 1)
        stride = register.get("stride", 0)
        for index in range(count):
            name = register["name"] if count == 1 else f"{register['name']}{index}"
            registers[name] = register["offset"] + index * stride
    tables = {table["name"]: table for table in source["tables"]}
    flags = {}
    for register in source["registers"]:
        if register["name"] == "FLAGS":
            for field in register["fields"]:
                flags[field["name"]] = int(field["bits"].split(":")[1])
    return registers, tables, flags


REGS, TABLES, FLAG_BITS = load_regmap()
UNMODELLED = {REGS["SETUP_CYCLES"]}


def flag_mask(*names):
    mask = 0
    for name in names:
        mask |= 1 << FLAG_BITS[name]
    return mask


def flag_names(value):
    return [name for name, bit in FLAG_BITS.items() if (value >> bit) & 1]


def to_signed(value, width):
    if isinstance(value, str):
        return value
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack_samples(row):
    """Pack one period of signed samples into the sample_data vector."""
    word = 0
    for channel, sample in enumerate(row):
        word |= (int(sample) & ((1 << SAMPLE_W) - 1)) << (SAMPLE_W * channel)
    return word


def cycle_now():
    return int(get_sim_time("ps")) // CLOCK_PS


def beat_text(beat):
    if beat is None:
        return "none"
    tdata, tid, tuser, tlast = beat[:4]
    i_value = to_signed(tdata & 0xFFFF, 16)
    q_value = to_signed(tdata >> 16, 16)
    return f"I={i_value} Q={q_value} tid={tid} tuser={tuser:02b} tlast={tlast}"


class ApbDriver:
    """APB4 requester with exact cycle placement and the response returned."""

    def __init__(self, dut, clock, prefix="s_apb", select=None):
        self.clock = clock
        self.select = select
        self.psel = getattr(dut, f"{prefix}_psel")
        self.penable = getattr(dut, f"{prefix}_penable")
        self.pwrite = getattr(dut, f"{prefix}_pwrite")
        self.paddr = getattr(dut, f"{prefix}_paddr")
        self.pwdata = getattr(dut, f"{prefix}_pwdata")
        self.pstrb = getattr(dut, f"{prefix}_pstrb")
        self.pprot = getattr(dut, f"{prefix}_pprot")
        self.prdata = getattr(dut, f"{prefix}_prdata")
        self.pready = getattr(dut, f"{prefix}_pready")
        self.pslverr = getattr(dut, f"{prefix}_pslverr")
        self.busy = False
        self.idle()

    def idle(self):
        self.psel.value = 0
        self.penable.value = 0
        self.pwrite.value = 0
        self.paddr.value = 0
        self.pwdata.value = 0
        self.pstrb.value = 0
        self.pprot.value = 0

    def _response(self, select):
        """Pick one requester's response out of a chain's packed vectors."""
        ready = int(self.pready.value)
        error = int(self.pslverr.value)
        data = int(self.prdata.value)
        if select is None:
            return ready, error, data
        return (ready >> select) & 1, (error >> select) & 1, (data >> (32 * select)) & 0xFFFFFFFF

    async def access(self, addr, data=0, write=True, strb=0xF, select=None, timeout=64):
        """Run one access starting at the next clock edge.

        Returns (prdata, pslverr, cycle of completion, wait states).
        """
        while self.busy:
            await RisingEdge(self.clock)
        self.busy = True
        select = self.select if select is None else select
        self.psel.value = 1 if select is None else (1 << select)
        self.penable.value = 0
        self.pwrite.value = int(write)
        self.paddr.value = addr
        self.pwdata.value = data & 0xFFFFFFFF
        self.pstrb.value = strb if write else 0
        self.pprot.value = 0
        await RisingEdge(self.clock)
        self.penable.value = 1
        waits = 0
        while True:
            await RisingEdge(self.clock)
            ready, error, rdata = self._response(select)
            if ready:
                break
            waits += 1
            if waits > timeout:
                self.busy = False
                raise AssertionError(f"APB access to 0x{addr:03x} got no pready in {timeout} cycles")
        done_cycle = cycle_now()
        self.idle()
        self.busy = False
        return rdata, error, done_cycle, waits


class BeatMonitor:
    """Records every AXI4-Stream transfer with its cycle."""

    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.beats = []
        self.valid_cycles = 0
        self.stall_cycles = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(self.clock)
            if not dut.m_axis_tvalid.value.is_resolvable:
                continue
            if int(dut.m_axis_tvalid.value):
                self.valid_cycles += 1
                if int(dut.m_axis_tready.value):
                    self.beats.append((int(dut.m_axis_tdata.value), int(dut.m_axis_tid.value),
                                       int(dut.m_axis_tuser.value), int(dut.m_axis_tlast.value),
                                       cycle_now()))
                else:
                    self.stall_cycles += 1


class CascadeMonitor:
    """Records cascade_out beats and groups them into periods."""

    def __init__(self, dut, clock, prefix="cascade_out"):
        self.clock = clock
        self.valid = getattr(dut, f"{prefix}_valid")
        self.data = getattr(dut, f"{prefix}_data")
        self.tag = getattr(dut, f"{prefix}_tag")
        self.first = getattr(dut, f"{prefix}_first")
        self.mark = getattr(dut, f"{prefix}_mark")
        self.beats = []
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.clock)
            if self.valid.value.is_resolvable and int(self.valid.value):
                self.beats.append((cycle_now(), whole(self.data.value), whole(self.tag.value),
                                   whole(self.first.value), whole(self.mark.value)))

    def periods(self, beats_per_period):
        """Group runs of consecutive beats: (tag, first, mark, words, cycle)."""
        groups = []
        run = []
        for beat in self.beats:
            if run and (beat[0] != run[-1][0] + 1 or len(run) == beats_per_period):
                groups.append(run)
                run = []
            run.append(beat)
        if run:
            groups.append(run)
        periods = []
        for run in groups:
            words = []
            for beat in run:
                if isinstance(beat[1], str):
                    words += [beat[1][32:], beat[1][:32]]
                else:
                    words += [beat[1] & 0xFFFFFFFF, beat[1] >> 32]
            periods.append((run[0][2], run[0][3], int(any(b[4] for b in run)), words, run[0][0], len(run)))
        return periods


class ChangeTimes:
    """Times of the clock's rising edges and of every change of chosen signals.

    fields holds (name, signal, extract), where extract takes the signal's
    value and returns the part to watch, so that one slice's bits of a packed
    chain vector can be watched alone. Start it right after a rising edge:
    that edge's own changes come after the start and are counted at it.
    """

    def __init__(self, clock, fields):
        self.clock = clock
        self.edges = {get_sim_time("ps")}
        self.changes = []
        self.tasks = [cocotb.start_soon(self._edges())]
        for name, signal, extract in fields:
            self.tasks.append(cocotb.start_soon(self._watch(name, signal, extract)))

    async def _edges(self):
        while True:
            await RisingEdge(self.clock)
            self.edges.add(get_sim_time("ps"))

    async def _watch(self, name, signal, extract):
        def read():
            return extract(signal.value)

        last = read()
        while True:
            await signal.value_change
            value = read()
            if value != last:
                self.changes.append((get_sim_time("ps"), name, last, value))
                last = value

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def off_edge(self):
        return [change for change in self.changes if change[0] not in self.edges]

    def report(self, limit=REPORT_LIMIT):
        lines = []
        for time, name, old, new in self.off_edge()[:limit]:
            earlier = [edge for edge in self.edges if edge < time]
            after = f"{time - max(earlier)} ps after an edge" if earlier else "before every edge"
            lines.append(f"{name} {old} -> {new} at {time} ps, {after}")
        return lines


def field_value(value, offset, width):
    """Field of a packed vector as an int, or its bit string when a bit is not 0 or 1."""
    text = str(value)
    end = len(text) - offset
    part = text[end - width:end]
    return int(part, 2) if set(part) <= {"0", "1"} else part


def whole(value):
    return field_value(value, 0, len(value))


def bits(offset, width):
    """Extractor of a field of a packed vector."""
    return lambda value: field_value(value, offset, width)


async def half_period_after_edge(clock):
    """Return half a period after the next rising edge, with the cycle of that edge."""
    await RisingEdge(clock)
    cycle = cycle_now()
    await Timer(CLOCK_PS // 2, unit="ps")
    return cycle


class Watchdog:
    """Fails the test when the cycle budget runs out."""

    def __init__(self, clock, cycles, name="test"):
        self.clock = clock
        self.limit = cycles
        self.name = name
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        await ClockCycles(self.clock, self.limit)
        raise AssertionError(f"watchdog: {self.name} did not finish in {self.limit} cycles")

    def stop(self):
        self.task.cancel()


class ModelPort:
    """Applies stimulus to the bit-exact model in the order the RTL saw it.

    Periods, triggers and APB accesses are logged with their cycle and
    replayed in cycle order, triggers and enables before APB accesses of the
    same cycle, because a push in the trigger's cycle is judged after it.
    """

    def __init__(self, factory):
        self.factory = factory
        self.model = factory()
        self.events = []
        self.sequence = 0
        self.apb_mismatches = []
        self.upstream = {}

    def order(self, event):
        """Sort key: cycle, then triggers before APB, except a push on a full queue.

        A push in a trigger's cycle is judged on the queue before the trigger,
        while the trigger commits the head from before the push. The model
        takes them one at a time, so a push that meets a full queue goes first.
        """
        cycle, priority, sequence, kind, args = event
        if kind == "write" and args[0] == REGS["DESC_PUSH"] and self.trigger_in(cycle):
            priority = -1 if self.queue_full_at(cycle) else priority
        return (cycle, priority, sequence)

    def trigger_in(self, cycle):
        return any(e[0] == cycle and e[3] in ("trigger_only", "period") and
                   (e[3] == "trigger_only" or e[4][1]) for e in self.events)

    def queue_full_at(self, cycle):
        """Replay events before the cycle on a scratch model to read the queue count."""
        earlier = sorted((e for e in self.events if e[0] < cycle), key=lambda e: e[:3])
        if not earlier:
            value, _ok = self.model.apb_read(REGS["STATUS"])
            return (value & 3) == 2
        import copy

        scratch = ModelPort(self.factory)
        scratch.model = copy.deepcopy(self.model)
        scratch.events = list(earlier)
        scratch.sync()
        value, _ok = scratch.model.apb_read(REGS["STATUS"])
        return (value & 3) == 2

    def log(self, cycle, priority, kind, *args):
        self.events.append((cycle, priority, self.sequence, kind, args))
        self.sequence += 1

    def sync(self):
        ordered = sorted(self.events, key=self.order)
        for cycle, _priority, _sequence, kind, args in ordered:
            model = self.model
            if kind == "period":
                samples, triggers = args
                if cycle in self.upstream:
                    model.period(samples, triggers_before=triggers, upstream=self.upstream.pop(cycle))
                else:
                    model.period(samples, triggers_before=triggers)
            elif kind == "trigger_only":
                if hasattr(model, "trigger"):
                    model.trigger()
            elif kind == "spacing":
                model.spacing_error()
            elif kind == "write":
                addr, data, strb, seen_error, select = args
                if select is None:
                    expected_ok = model.apb_write(addr, data, strb)
                else:
                    expected_ok = model.apb_write(select, addr, data, strb)
                if bool(expected_ok) == bool(seen_error):
                    self.apb_mismatches.append(
                        f"cycle {cycle}: write 0x{addr:03x} <= 0x{data:08x} (strobe {strb:04b}): "
                        f"expected pslverr {int(not expected_ok)}, seen {seen_error}")
            elif kind == "read":
                addr, seen_data, seen_error, check, select = args
                if select is None:
                    expected_data, expected_ok = model.apb_read(addr)
                else:
                    expected_data, expected_ok = model.apb_read(select, addr)
                check = check and addr not in UNMODELLED
                if check and (bool(expected_ok) == bool(seen_error)
                              or (expected_ok and expected_data != seen_data)):
                    self.apb_mismatches.append(
                        f"cycle {cycle}: read 0x{addr:03x}: expected 0x{expected_data:08x} "
                        f"pslverr {int(not expected_ok)}, seen 0x{seen_data:08x} pslverr {seen_error}")
            elif kind == "reset":
                self.model = self.factory()
            elif kind == "reset_slice":
                model.reset_slice(*args)
        self.events = []


class KdbEnv:
    """Drives one slice (or the four-slice chain) and checks it against the model."""

    def __init__(self, dut, k=10, seed=1, position=0, terminal=True, model_factory=None,
                 tready_low=0.0, chain=False, name="test"):
        self.dut = dut
        self.clock = dut.clk
        self.k = k
        self.seed = seed
        self.chain = chain
        self.name = name
        width = len(dut.sample_data)
        self.channels = width // SAMPLE_W
        self.position = position
        self.terminal = terminal
        self.tready_low = tready_low
        self.model_port = ModelPort(model_factory) if model_factory else None
        self.apb = None
        self.beat_monitor = None
        self.cascade_monitor = None
        self.sink = None
        self.enable_cycles = []
        self.trigger_cycles = []
        self.last_enable = None
        self.periods_sent = 0
        self.wait_states = []
        self.watchdog = None
        self.log = dut._log

    # Bring-up
    async def start(self, watchdog_cycles=200000, reset_cycles=4):
        dut = self.dut
        # Start the clock low, so that the first rising edge already samples rst_n low
        cocotb.start_soon(Clock(self.clock, CLOCK_NS, unit="ns").start(start_high=False))
        dut.rst_n.value = 0
        if os.environ.get("KDB_SYNC_START_IN_RESET") == "1" and get_sim_time("ns") == 0:
            # Start the reset synchronizer in reset, so that no unit acts on a random start state
            sync = dut.u_slice.u_rst_sync if hasattr(dut, "u_slice") else dut.u_rst_sync
            sync.chain.value = 0
        dut.sample_en.value = 0
        dut.sample_data.value = 0
        dut.trigger.value = 0
        if not self.chain:
            dut.position.value = self.position
            dut.terminal.value = int(self.terminal)
            dut.cascade_in_valid.value = 0
            dut.cascade_in_data.value = 0
            dut.cascade_in_tag.value = 0
            dut.cascade_in_first.value = 0
            dut.cascade_in_mark.value = 0
        if self.chain:
            dut.slice_rst_n.value = (1 << len(dut.slice_rst_n)) - 1
        dut.m_axis_tready.value = 1
        self.apb = ApbDriver(dut, self.clock)
        self.watchdog = Watchdog(self.clock, watchdog_cycles, self.name)
        self.beat_monitor = BeatMonitor(dut, self.clock)
        self.cascade_monitor = CascadeMonitor(dut, self.clock)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), self.clock, dut.rst_n,
                                  reset_active_level=False)
        self.sink.log.setLevel(logging.WARNING)
        self.set_backpressure(self.tready_low)
        await self.reset(reset_cycles, initial=True)

    def set_backpressure(self, low_fraction, seed=None):
        """Hold tready low in a random low_fraction of cycles, on a fixed seed."""
        self.tready_low = low_fraction
        if low_fraction <= 0:
            # Clearing the generator leaves the sink's last pause value, so release it
            self.sink.clear_pause_generator()
            self.sink.pause = False
            return
        rng = random.Random(self.seed * 7919 + 1 if seed is None else seed)

        def pauses():
            while True:
                yield rng.random() < low_fraction

        self.sink.set_pause_generator(pauses())

    def hold_tready(self, low):
        """Hold tready low (True) or release it to the random pattern."""
        if low:
            import kdb_cover

            kdb_cover.sample_tready("held low")
            self.sink.set_pause_generator(iter(lambda: True, None))
        else:
            self.set_backpressure(self.tready_low)

    async def reset(self, cycles=4, initial=False):
        """Assert rst_n for cycles and wait until the slice leaves reset."""
        self.dut.rst_n.value = 0
        self.dut.sample_en.value = 0
        self.dut.trigger.value = 0
        if self.apb is not None:
            self.apb.idle()

        # The slice still acts on the edge that first samples rst_n low, so the reset follows it
        if self.model_port is not None and not initial:
            self.model_port.log(cycle_now() + 1, 2, "reset")
        await ClockCycles(self.clock, cycles)
        self.last_enable = None
        self.dut.rst_n.value = 1

        # Wait for the edge that samples rst_n high and the two synchronizer edges
        await ClockCycles(self.clock, 3)

    def stop(self):
        if self.watchdog:
            self.watchdog.stop()

    # Register access
    async def write(self, addr, data, strb=0xF, select=None, model=True):
        rdata, error, cycle, waits = await self.apb.access(addr, data, True, strb, select)
        self.wait_states.append(waits)
        if model and self.model_port is not None:
            self.model_port.log(cycle, 1, "write", addr, data, strb, error, select)
        return error == 0

    async def read(self, addr, select=None, check=True):
        rdata, error, cycle, waits = await self.apb.access(addr, 0, False, 0, select)
        self.wait_states.append(waits)
        if self.model_port is not None:
            self.model_port.log(cycle, 1, "read", addr, rdata, error, check, select)
        return rdata, error == 0

    async def write_list(self, writes, select=None):
        for addr, data in writes:
            await self.write(addr, data, select=select)

    async def flags(self, select=None):
        import kdb_cover

        value, _ok = await self.read(REGS["FLAGS"], select=select, check=False)
        kdb_cover.flags_seen(value)
        return value

    async def counter(self, name, select=None):
        value, _ok = await self.read(REGS[name], select=select, check=False)
        return value

    # Sample periods and triggers
    async def run_periods(self, samples, triggers=None, gaps=None, k=None, tail_cycles=0):
        """Drive one sample enable per row of samples.

        triggers maps a period index to a cycle offset relative to that
        period's enable (0 is the same cycle, -3 three cycles before). gaps
        gives the cycle distance before each enable (default k), so a list
        with entries under eight plants spacing errors.
        """
        samples = np.asarray(samples)
        triggers = dict(triggers or {})
        k = self.k if k is None else k
        dut = self.dut
        count = len(samples)
        words = [pack_samples(row) for row in samples]
        for index in range(count):
            gap = k if gaps is None else int(gaps[index])
            offset = triggers.get(index)
            trigger_at = None if offset is None else gap + offset
            if trigger_at is not None and trigger_at < 1:
                raise ValueError("a trigger offset must fall after the previous enable")
            cycle_in_gap = 0

            # Place a trigger that comes before the enable
            if trigger_at is not None and trigger_at < gap:
                if trigger_at > 1:
                    await ClockCycles(self.clock, trigger_at - 1)
                dut.trigger.value = 1
                await RisingEdge(self.clock)
                dut.trigger.value = 0
                cycle_in_gap = trigger_at
                self.trigger_cycles.append(cycle_now())

            # Place the enable, with a trigger in the same cycle if asked
            if gap - cycle_in_gap > 1:
                await ClockCycles(self.clock, gap - cycle_in_gap - 1)
            dut.sample_data.value = words[index]
            dut.sample_en.value = 1
            if trigger_at == gap:
                dut.trigger.value = 1
            await RisingEdge(self.clock)
            cycle = cycle_now()
            dut.sample_en.value = 0
            dut.trigger.value = 0
            triggered = trigger_at is not None
            if trigger_at == gap:
                self.trigger_cycles.append(cycle)
            spaced = self.last_enable is not None and cycle - self.last_enable < MIN_PERIOD
            if self.model_port is not None:
                if spaced:
                    if triggered:
                        self.model_port.log(cycle, 0, "trigger_only")
                    self.model_port.log(cycle, 0, "spacing")
                else:
                    self.model_port.log(cycle, 0, "period", samples[index].astype(int).tolist(),
                                        int(triggered))
            if not spaced:
                self.last_enable = cycle
                self.enable_cycles.append(cycle)
            self.periods_sent += 1
        if tail_cycles:
            await ClockCycles(self.clock, tail_cycles)

    async def pulse_trigger(self):
        self.dut.trigger.value = 1
        await RisingEdge(self.clock)
        self.dut.trigger.value = 0
        self.trigger_cycles.append(cycle_now())
        if self.model_port is not None:
            self.model_port.log(cycle_now(), 0, "trigger_only")

    async def idle_periods(self, count, k=None):
        """Keep enables running with zero samples."""
        await self.run_periods(np.zeros((count, self.channels), dtype=int), k=k)

    async def drain(self, max_cycles=20000, quiet_cycles=400):
        """Wait until the stream has been quiet for quiet_cycles."""
        last = len(self.beat_monitor.beats)
        quiet = 0
        waited = 0
        while quiet < quiet_cycles and waited < max_cycles:
            await ClockCycles(self.clock, 16)
            waited += 16
            now = len(self.beat_monitor.beats)
            quiet = quiet + 16 if now == last else 0
            last = now

    # Checking
    def sync_model(self):
        if self.model_port is not None:
            self.model_port.sync()

    @property
    def model(self):
        return self.model_port.model

    def expected_beats(self):
        self.sync_model()
        return [tuple(int(v) for v in beat[:4]) for beat in self.model.beats]

    def seen_beats(self, since=0):
        return [beat[:4] for beat in self.beat_monitor.beats[since:]]

    def compare_beats(self, expected, seen, label="stream", prefix=False):
        """Bit-exact compare of two beat lists. Returns a list of error texts."""
        errors = []
        limit = len(seen) if prefix else max(len(expected), len(seen))
        if prefix and len(seen) > len(expected):
            errors.append(f"{label}: {len(seen)} beats seen, model has only {len(expected)}")
            limit = len(expected)
        for index in range(limit):
            want = expected[index] if index < len(expected) else None
            got = seen[index] if index < len(seen) else None
            if want is None or got is None or tuple(want[:4]) != tuple(got[:4]):
                if len(errors) < REPORT_LIMIT:
                    cycle = self.beat_monitor.beats[index][4] if got is not None and index < len(
                        self.beat_monitor.beats) else None
                    errors.append(f"{label} beat {index} (cycle {cycle}): expected "
                                  f"{beat_text(want)}, seen {beat_text(got)}")
                else:
                    errors.append(f"{label}: further mismatches not shown")
                    break
        if not prefix and len(expected) != len(seen):
            errors.append(f"{label}: {len(expected)} beats expected, {len(seen)} seen")
        if errors:
            errors.append(f"{label}: " + mismatch_summary(expected, seen))
        return errors

    def compare_cascade(self, expected_periods, label="cascade"):
        """Compare cascade_out periods with the model's (tag, first, mark, sums)."""
        beats_per_period = WORDS_PER_BEAM * self.beams_built() // 2
        seen = self.cascade_monitor.periods(beats_per_period)
        errors = []
        count = max(len(expected_periods), len(seen))
        for index in range(count):
            want = expected_periods[index] if index < len(expected_periods) else None
            got = seen[index] if index < len(seen) else None
            if want is None or got is None:
                errors.append(f"{label}: {len(expected_periods)} periods expected, {len(seen)} seen, "
                              f"first difference at period {index}")
                break
            tag, first, mark, sums = want[0], want[1], want[2], list(want[3])
            want_words = [int(v) & 0xFFFFFFFF for v in sums][:len(got[3])]
            if (tag, first, mark) != got[:3] or want_words != got[3] or got[5] != beats_per_period:
                errors.append(f"{label} period {index} (cycle {got[4]}): expected tag {tag} first {first} "
                              f"mark {mark} words {[to_signed(w, 32) for w in want_words]}, seen tag {got[0]} "
                              f"first {got[1]} mark {got[2]} beats {got[5]} "
                              f"words {[to_signed(w, 32) for w in got[3]]}")
                if len(errors) >= REPORT_LIMIT:
                    break
        return errors

    def beams_built(self):
        return 4 if self.channels >= 64 else 2

    def apb_errors(self):
        self.sync_model()
        return list(self.model_port.apb_mismatches) if self.model_port else []


def mismatch_summary(expected, seen):
    """Count differing beats by kind, to tell a rounding slip from a control fault."""
    small = large = control = 0
    for want, got in zip(expected, seen):
        if tuple(want[:4]) == tuple(got[:4]):
            continue
        if tuple(want[1:4]) != tuple(got[1:4]):
            control += 1
            continue
        i_step = abs(to_signed(want[0] & 0xFFFF, 16) - to_signed(got[0] & 0xFFFF, 16))
        q_step = abs(to_signed(want[0] >> 16, 16) - to_signed(got[0] >> 16, 16))
        if max(i_step, q_step) <= 1:
            small += 1
        else:
            large += 1
    return (f"{small} beats differ by one LSB in I or Q, {large} by more, {control} in tid, "
            f"tuser or tlast, over {min(len(expected), len(seen))} compared")


def stream_lines(beats):
    """Split beats into per-beam line records: list of dicts in tlast order."""
    open_lines = {}
    lines = []
    for index, beat in enumerate(beats):
        tdata, tid, tuser, tlast = beat[:4]
        record = open_lines.get(tid)
        if record is None or (tuser & 1):
            if record is not None:
                record["broken"] = True
                lines.append(record)
            record = {"beam": tid, "beats": [], "first_index": index, "broken": False}
            open_lines[tid] = record
        record["beats"].append(beat)
        if tlast:
            record["mark"] = (tuser >> 1) & 1
            lines.append(record)
            del open_lines[tid]
    for record in open_lines.values():
        record["broken"] = True
        record["mark"] = None
        lines.append(record)
    return lines


def stream_rules(beats):
    """Protocol rules of the output stream that hold for any traffic."""
    errors = []
    open_beams = set()
    for index, beat in enumerate(beats):
        tdata, tid, tuser, tlast = beat[:4]
        if (tuser & 1) and tid in open_beams:
            errors.append(f"beat {index}: tuser[0] on beam {tid} before its tlast")
        if (tuser & 2) and not tlast:
            errors.append(f"beat {index}: tuser[1] without tlast")
        if not (tuser & 1) and tid not in open_beams:
            errors.append(f"beat {index}: beam {tid} beat without a first beat")
        if tlast:
            open_beams.discard(tid)
        else:
            open_beams.add(tid)
        if len(errors) >= REPORT_LIMIT:
            break
    return errors


class Results:
    """Check counter for a test: prints progress and the final tally."""

    def __init__(self, log):
        self.log = log
        self.passed = 0
        self.failed = 0
        self.messages = []

    def check(self, condition, text, details=()):
        if condition:
            self.passed += 1
            self.log.info("PASS %s", text)
        else:
            self.failed += 1
            self.log.error("FAIL %s", text)
            for line in details:
                self.log.error("  %s", line)
            self.messages.append(text)
        return condition

    def finish(self):
        self.log.info("%d checks passed, %d failed", self.passed, self.failed)
        assert self.failed == 0, "; ".join(self.messages)


def case_seed(default=1):
    return int(os.environ.get("KDB_SEED", default))


# Scenario helpers shared by the test modules
def slice_sizes(dut):
    channels = len(dut.sample_data) // SAMPLE_W
    return channels, (4 if channels >= 64 else 2)


async def make_env(dut, k=10, seed=None, tready_low=0.0, name="test", watchdog_cycles=400000,
                   position=0, terminal=True):
    """Slice environment with the model and the host call behind it."""
    from kdb_host import Beamformer
    from kdb_model import SliceModel

    channels, beams = slice_sizes(dut)
    seed = case_seed() if seed is None else seed

    def factory():
        return SliceModel(channels=channels, beams=beams, position=position, terminal=terminal)

    env = KdbEnv(dut, k=k, seed=seed, position=position, terminal=terminal,
                 model_factory=factory, tready_low=tready_low, name=name)
    env.host = Beamformer(None, channels=channels, beams=beams, position=position)
    env.beams = beams
    env.results = Results(dut._log)
    await env.start(watchdog_cycles=watchdog_cycles)
    env.log.info("%s: %d channels, %d beams, k = %d, seed %d", name, channels, beams, k, seed)
    return env


async def push_line(env, select=None, **line_args):
    import kdb_cover

    """Run the host's line call and issue its writes over APB."""
    line_args.setdefault("elements", env.channels)
    line_args.setdefault("k", env.k)
    setup = env.host.line(**line_args)
    kdb_cover.line_args_seen(line_args, len(setup.directions), env.beams)
    position = env.position if select is None else select
    failed = []
    for addr, value in setup.writes[position]:
        if not await env.write(addr, value, select=select):
            failed.append(addr)
    setup.failed = failed
    env.log.info("line %d staged with %d writes, %d failed", setup.regs["DESC_LINE"] & 0xFF,
                 len(setup.writes[position]), len(failed))
    return setup


def random_samples(rng, periods, channels, amplitude=4000):
    return rng.integers(-amplitude, amplitude + 1, size=(periods, channels))


async def read_status(env, select=None):
    """Read flags, counters and status so that the model compares them."""
    import kdb_cover

    values = {}
    for name in ("FLAGS", "STATUS", "LINES_DONE", "LINES_ABORTED", "TRIG_IGNORED", "LINES_OUT",
                 "LINES_MARKED", "LINES_DROPPED", "SETUP_CYCLES"):
        values[name], _ok = await env.read(REGS[name], select=select)
    kdb_cover.flags_seen(values["FLAGS"])
    env.log.info("status: flags %s, done %d, aborted %d, ignored %d, out %d, marked %d, "
                 "dropped %d, setup %d cycles", flag_names(values["FLAGS"]), values["LINES_DONE"],
                 values["LINES_ABORTED"], values["TRIG_IGNORED"], values["LINES_OUT"],
                 values["LINES_MARKED"], values["LINES_DROPPED"], values["SETUP_CYCLES"])
    return values


def check_against_model(env, label, cascade=True, prefix=False):
    """Compare the stream, the cascade and every APB response with the model."""
    import kdb_cover

    results = env.results
    kdb_cover.sample_tready("random" if env.tready_low > 0 else "high")
    env.sync_model()
    expected = env.expected_beats()
    seen = env.seen_beats()
    errors = env.compare_beats(expected, seen, label, prefix=prefix)
    results.check(not errors, f"{label}: {len(seen)} of {len(expected)} beats bit-exact", errors)
    control_want = [beat[1:4] for beat in expected]
    control_seen = [beat[1:4] for beat in seen]
    results.check(control_want == control_seen, f"{label}: tid, tuser and tlast sequence matches",
                  [f"{len(control_want)} beats expected, {len(control_seen)} seen"])
    rules = stream_rules(seen)
    results.check(not rules, f"{label}: stream rules hold", rules)
    if cascade:
        words = [(w.tag, int(w.first), int(w.mark), w.sums) for w in env.model.cascade_out]
        errors = env.compare_cascade(words, label + " cascade")
        results.check(not errors, f"{label}: {len(words)} cascade periods bit-exact", errors)
    odd = sorted(set(w for w in env.wait_states if w != 1))
    results.check(not odd, f"{label}: every APB access took exactly one wait state",
                  [f"wait states seen: {odd}"])
    mismatches = env.apb_errors()
    results.check(not mismatches, f"{label}: APB responses match the model", mismatches[:REPORT_LIMIT])
    return expected, seen
