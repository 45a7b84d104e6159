"""Kigoma-DBF color-flow arithmetic."""

from math import atan, log2, pi, sqrt

import numpy as np

# Widths and constants of the datapath
SAMPLE_W = 16
COEF_W = 16
COEF_FRAC = 14
Y_W = 28
Y_FRAC = 6
Y_SHIFT = COEF_FRAC - Y_FRAC
R_W = 64
CORDIC_STAGES = 16
CORDIC_W = 34
NORM_MSB = 29
ANGLE_W = 20
LOG_FRAC = 16
EXP_SHIFT_MAX = 17
POWER_MAX = 65535
VARIANCE_MAX = 65535

ATAN_LISTED = (131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81, 41,
               20, 10, 5)
K_LOG_LISTED = 47162


def round_half_up(value):
    return int(np.floor(value + 0.5))


# Build the tables from their definitions
ATAN = tuple(round_half_up(atan(2.0 ** -i) * 2 ** 19 / pi) for i in range(CORDIC_STAGES))
LOG_TABLE = tuple(round_half_up(log2(1 + j / 64) * 2 ** 16) for j in range(65))
EXP_TABLE = tuple(round_half_up(2 ** (j / 64) * 2 ** 16) for j in range(65))
_GAIN = 1.0
for _i in range(CORDIC_STAGES):
    _GAIN *= sqrt(1 + 2.0 ** (-2 * _i))
K_LOG = round_half_up(log2(_GAIN) * 2 ** 16)
assert ATAN == ATAN_LISTED, "CORDIC angle table differs from the listed values"
assert K_LOG == K_LOG_LISTED, "CORDIC gain constant differs from the listed value"
assert LOG_TABLE[0] == 0 and LOG_TABLE[64] == 65536
LOG_NP = np.array(LOG_TABLE, dtype=np.int64)
EXP_NP = np.array(EXP_TABLE, dtype=np.int64)
ATAN_NP = np.array(ATAN, dtype=np.int64)


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack_beat(i, q):
    return (int(i) & 0xFFFF) | (int(q) & 0xFFFF) << 16


def unpack_beat(word):
    return to_signed(word, 16), to_signed(word >> 16, 16)


def pack_out(velocity, power, variance, zero, below, fault):
    return ((int(velocity) & 0xFFFF) | (int(power) & 0xFFFF) << 16
            | (int(variance) & 0xFFFF) << 32 | int(zero) << 48 | int(below) << 49
            | int(fault) << 50)


def unpack_out(word):
    return dict(velocity=to_signed(word, 16), power=(word >> 16) & 0xFFFF,
                variance=(word >> 32) & 0xFFFF, zero=(word >> 48) & 1, below=(word >> 49) & 1,
                fault=(word >> 50) & 1, rest=word >> 51)


# Scalar reference, one gate in Python integers
def log2_fixed(value):
    """LOG2 of an integer of at least 1, unsigned Q6.16."""
    assert value >= 1
    q = value.bit_length() - 1
    f = (value >> (q - 16)) & 0xFFFF if q >= 16 else (value << (16 - q)) & 0xFFFF
    j, r = f >> 10, f & 1023
    return (q << 16) + LOG_TABLE[j] + (((LOG_TABLE[j + 1] - LOG_TABLE[j]) * r + 512) >> 10)


def cordic(x0, y0):
    """Vectoring CORDIC: final x and the angle z modulo 2^20."""
    if x0 < 0:
        x, y, z = -x0, -y0, 1 << 19
    else:
        x, y, z = x0, y0, 0
    for i in range(CORDIC_STAGES):
        d = 1 if y >= 0 else -1
        x, y, z = x + d * (y >> i), y - d * (x >> i), z + d * ATAN[i]
        assert -(1 << (CORDIC_W - 1)) <= x < (1 << (CORDIC_W - 1))
        assert -(1 << (CORDIC_W - 1)) <= y < (1 << (CORDIC_W - 1))
    return x, z % (1 << ANGLE_W)


def estimate_gate(r0, r1_re, r1_im, count, rows, threshold, fault):
    """Output fields of one gate from its window sums."""
    if r0 == 0:
        return dict(velocity=0, power=0, variance=0, zero=1, below=int(threshold > 0),
                    fault=int(fault))
    p_log = log2_fixed(r0) - log2_fixed(rows * count) - (12 << 16)
    power = 0 if p_log <= 0 else min(POWER_MAX, (p_log + 32) >> 6)
    if r1_re == 0 and r1_im == 0:
        velocity, variance = 0, VARIANCE_MAX
    else:
        p = (abs(r1_re) | abs(r1_im)).bit_length() - 1
        if p >= NORM_MSB:
            x0, y0 = r1_re >> (p - NORM_MSB), r1_im >> (p - NORM_MSB)
        else:
            x0, y0 = r1_re << (NORM_MSB - p), r1_im << (NORM_MSB - p)
        assert -(1 << 30) <= x0 < (1 << 30) and -(1 << 30) <= y0 < (1 << 30)
        x, z = cordic(x0, y0)
        velocity = to_signed(((z + 8) % (1 << ANGLE_W)) >> 4, 16)
        l1 = log2_fixed(x) + ((p - NORM_MSB) << 16) - K_LOG
        d = l1 - log2_fixed(rows - 1) - log2_fixed(r0) + log2_fixed(rows)
        if d >= 0:
            variance = 0
        elif d < -(EXP_SHIFT_MAX << 16):
            variance = VARIANCE_MAX
        else:
            e = d >> 16
            u = d - (e << 16)
            j, r = u >> 10, u & 1023
            exp = EXP_TABLE[j] + (((EXP_TABLE[j + 1] - EXP_TABLE[j]) * r + 512) >> 10)
            ratio = (exp + (1 << (-e - 1))) >> (-e)
            variance = min(VARIANCE_MAX, max(0, 65536 - ratio))
    return dict(velocity=velocity, power=power, variance=variance, zero=0,
                below=int(power < threshold), fault=int(fault))


# Vectorized datapath in int64, exact within the stated bounds
def bit_length(values):
    """Bit length of each nonnegative int64."""
    values = np.asarray(values, dtype=np.int64).copy()
    out = np.zeros(values.shape, dtype=np.int64)
    for shift in (32, 16, 8, 4, 2, 1):
        big = values >= (np.int64(1) << shift)
        out[big] += shift
        values[big] >>= shift
    return out + (values > 0)


def log2_array(values):
    values = np.asarray(values, dtype=np.int64)
    assert np.all(values >= 1)
    q = bit_length(values) - 1
    right = np.maximum(q - 16, 0)
    left = np.maximum(16 - q, 0)
    f = ((values >> right) << left) & 0xFFFF
    j, r = f >> 10, f & 1023
    return (q << 16) + LOG_NP[j] + (((LOG_NP[j + 1] - LOG_NP[j]) * r + 512) >> 10)


def filter_gates(x_i, x_q, coef):
    """y of every gate: x_* int64 [..., N], coef int [M, N] signed Q2.14."""
    coef = np.asarray(coef, dtype=np.int64)
    acc_i = x_i.astype(np.int64) @ coef.T
    acc_q = x_q.astype(np.int64) @ coef.T
    y_i = (acc_i + (1 << (Y_SHIFT - 1))) >> Y_SHIFT
    y_q = (acc_q + (1 << (Y_SHIFT - 1))) >> Y_SHIFT
    limit = 1 << (Y_W - 1)
    assert np.all(np.abs(y_i) < limit) and np.all(np.abs(y_q) < limit), "y beyond 28 bits"
    return y_i, y_q


def autocorr(y_i, y_q):
    """R0 and R1 of every gate from y [..., M]."""
    r0 = np.sum(y_i * y_i + y_q * y_q, axis=-1)
    re = np.sum(y_i[..., 1:] * y_i[..., :-1] + y_q[..., 1:] * y_q[..., :-1], axis=-1)
    im = np.sum(y_q[..., 1:] * y_i[..., :-1] - y_i[..., 1:] * y_q[..., :-1], axis=-1)
    return r0, re, im


def window_sums(values, window):
    """Clipped window sums along the last axis (gates) and the gate counts."""
    before = (window - 1) // 2
    after = window - 1 - before
    gates = values.shape[-1]
    total = np.zeros_like(values)
    count = np.zeros(gates, dtype=np.int64)
    for offset in range(-before, after + 1):
        lo, hi = max(0, -offset), min(gates, gates - offset)
        total[..., lo:hi] += values[..., lo + offset:hi + offset]
        count[lo:hi] += 1
    return total, np.broadcast_to(count, values.shape)


def estimate_array(r0, re, im, count, rows, threshold, fault):
    """Output fields of many gates, arrays of one shape."""
    r0 = np.asarray(r0, dtype=np.int64)
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    count = np.asarray(count, dtype=np.int64)
    fault = np.broadcast_to(np.asarray(fault, dtype=np.int64), r0.shape)
    assert np.all(r0 >= 0) and np.all(r0 < (1 << 62))
    zero = r0 == 0
    safe_r0 = np.where(zero, 1, r0)

    # Power
    p_log = log2_array(safe_r0) - log2_array(rows * count) - (12 << 16)
    power = np.where(p_log <= 0, 0, np.minimum(POWER_MAX, (p_log + 32) >> 6))

    # Normalize R1
    none = (re == 0) & (im == 0)
    mag = np.abs(re) | np.abs(im)
    p = bit_length(np.where(none, 1, mag)) - 1
    right = np.maximum(p - NORM_MSB, 0)
    left = np.maximum(NORM_MSB - p, 0)
    x = (re >> right) << left
    y = (im >> right) << left

    # CORDIC
    flip = x < 0
    x = np.where(flip, -x, x)
    y = np.where(flip, -y, y)
    z = np.where(flip, np.int64(1 << 19), np.int64(0))
    for i in range(CORDIC_STAGES):
        d = np.where(y >= 0, 1, -1)
        x, y, z = x + d * (y >> i), y - d * (x >> i), z + d * ATAN_NP[i]
    z = z % (1 << ANGLE_W)
    velocity = (((z + 8) % (1 << ANGLE_W)) >> 4).astype(np.int64)
    velocity = np.where(velocity >= 32768, velocity - 65536, velocity)

    # Variance
    safe_x = np.where(none, 1, x)
    l1 = log2_array(safe_x) + ((p - NORM_MSB) << 16) - K_LOG
    d = l1 - log2_array(np.full(r0.shape, rows - 1)) - log2_array(safe_r0) + log2_array(
        np.full(r0.shape, rows))
    inside = (d < 0) & (d >= -(EXP_SHIFT_MAX << 16))
    d_in = np.where(inside, d, -1)
    e = d_in >> 16
    u = d_in - (e << 16)
    j, r = u >> 10, u & 1023
    exp = EXP_NP[j] + (((EXP_NP[j + 1] - EXP_NP[j]) * r + 512) >> 10)
    ratio = (exp + (np.int64(1) << (-e - 1))) >> (-e)
    variance = np.where(d >= 0, 0, np.where(inside, np.clip(65536 - ratio, 0, VARIANCE_MAX),
                                            VARIANCE_MAX))
    velocity = np.where(none, 0, velocity)
    variance = np.where(none, VARIANCE_MAX, variance)

    # Zero rule and flags
    velocity = np.where(zero, 0, velocity)
    power = np.where(zero, 0, power)
    variance = np.where(zero, 0, variance)
    below = (power < threshold).astype(np.int64)
    return dict(velocity=velocity, power=power, variance=variance, zero=zero.astype(np.int64),
                below=below, fault=fault)


def words_from_fields(fields):
    return ((fields["velocity"] & 0xFFFF) | (fields["power"] & 0xFFFF) << 16
            | (fields["variance"] & 0xFFFF) << 32 | fields["zero"] << 48
            | fields["below"] << 49 | fields["fault"] << 50)


def ensemble_words(x_i, x_q, coef, rows, window, threshold, fault):
    """Output words of one ensemble.

    x_* are int arrays [S, D, N] of the stored beats, coef the [16, 16] page
    (or its [M, N] corner), fault one bit per slot. Returns int64 words [S, D]
    and the intermediate sums for inspection.
    """
    slots, gates, rounds = x_i.shape
    matrix = np.asarray(coef, dtype=np.int64)[:rows, :rounds]
    y_i, y_q = filter_gates(x_i, x_q, matrix)
    r0, re, im = autocorr(y_i, y_q)
    r0w, count = window_sums(r0, window)
    rew, _ = window_sums(re, window)
    imw, _ = window_sums(im, window)
    fault_gates = np.broadcast_to(np.asarray(fault, dtype=np.int64)[:, None], (slots, gates))
    fields = estimate_array(r0w, rew, imw, count, rows, threshold, fault_gates)
    return words_from_fields(fields), dict(y_i=y_i, y_q=y_q, r0=r0w, re=rew, im=imw,
                                           count=count, fields=fields)
