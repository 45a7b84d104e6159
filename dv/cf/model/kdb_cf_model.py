"""Kigoma-DBF color-flow processor model."""

import sys
from bisect import bisect_right
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
for _folder in (ROOT / "sw", Path(__file__).resolve().parent):
    if str(_folder) not in sys.path:
        sys.path.insert(0, str(_folder))

import kdb_cf_arith as ka  # noqa: E402
import kdb_cf_regmap as rm  # noqa: E402

CAPACITY = 16384
LANES = 16
FIFO_DEPTH = 64
PAGES = 2
PAGE_ROWS = 16
COUNT_MAX = (1 << 32) - 1
ID_VALUE = 0x4B444346

# Cycles after any event within which a volatile register is not compared
SETTLE = 8

FLAG_NAMES = [entry["name"] for entry in rm.REGISTERS["FLAGS"]["fields"]]
FLAG = {name: bit for bit, name in enumerate(FLAG_NAMES)}
COUNTERS = ("ENS_DELIVERED", "ENS_LOST", "ENS_STOPPED", "BEATS_IDLE", "BEATS_DROPPED",
            "LINES_SHORT", "LINES_LONG", "LINES_MARKED", "LINES_FILLED")
VOLATILE = {"STATUS", "FLAGS"} | set(COUNTERS)
BY_OFFSET = {reg["offset"]: name for name, reg in rm.REGISTERS.items()}
COEF = rm.TABLES["COEF"]
COEF_BASE = COEF["offset"]
COEF_END = COEF_BASE + COEF["banks"] * COEF["bank_stride"]

IDLE, ARMED, BETWEEN, FILLING, DISCARDING = "idle", "armed", "between", "filling", "discarding"
BUF_FREE, BUF_FILLING, BUF_FULL, BUF_READING = 0, 1, 2, 3
LINE_NONE, LINE_OPEN, LINE_ENDED = 0, 1, 2


class Ambiguous(RuntimeError):
    """The specification leaves the outcome open for the recorded timing."""


def field_mask(name):
    mask = 0
    for entry in rm.REGISTERS[name]["fields"]:
        mask |= ((1 << entry["width"]) - 1) << entry["lsb"]
    return mask


@dataclass
class OutBeat:
    data: int
    tid: int
    tuser: int
    tlast: int

    def key(self):
        return (self.data, self.tid, self.tuser, self.tlast)

    def __str__(self):
        fields = ka.unpack_out(self.data)
        return (f"tid {self.tid} tuser {self.tuser} tlast {self.tlast} data 0x{self.data:016x} "
                f"(v {fields['velocity']} p {fields['power']} var {fields['variance']} "
                f"z{fields['zero']} b{fields['below']} f{fields['fault']})")


@dataclass
class Access:
    error: bool
    rdata: int = 0
    certain: bool = True
    note: str = ""


@dataclass
class Settings:
    rounds: int
    rows: int
    lines: int
    beams: int
    gates: int
    window: int
    page: int = 0
    threshold: int = 0

    @property
    def slots(self):
        return self.lines * self.beams

    @property
    def beats(self):
        return self.rounds * self.slots * self.gates


@dataclass
class Ensemble:
    number: int
    settings: Settings
    kept: bool
    coef: np.ndarray = None
    start_cycle: int = 0
    firing: int = 0
    state: list = field(default_factory=list)
    count: list = field(default_factory=list)
    long_seen: list = field(default_factory=list)
    x_i: np.ndarray = None
    x_q: np.ndarray = None
    fault: np.ndarray = None
    complete_cycle: int = None
    out_start: int = 0
    out_end: int = 0
    buffer: int = 0
    buffer_open: bool = False
    beats_seen: int = 0
    stopped_cycle: int = None
    detail: dict = None
    decision_cycle: int = None
    held: bool = False
    hold_writes: list = field(default_factory=list)

    def new_firing(self):
        beams = self.settings.beams
        self.state = [LINE_NONE] * beams
        self.count = [0] * beams
        self.long_seen = [False] * beams

    @property
    def round(self):
        return self.firing // self.settings.lines

    @property
    def line(self):
        return self.firing % self.settings.lines


@dataclass
class Fill:
    """A zero fill in progress: its lines, the beats that wait for it and what follows it."""
    ens: Ensemble
    start: int
    lengths: list
    counted: bool
    after: object
    waiting: list = field(default_factory=list)

    @property
    def end(self):
        return self.start + sum(self.lengths)

    def lines_done(self, cycle, shortest_first):
        """Lines whose fill has ended by cycle, in one of the two extreme orders."""
        done = 0
        elapsed = 0
        for length in sorted(self.lengths, reverse=not shortest_first):
            elapsed += length
            if self.start + elapsed > cycle:
                break
            done += 1
        return done


class Timeline:
    """Output handshakes of one reset epoch, for the rules that depend on timing."""

    def __init__(self, takes=(), offers=()):
        self.takes = list(takes)
        self.offers = list(offers)

    def taken_by(self, cycle):
        return bisect_right(self.takes, cycle)

    def take_of(self, index):
        return self.takes[index] if index < len(self.takes) else None

    def offer_of(self, index):
        return self.offers[index] if index < len(self.offers) else None


class CfModel:
    """Registers, ingest and datapath of one color-flow processor.

    Calls carry the cycle of each event: an APB access in the cycle in which
    pready is high, an input beat in the cycle after the one in which it is
    taken (the input register makes it take effect then), an output beat in
    the cycle it leaves. Events must come in cycle order, beats
    ahead of accesses of the same cycle, so that an access sees every beat
    taken up to its cycle and a write reaches the datapath one cycle later. With
    no cycles given, every call is one cycle later than the one before, and
    outputs leave at once.
    """

    def __init__(self, capacity=CAPACITY, lanes=LANES, fifo_depth=FIFO_DEPTH, timeline=None):
        self.capacity = capacity
        self.lanes = lanes
        self.fifo_depth = fifo_depth
        self.epoch = -1
        self.log = []
        self.reset(timeline=timeline)

    # Reset every register and all datapath state
    def reset(self, cycle=None, timeline=None):
        self.epoch += 1
        self.timeline = timeline
        self.timed = timeline is not None
        self.now = cycle if cycle is not None else getattr(self, "now", 0)
        self.regs = {name: rm.reset_word(name, self.capacity, self.lanes, self.fifo_depth)
                     for name in rm.REGISTERS}
        self.coef = np.zeros((PAGES, PAGE_ROWS, PAGE_ROWS), dtype=np.int64)
        self.flags_seen = 0
        self.mode = IDLE
        self.actions = []
        self.current = None
        self.pending = []
        self.stopped = []
        self.expected = []
        self.ensembles = []
        self.taken = 0
        self.last_take = None
        self.last_event = self.now
        self.holds = []
        self.fill = None

    # Events
    def _stamp(self, cycle):
        if cycle is None:
            cycle = self.now + 1
        if cycle < self.now:
            raise ValueError(f"event at cycle {cycle} after cycle {self.now}")
        self.now = cycle
        self._advance(cycle)
        return cycle

    def _advance(self, cycle):
        while True:
            due = [item for item in self.actions if item[0] <= cycle]
            if not due:
                return
            self.actions = [item for item in self.actions if item[0] > cycle]
            for when, action in sorted(due, key=lambda item: item[0]):
                action(when)

    def _activity(self, cycle):
        self.last_event = max(self.last_event, cycle)

    def _flag(self, name):
        self.regs["FLAGS"] |= 1 << FLAG[name]
        self.flags_seen |= 1 << FLAG[name]

    def _count(self, name, amount=1):
        self.regs[name] = min(COUNT_MAX, self.regs[name] + amount)

    @property
    def run(self):
        return self.regs["CTRL"] & 1

    @property
    def irq(self):
        return int((self.regs["FLAGS"] & self.regs["IRQ_MASK"]) != 0)

    def settings(self):
        shape = rm.unpack("SHAPE", self.regs["SHAPE"])
        gates = rm.unpack("GATES", self.regs["GATES"])
        return Settings(rounds=shape["rounds"], rows=shape["rows"], lines=shape["lines"],
                        beams=shape["beams"], gates=gates["gates"], window=gates["window"],
                        page=self.regs["PAGE_SEL"] & 1, threshold=self.regs["THRESHOLD"] & 0xFFFF)

    def settings_error(self, ens=None):
        ens = ens or self.settings()
        problems = []
        if not 2 <= ens.rounds <= 16:
            problems.append("N")
        if not 2 <= ens.rows <= ens.rounds or ens.rows > self.lanes:
            problems.append("M")
        if not 1 <= ens.lines <= 8:
            problems.append("L")
        if not 1 <= ens.beams <= 4:
            problems.append("B")
        if not 8 <= ens.gates <= 1024:
            problems.append("D")
        if not 1 <= ens.window <= 8:
            problems.append("W")
        if ens.beats > self.capacity:
            problems.append("capacity")
        return problems

    # Timing questions
    def _done_by(self, ens, cycle):
        """True when every output beat of ens has left by cycle."""
        if not self.timed:
            return self.taken >= ens.out_end
        last = self.timeline.take_of(ens.out_end - 1)
        return last is not None and last <= cycle

    def _released_by(self, ens, cycle):
        """True, False, or None when the specification leaves it open."""
        if ens.complete_cycle is None or cycle < ens.complete_cycle:
            return False
        if not self.timed:
            return True
        offer = self.timeline.offer_of(ens.out_end - 1)
        if offer is not None and cycle >= offer:
            return True
        if self.timeline.taken_by(cycle) < ens.out_end - self.fifo_depth:
            return False
        return None

    def _idle_state(self, cycle):
        """STATUS.idle in cycle, or None when open."""
        if self.run or self.current is not None:
            return 0
        if not self.timed:
            return int(self.taken >= len(self.expected))
        if self.pending:
            return 0
        if self.last_take is not None and cycle - self.last_take <= SETTLE:
            return None
        return 1

    def _page_locked(self, page, cycle):
        """True, False, or None when open."""
        if self.run and (self.regs["PAGE_SEL"] & 1) == page:
            return True
        result = False
        users = ([self.current] if self.current is not None and self.current.kept else [])
        users += self.pending
        for ens in users:
            if ens.settings.page != page:
                continue
            if ens.start_cycle + 1 > cycle:
                continue
            released = self._released_by(ens, cycle - 1)
            if released is False:
                return True
            if released is None:
                result = None
        for ens in self.stopped:
            if ens.settings.page == page and ens.stopped_cycle is not None:
                if cycle <= ens.stopped_cycle:
                    return True
                if cycle == ens.stopped_cycle + 1:
                    result = None
        return result

    # Register file
    def _status(self, cycle):
        value = 0
        idle = self._idle_state(cycle)
        value |= int(bool(idle))
        value |= int(self.mode == ARMED) << 1
        value |= int(self.mode == FILLING) << 2
        value |= int(self.mode == DISCARDING) << 4
        states = [BUF_FREE, BUF_FREE]
        pages = 0
        if self.current is not None and self.current.kept:
            states[self.current.buffer] = BUF_FILLING
            pages |= 1 << self.current.settings.page
        certain = idle is not None
        held = 0
        for ens in self.pending + ([self.current] if self.current is not None else []):
            if ens.buffer_open:
                certain = False
        for ens in self.pending:
            released = self._released_by(ens, cycle)
            if released is None:
                certain = False
            if released:
                continue
            states[ens.buffer] = BUF_READING if held == 0 else BUF_FULL
            held += 1
            pages |= 1 << ens.settings.page
        value |= states[0] << 8 | states[1] << 10 | pages << 12
        return value, certain

    def _mapped(self, addr):
        if addr & 3 or addr >= 1 << rm.ADDR_WIDTH:
            return None
        if COEF_BASE <= addr < COEF_END:
            return "COEF"
        return BY_OFFSET.get(addr)

    def access(self, addr, write, data=0, strb=0xF, cycle=None, observed=None):
        """One APB access completing in cycle. observed is the design's
        (error, rdata), used only where the specification leaves the outcome open."""
        cycle = self._stamp(cycle)
        name = self._mapped(addr)
        if name is None:
            return Access(True, 0, note="unmapped")
        if not write:
            return self._read(name, addr, cycle)
        if strb != 0xF:
            return Access(True, 0, note="strobes")
        result = self._write(name, addr, data & 0xFFFFFFFF, cycle, observed)
        self.log.append((cycle, "write", addr, data, result.error))
        return result

    def _quiet(self, cycle):
        return not self.timed or cycle - self.last_event > SETTLE

    def _read(self, name, addr, cycle):
        certain = True
        if name == "COEF":
            page, entry = divmod((addr - COEF_BASE) >> 2, COEF["entries"])
            column, row = divmod(entry, PAGE_ROWS)
            return Access(False, int(self.coef[page, row, column]) & 0xFFFFFFFF)
        if name == "STATUS":
            value, certain = self._status(cycle)
            certain = certain and self._quiet(cycle)
        else:
            value = self.regs[name]
            if name in VOLATILE:
                certain = self._quiet(cycle)
        return Access(False, value, certain=certain)

    def _write(self, name, addr, data, cycle, observed):
        access = rm.REGISTERS.get(name, {}).get("access")
        if name == "COEF":
            page, entry = divmod((addr - COEF_BASE) >> 2, COEF["entries"])
            locked = self._page_locked(page, cycle)
            certain = locked is not None
            if locked is None:
                if observed is None:
                    raise Ambiguous(f"coefficient write to page {page} in cycle {cycle}")
                locked = bool(observed[0])
            if locked:
                self._flag("page")
                return Access(True, certain=certain, note="page locked")
            column, row = divmod(entry, PAGE_ROWS)
            self.coef[page, row, column] = ka.to_signed(data, 16)
            return Access(False, certain=certain)
        if access == "RO":
            return Access(True, note="read only")
        if name in ("SHAPE", "GATES", "HOLD"):
            idle = self._idle_state(cycle)
            certain = idle is not None
            if idle is None:
                if observed is None:
                    raise Ambiguous(f"{name} write in cycle {cycle}")
                idle = 0 if observed[0] else 1
            if self.run or not idle:
                return Access(True, certain=certain, note="not idle")
            self.regs[name] = data & field_mask(name)
            return Access(False, certain=certain)
        if name == "CTRL":
            run = data & 1
            if run:
                problems = self.settings_error()
                if problems:
                    self._flag("settings")
                    return Access(True, note="settings " + ",".join(problems))
                if not self.run:
                    self.regs["CTRL"] = 1
                    self.actions.append((cycle + 1, self._arm))
            elif self.run:
                self.regs["CTRL"] = 0
                self.actions.append((cycle + 1, self._stop))
            return Access(False)
        if name == "FLAGS":
            self.regs["FLAGS"] &= ~data & field_mask("FLAGS")
            return Access(False)
        self.regs[name] = data & field_mask(name)
        ens = self.current
        hold_end = None if ens is None else ens.start_cycle + (self.regs["HOLD"] & 0xFFFF) + 2
        if (name in ("PAGE_SEL", "THRESHOLD") and ens is not None and ens.held and ens.kept
                and ens.start_cycle < cycle + 1 <= hold_end):
            ens.hold_writes.append((cycle, name, self.regs[name]))
        return Access(False)

    def _resolve_hold_writes(self, ens):
        """Apply the PAGE_SEL and THRESHOLD writes that reached a held ensemble before the
        hold-off ended, which the stall of its first held beat shows."""
        waited = self.holds[-1]["waited"] if self.holds else None
        writes, ens.hold_writes = ens.hold_writes, []
        for cycle, name, value in writes:
            if not waited:
                raise Ambiguous(f"{name} written in cycle {cycle} during a hold-off whose end "
                                f"is not seen")
            end = ens.start_cycle + waited
            if cycle + 1 >= end + 2:
                continue
            if cycle + 1 > end - 2:
                raise Ambiguous(f"{name} written in cycle {cycle}, at the end of the hold-off in "
                                f"cycle {end}")
            if name == "PAGE_SEL":
                ens.settings.page = value & 1
                ens.coef = self.coef[ens.settings.page].copy()
            else:
                ens.settings.threshold = value & 0xFFFF

    # Run control
    def _arm(self, cycle):
        if self.run and self.mode == IDLE:
            self.mode = ARMED

    def _stop(self, cycle):
        if self.run:
            return
        ens = self.current
        if self.fill is not None:
            self._stop_fill(cycle)
        if ens is not None and ens.held and ens.kept:
            waited = self.holds[-1]["waited"]
            if waited is None or cycle <= ens.start_cycle + waited + 2:
                raise Ambiguous(f"RUN cleared in cycle {cycle} while ensemble {ens.number} may "
                                f"still wait in the hold-off")
        if ens is not None and not ens.kept and self.timed:
            if abs(cycle - ens.decision_cycle) <= 1:
                raise Ambiguous(f"RUN cleared in cycle {cycle}, at the end of the hold-off of "
                                f"ensemble {ens.number}")
            if cycle < ens.decision_cycle:
                # Not started: its first beat is an idle beat and it is never counted as lost
                if ens.beats_seen != 1:
                    raise Ambiguous(f"RUN cleared in the hold-off of ensemble {ens.number} "
                                    f"with {ens.beats_seen} beats kept")
                ens.stopped_cycle = cycle
                self._count("BEATS_IDLE")
                self._flag("idle_beat")
        if ens is not None:
            if ens.kept:
                self._count("ENS_STOPPED")
                self._flag("stopped")
                ens.stopped_cycle = cycle
                self.stopped.append(ens)
            self.current = None
        self.mode = IDLE
        self._activity(cycle)

    def _stop_fill(self, cycle):
        """RUN cleared during a zero fill: unfilled lines are not counted and waiting beats
        are idle beats."""
        fill = self.fill
        self.fill = None
        if abs(cycle - fill.end) <= 2:
            raise Ambiguous(f"RUN cleared in cycle {cycle}, at the end of a zero fill ending in "
                            f"cycle {fill.end}")
        if fill.counted:
            least = fill.lines_done(cycle - 2, shortest_first=False)
            most = fill.lines_done(cycle + 2, shortest_first=True)
            if least != most:
                raise Ambiguous(f"RUN cleared in cycle {cycle} near the end of one line's zero "
                                f"fill, {least} to {most} lines filled")
            self._count("LINES_FILLED", least)
        for _ in fill.waiting:
            self._count("BEATS_IDLE")
            self._flag("idle_beat")

    def _start_fill(self, cycle, lengths, counted, after, waiting=()):
        """Zero fill of lines of the given lengths in cycles, one gate a cycle, then after."""
        fill = Fill(self.current, cycle, list(lengths), counted, after, list(waiting))
        self._activity(fill.end)
        if not self.timed:
            self._end_fill(fill, fill.end)
            return
        self.fill = fill
        self.actions.append((fill.end, lambda when: self._end_fill(fill, when)))

    def _end_fill(self, fill, cycle):
        if self.timed and self.fill is not fill:
            return
        self.fill = None
        if fill.counted:
            self._count("LINES_FILLED", len(fill.lengths))
        fill.after(cycle)
        waiting = fill.waiting
        while waiting:
            if self.fill is not None:
                self.fill.waiting.extend(waiting)
                return
            data, tid, tuser, tlast, own = waiting.pop(0)
            self._input(data, tid, tuser, tlast, max(cycle, own))

    # Input stream
    def beat(self, data, tid, tuser, tlast, cycle=None, stall=0):
        """One input beat taking effect in cycle, after stall cycles offered with
        s_axis_tready low."""
        cycle = self._stamp(cycle)
        self._activity(cycle)
        ens = self.current
        if ens is not None and 1 <= ens.beats_seen <= 8:
            record = self.holds[-1]
            record["stalls"].append(stall)
            if ens.beats_seen <= 2 and not record["waited"]:
                record["waited"] = stall
        if ens is not None and ens.hold_writes and ens.beats_seen >= 2:
            self._resolve_hold_writes(ens)
        if self.fill is not None:
            self.fill.waiting.append((data, tid, tuser, tlast, cycle))
            return
        self._input(data, tid, tuser, tlast, cycle)

    def _input(self, data, tid, tuser, tlast, cycle):
        first = tuser & 1
        if self.mode == IDLE or (self.mode == ARMED and not (first and tid == 0)):
            self._count("BEATS_IDLE")
            self._flag("idle_beat")
            return
        if self.mode in (ARMED, BETWEEN):
            if tid >= self.settings().beams:
                self._drop("tid")
                return
            if not first:
                self._drop("no_start")
                return
            self._start(cycle)
        self.current.beats_seen += 1
        self._ensemble_beat(data, tid, tuser, tlast, cycle)

    def _drop(self, flag):
        self._count("BEATS_DROPPED")
        self._flag(flag)

    def _start(self, cycle):
        settings = self.settings()
        kept = self._decide(cycle, settings)
        ens = Ensemble(number=len(self.ensembles), settings=settings, kept=kept,
                       start_cycle=cycle)
        if kept:
            slots, gates, rounds = settings.slots, settings.gates, settings.rounds
            ens.coef = self.coef[settings.page].copy()
            ens.x_i = np.zeros((slots, gates, rounds), dtype=np.int64)
            ens.x_q = np.zeros((slots, gates, rounds), dtype=np.int64)
            ens.fault = np.zeros(slots, dtype=np.int64)
            busy = set()
            for item in self.pending:
                released = self._released_by(item, cycle)
                if released is None:
                    ens.buffer_open = True
                if not released:
                    busy.add(item.buffer)
            ens.buffer = 0 if 0 not in busy else 1
        ens.held = self.holds[-1]["busy"] >= 2 and self.timed
        ens.new_firing()
        self.ensembles.append(ens)
        self.current = ens
        self.mode = FILLING if kept else DISCARDING
        if not kept:
            # The discard is decided, and counted, in the last cycle of the hold-off
            ens.decision_cycle = cycle + (self.regs["HOLD"] & 0xFFFF if self.timed else 0)
            if ens.decision_cycle <= cycle:
                self._count_lost(ens, cycle)
            else:
                self.actions.append((ens.decision_cycle,
                                     lambda when: self._count_lost(ens, when)))

    def _count_lost(self, ens, cycle):
        if ens.stopped_cycle is None:
            self._count("ENS_LOST")
            self._flag("lost")

    def _decide(self, cycle, settings):
        """Whether an ensemble whose first beat is taken in cycle finds a buffer.

        The beat is kept and s_axis_tready is held low after it for up to
        HOLD cycles while both buffers are in use.
        """
        hold = self.regs["HOLD"] & 0xFFFF
        busy = [ens for ens in self.pending if not self._done_by(ens, cycle)]
        if len(busy) < 2:
            kept = True
        elif not self.timed:
            kept = False
        else:
            oldest = busy[0]
            last = self.timeline.take_of(oldest.out_end - 1)
            if last is not None and last <= cycle + hold:
                kept = True
            elif self.timeline.taken_by(cycle + hold) < oldest.out_end - self.fifo_depth:
                kept = False
            else:
                raise Ambiguous(f"ensemble first beat taken in cycle {cycle}: the buffer of "
                                f"ensemble {oldest.number} may or may not free within HOLD")
        self.holds.append(dict(ensemble=len(self.ensembles), cycle=cycle, kept=kept, hold=hold,
                               busy=len(busy), waited=None, stalls=[]))
        return kept

    def _ensemble_beat(self, data, tid, tuser, tlast, cycle):
        ens = self.current
        beams, gates = ens.settings.beams, ens.settings.gates
        if tid >= beams:
            self._drop("tid")
            return
        if tuser & 1:
            if ens.state[tid] != LINE_NONE:
                # The closing beat waits for the zero fill and then starts the next firing
                ens.beats_seen -= 1
                self._close_firing(cycle, closer=tid, beat=(data, tid, tuser, tlast, cycle))
                return
            ens.state[tid] = LINE_OPEN
            ens.count[tid] = 0
            ens.long_seen[tid] = False
        elif ens.state[tid] != LINE_OPEN:
            self._drop("no_start")
            return
        gate = ens.count[tid]
        slot = ens.line * beams + tid
        if gate < gates:
            if ens.kept:
                i, q = ka.unpack_beat(data)
                ens.x_i[slot, gate, ens.round] = i
                ens.x_q[slot, gate, ens.round] = q
        elif not ens.long_seen[tid]:
            ens.long_seen[tid] = True
            self._fault(ens, slot)
            self._count("LINES_LONG")
            self._flag("long_line")
        ens.count[tid] = gate + 1
        if tlast:
            if tuser & 2:
                self._fault(ens, slot)
                self._count("LINES_MARKED")
                self._flag("marked_line")
            if ens.count[tid] < gates:
                self._fault(ens, slot)
                self._count("LINES_SHORT")
                self._flag("short_line")
                self._start_fill(cycle, [gates - ens.count[tid]], False,
                                 lambda when: self._line_ended(ens, tid, when))
                return
            self._line_ended(ens, tid, cycle)

    def _line_ended(self, ens, tid, cycle):
        if self.current is not ens:
            return
        ens.state[tid] = LINE_ENDED
        if all(state == LINE_ENDED for state in ens.state):
            self._next_firing(cycle)

    def _fault(self, ens, slot):
        if ens.kept:
            ens.fault[slot] = 1

    def _close_firing(self, cycle, closer, beat):
        ens = self.current
        beams, gates = ens.settings.beams, ens.settings.gates
        self._flag("closed")
        lengths = []
        for beam in range(beams):
            slot = ens.line * beams + beam
            if ens.state[beam] == LINE_ENDED:
                continue
            if ens.state[beam] == LINE_OPEN and beam == closer and ens.count[beam] < gates:
                self._count("LINES_SHORT")
                self._flag("short_line")
            # A line that already has D beats still takes one cycle of fill
            if ens.state[beam] == LINE_OPEN:
                lengths.append(max(1, gates - ens.count[beam]))
            else:
                lengths.append(gates)
            self._fault(ens, slot)
        self._start_fill(cycle, lengths, True, lambda when: self._next_firing(when), [beat])

    def _next_firing(self, cycle):
        ens = self.current
        ens.firing += 1
        if ens.firing < ens.settings.rounds * ens.settings.lines:
            ens.new_firing()
            return
        ens.complete_cycle = cycle
        self.current = None
        self.mode = BETWEEN
        if not ens.kept:
            return
        self._complete(ens)

    # Reader and datapath
    def _complete(self, ens):
        if ens.hold_writes:
            self._resolve_hold_writes(ens)
        s = ens.settings
        words, ens.detail = ka.ensemble_words(ens.x_i, ens.x_q, ens.coef, s.rows, s.window,
                                              s.threshold, ens.fault)
        ens.out_start = len(self.expected)
        for slot in range(s.slots):
            for gate in range(s.gates):
                tuser = int(gate == 0) | int(slot == 0 and gate == 0) << 1
                self.expected.append(OutBeat(int(words[slot, gate]), slot, tuser,
                                             int(gate == s.gates - 1)))
        ens.out_end = len(self.expected)
        self.pending.append(ens)
        if not self.timed:
            while self.taken < len(self.expected):
                self.take()

    def take(self, cycle=None):
        """One output beat left in cycle. Returns the beat expected there, or None."""
        if self.timed:
            cycle = self._stamp(cycle)
            self._activity(cycle)
        if self.taken >= len(self.expected):
            self.taken += 1
            return None
        beat = self.expected[self.taken]
        self.taken += 1
        self.last_take = cycle
        if self.pending and self.taken >= self.pending[0].out_end:
            self.pending.pop(0)
            self._count("ENS_DELIVERED")
            self._flag("delivered")
        return beat

    def finish(self, cycle):
        """Bring the model up to cycle with no further event."""
        self._stamp(cycle)

    # Convenience for timing-free use
    def write(self, name, value=None, index=0, **fields):
        addr = name if isinstance(name, int) else rm.address(name, index)
        if value is None:
            value = rm.pack(name, **fields)
        return self.access(addr, True, value)

    def read(self, name):
        addr = name if isinstance(name, int) else rm.address(name)
        return self.access(addr, False).rdata

    def push(self, beats):
        for beat in beats:
            self.beat(*beat)
