"""Host call filter matrices, threshold and the slow-time simulator."""

from math import pi

import numpy as np
import pytest

import kdb_cf_arith as ka
import kdb_cf_flowsim as fs
import kdb_cf_host as kh
import kdb_cf_model as km
from helpers import running


@pytest.mark.parametrize("n,order", [(4, 0), (8, 1), (16, 2), (16, 4), (10, 3)])
def test_regression_rows_remove_polynomials(n, order):
    matrix = kh.regression_matrix(n, order)
    assert matrix.shape == (n - order - 1, n)
    t = np.arange(n, dtype=np.float64)
    for power in range(order + 1):
        assert np.allclose(matrix @ t ** power, 0, atol=1e-9 * n ** power)
    full = kh.regression_matrix(n, order, m=n)
    assert np.allclose(full @ full, full) and np.allclose(full, full.T)
    assert np.linalg.matrix_rank(full) == n - order - 1
    assert np.all(np.abs(matrix) < 2)


def test_fir_matrix_is_the_valid_convolution():
    taps = [0.5, -1.0, 0.25, 0.125]
    matrix = kh.fir_matrix(11, taps)
    assert matrix.shape == (8, 11)
    x = np.random.default_rng(1).standard_normal(11)
    assert np.allclose(matrix @ x, np.convolve(x, taps, mode="valid"))


def test_quantize_rounds_and_saturates():
    coef = kh.quantize([[1.0, -2.0, 2.5, 0.5 / 16384, -0.5 / 16384, 1.99999]])
    assert list(coef[0]) == [16384, -32768, 32767, 1, 0, 32767]


def test_threshold_in_log2_q6_10():
    assert kh.threshold_from_db(None) == 0
    assert kh.threshold_from_db(10 * np.log10(2) * 10) == 10 * 1024
    assert kh.threshold_from_db(-5) == 0
    assert kh.threshold_from_db(500) == 0xFFFF


def test_host_writes_drive_the_model_like_a_bus():
    model, host, setup = running(n=16, m=14, beams=4, lines=1, gates=256,
                                 filter=("regression", 2), window=5, power_db=30)
    assert setup.settings.rows == 14 and setup.settings.threshold == kh.threshold_from_db(30)
    assert model.read("CTRL") == 1
    assert model.settings() == setup.settings
    assert np.array_equal(model.coef[0], setup.coef)
    # while running, the next filter goes to the other page
    second = host.ensemble(n=16, m=14, beams=4, lines=1, gates=256, filter=("fir", [1, -1, 1]),
                           window=5)
    assert second.settings.page == 1 and model.read("PAGE_SEL") == 1
    assert np.array_equal(model.coef[1], second.coef)


def test_simulated_beats_follow_the_slice_order():
    rng = np.random.default_rng(2)
    x, _ = fs.simulate(rng, 4, 2, 3, 8)
    x_i, x_q = fs.quantize(x)
    beats = fs.beats(x_i, x_q)
    assert len(beats) == 4 * 2 * 3 * 8
    assert [beat[1] for beat in beats[:6]] == [0, 1, 2, 0, 1, 2]
    assert [beat[2] for beat in beats[:6]] == [1, 1, 1, 0, 0, 0]
    assert [beat[3] for beat in beats[21:24]] == [1, 1, 1]
    s_i, _ = fs.stored(x_i, x_q)
    assert s_i[1 * 3 + 2, 5, 3] == x_i[3, 1, 2, 5]


def test_clutter_stays_inside_the_input_range():
    rng = np.random.default_rng(3)
    scene = fs.Scene(clutter_db=60, flow_rms=64)
    x, _ = fs.simulate(rng, 16, 1, 4, 256, scene)
    assert np.max(np.abs(x.real)) < 32767 and np.max(np.abs(x.imag)) < 32767
    assert np.max(np.abs(x)) > 20000


def test_velocity_sign_and_scale_on_a_pure_tone():
    for phi in (0.3, -0.3, 1.2, -2.4, 3.0):
        model, host, setup = running(n=8, beams=1, gates=16, filter=("fir", [1.0]), window=1)
        n = np.arange(8)[:, None, None, None]
        x = 8000 * np.exp(1j * phi * n) * np.ones((1, 1, 1, 16))
        x_i, x_q = fs.quantize(x)
        model.push(fs.beats(x_i, x_q))
        for beat in model.expected:
            velocity = ka.unpack_out(beat.data)["velocity"]
            assert abs(velocity - phi / pi * 32768) <= 16, (phi, velocity)


@pytest.mark.parametrize("rows,window", [(2, 1), (14, 5), (8, 8), (3, 2)])
def test_estimates_against_float_chain(rows, window):
    rng = np.random.default_rng(rows * 10 + window)
    n = 16 if rows > 2 else 2
    spec = ("regression", n - rows - 1) if rows > 2 else ("fir", [1.0])
    model, host, setup = running(n=n, beams=2, gates=64, filter=spec, window=window)
    scene = fs.Scene(clutter_db=20 if n == 2 else 50, flow_rms=120, flow_phase=2.0,
                     vessel_gates=40, noise_rms=3)
    x, _ = fs.simulate(rng, n, 1, 2, 64, scene)
    x_i, x_q = fs.quantize(x)
    model.push(fs.beats(x_i, x_q))
    ens = model.ensembles[-1]
    s_i, s_q = fs.stored(x_i, x_q)
    reference = fs.float_chain(s_i, s_q, setup.float_matrix[:rows, :n], window)
    errors = fs.compare(ens.detail["fields"], reference)
    mask = errors["mask"]
    assert mask.sum() > 0
    assert errors["velocity"][mask].max() <= fs.VELOCITY_BOUND
    assert errors["power"][mask].max() <= fs.POWER_BOUND
    assert errors["variance"][mask].max() <= fs.VARIANCE_BOUND
