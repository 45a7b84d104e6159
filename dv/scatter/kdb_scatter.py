"""Point-scatterer echo simulator for the beamformer tests."""

import hashlib
import json
import os
from pathlib import Path

import numpy as np

SAMPLE_W = 14
FULL_SCALE = (1 << (SAMPLE_W - 1)) - 1
CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"
PHANTOM = json.loads((CASES / "cyst_phantom.json").read_text())
CYST_DEPTHS_MM = tuple(PHANTOM["cyst_depths_mm"])
CYST_RADIUS_MM = PHANTOM["cyst_radius_mm"]


def pulse(t_us, f0_mhz=5.0, cycles=2):
    """Hann-windowed sine burst of the given cycles, starting at t = 0."""
    length = cycles / f0_mhz
    inside = (t_us >= 0.0) & (t_us <= length)
    window = 0.5 - 0.5 * np.cos(2.0 * np.pi * t_us / length)
    return np.where(inside, window * np.sin(2.0 * np.pi * f0_mhz * t_us), 0.0)


def phantom(seed=1, lateral_mm=tuple(PHANTOM["lateral_mm"]), depth_mm=tuple(PHANTOM["depth_mm"]),
            density_per_mm2=PHANTOM["density_per_mm2"], cyst_depths_mm=CYST_DEPTHS_MM,
            cyst_x_mm=PHANTOM["cyst_x_mm"], cyst_radius_mm=CYST_RADIUS_MM, points=()):
    """Speckle with anechoic cysts, plus optional bright points.

    Returns scatterer positions (S, 2) in mm and amplitudes (S,).
    """
    rng = np.random.default_rng(seed)
    area = (lateral_mm[1] - lateral_mm[0]) * (depth_mm[1] - depth_mm[0])
    count = int(round(area * density_per_mm2))
    x = rng.uniform(lateral_mm[0], lateral_mm[1], count)
    z = rng.uniform(depth_mm[0], depth_mm[1], count)
    amplitude = rng.normal(0.0, 1.0, count)

    # Clear the cysts
    keep = np.ones(count, dtype=bool)
    for depth in cyst_depths_mm:
        keep &= (x - cyst_x_mm) ** 2 + (z - depth) ** 2 > cyst_radius_mm ** 2
    positions = np.stack([x[keep], z[keep]], axis=1)
    amplitude = amplitude[keep]

    # Add bright points
    if len(points):
        extra = np.asarray(points, dtype=float)
        positions = np.concatenate([positions, extra[:, :2]])
        amplitude = np.concatenate([amplitude, extra[:, 2]])
    return positions, amplitude


def echoes(elements_mm, scatterers_mm, amplitudes, samples, fs_mhz=40.0, c_mps=1540.0,
           source_mm=(0.0, 0.0), f0_mhz=PHANTOM["f0_mhz"], cycles=PHANTOM["cycles"],
           peak_fraction=PHANTOM["peak_fraction"], noise_lsb=0.0,
           seed=1, scale=None):
    """Echoes of every element, quantized to signed 14-bit.

    The transmit is a diverging wave from source_mm that leaves at line
    sample 0, so a scatterer at s reaches element e after
    (|s - source| + |s - e|) / c. Returns (samples, elements) int64 and the
    scale used, so that several lines can share one scale.
    """
    elements = np.asarray(elements_mm, dtype=float)
    scatterers = np.asarray(scatterers_mm, dtype=float)
    amplitudes = np.asarray(amplitudes, dtype=float)
    source = np.asarray(source_mm, dtype=float)
    samples_per_mm = fs_mhz * 1e3 / c_mps
    out = np.zeros((samples, len(elements)))

    # Two-way path in samples, scatterer by element
    transmit = np.linalg.norm(scatterers - source, axis=1)
    span = int(np.ceil(cycles / f0_mhz * fs_mhz)) + 2
    for first in range(0, len(scatterers), 512):
        part = slice(first, first + 512)
        receive = np.linalg.norm(scatterers[part, None, :] - elements[None, :, :], axis=2)
        arrival = (transmit[part, None] + receive) * samples_per_mm
        start = np.floor(arrival).astype(np.int64)
        weight = amplitudes[part, None] * np.ones_like(arrival)
        channel = np.broadcast_to(np.arange(len(elements))[None, :], arrival.shape)
        for offset in range(span):
            index = start + offset
            value = weight * pulse((index - arrival) / fs_mhz, f0_mhz, cycles)
            valid = (index >= 0) & (index < samples)
            np.add.at(out, (index[valid], channel[valid]), value[valid])

    # Add noise and quantize
    rng = np.random.default_rng(seed + 1000)
    if scale is None:
        peak = np.max(np.abs(out))
        scale = peak_fraction * FULL_SCALE / peak if peak > 0 else 1.0
    quantized = np.rint(out * scale + rng.normal(0.0, noise_lsb, out.shape) if noise_lsb else out * scale)
    return np.clip(quantized, -FULL_SCALE - 1, FULL_SCALE).astype(np.int64), scale


def cache_folder():
    folder = Path(os.environ.get("KDB_BUILD", Path(__file__).resolve().parents[2] / "build" / "env"))
    folder = folder / "scatter"
    folder.mkdir(parents=True, exist_ok=True)
    return folder


def cached_echoes(elements_mm, samples, fs_mhz, seed=1, c_mps=1540.0, source_mm=(0.0, 0.0),
                  phantom_args=None, **echo_args):
    """Echoes of the standard phantom, kept in the build folder by content."""
    elements = np.asarray(elements_mm, dtype=float)
    phantom_args = dict(phantom_args or {})
    key = json.dumps({"elements": np.round(elements, 9).tolist(), "samples": samples,
                      "fs": fs_mhz, "seed": seed, "c": c_mps, "source": list(source_mm),
                      "phantom": phantom_args, "echo": echo_args}, sort_keys=True)
    name = hashlib.sha1(key.encode()).hexdigest()[:16]
    path = cache_folder() / f"echo_{name}.npy"
    if path.exists():
        return np.load(path)
    positions, amplitudes = phantom(seed=seed, **phantom_args)
    data, _scale = echoes(elements, positions, amplitudes, samples, fs_mhz, c_mps, source_mm,
                          seed=seed, **echo_args)
    np.save(path, data)
    return data
