"""Delay generator reference: register encoding, exact integer model and float64 geometry."""

import math
from dataclasses import dataclass, field

import numpy as np

SLOTS = 8
WINDOW_LO = 1014
WINDOW_HI = 10


def sat(value, bits):
    """Two's complement saturation to a signed width."""
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def qsigned(value, frac, bits=32):
    """Host encoding of a physical value as a signed fixed-point register."""
    word = int(round(value * (1 << frac)))
    assert -(1 << (bits - 1)) <= word < (1 << (bits - 1)), (value, frac)
    return word


@dataclass
class Probe:
    """Physical description of one line on one slice, in millimetres."""
    elem_x: list            # slice elements, mm
    elem_z: list
    norm_x: list
    norm_z: list
    origin: list            # per beam (x, z) mm
    steer: list             # per beam angle, radians
    t_start: list           # per beam, 1/16 samples
    fs_mhz: float
    c_mps: float
    beams: int
    fnum: float = 1.0
    fixed_h: float = 0.0    # half aperture in samples, nonzero selects fixed mode
    dax_log2g: int = 0
    position: int = 0
    depth: int = 256
    holdoff: int = 512
    name: str = ""
    regs: dict = field(default_factory=dict)

    @property
    def scale(self):
        return self.fs_mhz * 1e6 / (self.c_mps * 1e3)


def encode(probe, cfg_beams):
    """Register values that the host writes for this line."""
    regs = {}
    regs["x"] = [qsigned(v, 23) for v in probe.elem_x]
    regs["z"] = [qsigned(v, 23) for v in probe.elem_z]
    regs["nx"] = [qsigned(v, 30) for v in probe.norm_x]
    regs["nz"] = [qsigned(v, 30) for v in probe.norm_z]
    regs["scale"] = int(round(probe.scale * (1 << 26)))
    regs["fnum"] = int(round(probe.fnum * 4096))
    regs["ap_fixed"] = 1 if probe.fixed_h > 0 else 0
    regs["inv_h"] = int(round((1 << 31) / probe.fixed_h)) if probe.fixed_h > 0 else 0
    regs["ox"], regs["oz"], regs["sin"], regs["cos"], regs["t_start"] = [], [], [], [], []
    for b in range(cfg_beams):
        k = min(b, len(probe.origin) - 1)
        regs["ox"].append(qsigned(probe.origin[k][0], 23))
        regs["oz"].append(qsigned(probe.origin[k][1], 23))
        regs["sin"].append(qsigned(math.sin(probe.steer[k]), 30))
        regs["cos"].append(qsigned(math.cos(probe.steer[k]), 30))
        regs["t_start"].append(probe.t_start[k])
    probe.regs = regs
    return regs


def desc_words(probe, cfg_beams):
    """The 24 descriptor words of the harness, in the harness layout."""
    r = probe.regs
    words = [0] * 24
    words[0] = (probe.beams << 8) | (r["ap_fixed"] << 12) | (probe.dax_log2g << 16)
    words[1] = probe.depth
    words[2] = r["scale"]
    words[3] = r["fnum"]
    words[4] = r["inv_h"]
    for b in range(cfg_beams):
        words[8 + 4 * b] = r["ox"][b] & 0xFFFFFFFF
        words[9 + 4 * b] = r["oz"][b] & 0xFFFFFFFF
        words[10 + 4 * b] = r["sin"][b] & 0xFFFFFFFF
        words[11 + 4 * b] = r["cos"][b] & 0xFFFFFFFF
    return words


def elem_words(probe):
    r = probe.regs
    words = []
    for j in range(len(r["x"])):
        words += [r["x"][j], r["z"][j], r["nx"][j], r["nz"][j]]
    return [w & 0xFFFFFFFF for w in words]


def context_map(channels, cfg_beams):
    """Channel and beam of every (slot, lane), as the harness streams them."""
    lanes = channels * cfg_beams // SLOTS
    chan = np.zeros((SLOTS, lanes), dtype=np.int64)
    beam = np.zeros((SLOTS, lanes), dtype=np.int64)
    for s in range(SLOTS):
        for e in range(lanes):
            chan[s, e] = e * (SLOTS // cfg_beams) + s // cfg_beams
            beam[s, e] = s % cfg_beams
    return chan, beam


def constants(probe, j, b):
    """Context constants of element j and beam b, exactly as the specification defines them."""
    r = probe.regs
    diff_x = r["ox"][b] - r["x"][j]
    diff_z = r["oz"][b] - r["z"][j]
    dx = (diff_x * r["scale"] + (1 << 32)) >> 33
    dz = (diff_z * r["scale"] + (1 << 32)) >> 33
    sin, cos = r["sin"][b], r["cos"][b]
    nx, nz = r["nx"][j], r["nz"][j]
    const = {}
    const["a"] = (dx * sin + dz * cos + (1 << 29)) >> 30
    const["c"] = (dx * dx + dz * dz + (1 << 15)) >> 16
    const["l"] = (dz * sin - dx * cos + (1 << 29)) >> 30
    const["alpha"] = (dx * nx + dz * nz + (1 << 29)) >> 30
    const["beta"] = (sin * nx + cos * nz + (1 << 43)) >> 44
    if r["ap_fixed"]:
        nu = const["l"] * r["inv_h"]
        const["fixed_active"] = abs(nu) <= (1 << 47)
        const["fixed_idx"] = min(127, max(0, 64 + (nu >> 41)))
        const["lambda"] = 0
    else:
        const["lambda"] = sat((r["fnum"] * const["l"] + (1 << 17)) >> 18, 26)
    g = 64 * probe.position + j
    const["dax_b"] = (g >> probe.dax_log2g) & 1
    const["enabled"] = b < probe.beams
    return const


def isqrt_vec(values):
    """Exact floor square root of non-negative int64 values below 2^52."""
    root = np.floor(np.sqrt(values.astype(np.float64))).astype(np.int64)
    root -= (root * root > values).astype(np.int64)
    root += ((root + 1) * (root + 1) <= values).astype(np.int64)
    return root


def delay_index(x):
    """D(n): 16 d rounded half up, from X = 65536 d^2, by exact square root."""
    q = np.where(x < 64, 0, x) >> 6
    return np.where(x < 64, 0, (isqrt_vec(q) + 1) >> 1)


def window_index(lam, n):
    """F-number window index: 64 + floor(lambda / 4n) clamped to the table, 64 at n = 0."""
    quotient = np.floor_divide(lam, 4 * np.maximum(n, 1))
    return np.where(n == 0, 64, np.clip(64 + quotient, 0, 127))


def context_table(probe, channels, cfg_beams):
    """Constants of every context as (slots, lanes) arrays."""
    chan, beam = context_map(channels, cfg_beams)
    lanes = chan.shape[1]
    fields = ["a", "c", "lambda", "alpha", "beta", "dax_b", "enabled"]
    table = {f: np.zeros((SLOTS, lanes), dtype=np.int64) for f in fields}
    table["fixed_active"] = np.zeros((SLOTS, lanes), dtype=bool)
    table["fixed_idx"] = np.zeros((SLOTS, lanes), dtype=np.int64)
    table["t_start"] = np.zeros((SLOTS, lanes), dtype=np.int64)
    for s in range(SLOTS):
        for e in range(lanes):
            const = constants(probe, int(chan[s, e]), int(beam[s, e]))
            for f in fields:
                table[f][s, e] = int(const[f])
            if probe.regs["ap_fixed"]:
                table["fixed_active"][s, e] = const["fixed_active"]
                table["fixed_idx"][s, e] = const["fixed_idx"]
            table["t_start"][s, e] = probe.regs["t_start"][beam[s, e]]
            assert const["c"] < 2**48
    table["chan"], table["beam"] = chan, beam
    return table


def otherwise_active(probe, table):
    """Enabled, inside the aperture and facing, before any clamp."""
    n = np.arange(probe.depth, dtype=np.int64)[:, None, None]
    facing = 2 * table["alpha"] + n * table["beta"] > 0
    if probe.regs["ap_fixed"]:
        inside = table["fixed_active"]
    else:
        inside = np.abs(table["lambda"]) <= 256 * n
    return (table["enabled"] != 0) & inside & facing


def expected(probe, table):
    """Bit-exact requests as an (outputs, slots, lanes) array of harness words, plus flags."""
    fixed_active, fixed_idx, t_start = table["fixed_active"], table["fixed_idx"], table["t_start"]
    chan, beam = table["chan"], table["beam"]
    n = np.arange(probe.depth, dtype=np.int64)[:, None, None]
    x = table["c"] + n * table["a"] + 16384 * n * n
    d = delay_index(x)
    pos = t_start + 8 * n + d
    m = n + probe.holdoff
    lo = 16 * (m - WINDOW_LO)
    hi = 16 * (m - WINDOW_HI) + 15
    pos_c = np.minimum(np.maximum(pos, lo), hi)
    clamped = pos_c != pos
    if probe.regs["ap_fixed"]:
        win = np.broadcast_to(fixed_idx, pos.shape)
    else:
        win = window_index(table["lambda"], n)
    otherwise = otherwise_active(probe, table)
    active = otherwise & ~clamped
    tap0 = (pos_c >> 4) - 1
    word = ((tap0 & 0x3FFFF) | ((pos_c & 15) << 18) | (active.astype(np.int64) << 22)
            | (win << 23) | (table["dax_b"] << 30) | (1 << 31))
    step = np.diff(d, axis=0)
    return {
        "word": word.astype(np.uint32),
        "pos_c": pos_c,
        "otherwise": otherwise,
        "clamped": clamped,
        "clamp_events": int(np.sum(np.any(otherwise & clamped, axis=2))),
        "step_out_of_range": int(np.sum((step < -8) | (step > 8))),
        "chan": chan,
        "beam": beam,
    }


def geometric(probe, chan, beam):
    """Float64 read position in samples from the physical values, with no clamp."""
    s = probe.scale
    n = np.arange(probe.depth, dtype=np.float64)[:, None, None]
    ex = np.asarray(probe.elem_x)[chan] * s
    ez = np.asarray(probe.elem_z)[chan] * s
    k = np.minimum(beam, len(probe.origin) - 1)
    ox = np.asarray([o[0] for o in probe.origin])[k] * s
    oz = np.asarray([o[1] for o in probe.origin])[k] * s
    theta = np.asarray(probe.steer)[k]
    tb = np.asarray(probe.t_start, dtype=np.float64)[k]
    fx = ox + 0.5 * n * np.sin(theta)
    fz = oz + 0.5 * n * np.cos(theta)
    return tb / 16.0 + 0.5 * n + np.hypot(fx - ex, fz - ez)
