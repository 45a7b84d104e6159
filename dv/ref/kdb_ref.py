"""Float64 delay-and-sum and baseband reference."""

import numpy as np
from scipy import signal

MAIN_SCALE = 512.0
COEF_ONE = 16384.0
WIN_ONE = 32768.0
FIR_OUT_SCALE = 0.25
WIN_ENTRIES = 128


def read_positions(tau):
    """Float positions rounded half up to the 1/16-sample grid."""
    return np.floor(16.0 * tau + 0.5).astype(np.int64)


def window_index(geometry, n, fnum=None, inv_half=None):
    """Float window index (J, B, N) from the lateral offset."""
    lateral = geometry.lateral()[:, :, None]
    n = np.asarray(n, dtype=float)
    if fnum is not None:
        with np.errstate(divide="ignore", invalid="ignore"):
            position = np.where(n[None, None, :] > 0, 4.0 * fnum * lateral / np.maximum(n, 1.0), 0.0)
    else:
        position = np.broadcast_to(lateral * inv_half, lateral.shape[:2] + (len(n),))
    return np.clip(64 + np.floor(64.0 * position), 0, WIN_ENTRIES - 1).astype(np.int64)


def delay_and_sum(samples, geometry, depth, beams, coef, window, fnum=None, inv_half=None,
                  own_end=None):
    """Main sums (beams, depth) in the units of the slice's main sum.

    samples is (line samples, channels) from line sample 0. Taps before
    sample 0 or at or after own_end read zero. coef is (16, 4) signed Q1.14,
    window the 128 Q1.15 weights of the line's bank.
    """
    samples = np.asarray(samples, dtype=float)
    own_end = len(samples) if own_end is None else own_end
    n = np.arange(depth)
    tau = geometry.tau(n)[:, :beams, :]
    position = read_positions(tau)
    base = position >> 4
    phase = position & 15
    weights = np.asarray(coef, dtype=float)[phase] / COEF_ONE
    channel = np.arange(samples.shape[1])[:, None, None]
    interp = np.zeros(tau.shape)
    for tap in range(4):
        index = base - 1 + tap
        inside = (index >= 0) & (index < own_end)
        value = samples[np.clip(index, 0, len(samples) - 1), np.broadcast_to(channel, index.shape)]
        interp += weights[..., tap] * np.where(inside, value, 0.0)
    index = window_index(geometry, n, fnum, inv_half)[:, :beams, :]
    weight = np.asarray(window, dtype=float)[index] / WIN_ONE
    active = geometry.active(n)[:, :beams, :]
    return MAIN_SCALE * np.sum(np.where(active, weight * interp, 0.0), axis=0)


def baseband(main, decim, gain_shift, cic_shift, nco_inc, nco_phase, fir):
    """Mixing, CIC (boxcar cascade) and FIR of every beam. Returns complex (B, instants)."""
    main = np.atleast_2d(np.asarray(main, dtype=float))
    beams, depth = main.shape
    n = np.arange(depth)
    fir = np.asarray(fir, dtype=float) / COEF_ONE * FIR_OUT_SCALE
    instants = np.arange(decim - 1, depth, decim)
    if depth % decim:
        instants = np.append(instants, depth - 1)
    out = []
    for beam in range(beams):
        x = main[beam] / 2.0 ** gain_shift
        turns = ((int(nco_phase[beam]) + n.astype(object) * int(nco_inc)) % (1 << 32)).astype(float)
        theta = 2.0 * np.pi * turns / 2.0 ** 32
        mixed = x * np.cos(theta) - 1j * x * np.sin(theta)
        box = np.ones(decim)
        integrated = mixed
        for _stage in range(3):
            integrated = signal.lfilter(box, 1.0, integrated)
        decimated = integrated[instants] / 2.0 ** cic_shift
        out.append(signal.lfilter(fir, 1.0, decimated))
    return np.array(out)


def error_db(reference, measured):
    """Error energy relative to the reference energy, in dB."""
    reference = np.asarray(reference)
    measured = np.asarray(measured)
    error = np.sum(np.abs(reference - measured) ** 2)
    energy = np.sum(np.abs(reference) ** 2)
    if energy == 0:
        raise ValueError("the reference has no energy")
    if error == 0:
        return -np.inf
    return 10.0 * np.log10(error / energy)


def beats_to_iq(beats, beams):
    """Per-beam complex I/Q of one line from its stream beats."""
    values = [[] for _ in range(beams)]
    for beat in beats:
        tdata, tid = int(beat[0]), int(beat[1])
        i_value = (tdata & 0xFFFF) - ((tdata & 0x8000) << 1)
        q_value = ((tdata >> 16) & 0xFFFF) - (((tdata >> 16) & 0x8000) << 1)
        values[tid].append(complex(i_value, q_value))
    return [np.array(v) for v in values]
