"""Kigoma-DBF probe geometry and float64 geometric delay model.

Coordinates are in millimetres, x along the array and z into the body. The
probe has ``elements`` elements, centred on x = 0. A slice at position p
takes the global elements 64p to 64p + 63 (``channels`` per slice).

* ``Probe(geom, pitch_mm, elements, radius_mm=None)``: ``positions()`` and
  ``normals()`` give (elements, 2) arrays. Phased and linear probes are flat
  at z = 0 with normal (0, 1). A convex probe lies on an arc of radius R whose
  centre is at (0, -R), so the middle of the arc touches z = 0, and each
  element's outward normal points away from the centre.
* ``beam_geometry(probe, steer_deg, ...)``: per-beam origins (mm) and unit
  directions (sin, cos) for the three probe kinds.
* ``GeometricModel``: unclamped float64 read positions
  tau_jb(n) = t_b/16 + n/2 + |F_b(n) - e_j| in samples, with
  F_b(n) = O_b + (n/2) u_b, plus the float aperture and facing tests.
"""

import numpy as np

GEOMETRIES = ("phased", "linear", "convex")


class Probe:
    def __init__(self, geom="phased", pitch_mm=0.308, elements=64, radius_mm=None):
        if geom not in GEOMETRIES:
            raise ValueError(f"unknown geometry {geom!r}")
        if geom == "convex" and not radius_mm:
            raise ValueError("a convex probe needs radius_mm")
        self.geom = geom
        self.pitch_mm = float(pitch_mm)
        self.elements = int(elements)
        self.radius_mm = float(radius_mm) if geom == "convex" else None

    def element_offsets(self):
        """Signed distance of each element from the middle, along the face."""
        return (np.arange(self.elements) - (self.elements - 1) / 2.0) * self.pitch_mm

    def element_angles(self):
        """Angle of each element's normal from the z axis (radians)."""
        if self.geom != "convex":
            return np.zeros(self.elements)
        return self.element_offsets() / self.radius_mm

    def positions(self):
        offsets = self.element_offsets()
        if self.geom != "convex":
            return np.stack([offsets, np.zeros_like(offsets)], axis=1)
        angles = self.element_angles()
        radius = self.radius_mm
        return np.stack([radius * np.sin(angles), radius * np.cos(angles) - radius], axis=1)

    def normals(self):
        angles = self.element_angles()
        return np.stack([np.sin(angles), np.cos(angles)], axis=1)

    def slice_elements(self, position, channels=64):
        """Global indices, positions and normals of a slice's channels.

        Channels beyond the probe's last element get ``present`` False.
        """
        index = position * channels + np.arange(channels)
        present = index < self.elements
        positions = np.zeros((channels, 2))
        normals = np.zeros((channels, 2))
        positions[present] = self.positions()[index[present]]
        normals[present] = self.normals()[index[present]]
        return index, positions, normals, present


def beam_geometry(probe, steer_deg, beam_x_mm=None):
    """Origins (B, 2) in mm and directions (B, 2) as (sin, cos).

    * phased: every origin at the array centre, direction steered by
      ``steer_deg``.
    * linear: origin on the face at ``beam_x_mm`` (one value per beam),
      direction steered by ``steer_deg`` from the normal.
    * convex: ``beam_x_mm`` is the arc length from the middle of the face,
      the origin is the point of the arc there and the direction is the
      local normal turned by ``steer_deg``.

    Without ``beam_x_mm``, linear and convex beams are one pitch apart and
    centred on the middle of the face.
    """
    steer = np.radians(np.atleast_1d(np.asarray(steer_deg, dtype=float)))
    beams = len(steer)
    if beam_x_mm is None:
        beam_x_mm = (np.arange(beams) - (beams - 1) / 2.0) * probe.pitch_mm
    beam_x_mm = np.broadcast_to(np.asarray(beam_x_mm, dtype=float), (beams,))
    if probe.geom == "phased":
        origins = np.zeros((beams, 2))
        angles = steer
    elif probe.geom == "linear":
        origins = np.stack([beam_x_mm, np.zeros(beams)], axis=1)
        angles = steer
    else:
        radius = probe.radius_mm
        arc = beam_x_mm / radius
        origins = np.stack([radius * np.sin(arc), radius * np.cos(arc) - radius], axis=1)
        angles = arc + steer
    directions = np.stack([np.sin(angles), np.cos(angles)], axis=1)
    return origins, directions


class GeometricModel:
    """Float64 reference for the read positions of one slice and line.

    ``elements_mm`` (J, 2), ``normals`` (J, 2), ``origins_mm`` (B, 2),
    ``directions`` (B, 2), ``scale`` in samples per mm, ``t_start`` (B,) in
    1/16 samples (the register values), ``fnum`` (None in fixed-aperture
    mode) or ``half_aperture`` in samples.
    """

    def __init__(self, elements_mm, normals, origins_mm, directions, scale, t_start,
                 fnum=None, half_aperture=None, present=None):
        self.elements = np.asarray(elements_mm, dtype=float) * scale
        self.normals = np.asarray(normals, dtype=float)
        self.origins = np.asarray(origins_mm, dtype=float) * scale
        self.directions = np.asarray(directions, dtype=float)
        self.t_start = np.asarray(t_start, dtype=float)
        self.fnum = fnum
        self.half_aperture = half_aperture
        if present is None:
            present = np.ones(len(self.elements), dtype=bool)
        self.present = np.asarray(present, dtype=bool)

    def focal_offsets(self, n):
        """F_b(n) - e_j as (J, B, len(n), 2) in samples."""
        n = np.atleast_1d(np.asarray(n, dtype=float))
        focus = self.origins[:, None, :] + 0.5 * n[None, :, None] * self.directions[:, None, :]
        return focus[None, :, :, :] - self.elements[:, None, None, :]

    def tau(self, n):
        """Unclamped read positions (J, B, len(n)) in samples."""
        n = np.atleast_1d(np.asarray(n, dtype=float))
        distance = np.linalg.norm(self.focal_offsets(n), axis=-1)
        return self.t_start[None, :, None] / 16.0 + 0.5 * n[None, None, :] + distance

    def lateral(self):
        """Lateral offset l_jb of each element from the beam axis (J, B)."""
        delta = self.origins[None, :, :] - self.elements[:, None, :]
        return delta[..., 1] * self.directions[None, :, 0] - delta[..., 0] * self.directions[None, :, 1]

    def inside(self, n):
        n = np.atleast_1d(np.asarray(n, dtype=float))
        lateral = self.lateral()[:, :, None]
        if self.fnum is not None:
            return np.abs(4.0 * self.fnum * lateral) <= n[None, None, :]
        return np.broadcast_to(np.abs(lateral) <= self.half_aperture,
                               lateral.shape[:2] + (len(n),))

    def facing(self, n):
        offsets = self.focal_offsets(n)
        dot = offsets[..., 0] * self.normals[:, None, None, 0] + offsets[..., 1] * self.normals[:, None, None, 1]
        return dot > 0

    def active(self, n):
        return self.inside(n) & self.facing(n) & self.present[:, None, None]
