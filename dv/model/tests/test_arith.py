# Fixed-point primitives against independent computations

from math import isqrt, sqrt, sin, pi

import numpy as np

import kdb_arith as ka
import reference


def test_round_half_up_and_saturate():
    assert ka.rnd(5, 1) == 3
    assert ka.rnd(-5, 1) == -2
    assert ka.rnd(-6, 2) == -1
    assert ka.rnd(7, 0) == 7
    assert ka.sat(1 << 20, 18) == ((1 << 17) - 1, True)
    assert ka.sat(-(1 << 17), 18) == (-(1 << 17), False)
    assert ka.sat(-(1 << 17) - 1, 18) == (-(1 << 17), True)


def test_delay_index_brackets_and_rounds():
    rng = np.random.default_rng(3)
    values = list(rng.integers(0, 1 << 48, 20000)) + list(range(0, 5000))
    values += [64 * (2 * d - 1) ** 2 + delta for d in range(1, 300) for delta in (-1, 0, 1)]
    for value in values:
        value = int(value)
        index = ka.delay_index(value)
        if value < 64:
            assert index == 0
            continue
        assert 64 * (2 * index - 1) ** 2 <= value < 64 * (2 * index + 1) ** 2
        # 16 d rounded half up, with d = sqrt(X) / 256
        assert abs(index - sqrt(value) / 16) <= 0.5 + 1e-9
    vector = ka.np_delay_index(np.array(values, dtype=np.int64))
    assert list(vector) == [ka.delay_index(int(v)) for v in values]


def test_recurrence_matches_exact_index():
    rng = np.random.default_rng(5)
    for _ in range(40):
        # Element and origin a few hundred samples apart, any direction
        offset = rng.uniform(-400, 400, 2)
        angle = rng.uniform(-pi / 4, pi / 4)
        a_value = offset[0] * np.sin(angle) + offset[1] * np.cos(angle)
        c_value = offset @ offset
        a_int = int(round(a_value * 65536))
        c_int = int(round(c_value * 65536))
        tracked, limited = ka.track_delay(c_int, a_int, 2000)
        exact = [ka.delay_index(c_int + n * a_int + 16384 * n * n) for n in range(2000)]
        assert limited == 0
        assert tracked == exact
        steps = np.diff(tracked)
        assert steps.min() >= -8 and steps.max() <= 8


def test_recurrence_limits_steps():
    tracked, limited = ka.track_delay(0, 40 * 65536, 50)
    exact = [ka.delay_index(n * 40 * 65536 + 16384 * n * n) for n in range(50)]
    assert limited > 0
    assert all(abs(b - a) <= 8 for a, b in zip(tracked, tracked[1:]))
    assert tracked[-1] <= exact[-1]


def test_window_index_exact_quotient():
    # Hand values: ties for positive and negative lambda, n = 0, clamps
    cases = {(24576, 192): 96, (-24576, 192): 32, (24576, 193): 95, (-24576, 193): 32,
             (24576, 191): 96, (-24576, 191): 31, (4, 1): 65, (-4, 1): 63, (3, 1): 64,
             (-3, 1): 63, (-1, 1): 63, (0, 1): 64, (256 * 7, 7): 127, (-256 * 7, 7): 0,
             (252 * 7, 7): 127, (-252 * 7, 7): 1, (0, 0): 64, (5, 0): 64, (-5, 0): 64,
             ((1 << 25) - 1, 1): 127, (-(1 << 25), 1): 0, (-(1 << 25), 1 << 17): 0,
             (1 << 23, 1 << 16): 96, (-(1 << 23), 1 << 16): 32}
    for (lam, n), window in cases.items():
        assert ka.window_index(lam, n) == window, (lam, n)
        assert int(ka.np_window_index(np.array([lam]), n)[0]) == window, (lam, n)
        assert reference.window_index(lam, n) == window, (lam, n)
    # Every multiple of 4n is a tie; sweep around them and compare with Fraction
    rng = np.random.default_rng(11)
    for n in list(range(0, 300)) + list(rng.integers(300, 1 << 16, 60)):
        n = int(n)
        span = 256 * max(n, 1) + 8
        lams = list(range(-span, span + 1, max(1, n))) + [4 * n * q + d for q in range(-66, 67)
                                                           for d in (-1, 0, 1)]
        lams += [int(v) for v in rng.integers(-(1 << 25), 1 << 25, 50)]
        vector = ka.np_window_index(np.array(lams, dtype=np.int64), n)
        for lam, value in zip(lams, vector):
            expected = reference.window_index(lam, n)
            assert ka.window_index(lam, n) == expected == int(value), (lam, n)
        inside = ka.np_inside(np.array(lams, dtype=np.int64), n)
        assert [bool(v) for v in inside] == [abs(lam) <= 256 * n for lam in lams]
    assert list(ka.np_inside(np.array([0, 1, -1]), 0)) == [True, False, False]


def test_lagrange_table_against_float_formula():
    table = ka.lagrange_table()
    assert table[0] == [0, 16384, 0, 0]
    for phase, row in enumerate(table):
        mu = phase / 16.0
        taps = (-mu * (mu - 1) * (mu - 2) / 6, (mu + 1) * (mu - 1) * (mu - 2) / 2,
                -(mu + 1) * mu * (mu - 2) / 2, (mu + 1) * mu * (mu - 1) / 6)
        for raw, tap in zip(row, taps):
            assert abs(raw - tap * 16384) <= 0.5
        assert abs(sum(row) - 16384) <= 2
    # Cubic Lagrange is exact for cubic polynomials at every phase
    samples = [(x / 4) ** 3 - x for x in range(-1, 3)]
    for phase, row in enumerate(table):
        mu = phase / 16.0
        value = sum(h * s for h, s in zip(row, samples)) / 16384
        assert abs(value - ((mu / 4) ** 3 - mu)) < 1e-3


def test_sine_table_and_nco():
    table = ka.SINE_TABLE
    assert len(table) == 1025
    assert table[0] == 0 and table[512] == 23170 and table[1024] == 32767
    assert table[1] == 50 and table[1023] == 32767 and table[1000] == 32745
    # No entry lies near a rounding half, so float64 decides every rounding
    exact = [32767 * sin(2 * pi * j / 4096) for j in range(1025)]
    assert min(abs(v - np.floor(v) - 0.5) for v in exact) > 1e-6
    assert list(table) == [int(np.floor(v + 0.5)) for v in exact]
    # Quarter-wave folding against the full wave, every index
    for index in range(4096):
        assert ka.nco_sin(index) == reference.nco_sin(index), index
        assert ka.nco_cos(index) == reference.nco_cos(index), index
    assert [ka.nco_sin(k) for k in (0, 1024, 2048, 3072)] == [0, 32767, 0, -32767]
    assert [ka.nco_cos(k) for k in (0, 1024, 2048, 3072)] == [32767, 0, -32767, 0]


def test_nco_index_rounds_phase():
    # Half a step rounds up, just below rounds down, the top wraps to 0
    assert ka.nco_index(0x0007FFFF, 0, 0) == 0
    assert ka.nco_index(0x00080000, 0, 0) == 1
    assert ka.nco_index(0x00180000, 0, 5) == 2
    assert ka.nco_index(0xFFF7FFFF, 0, 0) == 4095
    assert ka.nco_index(0xFFF80000, 0, 0) == 0
    assert ka.nco_index(0xFFF00000, 0x00100000, 1) == 0
    assert ka.nco_index(0, 0x80000000, 3) == 2048
    rng = np.random.default_rng(17)
    for _ in range(5000):
        phase, increment = (int(v) for v in rng.integers(0, 1 << 32, 2))
        n = int(rng.integers(0, 16384))
        assert ka.nco_index(phase, increment, n) == reference.nco_index(phase, increment, n)
        # Table value within half a step of the exact phase, plus the table rounding
        theta = 2 * pi * ((phase + n * increment) % (1 << 32)) / 2 ** 32
        index = ka.nco_index(phase, increment, n)
        bound = 32767 * pi / 4096 + 0.5
        assert abs(ka.nco_sin(index) - 32767 * sin(theta)) <= bound
        assert abs(ka.nco_cos(index) - 32767 * np.cos(theta)) <= bound


def test_rsqrt_against_float():
    for mantissa in range(1 << 14, 1 << 16, 37):
        value = isqrt((1 << 62) // mantissa)
        assert value == int(2 ** 31 / sqrt(mantissa)) or abs(value - 2 ** 31 / sqrt(mantissa)) < 1
    rng = np.random.default_rng(9)
    for _ in range(2000):
        value = int(rng.integers(1, 1 << 62)) >> int(rng.integers(0, 60))
        value = max(value, 1)
        exponent, q_value = ka.rsqrt_parts(value)
        assert abs(q_value / 2 ** (24 + exponent) - 1 / sqrt(value)) <= 2 ** -14 / sqrt(value)


def test_coherence_weight():
    rng = np.random.default_rng(11)
    for _ in range(500):
        a_values = rng.integers(-(1 << 28), 1 << 28, 16)
        b_values = a_values + rng.integers(-(1 << 26), 1 << 26, 16)
        sum_ab = int(sum(int(a) * int(b) for a, b in zip(a_values, b_values)))
        sum_aa = int(sum(int(a) ** 2 for a in a_values))
        sum_bb = int(sum(int(b) ** 2 for b in b_values))
        rho = sum_ab / sqrt(sum_aa * sum_bb)
        weight = ka.coherence_weight(sum_ab, sum_aa, sum_bb, 0)
        assert abs(weight - max(rho, 0) * 32768) <= 4
    # Identical A and B give one, less at most one LSB of truncation
    for value in (1, 2, 3, 100, 1 << 40, 123456789012345):
        assert ka.coherence_weight(value, value, value, 0) in (32767, 32768)
    # Empty window and negative correlation give epsilon
    assert ka.coherence_weight(0, 0, 55, 1638) == 1638
    assert ka.coherence_weight(-100, 100, 100, 1638) == 1638
    assert ka.coherence_weight(100, 100, 100, 32768) == 32768


def test_cic_against_boxcar_convolution():
    import kdb_model as km

    rng = np.random.default_rng(13)
    for decim in (2, 3, 4, 7, 16):
        inputs = rng.integers(-(1 << 17), 1 << 17, 40 * decim)
        # Reference: three boxcars of length R, then keep every R-th sample
        kernel = np.ones(decim, dtype=object)
        reference = np.array(inputs, dtype=object)
        for _ in range(3):
            reference = np.convolve(reference, kernel)[: len(inputs)]
        reference = reference[decim - 1::decim]
        state = km.BasebandState()
        combs = []
        for n, value in enumerate(inputs):
            state.integrate(int(value), 0)
            if (n + 1) % decim == 0:
                value3 = state.integrators[0][2]
                previous = state.combs[0]
                comb1 = value3 - previous[0]
                comb2 = comb1 - previous[1]
                combs.append(comb2 - previous[2])
                state.combs[0] = [value3, comb1, comb2]
        assert [int(v) for v in reference] == combs


def test_cic_dc_gain_and_fir_against_float():
    import kdb_model as km

    decim = 4
    shift = 6
    coefficients = [int(v) for v in np.random.default_rng(2).integers(-3000, 3000, 31)]
    state = km.BasebandState()
    level = 1 << 16
    outputs = []
    for n in range(60 * decim):
        state.integrate(level, -level)
        if (n + 1) % decim == 0:
            outputs.append(state.decimate(shift, coefficients)[:2])
    # Float reference: settled CIC output R^3 x / 2^shift, then the FIR sum
    settled = level * decim ** 3 / 2 ** shift
    expected = settled * sum(coefficients) / 2 ** 16
    assert abs(outputs[-1][0] - expected) <= 1
    assert abs(outputs[-1][1] + expected) <= 1
    # Full-scale DC for the longest line stays inside the integrator widths
    state = km.BasebandState()
    for _ in range(16384):
        state.integrate(-(1 << 17), (1 << 17) - 1)
    assert state.integrators[0][2] == -(1 << 17) * 16384 * 16385 * 16386 // 6
