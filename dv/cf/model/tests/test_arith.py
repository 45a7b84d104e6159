"""Datapath arithmetic against its definitions and float references."""

from math import atan2, log2, pi

import numpy as np
import pytest

import kdb_cf_arith as ka


def test_tables_follow_their_definitions():
    assert ka.ATAN == ka.ATAN_LISTED
    assert ka.K_LOG == 47162
    assert ka.LOG_TABLE[0] == 0 and ka.LOG_TABLE[64] == 65536
    assert ka.EXP_TABLE[0] == 65536 and ka.EXP_TABLE[64] == 131072
    assert ka.LOG_TABLE[32] == round(log2(1.5) * 65536)


def test_log2_exact_at_powers_of_two_and_close_elsewhere():
    for q in range(63):
        assert ka.log2_fixed(1 << q) == q << 16
    rng = np.random.default_rng(3)
    for value in rng.integers(1, 1 << 62, size=2000, dtype=np.int64):
        error = ka.log2_fixed(int(value)) / 65536 - log2(int(value))
        assert abs(error) < 1e-4
    for value in range(1, 300):
        assert abs(ka.log2_fixed(value) / 65536 - log2(value)) < 1e-4


def test_log2_array_matches_scalar():
    rng = np.random.default_rng(4)
    values = np.concatenate([rng.integers(1, 1 << 62, size=3000, dtype=np.int64),
                             np.arange(1, 70000, dtype=np.int64),
                             (np.int64(1) << np.arange(62)) - 1 + (np.arange(62) == 0)])
    vector = ka.log2_array(values)
    for value, result in zip(values[::7], vector[::7]):
        assert ka.log2_fixed(int(value)) == int(result)


def test_bit_length_array():
    values = np.array([0, 1, 2, 3, 255, 256, (1 << 62) - 1, 1 << 62, (1 << 63) - 1],
                      dtype=np.int64)
    assert list(ka.bit_length(values)) == [int(v).bit_length() for v in values]


def test_filter_rounds_half_up_to_six_fraction_bits():
    coef = np.array([[1 << 14, 0], [0, -(1 << 14)]])
    x = np.array([[[2, -2]]])
    y_i, _ = ka.filter_gates(x, x, coef)
    assert list(y_i[0, 0]) == [2 << 6, 2 << 6]
    # acc = x * H, a one-half step of y rounds up, also for negative values
    coef = np.array([[1, 0]])
    for value, expected in ((128, 1), (127, 0), (-128, 0), (-129, -1), (383, 1), (384, 2)):
        y_i, _ = ka.filter_gates(np.array([[[value, 0]]]), np.array([[[0, 0]]]), coef)
        assert y_i[0, 0, 0] == expected, value


def test_window_sums_clip_at_line_ends():
    values = np.arange(10, dtype=np.int64)[None, :]
    for window in range(1, 9):
        total, count = ka.window_sums(values, window)
        before = (window - 1) // 2
        after = window - 1 - before
        for gate in range(10):
            lo, hi = max(0, gate - before), min(9, gate + after)
            assert count[0, gate] == hi - lo + 1
            assert total[0, gate] == sum(range(lo, hi + 1))


def estimate_both(r0, re, im, count=1, rows=2, threshold=0, fault=0):
    scalar = ka.estimate_gate(r0, re, im, count, rows, threshold, fault)
    vector = ka.estimate_array(np.array([r0]), np.array([re]), np.array([im]),
                               np.array([count]), rows, threshold, np.array([fault]))
    assert {key: int(value[0]) for key, value in vector.items()} == scalar
    return scalar


def test_zero_rule_and_r1_zero():
    assert estimate_both(0, 0, 0, threshold=5) == dict(velocity=0, power=0, variance=0, zero=1,
                                                      below=1, fault=0)
    result = estimate_both(1 << 30, 0, 0)
    assert result["velocity"] == 0 and result["variance"] == 65535 and result["zero"] == 0


def test_velocity_at_pi_and_both_signs():
    assert estimate_both(1 << 40, -(1 << 39), 0)["velocity"] == -32768
    for angle in (0.1, 0.7, 1.5, 2.5, 3.1):
        for sign in (1, -1):
            re = int(1e12 * np.cos(sign * angle))
            im = int(1e12 * np.sin(sign * angle))
            velocity = estimate_both(1 << 41, re, im)["velocity"]
            assert abs(velocity - sign * angle / pi * 32768) <= 2


def test_scalar_and_vector_agree_on_random_sums():
    rng = np.random.default_rng(5)
    for _ in range(3000):
        scale = int(rng.integers(1, 61))
        r0 = int(rng.integers(1, 1 << scale, dtype=np.int64))
        mag = int(rng.integers(0, max(1, r0 >> int(rng.integers(0, 4))), dtype=np.int64))
        angle = rng.uniform(-pi, pi)
        re, im = int(mag * np.cos(angle)), int(mag * np.sin(angle))
        rows = int(rng.integers(2, 17))
        count = int(rng.integers(1, 9))
        estimate_both(r0, re, im, count, rows, int(rng.integers(0, 65536)), int(rng.integers(0, 2)))


def test_variance_and_power_against_float():
    rng = np.random.default_rng(6)
    for _ in range(2000):
        rows = int(rng.integers(2, 17))
        count = int(rng.integers(1, 9))
        r0 = int(rng.integers(1 << 20, 1 << 58, dtype=np.int64))
        ratio = rng.uniform(0.0, 1.0)
        mag = ratio * r0 * (rows - 1) / rows
        angle = rng.uniform(-pi, pi)
        re, im = int(mag * np.cos(angle)), int(mag * np.sin(angle))
        result = ka.estimate_gate(r0, re, im, count, rows, 0, 0)
        power = log2(r0 / (rows * count)) - 12
        assert abs(result["power"] / 1024 - power) <= 2 ** -9
        variance = 1 - (abs(complex(re, im)) / (rows - 1)) / (r0 / rows)
        assert abs(result["variance"] / 65536 - max(0.0, variance)) <= 2 ** -11
        if re or im:
            velocity = atan2(im, re) / pi * 32768
            error = (result["velocity"] - velocity + 32768) % 65536 - 32768
            assert abs(error) <= 2


def test_below_flag_compares_power_field():
    result = estimate_both(1 << 40, 1 << 30, 0, threshold=0)
    assert result["below"] == 0
    power = result["power"]
    assert estimate_both(1 << 40, 1 << 30, 0, threshold=power)["below"] == 0
    assert estimate_both(1 << 40, 1 << 30, 0, threshold=power + 1)["below"] == 1


@pytest.mark.parametrize("word", [0, 0x7FFF8000_0001FFFF, (1 << 51) - 1])
def test_out_word_fields_round_trip(word):
    fields = ka.unpack_out(word)
    assert ka.pack_out(fields["velocity"], fields["power"], fields["variance"], fields["zero"],
                       fields["below"], fields["fault"]) | fields["rest"] << 51 == word
