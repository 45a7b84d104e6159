"""Kigoma-DBF color-flow slow-time simulator and float64 reference chain."""

from dataclasses import dataclass

import numpy as np

import kdb_cf_arith as ka

FULL_SCALE = 32767
VELOCITY_SCALE = 32768


@dataclass
class Scene:
    """Slow-time scene of one ensemble, every amplitude in input LSB (rms)."""
    clutter_db: float = 40.0
    clutter_rms: float = 2000.0
    clutter_phase: float = 0.02
    flow_rms: float = 64.0
    flow_phase: float = 0.5
    vessel_center: float = 0.5
    vessel_gates: int = 12
    noise_rms: float = 2.0


def simulate(rng, rounds, lines, beams, gates, scene=None):
    """Complex slow-time samples [N, L, B, D] and the flow phase of each gate.

    Clutter has a stationary part and a slowly moving part (phase advance
    clutter_phase rad per round), up to clutter_db above the flow, with a
    fixed magnitude so that it never saturates. Flow fills a vessel of
    vessel_gates gates with a parabolic profile whose peak advances
    flow_phase rad per round, a new speckle per beam and line.
    """
    scene = scene or Scene()
    shape = (lines, beams, gates)
    n = np.arange(rounds)[:, None, None, None]

    # Clutter
    clutter_amp = min(scene.flow_rms * 10 ** (scene.clutter_db / 20), 0.8 * FULL_SCALE)
    still = 0.7 * clutter_amp * np.exp(2j * np.pi * rng.random(shape))
    moving = 0.3 * clutter_amp * np.exp(2j * np.pi * rng.random(shape))
    drift = scene.clutter_phase * (0.5 + rng.random(shape))
    clutter = still[None] + moving[None] * np.exp(1j * drift[None] * n)

    # Flow across the vessel
    center = scene.vessel_center * gates
    radius = scene.vessel_gates / 2
    depth = np.arange(gates)
    r = (depth - center) / radius
    inside = np.abs(r) < 1
    phase = np.where(inside, scene.flow_phase * (1 - r * r), 0.0)
    speckle = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)
    flow = scene.flow_rms * speckle[None] * inside * np.exp(1j * phase * n)

    # Noise
    noise = scene.noise_rms * (rng.standard_normal((rounds,) + shape)
                               + 1j * rng.standard_normal((rounds,) + shape)) / np.sqrt(2)
    return clutter + flow + noise, phase


def quantize(samples):
    """16-bit I and Q, rounded and saturated."""
    i = np.clip(np.floor(samples.real + 0.5), -32768, 32767).astype(np.int64)
    q = np.clip(np.floor(samples.imag + 0.5), -32768, 32767).astype(np.int64)
    return i, q


def beats(x_i, x_q, interleave=True, beam_order=None):
    """Input beats (tdata, tid, tuser, tlast) of one ensemble [N, L, B, D], in firing order.

    With interleave the beams of a firing alternate beat by beat, as the
    slice sends them; otherwise each line is sent whole, in beam_order.
    """
    rounds, lines, beam_count, gates = x_i.shape
    out = []
    for n in range(rounds):
        for line in range(lines):
            order = list(range(beam_count)) if beam_order is None else list(beam_order)
            if interleave:
                for gate in range(gates):
                    for beam in order:
                        out.append((ka.pack_beat(x_i[n, line, beam, gate], x_q[n, line, beam, gate]),
                                    beam, int(gate == 0), int(gate == gates - 1)))
            else:
                for beam in order:
                    for gate in range(gates):
                        out.append((ka.pack_beat(x_i[n, line, beam, gate], x_q[n, line, beam, gate]),
                                    beam, int(gate == 0), int(gate == gates - 1)))
    return out


def stored(x_i, x_q):
    """Beats as the buffer holds them, [S, D, N] per part."""
    rounds, lines, beam_count, gates = x_i.shape
    order = (1, 2, 3, 0)
    s_i = np.transpose(x_i, order).reshape(lines * beam_count, gates, rounds)
    s_q = np.transpose(x_q, order).reshape(lines * beam_count, gates, rounds)
    return s_i, s_q


def float_chain(s_i, s_q, matrix, window):
    """Float64 estimates from stored beats [S, D, N] and the filter matrix [M, N].

    Returns velocity in output LSB, power as log2 of the mean |y|² and
    variance, all float, and the mean |y|² of each gate.
    """
    x = s_i.astype(np.float64) + 1j * s_q.astype(np.float64)
    y = x @ np.asarray(matrix, dtype=np.float64).T
    rows = y.shape[-1]
    r0 = np.sum(np.abs(y) ** 2, axis=-1)
    r1 = np.sum(y[..., 1:] * np.conj(y[..., :-1]), axis=-1)
    r0w, count = ka.window_sums(r0, window)
    r1w = ka.window_sums(r1.real, window)[0] + 1j * ka.window_sums(r1.imag, window)[0]
    mean = r0w / (rows * count)
    with np.errstate(divide="ignore", invalid="ignore"):
        velocity = np.angle(r1w) / np.pi * VELOCITY_SCALE
        power = np.log2(mean)
        variance = 1 - (np.abs(r1w) / (rows - 1)) / (r0w / rows)
    return dict(velocity=velocity, power=power, variance=variance, mean=mean)


def compare(fields, reference, floor=2.0 ** 10):
    """Errors of the fixed-point fields against the float chain, gates at or above floor.

    Returns the per-gate errors in the units of the targets (velocity as a
    fraction of full scale 2^16, power in log2 units, variance in units of
    one) and the mask of compared gates.
    """
    mask = reference["mean"] >= floor
    v_err = fields["velocity"] - reference["velocity"]
    v_err = (v_err + 32768) % 65536 - 32768
    p_err = fields["power"] / 1024.0 - reference["power"]
    var_ref = np.clip(reference["variance"], 0.0, 1.0)
    var_err = fields["variance"] / 65536.0 - var_ref
    return dict(velocity=np.abs(v_err) / 65536.0, power=np.abs(p_err),
                variance=np.abs(var_err), mask=mask)


VELOCITY_BOUND = 2.0 ** -12
VARIANCE_BOUND = 2.0 ** -10
POWER_BOUND = 2.0 ** -8
