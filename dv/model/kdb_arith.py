"""Kigoma-DBF fixed-point primitives.

Scalar helpers work on Python ints of any size. The ``np_`` variants work on
NumPy int64 arrays and are used only where every intermediate value is known
to stay below 2^62.
"""

from fractions import Fraction
from math import isqrt

import numpy as np

# Quarter-wave sine table and CIC integrator widths of the specification
SINE_ENTRIES = 1025
SINE_AMPLITUDE = 32767
CIC_WIDTHS = (32, 46, 58)


def rnd(value, shift):
    """Round half up and shift right by ``shift`` (arithmetic)."""
    if shift <= 0:
        return value << -shift
    return (value + (1 << (shift - 1))) >> shift


def np_rnd(value, shift):
    if shift <= 0:
        return value << -shift
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    """Saturate to a signed width. Returns (value, saturated)."""
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    if value > high:
        return high, True
    if value < low:
        return low, True
    return value, False


def np_sat(value, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    clipped = np.clip(value, low, high)
    return clipped, bool(np.any(clipped != value))


def fits(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


def to_signed(value, width):
    value &= (1 << width) - 1
    if value >> (width - 1):
        value -= 1 << width
    return value


def to_unsigned(value, width):
    return value & ((1 << width) - 1)


# Delay index


def delay_index(x_value):
    """D for one X: 0 below 64, else 64(2D-1)^2 <= X < 64(2D+1)^2."""
    if x_value < 64:
        return 0
    root = isqrt(x_value // 64)
    return (root + 1) // 2


def np_isqrt(values):
    """Exact floor square root of non-negative int64 values below 2^62."""
    values = np.asarray(values, dtype=np.int64)
    root = np.floor(np.sqrt(values.astype(np.float64))).astype(np.int64)
    # Correct the float estimate, which can be one off near squares
    for _ in range(2):
        high = root * root > values
        root = np.where(high, root - 1, root)
        low = (root + 1) * (root + 1) <= values
        root = np.where(low, root + 1, root)
    return root


def np_delay_index(x_values):
    x_values = np.asarray(x_values, dtype=np.int64)
    clipped = np.maximum(x_values, 0) // 64
    root = np_isqrt(clipped)
    return np.where(x_values < 64, 0, (root + 1) // 2)


def delay_error(x_value, index):
    """Tracking error E = X - 64(2D-1)^2."""
    return x_value - 64 * (2 * index - 1) ** 2


def delay_invariant(error, index):
    if index == 0:
        return error < 0
    return 0 <= error < 512 * index


def track_delay(c_int, a_int, outputs, max_step=8):
    """Delay index by the specified recurrence with trial steps.

    Returns the list of D for outputs 0..outputs-1 and the number of steps
    that had to be limited to +-max_step.
    """
    index = delay_index(c_int)
    error = delay_error(c_int, index)
    result = [index]
    limited = 0
    for n in range(outputs - 1):
        error += 16384 * (2 * n + 1) + a_int
        chosen = None
        for step in range(-max_step, max_step + 1):
            trial = index + step
            if trial < 0:
                continue
            trial_error = error + 64 * (2 * index - 1) ** 2 - 64 * (2 * trial - 1) ** 2
            if delay_invariant(trial_error, trial):
                chosen = step
                break
        if chosen is None:
            # Outside the step range: go as far as allowed towards the target
            x_next = error + 64 * (2 * index - 1) ** 2
            target = delay_index(x_next)
            chosen = max(-max_step, min(max_step, target - index))
            chosen = max(chosen, -index)
            limited += 1
        new_index = index + chosen
        error = error + 64 * (2 * index - 1) ** 2 - 64 * (2 * new_index - 1) ** 2
        index = new_index
        result.append(index)
    return result, limited


# Aperture and window index, F-number mode


def window_index(lam, n):
    """clamp(64 + floor(lam / 4n), 0, 127), floor toward minus infinity; 64 at n = 0."""
    if n == 0:
        return 64
    return min(max(64 + lam // (4 * n), 0), 127)


def np_window_index(lam, n):
    lam = np.asarray(lam, dtype=np.int64)
    if n == 0:
        return np.full(lam.shape, 64, dtype=np.int64)
    return np.clip(64 + np.floor_divide(lam, 4 * n), 0, 127)


def np_inside(lam, n):
    """|lam| <= 256 n; only lam = 0 at n = 0."""
    return np.abs(np.asarray(lam, dtype=np.int64)) <= 256 * n


# Interpolation coefficients


def round_half_away(value):
    """Round a Fraction to the nearest integer, halves away from zero."""
    if value >= 0:
        return int((value + Fraction(1, 2)).__floor__())
    return -int((-value + Fraction(1, 2)).__floor__())


def lagrange_table(phases=16, frac_bits=14):
    """Reset values of COEF as a list of ``phases`` rows of four ints."""
    table = []
    for phase in range(phases):
        mu = Fraction(phase, phases)
        taps = (
            -mu * (mu - 1) * (mu - 2) / 6,
            (mu + 1) * (mu - 1) * (mu - 2) / 2,
            -(mu + 1) * mu * (mu - 2) / 2,
            (mu + 1) * mu * (mu - 1) / 6,
        )
        table.append([round_half_away(tap * (1 << frac_bits)) for tap in taps])
    return table


# NCO


def sine_table():
    """T[j] = round(32767 sin(2 pi j / 4096)) for j in 0..1024, halves away from zero."""
    values = SINE_AMPLITUDE * np.sin(2.0 * np.pi * np.arange(SINE_ENTRIES) / 4096.0)
    return (np.sign(values) * np.floor(np.abs(values) + 0.5)).astype(np.int64)


SINE_TABLE = sine_table()


def nco_sin(index):
    quadrant = (index >> 10) & 3
    entry = index & 1023
    if quadrant == 0:
        return int(SINE_TABLE[entry])
    if quadrant == 1:
        return int(SINE_TABLE[1024 - entry])
    if quadrant == 2:
        return -int(SINE_TABLE[entry])
    return -int(SINE_TABLE[1024 - entry])


def nco_cos(index):
    return nco_sin((index + 1024) & 4095)


def nco_index(phase, increment, n):
    """Phase of output n rounded to the 12-bit table index."""
    return ((phase + n * increment + (1 << 19)) & 0xFFFFFFFF) >> 20


# Coherence


def rsqrt_parts(value):
    """Exponent e and q = floor(2^31 / sqrt(m)) for a positive sum."""
    exponent = (value.bit_length() - 1) // 2
    shift = 2 * exponent - 14
    mantissa = value >> shift if shift >= 0 else value << -shift
    assert (1 << 14) <= mantissa < (1 << 16)
    return exponent, isqrt((1 << 62) // mantissa)


def coherence_weight(sum_ab, sum_aa, sum_bb, eps):
    """Weight in Q1.15 from the three window sums."""
    if sum_aa == 0 or sum_bb == 0:
        return eps
    exp_aa, q_aa = rsqrt_parts(sum_aa)
    exp_bb, q_bb = rsqrt_parts(sum_bb)
    t_value = (sum_ab * q_aa) >> (exp_aa + exp_bb + 8)
    rho = min((t_value * q_bb) >> 25, 32768)
    return rho if rho >= eps else eps
