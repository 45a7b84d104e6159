"""Kigoma-DBF transaction-level, bit-exact model of a slice and a chain.

The model follows the interface specification step by step. It works on
accepted sample periods, not on cycles.

SliceModel(channels=64, beams=4, position=0, terminal=True)
    ``apb_write(addr, data, strb=0xF) -> bool``
        One APB write. False means the access answered with pslverr, and then
        nothing changed.
    ``apb_read(addr) -> (data, ok)``
        One APB read. ``UNMODELLED_READS`` lists the addresses whose value
        the model cannot predict (``SETUP_CYCLES``).
    ``trigger()``
        One trigger, belonging to the next accepted enable.
    ``spacing_error()``
        One rejected sample enable (closer than eight cycles to the previous
        accepted one).
    ``period(samples, triggers_before=0, upstream=None, pops=None)``
        One accepted sample period, returns the CascadeWord sent (or None).
        ``samples`` holds one int per channel. ``triggers_before`` triggers
        are applied first (triggers in or before this enable since the
        previous accepted enable). ``upstream`` is the upstream slice's word
        of the same period (None when not valid); the head slice ignores it.
        ``pops`` is the number of beats the sink took since the previous
        period; None is a sink that is always ready, so the 2,048-beat
        output FIFO never fills.
    ``flush(drain=True)``
        Push the coherence delay line out as if 16 empty periods followed,
        so that the beats of the last line appear.

    Results:
        ``cascade_out``  list of CascadeWord, one per period with a word
        ``beats``        list of Beat(tdata, tid, tuser, tlast) as an ideal
                         sink receives them (terminal only)
        ``beat_periods`` the period in which each beat left the coherence
                         delay line
        ``reads``        read positions of the last computed output: dict of
                         (channels, beams) arrays ``position`` (P after clamp),
                         ``raw`` (P before clamp), ``active``, ``window`` and
                         the output index ``n`` and line ``line_id``
        ``read_log``     list of those dicts when ``record_reads`` is True
        ``lines``        every committed line (``Line``) in commit order
        ``saturated_at`` names of the narrowings that saturated (``interp``,
                         ``main``, ``cascade``, ``coherence``, ``gain``,
                         ``weight``, ``mixer``, ``cic``, ``fir``)
        ``flags``, ``counters`` and every register through ``apb_read``

    Setup time cannot be predicted at the period level. A line is dropped
    for late setup when its context set was obtained fewer than
    ``setup_periods`` periods before its first output period.

    Settled points of the specification that the model follows:

    * ``rnd16`` of the context constants rounds the exact value half up to
      16 fraction bits (dx, dz: shift by 33, a, l, alpha: by 30, c: by 16,
      beta: by 44). Elsewhere ``rnd(v, f)`` shifts right by f, half up.
    * The global element index is ``channels * position + j``.
    * λ = rnd(F_i·l_i, 18), saturated to 26 bits, is 4F·l in 1/256 sample;
      inside when |λ| ≤ 256·n, window index clamp(64 + floor(λ / 4n), 0, 127),
      floor toward minus infinity, and 64 at n = 0.
    * A dropped line's turn on the cascade has tag line_id, first and mark
      set and every sum zero.
    * ``STATUS.lines`` counts line table entries until they are freed.
    * A line dropped at a trigger after acquiring 1 to 255 samples takes its
      turn at line sample L with one termination beat per active beam. A
      line that acquired nothing (two triggers with no accepted enable
      between them) is removed from the line table at once, before the
      second trigger commits, and has no turn and no beat.
    * ``LINES_DONE`` counts lines whose last output period was issued, so
      not dropped lines. ``LINES_OUT`` counts lines whose every beam got a
      ``tlast`` beat, termination beats included, ``LINES_MARKED`` those
      whose completing beat carried the mark.
    * A slice with no output of its own in a period sends nothing on the
      cascade, and flags ``cascade`` when its upstream is valid.
    * A slice that accepted its upstream on a period's first beat adds zero
      from the first later beat on which the upstream valid is low, marks
      that period and flags ``cascade``. ``CascadeWord.valid_beats`` gives
      the leading beats that an upstream sent (None for all of them).
    * HOLDOFF writes whose field value is outside 256 to 1,014 fail.
      Addresses with bits 1:0 nonzero are unmapped.
    * A slice still acts on the period, trigger and access of the edge that
      first samples its rst_n low, so a caller applies ``reset()`` (or
      ``ChainModel.reset_slice``) after them.

    Readings where the specification leaves a choice:

    * An inactive context neither adds to the sums nor sets ``saturate``.
    * A line table entry is freed at the end of period last + 64, so a
      trigger that belongs to that period still finds it in use. A dropped
      line's last output period is its turn.
    * A rejected enable marks the lines that still have an output period to
      come. A disagreeing cascade marks the period, not the line.
    * Bits outside a register's fields read as 0 and are ignored on writes,
      also for the HOLDOFF range check. Per-beam descriptor registers of
      beams 2 and 3 stay mapped in a 2-beam build.
    * The output FIFO works at period granularity: pops are applied before
      the period's beats are written, so overflow is exact only when the
      sink is stopped or always ready.

ChainModel(n=4, channels=64, beams=4)
    Slices at positions 0..n-1, the last one terminal, joined by the cascade.
    ``period(samples, triggers_before=0)`` takes n*channels samples (global
    element order) and gives the same samples to every slice's channels.
    ``apb_write(position, addr, data)``, ``apb_read(position, addr)`` and
    ``writer(position)`` (a ``write(addr, value)`` callback for the host).
    ``spacing_error()``, ``trigger()`` and ``flush()`` act on every slice.
    ``reset_slice(position)`` resets one slice between two periods.
    ``reset_slice(position, beats)`` resets it while it sends the next
    period: its word of that period keeps only its first ``beats`` beats, and
    the reset follows that period.
    ``beats_sent(first_low_edge, first_beat_edge, beats)`` gives those beats
    from clock edges. The slice acts on the inputs of the edge that first
    samples its ``rst_n`` low and holds its reset values from the next edge,
    so the beats it registered up to that edge are sent.
    ``cascade_out``, ``beats`` and ``beat_periods`` of a slice run on across
    its reset, and ``resets`` holds (position, beats, cascade words) with the
    lengths of the slice's lists at each reset.
"""

from collections import deque, namedtuple
from dataclasses import dataclass, field

import numpy as np

import kdb_arith as ka
from kdb_map import REGMAP

# Sizes of the specification
RING_SAMPLES = 1024
GUARD_TOP = 10
GUARD_BOTTOM = 1014
DEPTH_MIN = 256
LINE_ENTRIES = 8
QUEUE_DEPTH = 2
MAX_BEAMS = 4
FIFO_DEPTH = 2048
COH_DELAY = 16
FREE_DELAY = 64
MAX_STEP = 8
LAMBDA_W = 26
WEIGHT_ONE = 32768
CHUNK = 256
ID_VALUE = 0x4B444246
VERSION_VALUE = 0x0100

FLAG_NAMES = ("trig_empty", "trig_full", "abort", "cascade", "setup_late", "spacing",
              "clamp", "saturate", "fifo_full", "line_drop")
FLAG_BIT = {name: bit for bit, name in enumerate(FLAG_NAMES)}
COUNTER_NAMES = ("LINES_DONE", "LINES_ABORTED", "TRIG_IGNORED", "LINES_OUT", "LINES_MARKED",
                 "LINES_DROPPED")
UNMODELLED_READS = frozenset({REGMAP.addr("SETUP_CYCLES")})

Beat = namedtuple("Beat", "tdata tid tuser tlast")


@dataclass
class CascadeWord:
    """One period on the cascade: sums in the order M0, A0, B0, M1, ..."""

    period: int
    tag: int
    first: bool
    mark: bool
    sums: list
    valid_beats: int = None

    def beats(self):
        mask = 0xFFFFFFFF
        return [(self.sums[2 * j] & mask) | ((self.sums[2 * j + 1] & mask) << 32)
                for j in range(len(self.sums) // 2)]


@dataclass
class Line:
    """A committed line and its state in one slice."""

    seq: int
    desc: dict
    base: int
    depth: int
    holdoff: int
    own_end: int = None
    marked: bool = False
    dropped: bool = False
    drop_reason: str = ""
    done: bool = False
    set_index: int = None
    set_period: int = None
    contexts: object = None
    out_mark: bool = False
    outputs: dict = field(default_factory=dict)
    baseband: list = None
    delivered: bool = False
    fifo_state: str = ""
    beats_written: set = field(default_factory=set)
    tlast_written: set = field(default_factory=set)

    @property
    def line_id(self):
        return self.desc["line_id"]

    @property
    def beams(self):
        return self.desc["beams"]

    @property
    def first_period(self):
        return self.base + self.holdoff

    @property
    def last_period(self):
        if self.dropped:
            return self.first_period
        return self.first_period + self.depth - 1


# Descriptor fields


def read_descriptor(regs):
    """Snapshot of the staging registers as descriptor fields."""

    def get(name, field_name):
        register = REGMAP[name]
        return register.fields[field_name].get(regs[register.offset])

    desc = {
        "line_id": get("DESC_LINE", "line_id"),
        "beams": get("DESC_LINE", "beams"),
        "ap_fixed": get("DESC_LINE", "ap_fixed"),
        "win_bank": get("DESC_LINE", "win_bank"),
        "fir_bank": get("DESC_LINE", "fir_bank"),
        "coh_en": get("DESC_LINE", "coh_en"),
        "dax_log2g": get("DESC_LINE", "dax_log2g"),
        "depth": get("DESC_DEPTH", "depth"),
        "scale": get("DESC_SCALE", "scale"),
        "fnum": get("DESC_FNUM", "fnum"),
        "inv_h": get("DESC_INV_APERTURE", "inv_h"),
        "coh_window": get("DESC_COH", "window"),
        "coh_eps": get("DESC_COH", "eps"),
        "decim": get("DESC_BB", "decim"),
        "gain_shift": get("DESC_BB", "gain_shift"),
        "cic_shift": get("DESC_BB", "cic_shift"),
        "nco_inc": get("DESC_NCO_INC", "inc"),
        "beam": [],
    }
    for beam in range(MAX_BEAMS):
        desc["beam"].append({
            "origin_x": ka.to_signed(get(f"DESC_ORIGIN_X[{beam}]", "mm"), 32),
            "origin_z": ka.to_signed(get(f"DESC_ORIGIN_Z[{beam}]", "mm"), 32),
            "sin": ka.to_signed(get(f"DESC_DIR_SIN[{beam}]", "value"), 32),
            "cos": ka.to_signed(get(f"DESC_DIR_COS[{beam}]", "value"), 32),
            "t_start": ka.to_signed(get(f"DESC_T_START[{beam}]", "value"), 16),
            "nco_phase": get(f"DESC_NCO_PHASE[{beam}]", "phase"),
        })
    return desc


def descriptor_errors(desc, cfg_beams):
    """Fields out of the register map's ranges (empty when the push is legal)."""
    errors = []
    if not 1 <= desc["beams"] <= cfg_beams:
        errors.append("beams")
    if not DEPTH_MIN <= desc["depth"] <= 16384:
        errors.append("depth")
    if desc["scale"] < 1:
        errors.append("scale")
    if desc["ap_fixed"] == 0 and not 0x0800 <= desc["fnum"] <= 0x4000:
        errors.append("fnum")
    if desc["ap_fixed"] == 1 and desc["inv_h"] == 0:
        errors.append("inv_h")
    window = desc["coh_window"]
    if not 4 <= window <= 32 or window % 2:
        errors.append("coh_window")
    if desc["coh_eps"] > WEIGHT_ONE:
        errors.append("coh_eps")
    if not 2 <= desc["decim"] <= 16:
        errors.append("decim")
    return errors


# Context constants


def context_constants(elem, desc, position, channels, beams):
    """Per-context constants of a line as int64 arrays of shape (channels, beams).

    ``elem`` holds the element table as signed ints (channels, 4).
    """
    shape = (channels, beams)
    names = ("a", "c", "lat", "alpha", "beta", "d0", "e0", "lam", "fixed_active", "fixed_idx",
             "enabled", "dax_b")
    consts = {name: np.zeros(shape, dtype=np.int64) for name in names}
    scale = desc["scale"]
    for channel in range(channels):
        x_elem, z_elem, nx_elem, nz_elem = (int(v) for v in elem[channel])
        group = ((position * channels + channel) >> desc["dax_log2g"]) & 1
        for beam in range(beams):
            fields = desc["beam"][beam]
            sin_b, cos_b = fields["sin"], fields["cos"]
            dx = ka.rnd((fields["origin_x"] - x_elem) * scale, 33)
            dz = ka.rnd((fields["origin_z"] - z_elem) * scale, 33)
            a_int = ka.rnd(dx * sin_b + dz * cos_b, 30)
            c_int = ka.rnd(dx * dx + dz * dz, 16)
            lat = ka.rnd(dz * sin_b - dx * cos_b, 30)
            alpha = ka.rnd(dx * nx_elem + dz * nz_elem, 30)
            beta = ka.rnd(sin_b * nx_elem + cos_b * nz_elem, 44)
            d0 = ka.delay_index(c_int)
            lam, _ = ka.sat(ka.rnd(desc["fnum"] * lat, 18), LAMBDA_W)
            nu = lat * desc["inv_h"]
            consts["a"][channel, beam] = a_int
            consts["c"][channel, beam] = c_int
            consts["lat"][channel, beam] = lat
            consts["alpha"][channel, beam] = alpha
            consts["beta"][channel, beam] = beta
            consts["d0"][channel, beam] = d0
            consts["e0"][channel, beam] = ka.delay_error(c_int, d0)
            consts["lam"][channel, beam] = lam
            consts["fixed_active"][channel, beam] = int(abs(nu) <= (1 << 47))
            consts["fixed_idx"][channel, beam] = min(max(64 + (nu >> 41), 0), 127)
            consts["enabled"][channel, beam] = int(beam < desc["beams"])
            consts["dax_b"][channel, beam] = group
    return consts


class LineContexts:
    """Delay tracking of one line's contexts, computed in chunks of outputs."""

    def __init__(self, consts, t_start):
        self.consts = consts
        self.t_start = np.asarray(t_start, dtype=np.int64)
        self.chunk_start = None
        self.chunk = None
        self.tracked_last = None
        self.limited_steps = 0

    def delay(self, n):
        if self.chunk_start is None or not self.chunk_start <= n < self.chunk_start + CHUNK:
            if n == 0:
                self.tracked_last = None
            elif self.chunk_start is None or n != self.chunk_start + CHUNK:
                raise ValueError("outputs must be requested in order")
            self._fill(n)
        return self.chunk[n - self.chunk_start]

    def _fill(self, start):
        c_int = self.consts["c"]
        a_int = self.consts["a"]
        first = start - 1 if start > 0 else start
        index = np.arange(first, start + CHUNK, dtype=np.int64)[:, None, None]
        x_values = c_int[None] + index * a_int[None] + 16384 * index * index
        exact = ka.np_delay_index(x_values)
        if start > 0:
            previous = self.tracked_last
            exact_previous = exact[0]
            exact = exact[1:]
        else:
            previous = exact[0]
            exact_previous = exact[0]
        steps = np.diff(np.concatenate([previous[None], exact]), axis=0)
        steps = steps if start > 0 else steps[1:]
        bad = np.any(np.abs(steps) > MAX_STEP, axis=0) | (previous != exact_previous)
        tracked = exact.copy()
        if np.any(bad):
            # Limit each step to +-8, as the trial of every step does
            last = previous[bad]
            rows = exact[:, bad]
            begin = 0 if start > 0 else 1
            if start == 0:
                last = rows[0]
            out = rows.copy()
            for row in range(begin, CHUNK):
                target = rows[row]
                last = np.maximum(np.clip(target, last - MAX_STEP, last + MAX_STEP), 0)
                self.limited_steps += int(np.count_nonzero(last != target))
                out[row] = last
            tracked[:, bad] = out
        self.chunk_start = start
        self.chunk = tracked
        self.tracked_last = tracked[-1]


class SliceModel:
    def __init__(self, channels=64, beams=4, position=0, terminal=True, record_reads=False,
                 setup_periods=88, fifo_depth=FIFO_DEPTH):
        self.fifo_depth = fifo_depth
        self.channels = channels
        self.cfg_beams = beams
        self.position = position
        self.terminal = terminal
        self.record_reads = record_reads
        self.setup_periods = setup_periods
        self.reset()

    # Reset

    def reset(self):
        self.regs = {}
        for register in REGMAP.registers.values():
            if register.access in ("RW",):
                self.regs[register.offset] = register.reset_value()
        self.flags = 0
        self.counters = {name: 0 for name in COUNTER_NAMES}
        self.elem = np.zeros((self.channels, 4), dtype=np.int64)
        self.win = np.full((2, 128), 32768, dtype=np.int64)
        self.coef = np.array(ka.lagrange_table(), dtype=np.int64)
        self.fir = np.zeros((2, 31), dtype=np.int64)
        self.fir[:, 15] = 16384
        self.queue = []
        self.table = []
        self.lines = []
        self.running = None
        self.sets = [None, None]
        self.count = 0
        self.ring = np.zeros((RING_SAMPLES, self.channels), dtype=np.int64)
        self.commit_seq = 0
        self.cascade_out = []
        self.beats = []
        self.beat_periods = []
        self.reads = None
        self.read_log = []
        self.coh_delay = deque()
        self.fifo_level = 0
        self.owed = deque()
        self.saturated_at = set()

    # Flags and counters

    def _flag(self, name):
        self.flags |= 1 << FLAG_BIT[name]

    def _saturate(self, point):
        self.saturated_at.add(point)
        self._flag("saturate")

    def _count(self, name):
        self.counters[name] = min(self.counters[name] + 1, 0xFFFFFFFF)

    @property
    def irq(self):
        mask = self.regs[REGMAP.addr("IRQ_MASK")]
        return bool(self.flags & mask)

    @property
    def holdoff(self):
        return self.regs[REGMAP.addr("HOLDOFF")]

    # Table use

    def _holders(self):
        return [line.desc for line in self.table] + list(self.queue)

    def table_use(self):
        holders = self._holders()
        win = 0
        fir = 0
        for desc in holders:
            win |= 1 << desc["win_bank"]
            fir |= 1 << desc["fir_bank"]
        return bool(holders), win, fir

    def _status(self):
        any_use, win, fir = self.table_use()
        fields = REGMAP["STATUS"].fields
        value = 0
        for name, field_value in (("queue_count", len(self.queue)), ("lines", len(self.table)),
                                  ("any_in_use", int(any_use)), ("win_in_use", win),
                                  ("fir_in_use", fir)):
            value = fields[name].put(value, field_value)
        return value

    # APB

    def _decode_table(self, addr):
        tables = REGMAP.tables
        elem = tables["ELEM"]
        if elem.offset <= addr < elem.offset + self.channels * elem.stride:
            offset = addr - elem.offset
            return "ELEM", offset // elem.stride, (offset % elem.stride) // 4
        win = tables["WIN"]
        if win.offset <= addr < win.offset + win.banks * win.bank_stride:
            offset = addr - win.offset
            entry = (offset % win.bank_stride) // win.stride
            if entry < win.entries:
                return "WIN", offset // win.bank_stride, entry
        coef = tables["COEF"]
        if coef.offset <= addr < coef.offset + coef.entries * coef.stride:
            return "COEF", 0, (addr - coef.offset) // coef.stride
        fir = tables["FIR"]
        if fir.offset <= addr < fir.offset + fir.banks * fir.bank_stride:
            offset = addr - fir.offset
            entry = (offset % fir.bank_stride) // fir.stride
            if entry < fir.entries:
                return "FIR", offset // fir.bank_stride, entry
        return None

    def apb_read(self, addr):
        if addr % 4 or not 0 <= addr < (1 << REGMAP.addr_width):
            return 0, False
        register = REGMAP.by_offset.get(addr)
        if register is not None:
            return self._read_register(register), True
        decoded = self._decode_table(addr)
        if decoded is None:
            return 0, False
        kind, bank, entry = decoded
        if kind == "ELEM":
            return int(self.elem[bank, entry]) & 0xFFFFFFFF, True
        if kind == "WIN":
            return int(self.win[bank, entry]) & 0xFFFF, True
        if kind == "COEF":
            return int(self.coef[entry // 4, entry % 4]) & 0xFFFF, True
        return int(self.fir[bank, entry]) & 0xFFFF, True

    def _read_register(self, register):
        name = register.name
        if register.access == "WO":
            return 0
        if register.access == "RW":
            return self.regs[register.offset]
        if name == "ID":
            return ID_VALUE
        if name == "VERSION":
            return VERSION_VALUE
        if name == "CONFIG":
            return (self.channels & 0xFF) | (self.cfg_beams << 8) | (self.position << 12) | (
                int(self.terminal) << 14)
        if name == "STATUS":
            return self._status()
        if name == "FLAGS":
            return self.flags
        if name == "SETUP_CYCLES":
            return 0
        return self.counters[name]

    def apb_write(self, addr, data, strb=0xF):
        data &= 0xFFFFFFFF
        if strb != 0xF or addr % 4 or not 0 <= addr < (1 << REGMAP.addr_width):
            return False
        register = REGMAP.by_offset.get(addr)
        if register is not None:
            return self._write_register(register, data)
        decoded = self._decode_table(addr)
        if decoded is None:
            return False
        kind, bank, entry = decoded
        any_use, win_use, fir_use = self.table_use()
        if kind in ("ELEM", "COEF") and any_use:
            return False
        if kind == "WIN" and win_use >> bank & 1:
            return False
        if kind == "FIR" and fir_use >> bank & 1:
            return False
        if kind == "ELEM":
            self.elem[bank, entry] = ka.to_signed(data, 32)
        elif kind == "WIN":
            self.win[bank, entry] = data & 0xFFFF
        elif kind == "COEF":
            self.coef[entry // 4, entry % 4] = ka.to_signed(data, 16)
        else:
            self.fir[bank, entry] = ka.to_signed(data, 16)
        return True

    def _write_register(self, register, data):
        name = register.name
        if register.access == "RO":
            return False
        if register.access == "W1C":
            self.flags &= ~data & ((1 << len(FLAG_NAMES)) - 1)
            return True
        if name == "CTRL":
            if data & 1:
                self.queue.clear()
            return True
        if name == "DESC_PUSH":
            return self._push()
        if name == "HOLDOFF":
            value = data & register.mask
            samples = register.fields["samples"]
            if self.table_use()[0] or not samples.min <= value <= samples.max:
                return False
        self.regs[register.offset] = data & register.mask
        return True

    def _push(self):
        if len(self.queue) >= QUEUE_DEPTH:
            return False
        desc = read_descriptor(self.regs)
        if descriptor_errors(desc, self.cfg_beams):
            return False
        self.queue.append(desc)
        return True

    # Line timeline

    def trigger(self):
        start = self.count
        running = self.running
        if running is not None:
            acquired = start - running.base
            running.own_end = acquired
            if acquired < running.depth:
                self._flag("abort")
                self._count("LINES_ABORTED")
                running.marked = True
                if acquired >= DEPTH_MIN:
                    running.depth = acquired
                else:
                    running.dropped = True
                    running.drop_reason = "abort"
                    self._release_set(running)
                if acquired == 0:
                    # Nothing acquired: removed at once, no turn and no beat
                    running.drop_reason = "empty"
                    running.done = True
                    self.table.remove(running)
            self.running = None

        if not self.queue:
            self._flag("trig_empty")
            self._count("TRIG_IGNORED")
        elif len(self.table) >= LINE_ENTRIES:
            self._flag("trig_full")
            self._count("TRIG_IGNORED")
        else:
            desc = self.queue.pop(0)
            line = Line(seq=self.commit_seq, desc=desc, base=start, depth=desc["depth"],
                        holdoff=self.holdoff)
            self.commit_seq += 1
            line.contexts = LineContexts(
                context_constants(self.elem, desc, self.position, self.channels, self.cfg_beams),
                [desc["beam"][b]["t_start"] for b in range(self.cfg_beams)])
            self.table.append(line)
            self.lines.append(line)
            self.running = line
        self._allocate_sets(start)

    def _release_set(self, line):
        if line.set_index is not None:
            self.sets[line.set_index] = None
            line.set_index = None

    def _allocate_sets(self, period):
        for line in self.table:
            if line.dropped or line.done or line.set_index is not None or line.set_period is not None:
                continue
            if None not in self.sets:
                return
            index = self.sets.index(None)
            self.sets[index] = line
            line.set_index = index
            line.set_period = period

    def spacing_error(self):
        self._flag("spacing")
        for line in self.table:
            if not line.done and line.last_period >= self.count:
                line.marked = True

    # Period

    def period(self, samples, triggers_before=0, upstream=None, pops=None):
        for _ in range(triggers_before):
            self.trigger()
        now = self.count
        self._sink(pops)
        self.ring[now % RING_SAMPLES] = np.asarray(samples, dtype=np.int64)[: self.channels]

        for line in self.table:
            if not line.dropped and line.first_period == now:
                ready = line.set_period is not None and now - line.set_period >= self.setup_periods
                if not ready:
                    self._flag("setup_late")
                    line.dropped = True
                    line.drop_reason = "setup_late"
                    line.marked = True
                    self._release_set(line)

        turns = [line for line in self.table if line.dropped and line.first_period == now]
        output = None
        for line in self.table:
            if not line.dropped and line.first_period <= now <= line.last_period:
                output = line
        assert output is None or not turns, "a turn falls on an output period"

        own = None
        if output is not None:
            n = now - output.first_period
            sums = self._compute(output, n, now)
            own = CascadeWord(now, output.line_id, n == 0, output.marked, sums)
        elif turns:
            assert len(turns) == 1, "two dropped lines share a turn"
            own = CascadeWord(now, turns[-1].line_id, True, True, [0] * (3 * self.cfg_beams))

        word, agree = self._cascade(own, upstream, now)
        if word is not None:
            self.cascade_out.append(word)
        if self.terminal:
            self._terminal_period(now, output, turns, word, agree)

        for line in turns:
            line.done = True
        if output is not None and now == output.last_period:
            output.done = True
            self._count("LINES_DONE")
            self._release_set(output)
        self.table = [line for line in self.table
                      if not (line.done and line.last_period + FREE_DELAY <= now)]
        self._allocate_sets(now + 1)
        self.count += 1
        return word

    def _cascade(self, own, upstream, now):
        if self.position == 0 or (own is None and upstream is None):
            return own, True
        agree = (own is not None and upstream is not None and own.tag == upstream.tag
                 and own.first == upstream.first)
        if not agree:
            self._flag("cascade")
            return (None if own is None else
                    CascadeWord(now, own.tag, own.first, True, list(own.sums))), False

        # Check the upstream valid again on every later beat
        kept = len(own.sums) if upstream.valid_beats is None else 2 * upstream.valid_beats
        cut = kept < len(own.sums)
        if cut:
            self._flag("cascade")
        sums = []
        for index, (mine, theirs) in enumerate(zip(own.sums, upstream.sums)):
            total, saturated = ka.sat(mine + (theirs if index < kept else 0), 32)
            if saturated:
                self._saturate("cascade")
            sums.append(total)
        return CascadeWord(now, own.tag, own.first, own.mark or upstream.mark or cut, sums), True

    # Delay, interpolation and sums

    def _compute(self, line, n, now):
        consts = line.contexts.consts
        beams = self.cfg_beams
        desc = line.desc
        delay = line.contexts.delay(n)
        position = line.contexts.t_start[None, :] + 8 * n + delay
        m = n + line.holdoff
        low = 16 * (m - GUARD_BOTTOM)
        high = 16 * (m - GUARD_TOP) + 15
        clamped_position = np.clip(position, low, high)
        clamped = clamped_position != position

        if desc["ap_fixed"]:
            inside = consts["fixed_active"].astype(bool)
            window = consts["fixed_idx"]
        else:
            lam = consts["lam"]
            inside = ka.np_inside(lam, n)
            window = ka.np_window_index(lam, n)
        facing = 2 * consts["alpha"] + n * consts["beta"] > 0
        enabled = consts["enabled"].astype(bool)
        candidate = enabled & inside & facing
        active = candidate & ~clamped
        if np.any(candidate & clamped):
            self._flag("clamp")

        # Gather taps, zero outside the line's own samples
        tap_index = (clamped_position >> 4)[..., None] + np.arange(-1, 3)
        own_end = line.own_end if line.own_end is not None else 1 << 40
        owned = (tap_index >= 0) & (tap_index < own_end) & active[..., None]
        channel = np.arange(self.channels)[:, None, None]
        taps = self.ring[(line.base + tap_index) % RING_SAMPLES, channel]
        taps = np.where(owned, taps, 0)

        phase = clamped_position & 15
        coef = self.coef[phase]
        rounded = ka.np_rnd(np.sum(coef * taps, axis=-1), 13)
        interp, _ = ka.np_sat(rounded, 16)
        weight = self.win[desc["win_bank"]][window]
        product = ka.np_rnd(interp * weight, 7)
        main, _ = ka.np_sat(product, 24)
        if np.any(active & (interp != rounded)):
            self._saturate("interp")
        if np.any(active & (main != product)):
            self._saturate("main")

        main = np.where(active, main, 0)
        interp = np.where(active, interp, 0)
        group_b = consts["dax_b"].astype(bool)
        sums = []
        for beam in range(beams):
            sums.append(int(main[:, beam].sum()))
            sums.append(int(interp[~group_b[:, beam], beam].sum()))
            sums.append(int(interp[group_b[:, beam], beam].sum()))

        self.reads = {"line_id": line.line_id, "n": n, "position": clamped_position,
                      "raw": position, "active": active, "window": window}
        if self.record_reads:
            self.read_log.append(self.reads)
        return sums

    # Coherence and baseband (terminal)

    def _terminal_period(self, now, output, turns, word, agree):
        record = None
        if output is not None:
            n = now - output.first_period
            output.out_mark = output.out_mark or word.mark or not agree
            output.outputs[n] = word.sums
            record = ("output", output, n)
        self.coh_delay.append((now, list(turns), record))
        while len(self.coh_delay) > COH_DELAY:
            self._coherence_step(now)

    def flush(self, drain=True):
        while self.coh_delay:
            if drain:
                self._sink(None)
            self._coherence_step(None)

    def _coherence_step(self, now):
        _, turns, record = self.coh_delay.popleft()
        for line in turns:
            self._emit_terminations(line, now)
        if record is not None:
            _, line, n = record
            self._baseband(line, n, now)

    def _emit_terminations(self, line, now):
        for beam in range(line.beams):
            self._write(line, beam, 0, True, True, now, termination=True)

    # Output FIFO

    def _sink(self, pops):
        if pops is None:
            self.fifo_level = 0
        else:
            self.fifo_level = max(0, self.fifo_level - pops)
        self._write_owed(self.count)

    def _write_owed(self, now):
        while self.owed and self.fifo_level < self.fifo_depth:
            line, beam = self.owed.popleft()
            first = beam not in line.beats_written
            self._store(line, beam, Beat(0, beam, 2 | int(first), 1), now)

    def _store(self, line, beam, beat, now):
        self.fifo_level += 1
        self.beats.append(beat)
        self.beat_periods.append(now)
        line.beats_written.add(beam)
        if beat.tlast:
            line.tlast_written.add(beam)
            if len(line.tlast_written) == line.beams:
                line.delivered = True
                self._count("LINES_OUT")
                if beat.tuser & 2:
                    self._count("LINES_MARKED")

    def _write(self, line, beam, tdata, first, last, now, termination=False):
        if beam == 0 and first and not line.fifo_state and self.owed:
            line.fifo_state = "dropped"
            self._flag("line_drop")
            self._count("LINES_DROPPED")
        if line.fifo_state:
            return
        if self.fifo_level >= self.fifo_depth:
            # Drop the rest of the line and owe one termination per open beam
            self._flag("fifo_full")
            line.fifo_state = "overflow"
            line.out_mark = True
            for open_beam in range(line.beams):
                if open_beam not in line.tlast_written:
                    self.owed.append((line, open_beam))
            return
        mark = termination or (last and line.out_mark)
        tuser = int(first) | (int(mark) << 1)
        self._store(line, beam, Beat(tdata, beam, tuser, int(last)), now)

    def _weight(self, line, n, beam):
        desc = line.desc
        if not desc["coh_en"]:
            return WEIGHT_ONE
        half = desc["coh_window"] // 2
        sum_ab = sum_aa = sum_bb = 0
        for k in range(n - half, n + half):
            sums = line.outputs.get(k) if 0 <= k < line.depth else None
            if sums is None:
                continue
            a_value, a_saturated = ka.sat(sums[3 * beam + 1], 24)
            b_value, b_saturated = ka.sat(sums[3 * beam + 2], 24)
            if a_saturated or b_saturated:
                self._saturate("coherence")
            sum_ab += a_value * b_value
            sum_aa += a_value * a_value
            sum_bb += b_value * b_value
        return ka.coherence_weight(sum_ab, sum_aa, sum_bb, desc["coh_eps"])

    def _baseband(self, line, n, now):
        desc = line.desc
        if line.baseband is None:
            line.baseband = [BasebandState() for _ in range(line.beams)]
        last = n == line.depth - 1
        instant = (n + 1) % desc["decim"] == 0 or last
        results = []
        for beam in range(line.beams):
            main = line.outputs[n][3 * beam]
            weighted, saturated = ka.sat(ka.rnd(main * self._weight(line, n, beam), 15), 32)
            points = {"weight"} if saturated else set()
            state = line.baseband[beam]
            gained, saturated = ka.sat(ka.rnd(weighted, desc["gain_shift"]), 18)
            points |= {"gain"} if saturated else set()
            index = ka.nco_index(desc["beam"][beam]["nco_phase"], desc["nco_inc"], n)
            in_phase, saturated = ka.sat(ka.rnd(gained * ka.nco_cos(index), 15), 18)
            points |= {"mixer"} if saturated else set()
            quadrature, saturated = ka.sat(ka.rnd(-gained * ka.nco_sin(index), 15), 18)
            points |= {"mixer"} if saturated else set()
            state.integrate(in_phase, quadrature)
            if instant:
                out_i, out_q, saturated = state.decimate(desc["cic_shift"], self.fir[desc["fir_bank"]])
                points |= saturated
                results.append((out_i, out_q))
            for point in points:
                self._saturate(point)
        if not instant:
            return
        first = line.baseband[0].instants == 1
        for beam, (out_i, out_q) in enumerate(results):
            tdata = (out_i & 0xFFFF) | ((out_q & 0xFFFF) << 16)
            self._write(line, beam, tdata, first, last, now)


class BasebandState:
    """CIC and FIR state of one beam of one line, I and Q."""

    def __init__(self):
        self.integrators = [[0, 0, 0], [0, 0, 0]]
        self.combs = [[0, 0, 0], [0, 0, 0]]
        self.history = [deque([0] * 31, maxlen=31), deque([0] * 31, maxlen=31)]
        self.instants = 0

    def integrate(self, in_phase, quadrature):
        for path, value in enumerate((in_phase, quadrature)):
            stage = self.integrators[path]
            stage[0] += value
            stage[1] += stage[0]
            stage[2] += stage[1]
            for width, total in zip(ka.CIC_WIDTHS, stage):
                assert ka.fits(total, width), "CIC integrator exceeds its specified width"

    def decimate(self, cic_shift, coefficients):
        self.instants += 1
        outputs = []
        points = set()
        for path in range(2):
            value = self.integrators[path][2]
            previous = self.combs[path]
            comb1 = value - previous[0]
            comb2 = comb1 - previous[1]
            comb3 = comb2 - previous[2]
            self.combs[path] = [value, comb1, comb2]
            decimated, saturated = ka.sat(ka.rnd(comb3, cic_shift), 18)
            points |= {"cic"} if saturated else set()
            history = self.history[path]
            history.appendleft(decimated)
            total = sum(int(h) * z for h, z in zip(coefficients, history))
            out, saturated = ka.sat(ka.rnd(total, 16), 16)
            points |= {"fir"} if saturated else set()
            outputs.append(out)
        return outputs[0], outputs[1], points


def beats_sent(first_low_edge, first_beat_edge, beats):
    """Beats of a period that a slice sends when reset inside it.

    first_low_edge is the edge that first samples the slice's rst_n low,
    first_beat_edge the edge at which the next slice down samples the
    period's first beat, one edge after the slice registered it.
    """
    return min(max(first_low_edge - first_beat_edge + 2, 0), beats)


class ChainModel:
    def __init__(self, n=4, channels=64, beams=4, record_reads=False, setup_periods=88):
        self.channels = channels
        self.slices = [SliceModel(channels, beams, position, position == n - 1, record_reads,
                                  setup_periods) for position in range(n)]
        self.cuts = {}
        self.resets = []

    @property
    def terminal(self):
        return self.slices[-1]

    @property
    def beats(self):
        return self.terminal.beats

    def apb_write(self, position, addr, data, strb=0xF):
        return self.slices[position].apb_write(addr, data, strb)

    def apb_read(self, position, addr):
        return self.slices[position].apb_read(addr)

    def writer(self, position):
        def write(addr, value):
            return self.slices[position].apb_write(addr, value)
        return write

    def reset_slice(self, position, beats=None):
        if beats is None:
            self._reset(position)
        else:
            self.cuts[position] = beats

    def _reset(self, position):
        part = self.slices[position]
        history = (part.cascade_out, part.beats, part.beat_periods)
        self.resets.append((position, len(part.beats), len(part.cascade_out)))
        part.reset()

        # Keep the results of before the reset
        part.cascade_out, part.beats, part.beat_periods = history

    def trigger(self):
        for part in self.slices:
            part.trigger()

    def spacing_error(self):
        for part in self.slices:
            part.spacing_error()

    def period(self, samples, triggers_before=0, pops=None):
        samples = np.asarray(samples, dtype=np.int64)
        word = None
        reset = []
        for part in self.slices:
            chunk = samples[part.position * self.channels:(part.position + 1) * self.channels]
            word = part.period(chunk, triggers_before, word, pops if part.terminal else None)

            # Cut the word of a slice reset during its beats
            beats = self.cuts.pop(part.position, None)
            if beats is None:
                continue
            reset.append(part.position)
            if word is not None:
                part.cascade_out.pop()
                word = None if beats <= 0 else CascadeWord(word.period, word.tag, word.first,
                                                           word.mark, list(word.sums), beats)
                if word is not None:
                    part.cascade_out.append(word)
        for position in reset:
            self._reset(position)
        return word

    def flush(self):
        for part in self.slices:
            part.flush()
