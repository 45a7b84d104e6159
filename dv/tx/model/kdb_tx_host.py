"""Kigoma-DBF transmit host call."""

from dataclasses import dataclass, field
from math import ceil, floor, radians, sin, cos

import numpy as np

import kdb_tx_geom as kg
import kdb_tx_model as km
from kdb_tx_model import rm

CLOCK_HZ = 400e6
UNIT_BITS = 17
SCALE_FRAC = 34
TREF_FRAC = 14
PRI_MARGIN = 16
BARKER13 = (1, 1, 1, 1, 1, -1, -1, 1, 1, -1, 1, -1, 1)


class HostError(RuntimeError):
    pass


def nearest(value):
    return int(floor(value + 0.5))


def to_units(mm):
    return nearest(mm * (1 << UNIT_BITS))


# Build waveform runs
def runs_from_levels(levels):
    """Run words of a per-clock level list (0 clamp, 1 positive, 2 negative)."""
    runs = []
    for level in levels:
        if runs and runs[-1][0] == level and runs[-1][1] < 1024:
            runs[-1][1] += 1
        else:
            runs.append([level, 1])
    if len(runs) > km.RUNS:
        raise HostError(f"waveform needs {len(runs)} runs, the table holds {km.RUNS}")
    return [level << 10 | (length - 1) for level, length in runs]


def carrier_levels(chips, f_mhz):
    """One carrier period per chip, sign +1 starts positive, -1 negative."""
    half = CLOCK_HZ / 2e6 / f_mhz
    levels = []
    for number, chip in enumerate(chips):
        for half_index in range(2):
            edge = 2 * number + half_index
            length = nearest((edge + 1) * half) - nearest(edge * half)
            positive = (half_index == 0) == (chip > 0)
            levels += [km.LEVEL_POS if positive else km.LEVEL_NEG] * length
    return levels


def golay_pair(length):
    first, second = [1], [1]
    while len(first) < length:
        first, second = first + second, first + [-chip for chip in second]
    if len(first) != length:
        raise HostError(f"Golay length {length} is not a power of two")
    return first, second


def waveform_words(kind="pulse", f_mhz=5.0, cycles=2):
    if kind == "empty":
        return []
    if kind == "pulse":
        return runs_from_levels(carrier_levels([1] * cycles, f_mhz))
    if kind in ("golay_a", "golay_b"):
        first, second = golay_pair(cycles)
        return runs_from_levels(carrier_levels(first if kind == "golay_a" else second, f_mhz))
    if kind == "barker13":
        return runs_from_levels(carrier_levels(BARKER13, f_mhz))
    if kind == "chirp":
        start, end = f_mhz
        duration = cycles * 2.0 / (start + end) * 1e-6
        clocks = nearest(duration * CLOCK_HZ)
        time = (np.arange(clocks) + 0.5) / CLOCK_HZ
        rate = (end - start) * 1e6 / duration
        phase = 2 * np.pi * (start * 1e6 * time + 0.5 * rate * time * time)
        levels = [km.LEVEL_POS if value >= 0 else km.LEVEL_NEG for value in np.sin(phase)]
        return runs_from_levels(levels)
    raise HostError(f"unknown waveform kind {kind}")


@dataclass
class EventSetup:
    words: tuple
    fields: dict
    x_mm: np.ndarray
    z_mm: np.ndarray
    active: np.ndarray
    exact: kg.FireTimes
    length: int
    writes: dict = field(default_factory=dict)

    def instance_times(self, position):
        """Exact fire times and active mask of one instance's 64 elements."""
        window = slice(64 * position, 64 * position + 64)
        return self.exact.times[window], self.active[window]


class TxHost:
    """Register values of events and waveforms, written through one bus per instance.

    A bus has ``write(addr, value)``. A return value of False (pslverr)
    raises ``HostError``, and any other value counts as success, so a
    testbench bus can queue the writes and issue them over APB later.
    ``positions`` gives the position strap of each bus, ``master`` the index
    of the master's bus.
    """

    def __init__(self, bus, positions=None, master=0):
        self.master = master
        self.buses = list(bus) if isinstance(bus, (list, tuple)) else [bus]
        self.positions = list(positions) if positions is not None else list(range(len(self.buses)))
        self.table = {}
        self.wave_length = {index: 0 for index in range(km.WAVEFORMS)}
        self.wave_words = {index: [] for index in range(km.WAVEFORMS)}

    # Write through the buses
    def _write(self, slot, addr, value):
        result = self.buses[slot].write(addr, value & 0xFFFFFFFF)
        if result is False:
            raise HostError(f"pslverr on write of 0x{value:08x} to 0x{addr:03x} (bus {slot})")

    def write_all(self, addr, value):
        for slot in range(len(self.buses)):
            self._write(slot, addr, value)

    # Write a waveform table
    def waveform(self, index, kind="pulse", f_mhz=5.0, cycles=2, words=None):
        """Write waveform table index and return its run words.

        Kinds: "pulse" (cycles periods), "golay_a" and "golay_b" (a code of
        cycles chips, one carrier period each), "barker13", "chirp"
        (f_mhz=(start, end), cycles periods) and "empty", or raw words.
        """
        words = list(words) if words is not None else waveform_words(kind, f_mhz, cycles)
        table = words + [km.LEVEL_END << 10] if len(words) < km.RUNS else words
        old = self.wave_words[index]
        for run, word in enumerate(table):
            if run < len(old) and old[run] == word:
                continue
            self.write_all(rm.table_address("WAVE", run, bank=index), word)
        self.wave_words[index] = table
        self.wave_length[index] = km.waveform_runs(table)[1]
        return words

    # Write every instance's element table
    def element_table(self, x_mm, z_mm, dead=()):
        for slot, position in enumerate(self.positions):
            for element in range(km.ELEMENTS):
                index = km.ELEMENTS * position + element
                if index >= len(x_mm):
                    entry = (0, 0, 1)
                else:
                    entry = (to_units(x_mm[index]), to_units(z_mm[index]), int(index in dead))
                if self.table.get((position, element)) == entry:
                    continue
                for word, value in enumerate(entry):
                    self._write(slot, rm.table_address("ELEM", element, word), value)
                self.table[(position, element)] = entry

    def forget(self):
        self.table = {}
        self.wave_length = {index: 0 for index in range(km.WAVEFORMS)}
        self.wave_words = {index: [] for index in range(km.WAVEFORMS)}

    # Compute and write one event
    def event(self, geom="linear", pitch_mm=0.3, elements=64, radius_mm=None, mode="focused",
              focus_mm=(40.0, 0.0), steer_deg=0.0, origin_mm=0.0, c_mps=1540.0, waveform=0,
              aperture=None, fnum=None, dead=(), pri_us=None, pri=None, trigger_us=None,
              repeat=1, last_in_frame=True, index=0, page=0, commit=True, write_table=True):
        """Write the element table and one descriptor, and return an EventSetup.

        ================  ===========================================================
        geom              "phased", "linear" or "convex"
        pitch_mm          element pitch along the face
        elements          elements of the probe, 64 per instance
        radius_mm         convex radius, 10 to 80 mm
        mode              "focused" or "plane"
        focus_mm          (depth, steer_deg) of the focus, focused mode
        steer_deg         plane-wave angle, plane mode
        origin_mm         x of the ray origin of a linear probe's focus
        c_mps             sound speed
        waveform          waveform table 0 to 3
        aperture          (first, last) global element indices
        fnum              F-number aperture around the focus, instead of aperture
        dead              global indices of disabled elements
        pri_us, pri       PRI in us or clocks, default just above the event's need
        trigger_us        line trigger offset, None disables the trigger
        repeat            plays of the event, 1 to 256
        last_in_frame     ends the frame after this event
        index, page       where the descriptor is committed
        commit            False stages the descriptor without committing it
        ================  ===========================================================

        The element table is written only where it differs from the last one
        written, and not at all with write_table False.
        """
        x_mm, z_mm = kg.element_positions(geom, pitch_mm, elements, radius_mm)
        if write_table:
            self.element_table(x_mm, z_mm, dead)

        # Choose the aperture in global indices
        if mode == "focused":
            focus = kg.focus_point(geom, focus_mm[0], focus_mm[1], radius_mm, origin_mm)
        else:
            focus = None
        if aperture is None:
            if fnum is not None and focus is not None:
                width = focus_mm[0] / fnum
                if geom == "convex":
                    angle = np.arctan2(x_mm, z_mm + radius_mm)
                    inside = np.abs(angle - radians(focus_mm[1])) * radius_mm <= width / 2
                else:
                    inside = np.abs(x_mm - focus[0]) <= width / 2
                chosen = np.flatnonzero(inside)
                if chosen.size == 0:
                    chosen = np.array([int(np.argmin(np.abs(x_mm - focus[0])))])
                aperture = (int(chosen[0]), int(chosen[-1]))
            else:
                aperture = (0, elements - 1)
        first, last = aperture
        active = np.zeros(elements, dtype=bool)
        active[first:last + 1] = True
        for element in dead:
            active[element] = False

        # Compute the register values
        scale_real = CLOCK_HZ / (c_mps * 1e3) / (1 << UNIT_BITS)
        scale = nearest(scale_real * (1 << SCALE_FRAC))
        xq = np.array([to_units(v) for v in x_mm], dtype=np.float64)
        zq = np.array([to_units(v) for v in z_mm], dtype=np.float64)
        if mode == "focused":
            term_x, term_z = to_units(focus[0]), to_units(focus[1])
            path = scale / 2.0 ** SCALE_FRAC * np.hypot(term_x - xq, term_z - zq)
            need = float(np.max(path[active])) if active.any() else 0.0
            mode_code = 0
        else:
            theta = radians(steer_deg)
            term_x = nearest(scale_real * sin(theta) * (1 << SCALE_FRAC))
            term_z = nearest(scale_real * cos(theta) * (1 << SCALE_FRAC))
            path = -(term_x * xq + term_z * zq) / 2.0 ** SCALE_FRAC
            need = float(np.max(path[active])) if active.any() else 0.0
            mode_code = 1
        t_ref = max(0, ceil(need * (1 << TREF_FRAC)))
        exact = kg.fire_times(x_mm, z_mm, active, c_mps, mode, focus, steer_deg)
        length = self.wave_length[waveform]
        if pri is None:
            if pri_us is not None:
                pri = nearest(pri_us * CLOCK_HZ / 1e6)
            else:
                spread = float(np.max(exact.times[active])) if active.any() else 0.0
                pri = max(km.PRI_MIN, ceil(spread) + 2 + length + PRI_MARGIN)
        offset = nearest(trigger_us * CLOCK_HZ / 1e6) if trigger_us is not None else 0
        fields = dict(mode=mode_code, waveform=waveform, trigger_enable=int(trigger_us is not None),
                      last_in_frame=int(last_in_frame), repeats=repeat - 1, first_element=first,
                      last_element=last, pri=pri, trigger_offset=offset, t_ref=t_ref, scale=scale,
                      term_x=term_x, term_z=term_z)
        words = km.pack_descriptor(**fields)
        setup = EventSetup(words, fields, x_mm, z_mm, active, exact, length)
        self.stage(words)
        if commit:
            self.commit(index, page)
        return setup

    # Stage, commit and run
    def stage(self, words):
        for word, value in enumerate(words):
            self.write_all(rm.table_address("DESC", word), value)

    def commit(self, index, page=0):
        self.write_all(rm.address("COMMIT"), rm.pack("COMMIT", index=index, page=page))

    def run(self, page=0, frame_first=0, frames=1, irq_mask=None, on_time=None, start=True):
        """Load the run registers and set RUN on the slaves, the master last."""
        for slot in range(len(self.buses)):
            if irq_mask is not None:
                self._write(slot, rm.address("IRQ_MASK"), irq_mask)
            if on_time is not None:
                self._write(slot, rm.address("ON_TIME"), on_time)
            self._write(slot, rm.address("PAGE"), page)
            self._write(slot, rm.address("FRAME_FIRST"), frame_first)
            self._write(slot, rm.address("FRAMES"), frames)
        if not start:
            return
        order = [slot for slot in range(len(self.buses)) if slot != self.master] + [self.master]
        for slot in order:
            self._write(slot, rm.address("CTRL"), 1)
