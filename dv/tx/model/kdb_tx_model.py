"""Kigoma-DBF transmit sequencer model."""

import heapq
import sys
from dataclasses import dataclass, field
from math import isqrt
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
if str(ROOT / "sw") not in sys.path:
    sys.path.insert(0, str(ROOT / "sw"))

import kdb_tx_regmap as rm  # noqa: E402

ELEMENTS = 64
PAGES = 2
EVENTS = 256
WAVEFORMS = 4
RUNS = 64
PRI_MIN = 512
DELAY_MAX = 65535
COUNT_MAX = (1 << 32) - 1
CALC_LIMIT = 256
READY_DELAY = 100
PREPARE_DELAY = 2
HALT_CLAMP = 3
RANGE_LATENCY = 2
HALT_IN_CLAMP = 1
RESET_STAGES = 2
RESET_ENTRY = 2
VERSION_MAJOR = 1
VERSION_MINOR = 0

LEVEL_CLAMP, LEVEL_POS, LEVEL_NEG, LEVEL_END = 0, 1, 2, 3
SYNC_NONE, SYNC_PREPARE, SYNC_START, SYNC_STOP = 0, 1, 2, 3

FLAG_NAMES = [entry["name"] for entry in rm.REGISTERS["FLAGS"]["fields"]]
FLAG = {name: bit for bit, name in enumerate(FLAG_NAMES)}

IDLE, ARMED, ACTIVE, STOPPING = "idle", "armed", "active", "stopping"


# Handle fixed-point values
def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def rnd(value, frac):
    return (value + (1 << (frac - 1))) >> frac


def sync_word(command, page=0, index=0, frame=0):
    return (command & 3) | (frame & 1) << 2 | (page & 1) << 3 | (index & 0xFF) << 4


def sync_fields(word):
    return word & 3, (word >> 2) & 1, (word >> 3) & 1, (word >> 4) & 0xFF


# Unpack descriptor fields
@dataclass
class Descriptor:
    words: tuple

    @property
    def mode(self):
        return self.words[0] & 3

    @property
    def waveform(self):
        return (self.words[0] >> 2) & 3

    @property
    def trigger_enable(self):
        return (self.words[0] >> 4) & 1

    @property
    def last_in_frame(self):
        return (self.words[0] >> 5) & 1

    @property
    def repeats(self):
        return (self.words[0] >> 8) & 0xFF

    @property
    def first_element(self):
        return (self.words[0] >> 16) & 0xFF

    @property
    def last_element(self):
        return (self.words[0] >> 24) & 0xFF

    @property
    def pri(self):
        return self.words[1] & 0xFFFFF

    @property
    def trigger_offset(self):
        return self.words[2] & 0xFFFFF

    @property
    def t_ref(self):
        return self.words[3]

    @property
    def scale(self):
        return self.words[4] & ((1 << 26) - 1)

    @property
    def term_x(self):
        return to_signed(self.words[5], 27)

    @property
    def term_z(self):
        return to_signed(self.words[6], 27)

    def out_of_range(self):
        return (self.mode >= 2 or self.pri < PRI_MIN or self.trigger_offset >= self.pri
                or self.first_element > self.last_element)


def pack_descriptor(mode=0, waveform=0, trigger_enable=0, last_in_frame=0, repeats=0,
                    first_element=0, last_element=255, pri=PRI_MIN, trigger_offset=0,
                    t_ref=0, scale=0, term_x=0, term_z=0, reserved=None):
    """Eight descriptor words from field values."""
    words = [0] * 8
    words[0] = ((mode & 3) | (waveform & 3) << 2 | (trigger_enable & 1) << 4
                | (last_in_frame & 1) << 5 | (repeats & 0xFF) << 8
                | (first_element & 0xFF) << 16 | (last_element & 0xFF) << 24)
    words[1] = pri & 0xFFFFF
    words[2] = trigger_offset & 0xFFFFF
    words[3] = t_ref & 0xFFFFFFFF
    words[4] = scale & ((1 << 26) - 1)
    words[5] = term_x & ((1 << 27) - 1)
    words[6] = term_z & ((1 << 27) - 1)
    if reserved:
        for word, value in reserved.items():
            words[word] |= value
    return tuple(words)


# Read waveform runs
def waveform_runs(words):
    """Runs (level, length) before the end code, and the length L."""
    runs = []
    for word in words[:RUNS]:
        level = (word >> 10) & 3
        if level == LEVEL_END:
            break
        runs.append((level, (word & 0x3FF) + 1))
    return runs, sum(length for _, length in runs)


# Compute fire delays
@dataclass
class Delays:
    delay: list
    enabled: list
    saturated: list
    largest: int
    any_enabled: bool


def event_delays(desc, x, z, disable, position):
    """Delays of one instance's elements, bit for bit as specified."""
    t16 = desc.t_ref << 2
    delay = [0] * ELEMENTS
    enabled = [False] * ELEMENTS
    saturated = [False] * ELEMENTS
    largest = 0
    for i in range(ELEMENTS):
        index = ELEMENTS * position + i
        if not (desc.first_element <= index <= desc.last_element) or disable[i]:
            continue
        enabled[i] = True
        if desc.mode == 0:
            dx = desc.term_x - x[i]
            dz = desc.term_z - z[i]
            root = isqrt(16 * (dx * dx + dz * dz))
            tau16 = t16 - rnd(desc.scale * root, 20)
        else:
            tau16 = t16 + rnd(desc.term_x * x[i] + desc.term_z * z[i], 18)
        value = rnd(tau16, 16)
        if value < 0 or value > DELAY_MAX:
            saturated[i] = True
            value = min(max(value, 0), DELAY_MAX)
        delay[i] = value
        largest = max(largest, value)
    return Delays(delay, enabled, saturated, largest, any(enabled))


@dataclass
class Access:
    setup: int
    addr: int
    write: bool
    data: int = 0
    strb: int = 0xF
    done: int = None
    rdata: int = 0
    error: bool = False


@dataclass
class Prepared:
    page: int
    index: int
    fetch: int
    desc: Descriptor = None
    delays: Delays = None
    ready: int = None


@dataclass
class Started:
    cycle: int
    page: int
    index: int
    desc: Descriptor
    delays: list
    length: int
    driven: list
    frame: bool
    ends: list = field(default_factory=list)


class TxModel:
    """One instance, stepped by a TxSystem.

    Cycle c is the clock period that the rising edge at its start opens, and
    a flop output holds in c what it took at that edge. ``prepare_delay``
    and ``ready_delay`` are the two latencies that the specification bounds
    but does not fix: cycles from the run request (w + 1) to the first
    prepare word of a master that finds ready_in high, and cycles from a
    descriptor fetch to the cycle in which its delays are ready, one number
    or a dict by mode. ``trace(name)`` gives a one-bit or word port as
    (cycle, value) changes, ``element_changes()`` each element's (cycle,
    level) changes with level 0 clamp, 1 positive and 2 negative, and
    ``starts`` and ``halts`` list the started events and the halts.
    """

    def __init__(self, position=0, master=True, ready_delay=READY_DELAY,
                 prepare_delay=PREPARE_DELAY):
        self.position = position
        self.master = bool(master)
        self.ready_delay = ready_delay
        self.prepare_delay = prepare_delay
        self.memory = [[(0,) * 8 for _ in range(EVENTS)] for _ in range(PAGES)]
        self.links = {"sync_out": 0, "ready_out": 0, "halt_out": 1}
        self._traces = {name: [(0, value)] for name, value in
                        [("sync_out", 0), ("ready_out", 0), ("halt_out", 1), ("irq", 0)]}
        self.segments = [[] for _ in range(ELEMENTS)]
        self.active_spans = []
        self.status_spans = []
        self.triggers = []
        self.starts = []
        self.halts = []
        self.stops = []
        self.wakes = []
        self.in_reset = True
        self.clear_from = None
        self.reset_clear_from = None
        self.halted_at = None
        self._clear_state()

    # Reset every register, table, flag and counter
    def _clear_state(self):
        self.ctrl_run = 0
        self.page_reg = 0
        self.frame_first = 0
        self.frames = 0
        self.on_time = 0xFFFF
        self.irq_mask = 0
        self.flags = 0
        self.halt_event = 0
        self.events = 0
        self.frames_started = 0
        self.saturated = 0
        self.halt_count = [0] * 7
        self.staging = [0] * 8
        self.elem_x = [0] * ELEMENTS
        self.elem_z = [0] * ELEMENTS
        self.elem_disable = [0] * ELEMENTS
        self.wave = [[LEVEL_END << 10] * RUNS for _ in range(WAVEFORMS)]
        self.state = IDLE
        self.page_in_use = 0
        self.flip_pending = 0
        self.prepared = None
        self.current = None
        self.next_start = None
        self.decide_at = None
        self.first_start_wait = False
        self.prepare_from = None
        self.repeats_left = 0
        self.frame_count = 0
        self.frames_limit = 0
        self.pending = {}
        self.flag_pulses = 0
        self.irq = 0
        self.fault_sync = 0
        self.starting = None
        self.stop_from = 0
        self.prepare_sent = False
        self.halted_until_run = True
        self.start_frame_bit = 0
        self.chosen = None
        self.halt_cause = None
        self.inputs = (0, 1, 0)
        self._now = 0

    # Schedule and trace
    def _wake(self, cycle):
        heapq.heappush(self.wakes, cycle)

    def next_wake(self, after):
        while self.wakes and self.wakes[0] < after:
            heapq.heappop(self.wakes)
        return self.wakes[0] if self.wakes else None

    def _trace(self, name, cycle, value):
        trace = self._traces[name]
        if trace[-1][0] == cycle:
            trace[-1] = (cycle, value)
            if len(trace) > 1 and trace[-2][1] == value:
                trace.pop()
        elif trace[-1][1] != value:
            trace.append((cycle, value))

    def running(self):
        return self.state != IDLE

    def wave_length(self, index):
        return waveform_runs(self.wave[index])[1]

    def status_word(self):
        delays_ready = int(self.prepared is not None and self.prepared.ready is not None
                           and self._now >= self.prepared.ready)
        return (int(self.running()) | int(self.state == ARMED) << 1 | delays_ready << 2
                | self.flip_pending << 3
                | (self.page_in_use if self.running() else self.page_reg) << 4
                | int(self.tx_active_at(self._now, self.status_spans)) << 5
                | self.fault_sync << 6
                | self.inputs[2] << 7 | self.inputs[1] << 8 | int(self.state == STOPPING) << 9)

    def _set_flag(self, name):
        self.flag_pulses |= 1 << FLAG[name]

    # Schedule the element channels
    def tx_active_at(self, cycle, spans=None):
        for start, end in reversed(self.active_spans if spans is None else spans):
            if start <= cycle < end:
                return True
            if end <= cycle:
                break
        return False

    def _clamp_outputs(self, cycle, ports_only=False):
        """Cut every scheduled output at cycle: clamped from there on.

        The asynchronous clear of hv_fault or rst_n clamps the ports only, and
        STATUS.tx_active follows the flop behind the clear until a halt clamps
        it or the block reset clears it.
        """
        for element, segments in enumerate(self.segments):
            self.segments[element] = [(start, min(end, cycle), level)
                                      for start, end, level in segments if start < cycle]
        for when in [when for when in self.pending if when >= cycle]:
            self.pending[when] = [item for item in self.pending[when] if item[0] != "on_time"]
        for spans in [self.active_spans] if ports_only else [self.active_spans, self.status_spans]:
            while spans and spans[-1][0] >= cycle:
                spans.pop()
            if spans and spans[-1][1] > cycle:
                spans[-1] = (spans[-1][0], cycle)
        if self.current is not None:
            self.current.ends = [min(end, cycle) for end in self.current.ends]

    def _cut_triggers(self, cycle):
        self.triggers = [trigger for trigger in self.triggers if trigger[0] < cycle]

    def _fire(self, started):
        """Schedule every element's runs and tx_active for a started event."""
        runs = waveform_runs(self.wave[started.desc.waveform])[0]
        start = started.cycle
        end_active = None
        started.ends = [start] * ELEMENTS
        for i in range(ELEMENTS):
            if not started.driven[i]:
                continue
            cycle = start + started.delays[i]
            budget = self.on_time
            limited = False
            for level, length in runs:
                if level == LEVEL_CLAMP:
                    cycle += length
                    continue
                take = min(length, budget)
                if take > 0:
                    self._segment(i, cycle, cycle + take, level)
                budget -= take
                if take < length:
                    limited = True
                    limit_cycle = cycle + take
                    break
                cycle += length
            if limited:
                self.pending.setdefault(limit_cycle, []).append(("on_time", i))
                self._wake(limit_cycle)
            ends = start + started.delays[i] + started.length
            started.ends[i] = ends
            end_active = ends if end_active is None else max(end_active, ends)
        if end_active is not None and end_active > start:
            for spans in (self.active_spans, self.status_spans):
                if spans and spans[-1][1] >= start:
                    spans[-1] = (spans[-1][0], max(end_active, spans[-1][1]))
                else:
                    spans.append((start, end_active))
        if started.desc.trigger_enable:
            self.triggers.append((start + started.desc.trigger_offset, started.index))
        for clear in (self.clear_from, self.reset_clear_from):
            if clear is not None:
                self._clamp_outputs(clear, ports_only=True)

    def _segment(self, element, start, end, level):
        segments = self.segments[element]
        if segments and segments[-1][1] == start and segments[-1][2] == level:
            segments[-1] = (segments[-1][0], end, level)
        else:
            segments.append((start, end, level))

    # Judge and apply register accesses in cycle w
    def _mapped(self, addr):
        if addr & 3:
            return None
        for name, reg in rm.REGISTERS.items():
            for copy in range(reg["count"]):
                if addr == reg["offset"] + copy * reg["stride"]:
                    return ("reg", name, copy, reg["access"])
        for name, table in rm.TABLES.items():
            entries = ELEMENTS if table["entries"] == "CFG.elements" else table["entries"]
            for bank in range(table["banks"]):
                base = table["offset"] + bank * table["bank_stride"]
                offset = addr - base
                if 0 <= offset < entries * table["stride"]:
                    entry, word = divmod(offset, table["stride"])
                    if word // 4 >= len(table["words"]) and name == "ELEM":
                        return None
                    return ("table", name, (bank, entry, word // 4), "RW")
        return None

    def read_value(self, addr):
        where = self._mapped(addr)
        if where is None:
            return 0, True
        kind, name, index, access = where
        if kind == "table":
            bank, entry, word = index
            if name == "DESC":
                return self.staging[entry], False
            if name == "ELEM":
                value = [self.elem_x, self.elem_z, self.elem_disable][word][entry]
                return value & 0xFFFFFFFF, False
            return self.wave[bank][entry], False
        if access == "WO":
            return 0, False
        values = {
            "ID": rm.REGISTERS["ID"]["fields"][0]["reset"],
            "CONFIG": ELEMENTS | self.position << 12 | int(self.master) << 14,
            "VERSION": VERSION_MAJOR << 8 | VERSION_MINOR,
            "CTRL": self.ctrl_run,
            "STATUS": self.status_word(),
            "FLAGS": self.flags,
            "IRQ_MASK": self.irq_mask,
            "HALT_EVENT": self.halt_event,
            "PAGE": self.page_reg,
            "FRAME_FIRST": self.frame_first,
            "FRAMES": self.frames,
            "ON_TIME": self.on_time,
            "EVENTS": self.events,
            "FRAMES_STARTED": self.frames_started,
            "SATURATED": self.saturated,
        }
        if name == "WAVE_LEN":
            return self.wave_length(index), False
        if name == "HALTS":
            return self.halt_count[index], False
        return values[name], False

    def write_value(self, addr, data, strb, cycle, judge=None):
        """Apply a write at the end of cycle w, judged on the state of w.

        Returns True when the write fails.
        """
        judge = judge or self.snapshot()
        where = self._mapped(addr)
        if where is None or strb != 0xF:
            return True
        kind, name, index, access = where
        if access == "RO":
            return True
        if kind == "table":
            bank, entry, word = index
            if name == "DESC":
                self.staging[entry] = data & 0xFFFFFFFF
                return False
            if judge["running"]:
                return True
            if name == "ELEM":
                if word == 2:
                    self.elem_disable[entry] = data & 1
                elif word == 0:
                    self.elem_x[entry] = to_signed(data, 26)
                else:
                    self.elem_z[entry] = to_signed(data, 26)
                return False
            self.wave[bank][entry] = data & 0xFFF
            return False
        if name == "CTRL":
            return self._write_run(data & 1, cycle, judge)
        if name == "CMD":
            abort, flip = data & 1, (data >> 1) & 1
            if flip and not (self.master and judge["ctrl_run"]):
                return True
            if flip:
                self._pulse(cycle + 1, ("flip",))
            if abort and (judge["ctrl_run"] or judge["running"]):
                self._pulse(cycle + 1, ("abort",))
            return False
        if name == "FLAGS":
            self.flags &= ~(data & 0x3FF) | self.flag_pulses
        elif name == "IRQ_MASK":
            self.irq_mask = data & 0x3FF
        elif name == "PAGE":
            if judge["ctrl_run"] or judge["running"]:
                return True
            self.page_reg = data & 1
        elif name == "FRAME_FIRST":
            self.frame_first = data & 0xFF
        elif name == "FRAMES":
            self.frames = data & 0xFFFF
        elif name == "ON_TIME":
            self.on_time = data & 0xFFFF
        elif name == "COMMIT":
            page, slot = (data >> 8) & 1, data & 0xFF
            if judge["running"] and page == judge["page_in_use"]:
                return True
            self.memory[page][slot] = tuple(self.staging)
        elif name == "READBACK":
            page, slot = (data >> 8) & 1, data & 0xFF
            self.staging = list(self.memory[page][slot])
        return False

    def _pulse(self, cycle, item):
        self.pending.setdefault(cycle, []).append(item)
        self._wake(cycle)

    def _write_run(self, value, cycle, judge):
        state = judge["state"]
        if value:
            if judge["fault"] or state == STOPPING:
                return True
            self.ctrl_run = 1
            if state == IDLE:
                self._pulse(cycle + 1, ("run_set",))
            return False
        self.ctrl_run = 0

        # Disarm, or abort a slave that is active by w + 1. A slave that is armed in w but
        # already holds its first prepare word is active by then.
        if state == ARMED and not judge["activating"]:
            self._pulse(cycle + 1, ("disarm",))
        elif state in (ARMED, ACTIVE) and not self.master:
            self._pulse(cycle + 1, ("abort",))
        return False

    # Halt
    def _halt(self, cycle, cause, clamp_delay=HALT_CLAMP, event=None):
        """Halt decided in cycle h: links and state change from h + 1."""
        if self.halted_at == cycle:
            self._set_flag(cause)
            if FLAG[cause] < self.halt_cause[0]:
                self.halt_cause = (FLAG[cause], event or self.halt_cause[1])
            self._clamp_outputs(cycle + clamp_delay)
            return
        if self.state == IDLE and cause != "sync":
            return
        self.halted_at = cycle
        self._set_flag(cause)
        self.halts.append((cycle, cause))
        if event is None:
            if self.current is not None:
                event = (self.current.page, self.current.index)
            elif self.prepared is not None and cycle >= self.prepared.fetch:
                event = (self.prepared.page, self.prepared.index)
            else:
                event = (0, 0)
        if self.halt_cause is None or FLAG[cause] < self.halt_cause[0]:
            self.halt_cause = (FLAG[cause], event)
        self.state = IDLE
        self.ctrl_run = 0
        self.flip_pending = 0
        self.prepared = None
        self.starting = None
        self.next_start = None
        self.decide_at = None
        self.first_start_wait = False
        self.prepare_from = None
        self.prepare_sent = False
        self.halted_until_run = True
        self._clamp_outputs(cycle + clamp_delay)
        self._cut_triggers(cycle + 2)

    def _halt_next(self, cycle, cause, clamp_delay=HALT_CLAMP):
        self.pending.setdefault(cycle + 1, []).append(("halt", cause, clamp_delay))
        self._wake(cycle + 1)

    # Step one cycle
    def step(self, cycle, inputs):
        """Process cycle c with the link inputs (sync_in, ready_in, halt_in) of c.

        Returns True when a link output changes for cycle c + 1.
        """
        self._now = cycle
        self.inputs = inputs
        if self.in_reset:
            return False
        sync_in, ready_in, halt_in = inputs
        self.flag_pulses = 0
        self.halt_cause = None
        irq_next = int(bool(self.flags & self.irq_mask))
        word_next = 0

        # Apply the fault level
        if self.fault_sync:
            self._set_flag("hv_fault")
            if self.state != IDLE:
                self._halt(cycle, "hv_fault")

        # Take the pulses and decisions due now
        for item in self.pending.pop(cycle, []):
            kind = item[0]
            if kind == "halt":
                self._halt(cycle, item[1], item[2])
            elif kind == "run_set" and self.state == IDLE and self.ctrl_run:
                self.state = ARMED
                self.halted_until_run = False
                self.current = None
                self.page_in_use = self.page_reg
                self.prepare_sent = False
                self.prepare_from = cycle + self.prepare_delay - 1
                if self.master:
                    self._wake(self.prepare_from)
            elif kind == "disarm" and self.state == ARMED and self.prepared is not None:
                # The clear goes first, so the prepare word that the slave holds finds it idle
                self._halt(cycle, "sync")
            elif kind == "disarm" and self.state == ARMED:
                self.state = IDLE
                self.prepare_from = None
            elif kind == "abort" and (self.state != IDLE or self.halted_at == cycle):
                self._halt(cycle, "abort")
            elif kind == "flip" and self.state != IDLE:
                self.flip_pending = 1
            elif kind == "on_time":
                self._set_flag("on_time")
            elif kind == "range_check":
                self._range_check(cycle, item[1])
            elif kind == "calc_done":
                self._calc_done(cycle, item[1])

        # Follow another instance's halt, or clamp early after an own halt in this cycle
        if self.state in (ACTIVE, STOPPING) and halt_in:
            self._halt_next(cycle, "halt_in", HALT_IN_CLAMP)
        elif self.halted_at == cycle and halt_in:
            self._clamp_outputs(cycle + 2)

        # Act on the sync word, the master's own included
        word = self.links["sync_out"] if self.master else sync_in
        if word and (not self.master or self.state != IDLE):
            self._receive(cycle, word)

        # Make a slave active from the fetch of its first event, in P + 2. It is still armed in
        # P + 1, so halt_in and the word of that cycle above were judged as armed.
        if self.state == ARMED and self.prepared is not None and self.prepared.fetch == cycle + 1:
            self.state = ACTIVE
            self._wake(cycle + 1)

        # Start an event internally
        if self.state == ACTIVE and self.next_start == cycle + 3:
            self._start(cycle)

        # Choose the master's next word
        if self.master and self.state in (ARMED, ACTIVE):
            word_next = self._master(cycle, ready_in, halt_in)

        # End a stop
        if self.state == STOPPING:
            end = max(self._play_end(), self.stop_from)
            if cycle >= end:
                self.state = IDLE
                self.ctrl_run = 0
                self.flip_pending = 0
                self.prepared = None
                self._set_flag("stopped")
                self.stops.append(cycle)
            else:
                self._wake(end)

        # Set the links of the next cycle
        if self.state == ARMED:
            ready_next = int(self.prepared is None)
        elif self.state == ACTIVE:
            prepared = self.prepared
            ready_next = int(prepared is not None and prepared.ready is not None
                             and cycle >= prepared.ready)
        else:
            ready_next = 0
        halt_next = int(self.halted_until_run)
        if not self.master:
            word_next = 0

        # Update flags, counters and irq
        if self.halt_cause is not None:
            bit, (page, index) = self.halt_cause
            self.halt_event = index | page << 8 | bit << 12 | 1 << 15
            self.halt_count[bit] = min(self.halt_count[bit] + 1, COUNT_MAX)
        self.flags |= self.flag_pulses
        if self.flag_pulses:
            self._wake(cycle + 1)
        if self.running():
            self.page_reg = self.page_in_use
        links = {"sync_out": word_next, "ready_out": ready_next, "halt_out": halt_next}
        changed = links != self.links
        self.links = links
        for name, value in links.items():
            self._trace(name, cycle + 1, value)
        if irq_next != self.irq:
            self._wake(cycle + 1)
        self.irq = irq_next
        self._trace("irq", cycle + 1, irq_next)
        return changed

    def _play_end(self):
        if self.current is None:
            return 0
        return max(self.current.ends + [self.current.cycle])

    # Act on a word in the cycle it is on the link
    def _receive(self, cycle, word):
        command, frame, page, index = sync_fields(word)
        if command == SYNC_NONE:
            return
        if not self.master:
            if self.halted_until_run:
                return
            prepared = self.prepared
            expected = {
                SYNC_PREPARE: self.state == ARMED and prepared is None,
                SYNC_START: (self.state == ACTIVE and prepared is not None
                             and prepared.ready is not None and cycle >= prepared.ready),
                SYNC_STOP: self.state == ACTIVE,
            }[command]
            if not expected:
                self._halt_next(cycle, "sync")
                return
        if command == SYNC_PREPARE:
            if self.master and not self.first_start_wait:
                return
            self.page_in_use = page
            self._prepare(cycle, page, index)
            self._wake(cycle + 1)
        elif command == SYNC_START:
            self.starting = self.prepared
            self.start_frame_bit = frame
            self.next_start = cycle + 4
            self._wake(cycle + 1)
            self.page_in_use = page
            self._prepare(cycle, page, index)
        else:
            self.state = STOPPING
            self.stop_from = cycle + 1
            self.next_start = None
            self.prepared = None
            self._wake(cycle + 1)

    # Sequence the master
    def _master(self, cycle, ready_in, halt_in):
        if self.state == ARMED:
            if self.prepare_sent or self.prepare_from is None or cycle < self.prepare_from:
                return 0
            if not ready_in or halt_in:
                self._wake(cycle + 1)
                return 0
            self.prepare_sent = True
            self.state = ACTIVE
            self.frames_limit = self.frames
            self.frame_count = 0
            self.repeats_left = None
            self.chosen = (self.page_in_use, self.frame_first, True)
            self.first_start_wait = True
            self._wake(cycle + 1)
            return sync_word(SYNC_PREPARE, self.page_in_use, self.frame_first)
        if self.first_start_wait:
            prepared = self.prepared
            if prepared is None:
                return 0
            ready = (prepared is not None and prepared.ready is not None
                     and cycle >= prepared.ready and cycle >= prepared.fetch + 1)
            if not (ready and ready_in and not halt_in):
                if prepared is None or prepared.ready is None:
                    return 0
                self._wake(cycle + 1)
                return 0
            self.first_start_wait = False
            self.decide_at = cycle
        if self.decide_at == cycle:
            return self._decide(cycle)
        return 0

    def _decide(self, cycle):
        """Choose the start word of the prepared event, or stop, in T - 5."""
        desc = self.prepared.desc
        page, index, frame = self.chosen
        self.decide_at = None
        if frame and self.frame_count > 0:
            if not self.ctrl_run or (self.frames_limit and self.frame_count >= self.frames_limit):
                self._wake(cycle + 1)
                return sync_word(SYNC_STOP)
        if self.repeats_left is None:
            self.repeats_left = desc.repeats
        if self.repeats_left > 0:
            self.repeats_left -= 1
            choice = (page, index, False)
        else:
            self.repeats_left = None
            if desc.last_in_frame:
                next_page = page
                if self.flip_pending:
                    next_page ^= 1
                    self.flip_pending = 0
                choice = (next_page, self.frame_first, True)
            else:
                choice = (page, (index + 1) & 0xFF, False)
        if frame:
            self.frame_count += 1
        self.chosen = choice
        self._wake(cycle + 1)
        return sync_word(SYNC_START, choice[0], choice[1], int(frame))

    # Fetch, check and compute the prepared event
    def _prepare(self, word_cycle, page, index):
        """A word in word_cycle names (page, index), fetched two cycles later."""
        fetch = word_cycle + 2
        self.prepared = Prepared(page, index, fetch)
        self.pending.setdefault(fetch + RANGE_LATENCY, []).append(("range_check", self.prepared))
        self._wake(fetch + RANGE_LATENCY)

    def _range_check(self, cycle, prepared):
        if prepared is not self.prepared or self.state == IDLE:
            return
        prepared.desc = Descriptor(self.memory[prepared.page][prepared.index])
        if prepared.desc.out_of_range():
            self._halt(cycle, "range", event=(prepared.page, prepared.index))
            return
        latency = self.ready_delay
        if isinstance(latency, dict):
            latency = latency.get(prepared.desc.mode, READY_DELAY)
        done = max(prepared.fetch + latency, cycle)
        self.pending.setdefault(done, []).append(("calc_done", prepared))
        self._wake(done)

    def _calc_done(self, cycle, prepared):
        desc = prepared.desc
        delays = event_delays(desc, self.elem_x, self.elem_z, self.elem_disable, self.position)
        prepared.delays = delays
        count = sum(delays.saturated)
        if count:
            self._set_flag("saturate")
            self.saturated = min(self.saturated + count, COUNT_MAX)

        # Count a computation that a halt or a stop left running, but judge only the live one
        if prepared is not self.prepared or self.state == IDLE:
            return
        length = self.wave_length(desc.waveform)
        if delays.any_enabled and length > 0 and delays.largest + length > desc.pri:
            self._halt(cycle, "overrun", event=(prepared.page, prepared.index))
            return
        prepared.ready = cycle

    # Start in T - 3
    def _start(self, cycle):
        event = self.starting
        self.starting = None
        start = cycle + 3
        desc = event.desc
        length = self.wave_length(desc.waveform)
        driven = [enabled and length > 0 for enabled in event.delays.enabled]
        previous = self.current
        self.events = min(self.events + 1, COUNT_MAX)
        if self.start_frame_bit:
            self.frames_started = min(self.frames_started + 1, COUNT_MAX)
        started = Started(start, event.page, event.index, desc, event.delays.delay,
                          length, driven, bool(self.start_frame_bit))
        self.current = started
        self.starts.append(started)
        self.next_start = None
        if previous is not None and any(end > start for end in previous.ends):
            self._fire(started)
            self._halt_next(cycle, "busy")
            return
        self._fire(started)
        if self.master:
            self.decide_at = start + desc.pri - 5
            self._wake(self.decide_at)

    # Enter and leave reset
    def clear_pulsers(self, cycle):
        """rst_n falls in cycle: the pulsers and tx_active clear at once and stay clear."""
        self.reset_clear_from = cycle
        self._clamp_outputs(cycle, ports_only=True)

    def enter_reset(self, cycle):
        """First cycle in reset, RESET_ENTRY cycles after the fall: every other output resets."""
        self.in_reset = True
        if self.reset_clear_from is not None:
            self._clamp_outputs(self.reset_clear_from, ports_only=True)
        self._clamp_outputs(cycle)
        self._cut_triggers(cycle)
        memory = self.memory
        self._clear_state()
        self.memory = memory
        self.links = {"sync_out": 0, "ready_out": 0, "halt_out": 1}
        for name, value in [("sync_out", 0), ("ready_out", 0), ("halt_out", 1), ("irq", 0)]:
            self._trace(name, cycle, value)

    def leave_reset(self, cycle):
        """First cycle out of reset: halt_out drops in the next one."""
        self.in_reset = False
        self.reset_clear_from = None
        self.halted_until_run = False
        self._wake(cycle)

    def snapshot(self):
        return {"running": self.running(), "state": self.state, "ctrl_run": self.ctrl_run,
                "page_in_use": self.page_in_use, "fault": self.fault_sync,
                "activating": self.state == ARMED and self.prepared is not None}

    # Read port traces
    def trace(self, name):
        """(cycle, value) changes of a port from cycle 0."""
        if name in self._traces:
            return list(self._traces[name])
        if name == "tx_active":
            changes = [(0, 0)]
            for start, stop in self.active_spans:
                if start < stop:
                    changes.append((start, 1))
                    changes.append((stop, 0))
            return _merge(changes)
        if name in ("line_trigger", "line_event"):
            changes = [(0, 0)]
            for cycle, index in sorted(self.triggers):
                changes.append((cycle, 1 if name == "line_trigger" else index))
                changes.append((cycle + 1, 0))
            return _merge(changes)
        raise KeyError(name)

    def element_changes(self):
        """Per element, (cycle, level) changes from a clamped start."""
        result = []
        for segments in self.segments:
            changes = [(0, LEVEL_CLAMP)]
            for start, end, level in _paint(segments):
                if start < end:
                    changes.append((start, level))
                    changes.append((end, LEVEL_CLAMP))
            result.append(_merge(changes))
        return result


def _paint(segments):
    """Segments in time order, a later one overriding an earlier one where they overlap."""
    painted = []
    for start, end, level in segments:
        if start >= end:
            continue
        kept = []
        while painted and painted[-1][1] > start:
            kept.append(painted.pop())
        if not kept:
            painted.append((start, end, level))
            continue
        for old_start, old_end, old_level in reversed(kept):
            if old_start < start:
                painted.append((old_start, start, old_level))
        painted.append((start, end, level))
        for old_start, old_end, old_level in reversed(kept):
            if old_end > end:
                painted.append((max(old_start, end), old_end, old_level))
        painted.sort()
    return painted


def _merge(changes):
    """Drop repeats and same-cycle overrides from a change list."""
    merged = []
    for cycle, value in changes:
        if merged and merged[-1][0] == cycle:
            merged[-1] = (cycle, value)
        else:
            merged.append((cycle, value))
        if len(merged) > 1 and merged[-1][1] == merged[-2][1]:
            merged.pop()
    return merged


def fault_timeline(pulses, resets=()):
    """(cycle, kind) changes of the synchronized level and the clear.

    A pulse (rise, fall) is high in the cycles rise to fall - 1 as sampled at
    the rising edge that closes each one, and fall None holds it high. A pulse
    (rise, rise) rises and falls within cycle rise, so no edge samples it, but
    it still sets the catch flop. A reset (low, high) has rst_n fall in cycle
    low and first sampled high at the edge that closes cycle high, and high
    None holds it low. The catch flop and the synchronizer are in reset with
    the block, from edge a + 1 to edge r + 1 (a = low + 1, r = high + 1), so a
    pulse that ends in that time leaves no trace, and one still high at edge
    r + 1 counts as a pulse that rises in cycle r + 1.
    """
    first = min(rise for rise, _ in pulses)
    ends = [rise if fall is None else fall for rise, fall in pulses]
    ends += [high for low, high in resets if high is not None and high >= first]
    last = max(ends) + 12
    catch = stage = level = 0
    past = [0, 0]
    release_hold = 0
    clear_before = 1
    released = False
    changes = []

    def hv_at_edge(cycle):
        return any(rise <= cycle and (fall is None or cycle < fall) for rise, fall in pulses)

    for cycle in range(first, last):
        # Hold the flops at zero at the edges a + 1 to r + 1, which close cycles low + 1 to high + 1
        if any(low + RESET_ENTRY - 1 <= cycle and (high is None or cycle <= high + RESET_STAGES - 1)
               for low, high in resets):
            if level:
                changes.append((cycle + 1, "fault_off"))
            catch = stage = level = 0
            past = [0, 0]
            release_hold = 2
            clear_before = 1
            released = True
            continue
        high = hv_at_edge(cycle)
        rose = any(rise == cycle for rise, _ in pulses) or (released and hv_at_edge(cycle - 1))
        released = False
        caught = int(bool(catch or high or rose))
        clear = int(bool(caught or stage or level or any(past) or release_hold))
        release_hold = max(release_hold - 1, 0)
        if clear_before and not clear:
            changes.append((cycle, "clear_off"))
        clear_before = clear

        # Clock the catch flop and the two synchronizer stages
        past = [past[1], level]
        level, stage = stage, caught
        catch = int(caught and not (not high and past[1]))
        if level != past[1]:
            changes.append((cycle + 1, "fault_on" if level else "fault_off"))
    return changes


class TxSystem:
    """One to four instances with their links, advanced together.

    A count makes that many instances with instance 0 the master. A single
    instance is wired as used alone (sync_in 0, ready_in 1, halt_in 0),
    several as the specification connects them. Every instance starts in
    reset, so call reset() for each before an access. ``access()`` runs one
    APB access from its setup cycle and returns its end cycle, ``prdata``
    and ``pslverr``, and ``bus(n)`` gives a bus for the host call.
    """

    def __init__(self, instances=1, **options):
        if isinstance(instances, int):
            instances = [TxModel(position=p, master=(p == 0), **options) for p in range(instances)]
        self.models = list(instances)
        self.cycle = 0
        self.actions = []
        self.writes = {}
        self.fault_pulses = {}
        self.resets = {}

    # Drive reset and fault
    def reset(self, position, first, release):
        """rst_n falls in cycle first and is sampled low at the edge that closes it.

        The pulsers and tx_active clear in first, the rest of the instance
        resets from first + RESET_ENTRY, and release is the first cycle out
        of reset.
        """
        self.run_until(first)
        self.models[position].clear_pulsers(first)
        heapq.heappush(self.actions, (first + RESET_ENTRY, 0, "enter", position))
        heapq.heappush(self.actions, (release, 0, "leave", position))

        # Replan the fault input, which reset gates and clears
        high = None if release >= 1 << 59 else release - RESET_STAGES
        self.resets.setdefault(position, []).append((first, high))
        self._plan_fault(position, first)

    def hv_fault(self, position, rise, fall=None):
        """hv_fault high from cycle rise, low again from cycle fall (rise for a pulse that no
        edge samples)."""
        self.run_until(rise)
        model = self.models[position]
        model._clamp_outputs(rise, ports_only=True)
        if model.clear_from is None:
            model.clear_from = rise

        # Replan the level and the clear of this input from every pulse so far
        self.fault_pulses.setdefault(position, []).append((rise, fall))
        self._plan_fault(position, rise)

    def _plan_fault(self, position, since):
        pulses = self.fault_pulses.get(position)
        if not pulses:
            return
        self.actions = [action for action in self.actions
                        if not (action[3] == position and action[2] not in ("enter", "leave"))]
        heapq.heapify(self.actions)
        for cycle, kind in fault_timeline(pulses, self.resets.get(position, [])):
            if cycle >= since:
                heapq.heappush(self.actions, (cycle, 1, kind, position))

    # Run APB accesses
    def access(self, position, setup, addr, write, data=0, strb=0xF):
        """One APB access with its setup phase in cycle setup, run to its end."""
        request = Access(setup, addr, bool(write), data, strb)
        model = self.models[position]
        first = setup + 1
        self.run_until(first)
        if model.in_reset:
            raise RuntimeError(f"APB access in reset at cycle {setup}")
        done = first + 1
        if write and addr in (rm.address("COMMIT"), rm.address("READBACK")):
            prepared = model.prepared
            if (prepared is not None and prepared.fetch == first
                    and prepared.page == (data >> 8) & 1):
                done += 1
        request.done = done
        if write:
            self.writes[(position, done)] = request
            self.run_until(done + 1)
        else:
            model._now = first
            model.inputs = self._inputs(position)
            request.rdata, request.error = model.read_value(addr)
            self.run_until(done + 1)
        return request

    def bus(self, position=0):
        return ModelBus(self, position)

    # Wire the links
    def _inputs(self, position):
        model = self.models[position]
        if len(self.models) == 1:
            return 0, 1, 0
        others = [m for m in self.models if m is not model]
        master = next((m for m in self.models if m.master), None)
        sync_in = master.links["sync_out"] if master is not None and master is not model else 0
        ready_in = int(all(m.links["ready_out"] for m in others)) if model.master else 1
        halt_in = int(any(m.links["halt_out"] for m in others))
        return sync_in, ready_in, halt_in

    def run_until(self, end):
        """Advance every instance through cycle end - 1."""
        while True:
            candidates = [wake for wake in (m.next_wake(self.cycle) for m in self.models)
                          if wake is not None]
            if self.actions:
                candidates.append(self.actions[0][0])
            candidates += [done for _, done in self.writes]
            if not candidates:
                break
            cycle = max(min(candidates), self.cycle)
            if cycle >= end:
                break
            self._cycle(cycle)
        self.cycle = max(self.cycle, end)

        # Take the reset and fault changes of cycle end now, so that a read in it sees them
        self._apply_actions(end)

    def _apply_actions(self, cycle):
        while self.actions and self.actions[0][0] <= cycle:
            when, _, kind, position = heapq.heappop(self.actions)
            model = self.models[position]
            model._wake(when)
            if kind == "enter":
                model.enter_reset(when)
                for other in self.models:
                    other._wake(when)
            elif kind == "leave":
                model.leave_reset(cycle)
            elif kind == "fault_on":
                model.fault_sync = 1
            elif kind == "fault_off":
                model.fault_sync = 0
            elif kind == "clear_off":
                model.clear_from = None

    def _cycle(self, cycle):
        self._apply_actions(cycle)
        inputs = [self._inputs(p) for p in range(len(self.models))]
        changed = False
        for position, model in enumerate(self.models):
            model.next_wake(cycle + 1)
            judge = model.snapshot()
            if model.step(cycle, inputs[position]):
                changed = True
            request = self.writes.pop((position, cycle), None)
            if request is not None:
                request.error = model.write_value(request.addr, request.data, request.strb,
                                                  cycle, judge)
                model._wake(cycle + 1)
            if model.fault_sync and not model.in_reset:
                model._wake(cycle + 1)
        if changed:
            for model in self.models:
                model._wake(cycle + 1)
        self.cycle = cycle + 1


class ModelBus:
    """Back-to-back APB accesses on one instance of a model system."""

    def __init__(self, system, position=0):
        self.system = system
        self.position = position
        self.cycle = system.cycle

    def _setup(self):
        self.cycle = max(self.cycle, self.system.cycle)
        return self.cycle

    def write(self, addr, value, strb=0xF):
        request = self.system.access(self.position, self._setup(), addr, True, value, strb)
        self.cycle = request.done + 1
        return not request.error

    def read(self, addr):
        request = self.system.access(self.position, self._setup(), addr, False)
        self.cycle = request.done + 1
        return request.rdata, not request.error

    def idle(self, cycles):
        self.cycle = self._setup() + cycles
        self.system.run_until(self.cycle)

    def until(self, cycle):
        """Set up the next access in cycle (or at once when it has passed)."""
        self.idle(max(0, cycle - self._setup()))
