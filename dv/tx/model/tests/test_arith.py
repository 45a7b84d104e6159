"""Delay arithmetic and waveform runs against float references."""

import random
from math import cos, hypot, radians, sin

import numpy as np
import pytest

import kdb_tx_geom as kg
import kdb_tx_host as kh
import kdb_tx_model as km

UNIT = 2.0 ** -17


def test_rnd_rounds_half_up_with_arithmetic_shift():
    assert km.rnd(3, 1) == 2
    assert km.rnd(-3, 1) == -1
    assert km.rnd(-1, 1) == 0
    assert km.rnd((5 << 16) + (1 << 15), 16) == 6
    assert km.rnd(-(1 << 15), 16) == 0
    assert km.rnd(-(1 << 15) - 1, 16) == -1


def test_descriptor_fields_round_trip():
    fields = dict(mode=1, waveform=3, trigger_enable=1, last_in_frame=1, repeats=255,
                  first_element=17, last_element=200, pri=1048575, trigger_offset=99,
                  t_ref=0xFFFFFFFF, scale=(1 << 26) - 1, term_x=-(1 << 26), term_z=(1 << 26) - 1)
    desc = km.Descriptor(km.pack_descriptor(**fields))
    for name, value in fields.items():
        assert getattr(desc, name) == value, name
    assert not desc.out_of_range()


@pytest.mark.parametrize("change", [dict(mode=2), dict(mode=3), dict(pri=511),
                                    dict(trigger_offset=600), dict(first_element=9, last_element=8)])
def test_out_of_range_descriptors(change):
    fields = dict(pri=600, trigger_offset=0, first_element=0, last_element=63)
    fields.update(change)
    assert km.Descriptor(km.pack_descriptor(**fields)).out_of_range()


def test_delays_against_float_reference():
    generator = random.Random(7)
    checked = 0
    for _ in range(300):
        x = [generator.randint(-(1 << 25), (1 << 25) - 1) // 4 for _ in range(64)]
        z = [generator.randint(-(1 << 22), 1 << 22) for _ in range(64)]
        disable = [int(generator.random() < 0.1) for _ in range(64)]
        c_mps = generator.uniform(1400, 1650)
        scale = round(400e6 / (c_mps * 1e3) * UNIT * 2 ** 34)
        if generator.random() < 0.5:
            fx = generator.randint(-(1 << 25), 1 << 25)
            fz = generator.randint(0, (1 << 26) - 1)
            t_ref = generator.randint(0, 70000 << 14)
            desc = km.Descriptor(km.pack_descriptor(mode=0, t_ref=t_ref, scale=scale, term_x=fx,
                                                    term_z=fz, last_element=255, pri=600))
            exact = [t_ref / 2 ** 14 - scale / 2 ** 34 * hypot(fx - xi, fz - zi)
                     for xi, zi in zip(x, z)]
        else:
            theta = radians(generator.uniform(-45, 45))
            a = round(scale * sin(theta))
            b = round(scale * cos(theta))
            t_ref = generator.randint(0, 70000 << 14)
            desc = km.Descriptor(km.pack_descriptor(mode=1, t_ref=t_ref, scale=scale, term_x=a,
                                                    term_z=b, last_element=255, pri=600))
            exact = [t_ref / 2 ** 14 + (a * xi + b * zi) / 2 ** 34 for xi, zi in zip(x, z)]
        delays = km.event_delays(desc, x, z, disable, 0)
        for i in range(64):
            if disable[i]:
                assert not delays.enabled[i] and delays.delay[i] == 0
                continue
            value = exact[i]
            if value < -0.5 or value >= 65535.5:
                assert delays.saturated[i]
                assert delays.delay[i] == (0 if value < 0 else 65535)
                continue
            if abs((value % 1) - 0.5) < 0.01:
                continue
            assert delays.delay[i] == int(np.floor(value + 0.5)), (i, value, delays.delay[i])
            checked += 1
        enabled = [d for d, e in zip(delays.delay, delays.enabled) if e]
        assert delays.largest == (max(enabled) if enabled else 0)
    print(f"{checked} element delays match the float reference")
    assert checked > 8000


def test_aperture_uses_global_index():
    desc = km.Descriptor(km.pack_descriptor(mode=1, first_element=130, last_element=140, pri=600,
                                            scale=1, term_x=0, term_z=0))
    zeros = [0] * 64
    for position in range(4):
        delays = km.event_delays(desc, zeros, zeros, zeros, position)
        expected = [130 <= 64 * position + i <= 140 for i in range(64)]
        assert delays.enabled == expected


@pytest.mark.parametrize("kind,f_mhz,cycles", [("pulse", 5.0, 2), ("pulse", 3.3, 3),
                                               ("golay_a", 5.0, 8), ("golay_b", 5.0, 8),
                                               ("barker13", 5.0, 1), ("chirp", (3.0, 7.0), 8)])
def test_waveform_runs(kind, f_mhz, cycles):
    words = kh.waveform_words(kind, f_mhz, cycles)
    runs, length = km.waveform_runs(words + [3 << 10])
    assert 0 < len(runs) <= 64
    assert all(1 <= run <= 1024 for _, run in runs)
    levels = [level for level, run in runs for _ in range(run)]
    assert len(levels) == length
    assert set(levels) <= {km.LEVEL_POS, km.LEVEL_NEG}
    print(f"{kind}: {len(runs)} runs, {length} clocks")


def signed(levels):
    return np.array([{0: 0, 1: 1, 2: -1}[level] for level in levels], dtype=np.int64)


def test_golay_pair_sidelobes_zero():
    chip = 80
    total = None
    for kind in ("golay_a", "golay_b"):
        runs, _ = km.waveform_runs(kh.waveform_words(kind, 5.0, 8))
        values = signed([level for level, run in runs for _ in range(run)])
        correlation = np.correlate(values, values, mode="full")
        total = correlation if total is None else total + correlation
    centre = len(total) // 2
    assert total[centre] == 2 * 8 * chip
    lags = np.arange(len(total)) - centre
    assert np.all(total[np.abs(lags) >= chip] == 0)


def test_run_limit_and_end_code():
    words = [km.LEVEL_POS << 10 | 1023] * 64
    runs, length = km.waveform_runs(words)
    assert len(runs) == 64 and length == 65536
    runs, length = km.waveform_runs([km.LEVEL_END << 10] + words)
    assert runs == [] and length == 0


def test_rounding_rule():
    assert kg.allowed_clocks(3.2) == {3}
    assert kg.allowed_clocks(3.495) == {3, 4}
    assert kg.allowed_clocks(3.505) == {3, 4}
    assert kg.allowed_clocks(3.52) == {4}
    assert kg.allowed_clocks(3.5) == {3, 4}
