"""Estimate accuracy over random ensembles against the float64 chain."""

import os
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[3]
for folder in (HERE.parent, ROOT / "sw"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import kdb_cf_arith as ka  # noqa: E402
import kdb_cf_flowsim as fs  # noqa: E402
import kdb_cf_host as kh  # noqa: E402
import kdb_cf_model as km  # noqa: E402

ENSEMBLES = int(os.environ.get("CF_ENSEMBLES", "1000"))
SEED = int(os.environ.get("KDB_SEED", "1"))
FLOOR = 2.0 ** 10
THROUGH_MODEL_EVERY = 25


def random_case(rng, number):
    """Settings, filter and scene of one ensemble. Every fourth is M = 2, W = 1 at the floor."""
    floor_case = number % 4 == 0
    if floor_case:
        n = int(rng.integers(2, 17))
        spec = ("fir", [1.0]) if n == 2 else ("regression", n - 3)
        window = 1
        scene = fs.Scene(clutter_db=float(rng.uniform(40, 60)), flow_rms=float(rng.uniform(32, 40)),
                         flow_phase=float(rng.uniform(-3, 3)), vessel_gates=int(rng.integers(4, 40)),
                         noise_rms=float(rng.uniform(0.5, 4)), clutter_phase=0.0)
    else:
        n = int(rng.integers(2, 17))
        kind = rng.integers(0, 3)
        if n == 2:
            spec = ("fir", [1.0])
        elif kind == 0:
            spec = ("regression", int(rng.integers(0, n - 2)))
        elif kind == 1:
            taps = rng.uniform(-1, 1, size=int(rng.integers(1, n)))
            spec = ("fir", list(taps))
        else:
            rows = int(rng.integers(2, n + 1))
            spec = ("matrix", rng.uniform(-1.9, 1.9, size=(rows, n)) / np.sqrt(n))
        window = int(rng.integers(1, 9))
        scene = fs.Scene(clutter_db=float(rng.uniform(0, 60)), flow_rms=float(rng.uniform(16, 400)),
                         flow_phase=float(rng.uniform(-3.1, 3.1)),
                         clutter_phase=float(rng.uniform(0, 0.1)),
                         vessel_gates=int(rng.integers(3, 60)), noise_rms=float(rng.uniform(0.5, 20)))
    lines = int(rng.integers(1, 3))
    beams = int(rng.integers(1, 5))
    gates = int(rng.integers(8, 1 + min(256, 16384 // (n * lines * beams))))
    scene.vessel_center = float(rng.uniform(0.2, 0.8))
    return floor_case, n, spec, window, lines, beams, gates, scene


def gate_sums(values_i, values_q, slot, gate, window):
    """Exact R0 and R1 of one gate's clipped window, in Python integers, and its gate count."""
    before = (window - 1) // 2
    after = window - 1 - before
    gates = values_i.shape[1]
    r0 = re = im = 0
    count = 0
    for g in range(max(0, gate - before), min(gates, gate + after + 1)):
        a = [int(v) for v in values_i[slot, g]]
        b = [int(v) for v in values_q[slot, g]]
        r0 += sum(x * x + y * y for x, y in zip(a, b))
        re += sum(a[m] * a[m - 1] + b[m] * b[m - 1] for m in range(1, len(a)))
        im += sum(b[m] * a[m - 1] - a[m] * b[m - 1] for m in range(1, len(a)))
        count += 1
    return r0, re, im, count


def velocity_error(velocity, reference):
    return abs((velocity - reference + 32768) % 65536 - 32768) / 65536.0


def miss_causes(s_i, s_q, coef, rows, window, detail, reference, misses):
    """Velocity errors of missing gates with one rounding step at a time.

    rounded_y: y rounded to six fraction bits as the datapath does, the rest in
    float64. exact_y: y unrounded (the exact filter sums) through the specified
    estimator. Both against the float64 chain, whose y is unrounded.
    """
    matrix = np.asarray(coef[:rows, :s_i.shape[2]], dtype=np.int64)
    acc_i = s_i.astype(np.int64) @ matrix.T
    acc_q = s_q.astype(np.int64) @ matrix.T
    out = []
    for slot, gate in misses:
        ref = reference["velocity"][slot, gate]
        r0, re, im, count = gate_sums(detail["y_i"], detail["y_q"], slot, gate, window)
        rounded = np.angle(complex(re, im)) / np.pi * fs.VELOCITY_SCALE
        r0, re, im, count = gate_sums(acc_i, acc_q, slot, gate, window)
        exact = ka.estimate_gate(r0, re, im, count, rows, 0, 0)["velocity"]
        out.append(dict(fixed=velocity_error(detail["fields"]["velocity"][slot, gate], ref),
                        rounded_y=velocity_error(rounded, ref), exact_y=velocity_error(exact, ref),
                        variance=float(reference["variance"][slot, gate])))
    return out


def print_causes(causes, totals):
    bound = fs.VELOCITY_BOUND
    variance = np.array([item["variance"] for item in causes])
    high = totals["high_variance"]
    print(f"velocity misses by cause: {len(causes)} of {totals['floor_gates']} gates "
          f"({100 * len(causes) / totals['floor_gates']:.3f}%), float64 variance "
          f"{variance.min():.3f} to {variance.max():.3f} (median {np.median(variance):.3f}), "
          f"{high[1]} of the {high[0]} gates above 0.9 miss")
    for name, text in (("fixed", "the specified arithmetic"),
                       ("rounded_y", "y rounded to 6 fraction bits, the rest float64"),
                       ("exact_y", "y unrounded, the specified estimator")):
        errors = np.array([item[name] for item in causes])
        print(f"  velocity misses with {text}: {int(np.sum(errors > bound))} of {len(causes)}, "
              f"errors {errors.min() * 4096:.2f} to {errors.max() * 4096:.2f} x 2^-12")


def test_estimates_over_random_ensembles():
    rng = np.random.default_rng(SEED)
    totals = dict(gates=0, floor_gates=0, velocity=0, power=0, variance=0, m2_w1_floor_gates=0,
                  m2_w1_velocity=0)
    worst = dict(velocity=0.0, power=0.0, variance=0.0)
    misses = []
    causes = []
    totals["high_variance"] = [0, 0]
    for number in range(ENSEMBLES):
        floor_case, n, spec, window, lines, beams, gates, scene = random_case(rng, number)
        matrix = kh.filter_matrix(n, spec)
        rows = matrix.shape[0]
        coef = np.zeros((16, 16), dtype=np.int64)
        coef[:rows, :n] = kh.quantize(matrix)
        x, _ = fs.simulate(rng, n, lines, beams, gates, scene)
        x_i, x_q = fs.quantize(x)
        s_i, s_q = fs.stored(x_i, x_q)
        fault = np.zeros(lines * beams, dtype=np.int64)
        words, detail = ka.ensemble_words(s_i, s_q, coef, rows, window, 0, fault)

        # Check the model's own path on some ensembles
        if number % THROUGH_MODEL_EVERY == 0:
            model = km.CfModel()
            host = kh.CfHost(kh.ModelBus(model))
            host.ensemble(n=n, m=rows, beams=beams, lines=lines, gates=gates,
                          filter=("matrix", coef[:rows, :n]), window=window)
            model.push(fs.beats(x_i, x_q))
            assert [beat.data for beat in model.expected] == [int(w) for w in words.ravel()]

        reference = fs.float_chain(s_i, s_q, coef[:rows, :n] / kh.COEF_ONE, window)
        errors = fs.compare(detail["fields"], reference, FLOOR)
        mask = errors["mask"]
        totals["gates"] += mask.size
        totals["floor_gates"] += int(mask.sum())
        for name, bound in (("velocity", fs.VELOCITY_BOUND), ("power", fs.POWER_BOUND),
                            ("variance", fs.VARIANCE_BOUND)):
            values = errors[name][mask]
            if values.size:
                worst[name] = max(worst[name], float(values.max()))
            bad = np.argwhere(mask & (errors[name] > bound))
            totals[name] += len(bad)
            for slot, gate in bad[:3]:
                misses.append(f"ensemble {number} N {n} M {rows} W {window} slot {slot} gate "
                              f"{gate}: {name} error {errors[name][slot, gate]:.3g} above "
                              f"{bound:.3g}, mean power {reference['mean'][slot, gate]:.1f}, variance "
                              f"{reference['variance'][slot, gate]:.3f}")
        # Split each velocity miss into its rounding steps
        missed = mask & (errors["velocity"] > fs.VELOCITY_BOUND)
        high = mask & (reference["variance"] > 0.9)
        totals["high_variance"][0] += int(high.sum())
        totals["high_variance"][1] += int(np.sum(high & missed))
        if missed.any():
            causes += miss_causes(s_i, s_q, coef, rows, window, detail, reference,
                                  np.argwhere(missed))
        if floor_case:
            totals["m2_w1_floor_gates"] += int(mask.sum())
            totals["m2_w1_velocity"] += int(np.sum(mask & (errors["velocity"] > fs.VELOCITY_BOUND)))
    print(f"\n{ENSEMBLES} ensembles, {totals['gates']} gates, {totals['floor_gates']} at or above "
          f"2^10 LSB² ({totals['m2_w1_floor_gates']} of them at M = 2, W = 1 near the floor, "
          f"{totals['m2_w1_velocity']} velocity misses there)")
    print(f"worst velocity error {worst['velocity'] * 4096:.3f} x 2^-12 of full scale, "
          f"power {worst['power'] * 256:.3f} x 2^-8, variance {worst['variance'] * 1024:.3f} x 2^-10")
    print(f"misses: velocity {totals['velocity']}, power {totals['power']}, "
          f"variance {totals['variance']}")
    if causes:
        print_causes(causes, totals)
    for line in misses[:40]:
        print("  miss " + line)
    assert totals["floor_gates"] > 0
    assert totals["m2_w1_floor_gates"] > 0
    assert not misses, (f"{totals['velocity']} velocity, {totals['power']} power and "
                        f"{totals['variance']} variance misses of {totals['floor_gates']} gates")
