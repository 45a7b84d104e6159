# Scalar reference of the slice datapath, written from the specification

import math
from fractions import Fraction
from math import isqrt


def rnd(value, shift):
    return (value + (1 << (shift - 1))) // (1 << shift) if shift else value


def sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def constants(element, beam, scale, fnum, inv_h, ap_fixed):
    """Context constants of one element (x, z, nx, nz) and beam dict."""
    x_elem, z_elem, nx_elem, nz_elem = element
    dx = rnd((beam["origin_x"] - x_elem) * scale, 33)
    dz = rnd((beam["origin_z"] - z_elem) * scale, 33)
    sin_b, cos_b = beam["sin"], beam["cos"]
    result = {
        "a": rnd(dx * sin_b + dz * cos_b, 30),
        "c": rnd(dx * dx + dz * dz, 16),
        "l": rnd(dz * sin_b - dx * cos_b, 30),
        "alpha": rnd(dx * nx_elem + dz * nz_elem, 30),
        "beta": rnd(sin_b * nx_elem + cos_b * nz_elem, 44),
    }
    result["lam"] = sat(rnd(fnum * result["l"], 18), 26)
    result["nu"] = result["l"] * inv_h
    result["ap_fixed"] = ap_fixed
    return result


def window_index(lam, n):
    """64 + floor(lam / 4n) by exact rational arithmetic, clamped; 64 at n = 0."""
    if n == 0:
        return 64
    return min(max(64 + math.floor(Fraction(lam, 4 * n)), 0), 127)


def delay_index(x_value):
    if x_value < 64:
        return 0
    index = (isqrt(x_value) + 8) // 16
    # isqrt(X) / 16 rounded can be one off; settle on the bracket
    while 64 * (2 * index - 1) ** 2 > x_value:
        index -= 1
    while 64 * (2 * index + 1) ** 2 <= x_value:
        index += 1
    return index


def context_output(const, t_start, n, holdoff, enabled):
    """Clamped position, active and window index of one context at output n."""
    x_value = const["c"] + n * const["a"] + 16384 * n * n
    position = t_start + 8 * n + delay_index(x_value)
    m = n + holdoff
    clamped = min(max(position, 16 * (m - 1014)), 16 * (m - 10) + 15)
    if const["ap_fixed"]:
        inside = abs(const["nu"]) <= 1 << 47
        window = min(max(64 + (const["nu"] >> 41), 0), 127)
    else:
        inside = abs(const["lam"]) <= 256 * n
        window = window_index(const["lam"], n)
    facing = 2 * const["alpha"] + n * const["beta"] > 0
    candidate = enabled and inside and facing
    return clamped, candidate and clamped == position, window, candidate and clamped != position


def slice_sums(elem, desc, position, channels, n, holdoff, read_sample, coef, win):
    """Main, A and B sums of each beam at output n.

    ``read_sample(channel, line_sample)`` returns the sample or 0 outside the
    line's own range.
    """
    sums = []
    for beam in range(4):
        main_sum = a_sum = b_sum = 0
        fields = desc["beam"][beam]
        for channel in range(channels):
            const = constants([int(v) for v in elem[channel]], fields, desc["scale"], desc["fnum"],
                              desc["inv_h"], desc["ap_fixed"])
            clamped, active, window, _ = context_output(const, fields["t_start"], n, holdoff,
                                                        beam < desc["beams"])
            if not active:
                continue
            base = clamped // 16
            phase = clamped % 16
            acc = sum(int(coef[phase][tap]) * read_sample(channel, base - 1 + tap) for tap in range(4))
            value = sat(rnd(acc, 13), 16)
            main_sum += sat(rnd(value * int(win[window]), 7), 24)
            group = (position * channels + channel) >> desc["dax_log2g"]
            if group % 2:
                b_sum += value
            else:
                a_sum += value
        sums += [main_sum, a_sum, b_sum]
    return sums


def nco_index(phase, increment, n):
    """Phase of output n in 1/4096 turn, rounded half up, modulo 4096."""
    theta = (phase + n * increment) % (1 << 32)
    return ((2 * theta + (1 << 20)) // (1 << 21)) % 4096


def nco_sin(index):
    """Full-wave sine without quadrant folding, halves away from zero."""
    value = 32767 * math.sin(2 * math.pi * index / 4096)
    return int(math.copysign(math.floor(abs(value) + 0.5), value))


def nco_cos(index):
    value = 32767 * math.cos(2 * math.pi * index / 4096)
    return int(math.copysign(math.floor(abs(value) + 0.5), value))
