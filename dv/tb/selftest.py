#!/usr/bin/env python3
"""Self-tests of the scatterer and the float reference, run without RTL."""

import sys
import time

import numpy as np

import kdb_ref
import kdb_scatter
from kdb_accuracy import (EXAMPLE_LINE, GEOMETRY_CASES, TARGET_DB, line_error, line_lambdas,
                          model_line, reference_line)
from kdb_geom import GeometricModel
from kdb_model import SliceModel

passed = 0
failed = 0


def check(condition, text):
    global passed, failed
    if condition:
        passed += 1
        print(f"PASS {text}", flush=True)
    else:
        failed += 1
        print(f"FAIL {text}", flush=True)


# Pulse and phantom
burst = kdb_scatter.pulse(np.linspace(0.0, 0.4, 401))
check(abs(burst[0]) < 1e-12 and abs(burst[-1]) < 1e-12, "pulse starts and ends at zero")
positions, amplitudes = kdb_scatter.phantom(seed=3)
again, _ = kdb_scatter.phantom(seed=3)
check(np.array_equal(positions, again), "phantom is deterministic for a seed")
inside = [np.sum((positions[:, 0]) ** 2 + (positions[:, 1] - depth) ** 2 < 4.0)
          for depth in kdb_scatter.CYST_DEPTHS_MM]
check(inside == [0, 0, 0], "cysts hold no scatterer")

# One point on the axis arrives at the two-way path time
elements = np.stack([np.linspace(-5, 5, 8), np.zeros(8)], axis=1)
point = np.array([[0.0, 10.0]])
echo, _ = kdb_scatter.echoes(elements, point, [1.0], 800, fs_mhz=40.0)
peak = np.argmax(np.abs(echo), axis=0)
arrival = (10.0 + np.hypot(elements[:, 0], 10.0)) * 40e3 / 1540.0
check(np.all((peak >= arrival) & (peak <= arrival + 16)), "point echo arrives at the two-way path time")
check(echo.max() <= 8191 and echo.min() >= -8192, "echoes fit signed 14 bits")

# Reference with every element at the origin reads sample n
zero = np.zeros((4, 2))
normals = np.tile([0.0, 1.0], (4, 1))
geometry = GeometricModel(zero, normals, np.zeros((1, 2)), np.array([[0.0, 1.0]]), 1.0, [0.0],
                          fnum=1.0)
samples = np.arange(64 * 4).reshape(64, 4) % 97
coef = np.zeros((16, 4))
coef[:, 1] = 16384
main = kdb_ref.delay_and_sum(samples, geometry, 64, 1, coef, [32768] * 128, fnum=1.0)
manual = 512.0 * samples[:64].sum(axis=1)
manual[0] = 0.0
check(np.allclose(main[0], manual), "delay and sum of co-located elements is the plain sum")

# Boxcar CIC of a constant settles at R^3 and the unit FIR passes it on
out = kdb_ref.baseband(np.full((1, 256), 1000.0), 4, 0, 0, 0, [0], [16384 if k == 15 else 0 for k in range(31)])
check(abs(out[0, -1].real - 1000.0 * 64 / 4) < 1e-6, "CIC gain R^3 and FIR shift of 2")

# Model against the reference on the requirements' example line, coherence off
start = time.time()
setup, echo_data, beats = model_line(**EXAMPLE_LINE)
error = line_error(reference_line(setup, echo_data), beats, setup)
print(f"example line: model against float reference {error:.1f} dB ({time.time() - start:.1f} s)",
      flush=True)
check(error <= TARGET_DB, f"example line: model at least 60 dB below signal ({error:.1f} dB)")

# The geometries of the top-level accuracy test, and a wide phased sector
cases = dict(GEOMETRY_CASES)
cases["phased, steered to 20 degrees"] = dict(EXAMPLE_LINE, steer_deg=(-20.0, -6.0, 6.0, 20.0),
                                               depth=1024)
for name, args in cases.items():
    start = time.time()
    setup, echo_data, beats = model_line(**args)
    if name == "linear_tie":
        # Every lambda / 4n is an integer at n = 1024, of both signs inside the clamp
        lam = line_lambdas(setup)
        quotient = lam // (4 * 1024)
        check(np.all(lam % (4 * 1024) == 0) and np.any((quotient > 0) & (quotient < 63))
              and np.any((quotient < 0) & (quotient > -64)),
              f"linear_tie: every element on an exact window index at n = 1024 "
              f"(lambda from {lam.min()} to {lam.max()})")
    if name == "fixed":
        # The fixed aperture leaves the edge elements out and keeps the centre in
        model = SliceModel()
        for addr, value in setup.writes[0]:
            model.apb_write(addr, value)
        model.period(np.zeros(64, dtype=np.int64), triggers_before=1)
        consts = model.lines[0].contexts.consts
        inside = int(consts["fixed_active"][:, :4].sum())
        check(model.lines[0].desc["ap_fixed"] == 1 and 0 < inside < 256,
              f"fixed: fixed-aperture mode with {inside} of 256 contexts inside")
    error = line_error(reference_line(setup, echo_data), beats, setup)
    print(f"{name}: {time.time() - start:.1f} s", flush=True)
    check(error <= TARGET_DB, f"{name}: model at least 60 dB below signal ({error:.1f} dB)")

print(f"{passed} passed, {failed} failed")
sys.exit(1 if failed else 0)
