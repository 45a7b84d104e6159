"""Kigoma-DBF host call: one line described by its physical parameters.

``Beamformer(write, channels=64, beams=4, position=0)`` programs one slice;
``write`` is a callback ``write(addr, value)``. Pass a list of callbacks (one
per slice, index = position) to program a chain. A callback that returns
False (pslverr) makes the call raise ``HostError``; any other return value,
None included, is taken as success, so a testbench can also collect the
writes and issue them later over APB.

``Beamformer.line(**kwargs) -> LineSetup`` computes every register value and
writes, per slice and in this order: changed element table entries, changed
window and FIR bank entries, changed interpolation coefficients, HOLDOFF (if
it changes), every descriptor staging register and DESC_PUSH. The host keeps
a copy of what it wrote (starting from the reset values) and rewrites only
table entries that differ; ``forget()`` drops that copy.

Keyword arguments of ``line`` (defaults as in the requirements' example):

=================  ==========================================================
geom               "phased", "linear" or "convex"
pitch_mm           element pitch along the face
elements           elements of the probe (64 per slice)
radius_mm          convex radius
steer_deg          one steering angle per beam (the beam count)
beam_x_mm          linear and convex beam positions along the face
c_mps, k           sound speed, clock divider (fs = 400/k MHz)
depth              line depth in samples
fnum               F-number (F-number aperture)
aperture_mm        full width of a fixed aperture (replaces fnum)
window             "rect", "hann", "hamming", "blackman", "tukey" or 128
                   weights (floats in 0 to 2, or raw ints)
win_bank           window bank used by the line
dax                (group size, epsilon) of the dual apodization, or None
coh_en             coherence weighting on (default: dax given)
coh_window         coherence window W
f_demod_mhz        demodulation frequency
decim              CIC decimation R
gain_shift         shift before the mixer (default: no overflow for the
                   probe's element count with windows up to 1.0)
cic_shift          shift after the CIC (default: ceil(log2 R^3))
fir                "comp" (CIC droop compensator), "pass" (reset impulse) or
                   31 raw coefficients
fir_bank           FIR bank used by the line
coef               16 x 4 raw interpolation coefficients, or None to keep
t_start            start offset per beam in samples (rounded to 1/16)
nco_phase          NCO start phase per beam, 2^32 per turn
holdoff            samples, None to keep, "auto" from this line's geometry
line_id            0 to 255 (default: counts up from 0)
push               False stages the descriptor without pushing it
=================  ==========================================================

``LineSetup`` holds the register values (``regs``, ``tables``), the writes
per slice (``writes``), and the float64 geometric models per slice
(``geometry[position]``, a ``kdb_geom.GeometricModel``).
"""

from dataclasses import dataclass
from math import ceil, log2

import numpy as np

import kdb_arith as ka
import kdb_geom as kg
from kdb_map import REGMAP

CLOCK_HZ = 400e6
GUARD_TOP = 10
GUARD_BOTTOM = 1014
HOLDOFF_RESET = 512


class HostError(RuntimeError):
    pass


def q_signed(value, frac_bits, width=32):
    raw = int(np.floor(value * (1 << frac_bits) + 0.5))
    if not ka.fits(raw, width):
        raise HostError(f"{value} does not fit Q{width - frac_bits}.{frac_bits}")
    return raw


def q_unsigned(value, frac_bits, width=32):
    raw = int(np.floor(value * (1 << frac_bits) + 0.5))
    if not 0 <= raw < (1 << width):
        raise HostError(f"{value} does not fit unsigned Q{width - frac_bits}.{frac_bits}")
    return raw


def window_weights(window):
    """128 raw Q1.15 weights, entry w for normalized position (w - 63.5)/64."""
    if not isinstance(window, str):
        values = np.asarray(window)
        if values.shape != (128,):
            raise HostError("a window needs 128 weights")
        if np.issubdtype(values.dtype, np.integer):
            return [int(v) & 0xFFFF for v in values]
        return [q_unsigned(float(v), 15, 16) for v in values]
    x = (np.arange(128) - 63.5) / 64.0
    if window in ("rect", "boxcar"):
        values = np.ones(128)
    elif window == "hann":
        values = 0.5 * (1.0 + np.cos(np.pi * x))
    elif window == "hamming":
        values = 0.54 + 0.46 * np.cos(np.pi * x)
    elif window == "blackman":
        values = 0.42 + 0.5 * np.cos(np.pi * x) + 0.08 * np.cos(2.0 * np.pi * x)
    elif window == "tukey":
        edge = np.abs(x) > 0.5
        values = np.where(edge, 0.5 * (1.0 + np.cos(np.pi * (np.abs(x) - 0.5) / 0.5)), 1.0)
    else:
        raise HostError(f"unknown window {window!r}")
    return [q_unsigned(float(v), 15, 16) for v in values]


def cic_shift_for(decim):
    return (decim ** 3 - 1).bit_length()


def cic_compensator(decim, cic_shift, taps=31, passband=0.6):
    """31 raw Q1.14 taps that undo the CIC droop and its residual gain."""
    from scipy import signal

    freqs = np.linspace(0.0, 1.0, 513)
    f_input = freqs / (2.0 * decim)
    with np.errstate(invalid="ignore", divide="ignore"):
        droop = np.abs(np.sin(np.pi * f_input * decim) / (decim * np.sin(np.pi * f_input))) ** 3
    droop[0] = 1.0
    taper = np.clip((1.0 - freqs) / (1.0 - passband), 0.0, 1.0)
    desired = np.where(freqs <= passband, 1.0 / droop, taper / droop[np.searchsorted(freqs, passband)])
    desired[-1] = 0.0
    coefficients = signal.firwin2(taps, freqs, desired)
    coefficients *= (2.0 ** cic_shift / decim ** 3) / coefficients.sum()
    raw = np.clip(np.floor(coefficients * 16384 + 0.5), -32768, 32767).astype(int)
    return [int(v) for v in raw]


@dataclass
class LineSetup:
    regs: dict
    tables: dict
    writes: dict
    geometry: dict
    probe: object
    origins_mm: np.ndarray
    directions: np.ndarray
    fs_hz: float
    scale: float
    holdoff: int


class Beamformer:
    def __init__(self, write=None, channels=64, beams=4, position=0):
        if isinstance(write, (list, tuple)):
            self.writers = {p: w for p, w in enumerate(write)}
        else:
            self.writers = {position: write}
        self.channels = channels
        self.cfg_beams = beams
        self.next_line_id = 0
        self.forget(reset=True)

    def forget(self, reset=False, positions=None):
        """Drop the copy of written tables (reset=True: assume reset values).

        positions limits this to the slices at those chain positions.
        """
        if positions is None:
            self.shadow = {}
        for position in self.writers if positions is None else positions:
            if reset:
                self.shadow[position] = {
                    "ELEM": [[0, 0, 0, 0] for _ in range(self.channels)],
                    "WIN": [[32768] * 128, [32768] * 128],
                    "FIR": [[16384 if k == 15 else 0 for k in range(31)] for _ in range(2)],
                    "COEF": [row for row in ka.lagrange_table()],
                    "HOLDOFF": HOLDOFF_RESET,
                }
            else:
                self.shadow[position] = {"ELEM": [None] * self.channels, "WIN": [None, None],
                                         "FIR": [None, None], "COEF": None, "HOLDOFF": None}

    # Register values

    def element_table(self, probe, position):
        index, positions, normals, present = probe.slice_elements(position, self.channels)
        table = []
        for channel in range(self.channels):
            table.append([
                q_signed(positions[channel, 0], 23),
                q_signed(positions[channel, 1], 23),
                q_signed(normals[channel, 0], 30),
                q_signed(normals[channel, 1], 30),
            ])
        return table, positions, normals, present

    def line(self, geom="phased", pitch_mm=0.308, elements=64, steer_deg=(-1.5, -0.5, 0.5, 1.5),
             c_mps=1540, k=10, depth=4096, fnum=1.5, window="hann", dax=(16, 0.05),
             f_demod_mhz=5.0, decim=4, radius_mm=None, beam_x_mm=None, aperture_mm=None,
             win_bank=0, fir_bank=0, coh_en=None, coh_window=16, gain_shift=None,
             cic_shift=None, fir="comp", coef=None, t_start=0.0, nco_phase=0, holdoff=None,
             line_id=None, push=True):
        probe = kg.Probe(geom, pitch_mm, elements, radius_mm)
        steer = tuple(np.atleast_1d(steer_deg))
        beams = len(steer)
        if not 1 <= beams <= self.cfg_beams:
            raise HostError(f"{beams} beams, the slice has {self.cfg_beams}")
        if not 8 <= k <= 20:
            raise HostError("k must be 8 to 20")
        origins, directions = kg.beam_geometry(probe, steer, beam_x_mm)
        fs_hz = CLOCK_HZ / k
        scale = fs_hz / (c_mps * 1e3)
        if line_id is None:
            line_id = self.next_line_id
        self.next_line_id = (line_id + 1) & 0xFF

        if dax is None:
            group, eps = 1, 0.0
        else:
            group, eps = dax
        log2g = int(round(log2(group)))
        if 1 << log2g != group or not 0 <= log2g <= 7:
            raise HostError("the dual-apodization group must be a power of two up to 128")
        if coh_en is None:
            coh_en = dax is not None
        if cic_shift is None:
            cic_shift = cic_shift_for(decim)
        if gain_shift is None:
            gain_shift = min(15, max(0, ceil(log2(max(elements, 1))) + 22 - 17))
        ap_fixed = aperture_mm is not None
        half_aperture = aperture_mm / 2.0 * scale if ap_fixed else None

        t_values = np.broadcast_to(np.asarray(t_start, dtype=float), (beams,))
        t_raw = [q_signed(float(v), 4, 16) for v in t_values]
        phases = np.broadcast_to(np.asarray(nco_phase, dtype=np.int64), (beams,))

        regs = {
            "DESC_LINE": self._fields("DESC_LINE", line_id=line_id, beams=beams,
                                      ap_fixed=int(ap_fixed), win_bank=win_bank,
                                      fir_bank=fir_bank, coh_en=int(coh_en), dax_log2g=log2g),
            "DESC_DEPTH": depth,
            "DESC_SCALE": q_unsigned(scale, 26),
            "DESC_FNUM": q_unsigned(fnum, 12, 16) if not ap_fixed else REGMAP["DESC_FNUM"].reset_value(),
            "DESC_INV_APERTURE": q_unsigned(1.0 / half_aperture, 31) if ap_fixed else 0,
            "DESC_COH": self._fields("DESC_COH", window=coh_window, eps=q_unsigned(eps, 15, 16)),
            "DESC_BB": self._fields("DESC_BB", decim=decim, gain_shift=gain_shift,
                                    cic_shift=cic_shift),
            "DESC_NCO_INC": int(np.floor(f_demod_mhz * 1e6 / fs_hz * 2.0 ** 32 + 0.5)) % (1 << 32),
        }
        for beam in range(self.cfg_beams):
            used = beam < beams
            regs[f"DESC_ORIGIN_X[{beam}]"] = q_signed(origins[beam, 0], 23) if used else 0
            regs[f"DESC_ORIGIN_Z[{beam}]"] = q_signed(origins[beam, 1], 23) if used else 0
            regs[f"DESC_DIR_SIN[{beam}]"] = q_signed(directions[beam, 0], 30) if used else 0
            regs[f"DESC_DIR_COS[{beam}]"] = q_signed(directions[beam, 1], 30) if used else 1 << 30
            regs[f"DESC_T_START[{beam}]"] = (t_raw[beam] & 0xFFFF) if used else 0
            regs[f"DESC_NCO_PHASE[{beam}]"] = int(phases[beam]) & 0xFFFFFFFF if used else 0
        for name, value in regs.items():
            regs[name] = value & 0xFFFFFFFF

        window_raw = window_weights(window)
        if isinstance(fir, str):
            fir_raw = (cic_compensator(decim, cic_shift) if fir == "comp"
                       else [16384 if tap == 15 else 0 for tap in range(31)])
        else:
            fir_raw = [int(v) for v in fir]
        tables = {"WIN": window_raw, "FIR": fir_raw, "COEF": coef}

        geometry = {}
        element_tables = {}
        for position in self.writers:
            table, positions, normals, present = self.element_table(probe, position)
            element_tables[position] = table
            geometry[position] = kg.GeometricModel(
                positions, normals, origins, directions, scale,
                [ka.to_signed(regs[f"DESC_T_START[{b}]"], 16) for b in range(beams)],
                fnum=None if ap_fixed else fnum, half_aperture=half_aperture, present=present)
        tables["ELEM"] = element_tables

        if holdoff == "auto":
            holdoff = required_holdoff(geometry.values(), depth)
        setup = LineSetup(regs, tables, {}, geometry, probe, origins, directions, fs_hz, scale,
                          holdoff)
        for position in self.writers:
            setup.writes[position] = self._program(position, setup, win_bank, fir_bank, push)
        return setup

    def _fields(self, name, **values):
        register = REGMAP[name]
        word = 0
        for field_name, value in values.items():
            spec = register.fields[field_name]
            if not 0 <= value < (1 << spec.width):
                raise HostError(f"{name}.{field_name} = {value} does not fit")
            word = spec.put(word, value)
        return word

    # Writes

    def _program(self, position, setup, win_bank, fir_bank, push):
        writes = []
        shadow = self.shadow[position]
        elem = REGMAP.tables["ELEM"]
        for channel, entry in enumerate(setup.tables["ELEM"][position]):
            if shadow["ELEM"][channel] != entry:
                for word, value in enumerate(entry):
                    if shadow["ELEM"][channel] is None or shadow["ELEM"][channel][word] != value:
                        writes.append((elem.offset + channel * elem.stride + 4 * word,
                                       value & 0xFFFFFFFF))
                shadow["ELEM"][channel] = list(entry)
        for name, bank, values in (("WIN", win_bank, setup.tables["WIN"]),
                                   ("FIR", fir_bank, setup.tables["FIR"])):
            table = REGMAP.tables[name]
            old = shadow[name][bank]
            for entry, value in enumerate(values):
                if old is None or old[entry] != value:
                    writes.append((table.offset + bank * table.bank_stride + entry * table.stride,
                                   value & 0xFFFF))
            shadow[name][bank] = list(values)
        if setup.tables["COEF"] is not None:
            table = REGMAP.tables["COEF"]
            rows = [list(map(int, row)) for row in setup.tables["COEF"]]
            for phase in range(16):
                for tap in range(4):
                    if shadow["COEF"] is None or shadow["COEF"][phase][tap] != rows[phase][tap]:
                        writes.append((table.offset + (4 * phase + tap) * table.stride,
                                       rows[phase][tap] & 0xFFFF))
            shadow["COEF"] = rows
        if setup.holdoff is not None and shadow["HOLDOFF"] != setup.holdoff:
            writes.append((REGMAP.addr("HOLDOFF"), setup.holdoff))
            shadow["HOLDOFF"] = setup.holdoff
        for name, value in setup.regs.items():
            writes.append((REGMAP.addr(name), value))
        if push:
            writes.append((REGMAP.addr("DESC_PUSH"), 1))

        write = self.writers[position]
        if write is not None:
            for addr, value in writes:
                if write(addr, value) is False:
                    self.forget()
                    raise HostError(f"write of 0x{value:08x} to 0x{addr:03x} failed")
        return writes


def required_holdoff(models, depth, step=8):
    """Smallest hold-off that keeps every active read inside the buffer window.

    Raises HostError when no hold-off in range serves the line.
    """
    outputs = np.arange(0, depth, step)
    highest = -np.inf
    lowest = np.inf
    for model in models:
        tau = model.tau(outputs)
        active = model.active(outputs)
        if not np.any(active):
            continue
        excess = (tau - outputs[None, None, :])[active]
        highest = max(highest, float(excess.max()))
        lowest = min(lowest, float(excess.min()))
    if highest == -np.inf:
        return HOLDOFF_RESET
    holdoff = max(256, int(ceil(highest)) + GUARD_TOP + 2)
    if holdoff > GUARD_BOTTOM or lowest - 2 < holdoff - GUARD_BOTTOM:
        raise HostError(f"no hold-off fits delays from {lowest:.1f} to {highest:.1f} samples")
    return holdoff
