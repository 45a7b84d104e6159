"""Kigoma-DBF transmit geometry in float64, from the physical probe description."""

from dataclasses import dataclass
from math import cos, floor, radians, sin

import numpy as np

CLOCK_HZ = 400e6
BOUNDARY_WINDOW = 1.0 / 64


# Place the elements in mm
def element_positions(geom="linear", pitch_mm=0.3, elements=64, radius_mm=None):
    """(x, z) of every element of the probe, z = 0 at the face centre."""
    offset = np.arange(elements, dtype=np.float64) - (elements - 1) / 2.0
    if geom in ("linear", "phased"):
        return offset * pitch_mm, np.zeros(elements)
    if geom == "convex":
        if radius_mm is None:
            raise ValueError("a convex probe needs radius_mm")
        angle = offset * pitch_mm / radius_mm
        return radius_mm * np.sin(angle), radius_mm * np.cos(angle) - radius_mm
    raise ValueError(f"unknown geometry {geom}")


def focus_point(geom, depth_mm, steer_deg, radius_mm=None, origin_mm=0.0):
    """Focus in mm: along the steered ray from the face centre (or origin_mm
    along x for a linear probe), or along the radial line of a convex probe."""
    theta = radians(steer_deg)
    if geom == "convex":
        reach = radius_mm + depth_mm
        return reach * sin(theta), reach * cos(theta) - radius_mm
    return origin_mm + depth_mm * sin(theta), depth_mm * cos(theta)


@dataclass
class FireTimes:
    times: np.ndarray
    active: np.ndarray
    t_ref: float


def fire_times(x_mm, z_mm, active, c_mps, mode="focused", focus=None, steer_deg=0.0,
               clock_hz=CLOCK_HZ):
    """Exact fire time of every element in clocks, the earliest active one at 0."""
    scale = clock_hz / (c_mps * 1e3)
    x_mm = np.asarray(x_mm, dtype=np.float64)
    z_mm = np.asarray(z_mm, dtype=np.float64)
    active = np.asarray(active, dtype=bool)
    if mode == "focused":
        distance = np.hypot(focus[0] - x_mm, focus[1] - z_mm)
        path = -scale * distance
    else:
        theta = radians(steer_deg)
        path = scale * (x_mm * sin(theta) + z_mm * cos(theta))
    # Keep t_ref at or above zero as the descriptor does. A plane-wave aperture that lies
    # wholly ahead along the wave then fires late by its own offset.
    t_ref = max(float(np.max(-path[active])), 0.0) if active.any() else 0.0
    return FireTimes(t_ref + path, active, t_ref)


# Apply the fire-time rounding rule
def allowed_clocks(time):
    """Clocks at which an element with exact time may fire."""
    nearest = floor(time + 0.5)
    fraction = time - floor(time)
    allowed = {nearest}
    if abs(fraction - 0.5) < BOUNDARY_WINDOW:
        allowed.add(floor(time) if nearest != floor(time) else floor(time) + 1)
    return allowed


def check_fire(time, clock):
    return clock in allowed_clocks(time)
