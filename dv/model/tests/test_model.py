# Slice and chain model against the specification and independent references

import math
from fractions import Fraction

import numpy as np
import pytest
from scipy import signal

import kdb_arith as ka
import kdb_host as kh
import kdb_model as km
from kdb_map import REGMAP
import reference

ADDR = {name: reg.offset for name, reg in REGMAP.registers.items()}


def run(model, periods, triggers=(), rng=None, level=2000, channels=64):
    rng = rng or np.random.default_rng(0)
    words = []
    for period in range(periods):
        samples = rng.integers(-level, level, channels)
        words.append(model.period(samples, triggers_before=int(period in triggers)))
    return words


def beats_by_line(beats, beams):
    """Group beats per beam and line, split at tlast."""
    lines = []
    current = {beam: [] for beam in range(beams)}
    for beat in beats:
        current[beat.tid].append(beat)
        if beat.tlast and all(current[b] and current[b][-1].tlast for b in range(beams)):
            lines.append(current)
            current = {beam: [] for beam in range(beams)}
    return lines


# Registers


def test_reset_values_and_access_rules():
    model = km.SliceModel(channels=16, beams=2, position=2, terminal=False)
    assert model.apb_read(ADDR["ID"]) == (0x4B444246, True)
    assert model.apb_read(ADDR["VERSION"]) == (REGMAP["VERSION"].reset_value(), True)
    assert model.apb_read(ADDR["CONFIG"]) == (16 | 2 << 8 | 2 << 12, True)
    assert model.apb_read(ADDR["HOLDOFF"]) == (512, True)
    assert model.apb_read(ADDR["DESC_DEPTH"]) == (256, True)
    assert model.apb_read(ADDR["DESC_DIR_COS[3]"]) == (0x40000000, True)
    assert model.apb_read(ADDR["DESC_BB"]) == (4, True)
    assert model.apb_read(0xC04) == (16384, True)
    assert model.apb_read(0xC08) == (0, True)
    assert model.apb_read(0x800) == (32768, True)
    assert model.apb_read(0xD00 + 15 * 4) == (16384, True)
    # Write-only reads 0, read-only writes fail, unmapped and partial writes fail
    assert model.apb_read(ADDR["DESC_PUSH"]) == (0, True)
    assert model.apb_read(ADDR["CTRL"]) == (0, True)
    assert not model.apb_write(ADDR["ID"], 1)
    assert not model.apb_write(ADDR["VERSION"], 1)
    assert not model.apb_write(ADDR["LINES_OUT"], 1)
    assert not model.apb_write(ADDR["IRQ_MASK"], 1, strb=0x3)
    for addr in (0x03C, 0x138, 0x1A4, 0x400 + 16 * 0x10, 0xD00 + 31 * 4, 0xE00, 0x002, 0x019,
                 0x01A, 0x01B, 0x401, 0x802):
        assert not model.apb_read(addr)[1]
        assert not model.apb_write(addr, 0)
    assert model.apb_write(ADDR["IRQ_MASK"], 0xFFFFFFFF)
    assert model.apb_read(ADDR["IRQ_MASK"]) == (0x3FF, True)
    # Holdoff range, a failed write changes nothing
    assert model.apb_write(ADDR["HOLDOFF"], 256)
    assert not model.apb_write(ADDR["HOLDOFF"], 255)
    assert not model.apb_write(ADDR["HOLDOFF"], 0)
    assert not model.apb_write(ADDR["HOLDOFF"], 1015)
    assert not model.apb_write(ADDR["HOLDOFF"], 1023)
    assert model.apb_read(ADDR["HOLDOFF"]) == (256, True)
    assert model.apb_write(ADDR["HOLDOFF"], 1014)
    assert model.apb_read(ADDR["HOLDOFF"]) == (1014, True)


def test_flags_irq_and_write_one_to_clear():
    model = km.SliceModel()
    model.trigger()
    assert model.apb_read(ADDR["FLAGS"])[0] == 1 << km.FLAG_BIT["trig_empty"]
    assert model.apb_read(ADDR["TRIG_IGNORED"])[0] == 1
    assert not model.irq
    model.apb_write(ADDR["IRQ_MASK"], 1)
    assert model.irq
    model.apb_write(ADDR["FLAGS"], 2)
    assert model.irq
    model.apb_write(ADDR["FLAGS"], 1)
    assert not model.irq and model.flags == 0


def test_push_checks_and_queue():
    model = km.SliceModel()
    push = ADDR["DESC_PUSH"]
    assert not model.apb_write(push, 1)  # reset scale is 0
    model.apb_write(ADDR["DESC_SCALE"], 1 << 26)
    bad = [("DESC_LINE", 0), ("DESC_LINE", 5 << 8), ("DESC_DEPTH", 255), ("DESC_DEPTH", 16385),
           ("DESC_FNUM", 0x7FF), ("DESC_FNUM", 0x4001), ("DESC_COH", 3), ("DESC_COH", 5),
           ("DESC_COH", 34), ("DESC_COH", 16 | 32769 << 16), ("DESC_BB", 1), ("DESC_BB", 17),
           ("DESC_LINE", 1 << 8 | 1 << 12)]
    for name, value in bad:
        saved = model.apb_read(ADDR[name])[0]
        assert model.apb_write(ADDR[name], value)
        assert not model.apb_write(push, 1), name
        assert model.apb_read(ADDR["STATUS"])[0] & 3 == 0
        model.apb_write(ADDR[name], saved)
    # Fixed aperture skips the F-number check and needs 1/h
    model.apb_write(ADDR["DESC_FNUM"], 0)
    model.apb_write(ADDR["DESC_LINE"], 1 << 8 | 1 << 12)
    assert not model.apb_write(push, 1)
    model.apb_write(ADDR["DESC_INV_APERTURE"], 1 << 28)
    assert model.apb_write(push, 1)
    assert model.apb_write(push, 1)
    assert not model.apb_write(push, 1)
    assert model.apb_read(ADDR["STATUS"])[0] & 3 == 2
    model.apb_write(ADDR["CTRL"], 1)
    assert model.apb_read(ADDR["STATUS"])[0] == 0


def test_tables_held_by_lines():
    model = km.SliceModel()
    host = kh.Beamformer(model.apb_write)
    host.line(depth=256, win_bank=1, fir_bank=0)
    status = model.apb_read(ADDR["STATUS"])[0]
    assert status == 1 | 1 << 8 | 2 << 9 | 1 << 11
    assert not model.apb_write(0x400, 5)
    assert not model.apb_write(0xC00, 5)
    assert not model.apb_write(ADDR["HOLDOFF"], 600)
    assert not model.apb_write(0x800 + 0x200, 5)
    assert not model.apb_write(0xD00, 5)
    assert model.apb_write(0x800, 5)
    assert model.apb_write(0xD80, 5)
    assert model.apb_read(0x400)[1]
    # Held until the entry is freed 64 periods after the last output period
    run(model, 1, triggers=(0,))
    last = 512 + 256 - 1
    run(model, last + 63)
    assert model.apb_read(ADDR["STATUS"])[0] >> 4 & 15 == 1
    assert not model.apb_write(0x400, 5)
    run(model, 1)
    assert model.apb_read(ADDR["STATUS"])[0] == 0
    assert model.apb_write(0x400, 5)


def test_host_register_values():
    model = km.SliceModel()
    host = kh.Beamformer(model.apb_write)
    setup = host.line()
    desc = model.queue[0]
    fs = 40e6
    assert desc["depth"] == 4096 and desc["beams"] == 4 and desc["decim"] == 4
    assert desc["scale"] == round(fs / 1540e3 * 2 ** 26)
    assert desc["nco_inc"] == round(5e6 / fs * 2 ** 32)
    assert desc["fnum"] == round(1.5 * 4096)
    assert desc["cic_shift"] == 6 and desc["dax_log2g"] == 4 and desc["coh_en"] == 1
    assert desc["coh_eps"] == round(0.05 * 32768)
    assert desc["beam"][0]["sin"] == round(np.sin(np.radians(-1.5)) * 2 ** 30)
    assert model.elem[0, 0] == round((-31.5 * 0.308) * 2 ** 23)
    assert model.elem[0, 3] == 1 << 30
    assert model.win[0, 0] < 100 and model.win[0, 63] > 32700
    assert sum(model.fir[0]) == pytest.approx(16384 * 64 / 64, abs=8)
    # A second identical line writes no table entry
    writes = host.line().writes[0]
    assert all(addr < 0x400 for addr, _ in writes)


def test_cic_compensator_flattens_passband():
    for decim in (2, 4, 8, 16):
        shift = kh.cic_shift_for(decim)
        taps = np.array(kh.cic_compensator(decim, shift)) / 16384.0
        freqs = np.linspace(0, 0.25, 50)
        _, fir_response = signal.freqz(taps, worN=freqs * 2 * np.pi)
        f_input = freqs / decim
        with np.errstate(invalid="ignore", divide="ignore"):
            cic = np.abs(np.sin(np.pi * f_input * decim) / np.sin(np.pi * f_input)) ** 3
        cic[0] = decim ** 3
        total = np.abs(fir_response) * cic / 2 ** shift
        assert np.all(np.abs(total - 1) < 0.05), decim


# Datapath


def test_sums_match_scalar_reference():
    rng = np.random.default_rng(7)
    model = km.SliceModel(record_reads=True)
    host = kh.Beamformer(model.apb_write)
    coef = rng.integers(-9000, 20000, (16, 4))
    host.line(steer_deg=(-40.0, 10.0, 35.0), depth=300, k=8, fnum=0.7, holdoff=300, coef=coef,
              window=rng.uniform(0, 1.5, 128), dax=(4, 0.1), t_start=(-3.0, 0.0, 12.5))
    words = run(model, 700, triggers=(3,), rng=rng, level=8000)
    desc = model.lines[0].desc
    samples = {}
    rng = np.random.default_rng(7)
    rng.integers(-9000, 20000, (16, 4))
    rng.uniform(0, 1.5, 128)
    for period in range(700):
        samples[period] = rng.integers(-8000, 8000, 64)

    def read(channel, line_sample):
        if line_sample < 0:
            return 0
        return int(samples[3 + line_sample][channel])

    checked = 0
    for word in model.cascade_out:
        n = word.period - 3 - 300
        if n % 37:
            continue
        expected = reference.slice_sums(model.elem, desc, 0, 64, n, 300, read, model.coef,
                                        model.win[0])
        assert word.sums == expected, n
        checked += 1
    assert checked >= 8


def test_clamp_flag_and_zero_taps_before_trigger():
    model = km.SliceModel(record_reads=True)
    host = kh.Beamformer(model.apb_write)
    host.line(steer_deg=(45.0,), depth=256, k=8, fnum=0.5, holdoff=1014)
    run(model, 1300, triggers=(0,))
    assert model.flags >> km.FLAG_BIT["clamp"] & 1
    for reads in model.read_log:
        low = 16 * (reads["n"] + 1014 - 1014)
        high = 16 * (reads["n"] + 1014 - 10) + 15
        assert np.all((reads["position"] >= low) & (reads["position"] <= high))
        clamped = reads["position"] != reads["raw"]
        assert not np.any(reads["active"] & clamped)


def test_zero_taps_outside_own_range():
    model = km.SliceModel()
    host = kh.Beamformer(model.apb_write)
    host.line(steer_deg=(0.0,), depth=256, fnum=1.0, holdoff=400, window="rect", dax=None)
    ones = np.full(64, 1000)
    # Samples before the trigger and after the next trigger are not the line's own
    for period in range(1200):
        samples = ones if 50 <= period < 50 + 300 else -ones
        triggers = int(period in (50, 350))
        if period == 349:
            host.line(steer_deg=(0.0,), depth=256, fnum=1.0, holdoff=400, window="rect", dax=None)
        model.period(samples, triggers)
    first = [w for w in model.cascade_out if w.tag == 0]
    assert len(first) == 256
    # Every active tap read +1000 or a substituted zero, never -1000
    assert all(w.sums[0] >= 0 for w in first)


def test_layout_configuration_sums():
    model = km.SliceModel(channels=16, beams=2, position=1, terminal=False)
    host = kh.Beamformer(model.apb_write, channels=16, beams=2, position=1)
    host.line(elements=64, steer_deg=(-5.0, 5.0), depth=256, holdoff=256)
    head = [km.CascadeWord(p, 0, p == 256, False, [1, 2, 3, 4, 5, 6]) for p in range(600)]
    for period in range(600):
        upstream = head[period] if 256 <= period < 512 else None
        model.period(np.full(16, 500), int(period == 0), upstream)
    assert len(model.cascade_out) == 256
    assert all(len(w.sums) == 6 and len(w.beats()) == 3 for w in model.cascade_out)
    assert model.flags == 0


def test_layout_dual_apodization_uses_global_index():
    # g = 16 * 1 + j puts all 16 channels of position 1 in group 1 (sum B) for groups of 16
    model = km.SliceModel(channels=16, beams=2, position=1, terminal=False)
    host = kh.Beamformer(model.apb_write, channels=16, beams=2, position=1)
    host.line(elements=64, steer_deg=(-5.0, 5.0), depth=256, holdoff=256, dax=(16, 0.0),
              line_id=9)
    assert model.queue[0]["dax_log2g"] == 4
    for period in range(600):
        upstream = (km.CascadeWord(period, 9, period == 256, False, [0] * 6)
                    if 256 <= period < 512 else None)
        model.period(np.full(16, 500), int(period == 0), upstream)
    words = model.cascade_out
    assert len(words) == 256 and model.flags == 0
    for beam in range(2):
        assert all(w.sums[3 * beam + 1] == 0 for w in words)
        assert sum(abs(w.sums[3 * beam + 2]) for w in words) > 0
    # Groups of 32 put position 1 (g = 16 to 31) in group 0 (sum A)
    model = km.SliceModel(channels=16, beams=2, position=1, terminal=False)
    host = kh.Beamformer(model.apb_write, channels=16, beams=2, position=1)
    host.line(elements=64, steer_deg=(-5.0, 5.0), depth=256, holdoff=256, dax=(32, 0.0),
              line_id=9)
    for period in range(600):
        upstream = (km.CascadeWord(period, 9, period == 256, False, [0] * 6)
                    if 256 <= period < 512 else None)
        model.period(np.full(16, 500), int(period == 0), upstream)
    assert all(w.sums[2] == 0 and w.sums[5] == 0 for w in model.cascade_out)
    assert sum(abs(w.sums[1]) for w in model.cascade_out) > 0


@pytest.mark.parametrize("channels,beams", [(16, 2), (64, 4)])
def test_dual_apodization_pattern_follows_global_index(channels, beams):
    # B when floor(g / 2^dax_log2g) is odd, g = channels * position + j, for every field value
    for position in range(4):
        model = km.SliceModel(channels=channels, beams=beams, position=position)
        for log2g in range(8):
            model.apb_write(ADDR["DESC_LINE"], beams << 8 | log2g << 16)
            desc = km.read_descriptor(model.regs)
            consts = km.context_constants(model.elem, desc, position, channels, beams)
            wanted = [((channels * position + j) // 2 ** log2g) % 2 for j in range(channels)]
            for beam in range(beams):
                assert consts["dax_b"][:, beam].tolist() == wanted, (position, log2g, beam)


def test_context_constants_round_half_up_to_16_bits():
    # One element at the origin, unit normal along z; beam along z (sin 0, cos 1 in Q1.30)
    elem = np.array([[0, 0, 0, 1 << 30]], dtype=np.int64)
    beam = {"origin_x": 0, "origin_z": 0, "sin": 0, "cos": 1 << 30, "t_start": 0, "nco_phase": 0}
    desc = {"scale": 1 << 32, "fnum": 1 << 12, "inv_h": 1 << 31, "dax_log2g": 0, "beams": 1,
            "beam": [beam]}
    # (O - e) * s in Q8.23 times Q6.26 is 49 fraction bits: 2^32 of it is 1/2 of 2^-16
    cases = [(1, 0, 1), (-1, 0, 0), (-3, 0, -1), (3, 0, 2), (0, 1, 1), (0, -1, 0), (0, -3, -1)]
    for origin_x, origin_z, expected in cases:
        beam.update(origin_x=origin_x, origin_z=origin_z)
        consts = km.context_constants(elem, desc, 0, 1, 1)
        dx = expected if origin_x else 0
        dz = expected if origin_z else 0
        # a = dz (cos = 1), l = -dx, alpha = dz (nz = 1), c = rnd16 of (dx^2 + dz^2) 2^-32
        assert consts["a"][0, 0] == dz
        assert consts["lat"][0, 0] == -dx
        assert consts["alpha"][0, 0] == dz
        assert consts["c"][0, 0] == (dx * dx + dz * dz + (1 << 15)) >> 16
        assert consts["beta"][0, 0] == 1 << 16
    # c: dx = dz = 128 * 2^-16 gives exactly 2^15 * 2^-32, a half, which rounds up
    beam.update(origin_x=256, origin_z=256)
    consts = km.context_constants(elem, desc, 0, 1, 1)
    assert consts["a"][0, 0] == 128 and consts["c"][0, 0] == 1
    beam.update(origin_x=-256, origin_z=-254)
    consts = km.context_constants(elem, desc, 0, 1, 1)
    assert consts["a"][0, 0] == -127 and consts["c"][0, 0] == 0
    # beta: sin = 1 and nx = 2^-17 make exactly half of 2^-16
    elem = np.array([[0, 0, 1 << 13, 0]], dtype=np.int64)
    beam.update(origin_x=0, origin_z=0, sin=1 << 30)
    assert km.context_constants(elem, desc, 0, 1, 1)["beta"][0, 0] == 1
    beam.update(sin=-(1 << 30))
    assert km.context_constants(elem, desc, 0, 1, 1)["beta"][0, 0] == 0
    # lambda = rnd(F * l, 18): F = 1 (2^12), l = 2^5 * 2^-16 gives exactly 1/2
    elem = np.array([[0, 0, 0, 1 << 30]], dtype=np.int64)
    beam.update(sin=0, origin_x=-(1 << 6))
    consts = km.context_constants(elem, desc, 0, 1, 1)
    assert consts["lat"][0, 0] == 1 << 5 and consts["lam"][0, 0] == 1
    beam.update(origin_x=1 << 6)
    consts = km.context_constants(elem, desc, 0, 1, 1)
    assert consts["lat"][0, 0] == -(1 << 5) and consts["lam"][0, 0] == 0
    # 4F.l in 1/256 sample: F = 1.5, l = 10 samples gives 60 samples
    beam.update(origin_x=-(20 << 16))
    consts = km.context_constants(elem, dict(desc, fnum=6144), 0, 1, 1)
    assert consts["lat"][0, 0] == 10 << 16 and consts["lam"][0, 0] == 60 * 256


def test_lambda_saturates_to_26_bits():
    # l = 2^14 samples with F = 4 (2^14) is 2^26 before saturation
    elem = np.array([[0, 0, 0, 1 << 30]], dtype=np.int64)
    beam = {"origin_x": -(1 << 31), "origin_z": 0, "sin": 0, "cos": 1 << 30, "t_start": 0,
            "nco_phase": 0}
    desc = {"scale": 1 << 32, "fnum": 1 << 14, "inv_h": 1 << 31, "dax_log2g": 0, "beams": 1,
            "beam": [beam]}
    consts = km.context_constants(elem, desc, 0, 1, 1)
    assert consts["lat"][0, 0] == 1 << 30 and consts["lam"][0, 0] == (1 << 25) - 1
    beam.update(origin_x=(1 << 31) - 1)
    consts = km.context_constants(elem, desc, 0, 1, 1)
    assert consts["lam"][0, 0] == -(1 << 25)
    # Just inside 26 bits with F = 1 is not saturated
    desc["fnum"] = 1 << 12
    consts = km.context_constants(elem, desc, 0, 1, 1)
    assert consts["lam"][0, 0] == -(1 << 24)


def aperture_line(lateral_samples, fnum_raw, depth=256, ahead_samples=0):
    """Model with one element at the origin facing z and one beam offset laterally."""
    model = km.SliceModel(channels=16, beams=2, record_reads=True)
    assert model.apb_write(0x40C, 1 << 30)
    assert model.apb_write(ADDR["HOLDOFF"], 256)
    offset = int(lateral_samples * (1 << 23))
    # One sample per mm, so l in samples equals the origin offset in mm
    regs = {"DESC_SCALE": 1 << 26, "DESC_FNUM": fnum_raw, "DESC_ORIGIN_X[0]": -offset & 0xFFFFFFFF,
            "DESC_ORIGIN_Z[0]": int(ahead_samples * (1 << 23)) & 0xFFFFFFFF,
            "DESC_LINE": 1 << 8, "DESC_DEPTH": depth}
    for name, value in regs.items():
        assert model.apb_write(ADDR[name], value)
    assert model.apb_write(ADDR["DESC_PUSH"], 1)
    return model


def run_aperture_line(model, depth):
    for period in range(depth + 256):
        model.period(np.zeros(16), int(period == 0))
    seen = {reads["n"]: reads for reads in model.read_log}
    assert sorted(seen) == list(range(depth))
    return seen


def exact_window(lam, n):
    """Window index of the specification from the rational quotient."""
    if n == 0:
        return 64
    return min(max(64 + math.floor(Fraction(lam, 4 * n)), 0), 127)


@pytest.mark.parametrize("lateral,fnum_raw", [(2.0, 4096), (3.25, 6144), (10.0, 2048),
                                              (0.125, 4096), (7.0, 16384), (-5.5, 4096),
                                              (-2.0, 4096)])
def test_aperture_and_window_index(lateral, fnum_raw):
    model = aperture_line(lateral, fnum_raw)
    lam = (fnum_raw * int(lateral * 65536) + (1 << 17)) >> 18
    four_fl = Fraction(4 * fnum_raw, 4096) * Fraction(lateral)
    assert lam == 256 * four_fl
    seen = run_aperture_line(model, 256)
    assert model.lines[0].contexts.consts["lam"][0, 0] == lam
    entered = None
    ties = 0
    for n in range(256):
        # Facing only from n = 1: alpha is 0 and beta is 1
        active = n >= 1 and abs(four_fl) <= n
        window = exact_window(lam, n)
        if n:
            # 64 + 64.4F.l / n from the geometry, independent of lambda
            assert window == min(max(64 + math.floor(64 * four_fl / n), 0), 127), n
            ties += (64 * four_fl / n).denominator == 1 and 0 < window < 127
        assert bool(seen[n]["active"][0, 0]) == active, n
        assert seen[n]["window"][0, 0] == window, n
        assert not seen[n]["active"][0, 1]
        if active and entered is None:
            entered = n
    # The aperture opens at the first n with |lambda| <= 256 n
    assert entered == max(1, math.ceil(abs(four_fl)))
    if lateral in (2.0, -2.0):
        # 512 / n is an integer index inside the clamp at n = 16, 32, 64 and 128
        assert ties == 4


# One pitch of 0.308 mm at 40 MS/s is 16 samples; with F 1.5, 4F.l = 96 samples
# and lambda = 24576, so lambda / 4n is an integer wherever n divides 6144
PITCH_TIES = {
    16.0: {95: 127, 96: 127, 97: 127, 127: 112, 128: 112, 129: 111, 191: 96, 192: 96,
           193: 95, 255: 88, 256: 88, 257: 87, 383: 80, 384: 80, 385: 79},
    -16.0: {95: 0, 96: 0, 97: 0, 127: 15, 128: 16, 129: 16, 191: 31, 192: 32, 193: 32,
            255: 39, 256: 40, 257: 40, 383: 47, 384: 48, 385: 48},
}


@pytest.mark.parametrize("lateral", sorted(PITCH_TIES))
def test_window_index_exact_ties(lateral):
    model = aperture_line(lateral, 6144, depth=400)
    seen = run_aperture_line(model, 400)
    lam = model.lines[0].contexts.consts["lam"][0, 0]
    assert lam == (24576 if lateral > 0 else -24576)
    for n, window in PITCH_TIES[lateral].items():
        assert seen[n]["window"][0, 0] == window, n
        assert bool(seen[n]["active"][0, 0]) == (n >= 96), n
    if lateral > 0:
        # The former estimate floor(lambda.floor((2^32 - 1) / n) / 2^34) is one short here
        assert all(64 + (lam * (((1 << 32) - 1) // n) >> 34) == PITCH_TIES[lateral][n] - 1
                   for n in (128, 192, 256, 384))


@pytest.mark.parametrize("lateral,window_n1", [(0.0, 64), (0.125, 96), (-0.125, 32),
                                               (1 / 256, 65), (-1 / 256, 63), (3 / 1024, 64),
                                               (-3 / 1024, 63)])
def test_window_index_at_output_zero(lateral, window_n1):
    # Origin one sample ahead of the element, so it faces from n = 0
    model = aperture_line(lateral, 4096, ahead_samples=1)
    seen = run_aperture_line(model, 256)
    lam = model.lines[0].contexts.consts["lam"][0, 0]
    assert lam == int(lateral * 1024)
    assert model.lines[0].contexts.consts["alpha"][0, 0] > 0
    # Index 64 at n = 0 whatever lambda, inside only for lambda = 0
    assert seen[0]["window"][0, 0] == 64
    assert bool(seen[0]["active"][0, 0]) == (lam == 0)
    assert seen[1]["window"][0, 0] == window_n1
    assert seen[1]["active"][0, 0]


def test_cascade_needs_own_output():
    own_line = km.SliceModel(position=2, terminal=False)
    host = kh.Beamformer(own_line.apb_write, position=2)
    host.line(elements=256, depth=256, steer_deg=(0.0,), holdoff=256, line_id=4)
    idle = km.SliceModel(position=2, terminal=False)
    for period in range(520):
        upstream = (km.CascadeWord(period, 4, period == 256, False, [7] * 12)
                    if 256 <= period < 300 else None)
        got = idle.period(np.full(64, 100), 0, upstream)
        assert got is None
        word = own_line.period(np.full(64, 100), int(period == 0), upstream)
        if 256 <= period < 512:
            # Upstream missing from period 300 on: own sums only, marked
            assert word.tag == 4 and word.mark == (period >= 300)
    assert idle.cascade_out == [] and idle.flags == 1 << km.FLAG_BIT["cascade"]
    assert own_line.flags >> km.FLAG_BIT["cascade"] & 1
    words = own_line.cascade_out
    # Own sums alone, from the same line with an agreeing all-zero upstream
    reference_line = km.SliceModel(position=2, terminal=False)
    kh.Beamformer(reference_line.apb_write, position=2).line(
        elements=256, depth=256, steer_deg=(0.0,), holdoff=256, line_id=4)
    for period in range(520):
        upstream = (km.CascadeWord(period, 4, period == 256, False, [0] * 12)
                    if 256 <= period < 512 else None)
        reference_line.period(np.full(64, 100), int(period == 0), upstream)
    own = reference_line.cascade_out
    assert len(own) == len(words) == 256 and reference_line.flags == 0
    assert any(any(w.sums) for w in own)
    assert [w.sums for w in words[44:]] == [w.sums for w in own[44:]]
    assert all(w.sums == [a + 7 for a in o.sums] for w, o in zip(words[:44], own[:44]))



def test_large_upstream_saturates_cascade_and_coherence():
    def terminal_line(upstream_sums, coh_en):
        model = km.SliceModel(position=1, terminal=True)
        kh.Beamformer(model.apb_write, position=1).line(
            elements=128, depth=256, steer_deg=(0.0,), holdoff=256, line_id=9, dax=(8, 0.0),
            coh_en=coh_en, decim=4)
        for period in range(256 + 256 + 20):
            upstream = (km.CascadeWord(period, 9, period == 256, False, list(upstream_sums))
                        if 256 <= period < 512 else None)
            model.period(np.full(64, 3000), int(period == 0), upstream)
        model.flush()
        return model

    # Main sum near the top of 32 bits: the cascade add saturates, and the gain after it
    big_main = terminal_line([(1 << 31) - 16, 0, 0] + [0] * 9, coh_en=False)
    assert "cascade" in big_main.saturated_at
    assert max(word.sums[0] for word in big_main.cascade_out) == (1 << 31) - 1

    # A sum above 24 bits: only the coherence narrowing saturates
    big_a = terminal_line([0, 1 << 24, -(1 << 24)] + [0] * 9, coh_en=True)
    assert big_a.saturated_at == {"coherence"}
    assert not big_a.flags >> km.FLAG_BIT["cascade"] & 1


# Line timeline


def test_back_to_back_lines_contiguous():
    model = km.SliceModel()
    host = kh.Beamformer(model.apb_write)
    for line_id in range(2):
        host.line(depth=256, steer_deg=(-1.0, 1.0), decim=2, holdoff=300, line_id=line_id)
    run(model, 300 + 512 + 20, triggers=(10, 266))
    model.flush()
    periods = [w.period for w in model.cascade_out]
    assert periods == list(range(310, 310 + 512))
    assert [w.first for w in model.cascade_out].count(True) == 2
    lines = beats_by_line(model.beats, 2)
    assert len(lines) == 2
    for line in lines:
        for beam in range(2):
            beats = line[beam]
            assert len(beats) == 128
            assert beats[0].tuser == 1 and beats[-1].tuser == 0 and beats[-1].tlast == 1
    assert model.counters["LINES_DONE"] == 2 and model.counters["LINES_OUT"] == 2
    assert model.flags == 0


def test_truncate_drop_and_double_trigger():
    model = km.SliceModel()
    host = kh.Beamformer(model.apb_write)
    host.line(depth=1024, steer_deg=(0.0, 2.0), decim=4, holdoff=400, line_id=1)
    host.line(depth=512, steer_deg=(0.0, 2.0), decim=4, holdoff=400, line_id=2)
    run(model, 1, triggers=(0,))
    run(model, 299)
    # Line 1 acquired 300 samples: truncated and marked
    model.trigger()
    assert model.lines[0].depth == 300 and model.lines[0].marked
    host.line(depth=512, steer_deg=(0.0, 2.0), decim=4, holdoff=400, line_id=3)
    run(model, 20)
    # Line 2 acquired 20 samples: dropped whole
    model.trigger()
    assert model.lines[1].dropped
    run(model, 1200)
    model.flush()
    assert model.counters["LINES_ABORTED"] == 2
    tags = [w.tag for w in model.cascade_out]
    assert tags.count(1) == 300 and tags.count(2) == 1 and tags.count(3) == 512
    # The dropped line's turn: tag line_id, first and mark set, all sums zero
    turn = next(w for w in model.cascade_out if w.tag == 2)
    assert turn.first and turn.mark and turn.sums == [0] * 12
    assert turn.period == 300 + 400
    lines = beats_by_line(model.beats, 2)
    assert len(lines) == 3
    assert [len(lines[0][0]), len(lines[1][0]), len(lines[2][0])] == [75, 1, 128]
    assert lines[0][0][-1].tuser == 2 and lines[1][0][0] == km.Beat(0, 0, 3, 1)
    assert lines[1][1] == [km.Beat(0, 1, 3, 1)]
    assert lines[2][1][-1].tuser == 0
    # The dropped line has no output period, so LINES_DONE leaves it out
    assert model.counters["LINES_DONE"] == 2
    assert model.counters["LINES_OUT"] == 3 and model.counters["LINES_MARKED"] == 2
    assert model.counters["LINES_DROPPED"] == 0


def test_two_triggers_without_enable():
    model = km.SliceModel()
    host = kh.Beamformer(model.apb_write)
    host.line(depth=256, steer_deg=(0.0,), holdoff=256, line_id=7)
    host.line(depth=256, steer_deg=(0.0,), holdoff=256, line_id=8)
    run(model, 1)
    model.trigger()
    # The line that acquired nothing is removed at once
    assert model.apb_read(ADDR["STATUS"])[0] >> 4 & 15 == 1
    model.period(np.zeros(64), triggers_before=1)
    assert model.apb_read(ADDR["STATUS"])[0] >> 4 & 15 == 1
    run(model, 600)
    model.flush()
    assert model.lines[0].dropped and not model.lines[1].dropped
    assert model.flags == 1 << km.FLAG_BIT["abort"]
    assert model.counters["LINES_ABORTED"] == 1
    # No turn and no termination beat: the cascade and stream carry line 8 only
    assert [w.tag for w in model.cascade_out] == [8] * 256
    assert model.cascade_out[0].first and not model.cascade_out[0].mark
    assert len(model.beats) == 64
    assert model.beats[0].tuser == 1 and model.beats[-1].tuser == 0 and model.beats[-1].tlast
    assert [b.tlast for b in model.beats].count(1) == 1
    assert model.counters["LINES_DONE"] == 1
    assert model.counters["LINES_OUT"] == 1 and model.counters["LINES_MARKED"] == 0
    assert model.counters["LINES_DROPPED"] == 0


def test_status_lines_until_freed():
    status = REGMAP["STATUS"]
    assert (status.fields["lines"].low, status.fields["lines"].width) == (4, 4)
    model = km.SliceModel()
    host = kh.Beamformer(model.apb_write)
    host.line(depth=256, steer_deg=(0.0,), holdoff=300, line_id=1)
    host.line(depth=256, steer_deg=(0.0,), line_id=2)

    def lines():
        return status.fields["lines"].get(model.apb_read(ADDR["STATUS"])[0])

    assert lines() == 0
    # Line 1 from period 0, line 2 from period 256: last outputs at 555 and 811
    counts = {}
    for period in range(900):
        model.period(np.zeros(64), int(period in (0, 256)))
        counts[period] = lines()
    assert counts[0] == 1 and counts[255] == 1 and counts[256] == 2
    assert counts[555 + 63] == 2 and counts[555 + 64] == 1
    assert counts[811 + 63] == 1 and counts[811 + 64] == 0
    assert status.fields["queue_count"].get(model.apb_read(ADDR["STATUS"])[0]) == 0
    assert model.counters["LINES_DONE"] == 2


def test_dropped_turn_in_chain_keeps_mark():
    # Slices 0 and 1 both drop line 5 at a retrigger after 100 samples
    chain = km.ChainModel(n=2)
    for position in range(2):
        host = kh.Beamformer(chain.writer(position), position=position)
        host.line(elements=128, depth=256, steer_deg=(0.0,), holdoff=256, line_id=5)
        host.line(elements=128, depth=256, steer_deg=(0.0,), holdoff=256, line_id=6)
    for period in range(700):
        chain.period(np.full(128, 50), int(period in (0, 100)))
    for part in chain.slices:
        turns = [w for w in part.cascade_out if w.tag == 5]
        assert [(w.period, w.first, w.mark, w.sums) for w in turns] == [(256, True, True, [0] * 12)]
    assert not chain.slices[1].flags >> km.FLAG_BIT["cascade"] & 1
    # Line 6 follows unmarked
    line6 = [w for w in chain.slices[1].cascade_out if w.tag == 6]
    assert len(line6) == 256 and not any(w.mark for w in line6)


def test_late_setup_drops_line_with_terminations_only():
    model = km.SliceModel(setup_periods=300)
    host = kh.Beamformer(model.apb_write)
    host.line(depth=256, steer_deg=(-1.0, 0.0, 1.0), holdoff=256, line_id=3)
    run(model, 700, triggers=(5,))
    model.flush()
    assert model.flags == 1 << km.FLAG_BIT["setup_late"]
    # The turn falls at line sample L: one marked word, one termination per beam
    assert [(w.period, w.tag, w.first, w.mark) for w in model.cascade_out] == [(261, 3, True, True)]
    assert model.beats == [km.Beat(0, beam, 3, 1) for beam in range(3)]
    assert model.counters["LINES_DONE"] == 0 and model.counters["LINES_ABORTED"] == 0
    assert model.counters["LINES_OUT"] == 1 and model.counters["LINES_MARKED"] == 1


@pytest.mark.parametrize("decim,truncated", [(11, 265), (2, 265), (16, 257)])
def test_dropped_lines_after_short_group_write_terminations(decim, truncated):
    # A truncated to a last group of one output, B and C dropped one sample apart, D whole
    model = km.SliceModel()
    host = kh.Beamformer(model.apb_write)
    args = dict(steer_deg=(-3.0, -1.0, 1.0, 3.0), dax=None, decim=decim, fir="pass")
    host.line(depth=434, holdoff=256, line_id=1, **args)
    host.line(depth=256, line_id=2, **args)
    triggers = (0, truncated, truncated + 1, truncated + 2)
    for period in range(truncated + 3 + 255 + 256 + 100):
        if period in (1, truncated + 1):
            host.line(depth=256, line_id=3 if period == 1 else 4, **args)
        model.period(np.full(64, 700), int(period in triggers))
    model.flush()
    assert model.flags == 1 << km.FLAG_BIT["abort"]
    lines = beats_by_line(model.beats, 4)
    sizes = [[len(line[beam]) for beam in range(4)] for line in lines]
    assert sizes == [[-(-truncated // decim)] * 4, [1] * 4, [1] * 4, [-(-256 // decim)] * 4]
    # C's turn writes one termination per beam, right after B's
    for line in lines[1:3]:
        assert [line[beam][0] for beam in range(4)] == [km.Beat(0, beam, 3, 1) for beam in range(4)]
    assert model.counters["LINES_OUT"] == 4 and model.counters["LINES_MARKED"] == 3
    assert model.counters["LINES_DROPPED"] == 0 and model.counters["LINES_ABORTED"] == 3


def test_trigger_with_full_table_and_spacing():
    model = km.SliceModel()
    host = kh.Beamformer(model.apb_write)
    host.line(depth=256, steer_deg=(0.0,), holdoff=1014)
    most = 0
    # Retrigger every 100 samples: each line is dropped but keeps its entry until its turn
    for period in range(1500):
        if len(model.queue) < 2:
            host.line(depth=256, steer_deg=(0.0,))
        model.period(np.zeros(64), int(period % 100 == 0))
        most = max(most, model.apb_read(ADDR["STATUS"])[0] >> 4 & 15)
    assert most == 8
    assert model.flags >> km.FLAG_BIT["trig_full"] & 1
    assert model.flags >> km.FLAG_BIT["abort"] & 1
    assert model.counters["TRIG_IGNORED"] >= 1
    waiting = [line for line in model.table if not line.done]
    assert waiting and not any(line.marked and not line.dropped for line in waiting)
    model.spacing_error()
    assert model.flags >> km.FLAG_BIT["spacing"] & 1
    assert all(line.marked for line in waiting)


# Chain


def test_chain_cascade_adds_every_slice():
    rng = np.random.default_rng(21)
    chain = km.ChainModel()
    host = kh.Beamformer([chain.writer(p) for p in range(4)])
    host.line(elements=256, depth=256, steer_deg=(-3.0, 3.0), fnum=1.0, holdoff="auto",
              dax=(64, 0.0))
    for period in range(900):
        chain.period(rng.integers(-3000, 3000, 256), int(period == 4))
    chain.flush()
    for position in range(1, 4):
        downstream = chain.slices[position].cascade_out
        upstream = chain.slices[position - 1].cascade_out
        assert len(downstream) == len(upstream) == 256
    assert all(part.flags == 0 for part in chain.slices)
    # The terminal's sums equal the sum of the four slices' own sums
    rng = np.random.default_rng(21)
    samples = [rng.integers(-3000, 3000, 256) for _ in range(900)]
    desc = chain.slices[0].lines[0].desc
    for word in chain.terminal.cascade_out[::51]:
        n = word.period - 4 - chain.slices[0].lines[0].holdoff
        total = np.zeros(12, dtype=object)
        for position in range(4):
            part = chain.slices[position]

            def read(channel, line_sample, position=position):
                if line_sample < 0:
                    return 0
                return int(samples[4 + line_sample][64 * position + channel])
            total += np.array(reference.slice_sums(part.elem, desc, position, 64, n, part.holdoff,
                                                   read, part.coef, part.win[0]), dtype=object)
        assert word.sums == list(total)
    assert len(chain.beats) == 2 * 64 and chain.terminal.counters["LINES_MARKED"] == 0


def test_chain_withheld_descriptor_marks_line():
    chain = km.ChainModel()
    writers = [chain.writer(p) for p in range(4)]
    host = kh.Beamformer(writers)
    host.line(elements=256, depth=256, steer_deg=(0.0,), holdoff=300, line_id=5)
    chain.slices[1].queue.clear()
    for period in range(700):
        chain.period(np.full(256, 100), int(period == 0))
    chain.flush()
    assert chain.slices[1].flags >> km.FLAG_BIT["cascade"] & 1
    assert chain.slices[2].flags >> km.FLAG_BIT["cascade"] & 1
    # Slice 1 has no output of its own, so it sends nothing downstream
    assert chain.slices[0].cascade_out and not chain.slices[1].cascade_out
    assert len(chain.slices[2].cascade_out) == 256
    assert all(w.mark for w in chain.slices[2].cascade_out)
    assert not any(w.mark for w in chain.slices[0].cascade_out)
    assert chain.terminal.beats[-1].tuser & 2
    assert chain.terminal.counters["LINES_MARKED"] == 1


def chain_with_line(line_id=5):
    chain = km.ChainModel()
    host = kh.Beamformer([chain.writer(p) for p in range(4)])
    host.line(elements=256, depth=256, steer_deg=(-3.0, 3.0), holdoff=300, line_id=line_id)
    return chain


def test_chain_reset_inside_period_adds_zero_from_cut():
    rng = np.random.default_rng(5)
    whole = chain_with_line()
    cut = chain_with_line()
    cascade = 1 << km.FLAG_BIT["cascade"]
    for period in range(700):
        row = rng.integers(-3000, 3000, 256)
        if period == 400:
            cut.reset_slice(1, 2)
        whole.period(row, int(period == 0))
        cut.period(row, int(period == 0))
        if period == 400:
            # Expect the flag downstream from the cut period alone
            assert cut.slices[2].flags == cascade and whole.slices[2].flags == 0
    whole.flush()
    cut.flush()

    # Check that slice 1 sent two beats of output 100 and nothing after its reset
    assert cut.resets == [(1, 0, 101)]
    assert [w.valid_beats for w in cut.slices[1].cascade_out[99:]] == [None, 2]

    # Expect slice 2 to add the four words of those beats, then only its own sums
    upstream = whole.slices[1].cascade_out[100].sums
    total = whole.slices[2].cascade_out[100].sums
    own = [t - u for t, u in zip(total, upstream)]
    word = cut.slices[2].cascade_out[100]
    assert word.sums == total[:4] + own[4:] and word.mark
    assert not cut.slices[2].cascade_out[99].mark
    marks = [w.mark for w in cut.terminal.cascade_out]
    assert marks == [False] * 100 + [True] * 156
    assert cut.terminal.beats[-1].tuser & 2 and not whole.terminal.beats[-1].tuser & 2
    assert [part.flags for part in cut.slices] == [0, cascade, cascade, 0]


def test_beats_sent_follow_the_reset_edge():
    # The downstream samples beat i at edge 20 + i, registered one edge earlier
    assert [km.beats_sent(edge, 20, 3) for edge in range(16, 24)] == [0, 0, 0, 1, 2, 3, 3, 3]
    assert km.beats_sent(21, 20, 6) == 3


def test_chain_terminal_reset_keeps_results():
    rng = np.random.default_rng(6)
    whole = chain_with_line()
    reset = chain_with_line()
    for period in range(700):
        row = rng.integers(-3000, 3000, 256)
        if period == 400:
            reset.reset_slice(3)
            kept = len(reset.terminal.beats)
        whole.period(row, int(period == 0))
        reset.period(row, int(period == 0))
    whole.flush()
    reset.flush()

    # Check that the line in flight gets no further beat and earlier results stay
    assert reset.resets == [(3, kept, 100)]
    assert 0 < kept < len(whole.terminal.beats)
    assert reset.terminal.beats == whole.terminal.beats[:kept]
    assert reset.terminal.cascade_out == whole.terminal.cascade_out[:100]
    assert [part.flags for part in reset.slices] == [0, 0, 0, 1 << km.FLAG_BIT["cascade"]]
    assert reset.terminal.counters["LINES_OUT"] == 0


# Coherence and baseband


def baseband_reference(model, line):
    """Coherence, gain, mixer, CIC and FIR from the terminal's cascade words."""
    desc = line.desc
    words = [w for w in model.cascade_out if w.tag == line.line_id]
    depth = len(words)
    outputs = {}
    for beam in range(desc["beams"]):
        mains = [w.sums[3 * beam] for w in words]
        a_values = [reference.sat(w.sums[3 * beam + 1], 24) for w in words]
        b_values = [reference.sat(w.sums[3 * beam + 2], 24) for w in words]
        in_phase = []
        quad = []
        for n in range(depth):
            weight = 32768
            if desc["coh_en"]:
                half = desc["coh_window"] // 2
                window = [k for k in range(n - half, n + half) if 0 <= k < depth]
                s_ab = sum(a_values[k] * b_values[k] for k in window)
                s_aa = sum(a_values[k] ** 2 for k in window)
                s_bb = sum(b_values[k] ** 2 for k in window)
                weight = ka.coherence_weight(s_ab, s_aa, s_bb, desc["coh_eps"])
            weighted = reference.sat(reference.rnd(mains[n] * weight, 15), 32)
            gained = reference.sat(reference.rnd(weighted, desc["gain_shift"]), 18)
            index = reference.nco_index(desc["beam"][beam]["nco_phase"], desc["nco_inc"], n)
            cos_k = reference.nco_cos(index)
            sin_k = reference.nco_sin(index)
            in_phase.append(reference.sat(reference.rnd(gained * cos_k, 15), 18))
            quad.append(reference.sat(reference.rnd(-gained * sin_k, 15), 18))
        decim = desc["decim"]
        instants = [n for n in range(depth) if (n + 1) % decim == 0 or n == depth - 1]
        result = []
        for series in (in_phase, quad):
            cumulative = np.cumsum(np.cumsum(np.cumsum(np.array(series, dtype=object))))
            taken = [cumulative[n] for n in instants]
            combed = np.diff(np.array([0] + taken, dtype=object))
            combed = np.diff(np.concatenate([[0], combed]))
            combed = np.diff(np.concatenate([[0], combed]))
            decimated = [reference.sat(reference.rnd(int(v), desc["cic_shift"]), 18) for v in combed]
            filtered = np.convolve(np.array(decimated, dtype=object),
                                   np.array([int(h) for h in model.fir[desc["fir_bank"]]],
                                            dtype=object))[: len(decimated)]
            result.append([reference.sat(reference.rnd(int(v), 16), 16) for v in filtered])
        outputs[beam] = result
    return outputs


@pytest.mark.parametrize("decim,depth", [(4, 300), (5, 303), (2, 256)])
def test_baseband_matches_reference(decim, depth):
    rng = np.random.default_rng(decim)
    model = km.SliceModel()
    host = kh.Beamformer(model.apb_write)
    host.line(depth=depth, steer_deg=(-2.0, 0.0, 2.0), decim=decim, holdoff=300, dax=(2, 0.2),
              coh_window=32, gain_shift=7, nco_phase=(0, 1 << 30, 123456789), f_demod_mhz=3.3)
    run(model, depth + 400, triggers=(2,), rng=rng, level=6000)
    model.flush()
    expected = baseband_reference(model, model.lines[0])
    lines = beats_by_line(model.beats, 3)
    assert len(lines) == 1
    for beam in range(3):
        beats = lines[0][beam]
        got_i = [ka.to_signed(b.tdata & 0xFFFF, 16) for b in beats]
        got_q = [ka.to_signed(b.tdata >> 16, 16) for b in beats]
        assert got_i == expected[beam][0]
        assert got_q == expected[beam][1]
        assert len(beats) == -(-depth // decim)


def echo_samples(probe, origin, scatterers, fs, c_mps, periods, f0=5e6, amplitude=2500.0):
    """Point-scatterer echoes of a 2-cycle pulse sent from ``origin`` at line sample 0."""
    positions = probe.positions()
    times = np.arange(periods) / fs
    samples = np.zeros((periods, len(positions)))
    duration = 2.0 / f0
    for point in scatterers:
        delay = (np.linalg.norm(point - origin) + np.linalg.norm(positions - point, axis=1)) / (
            c_mps * 1e3)
        local = times[:, None] - delay[None, :]
        inside = (local >= 0) & (local < duration)
        pulse = np.sin(2 * np.pi * f0 * local) * 0.5 * (1 - np.cos(2 * np.pi * local / duration))
        samples += amplitude * np.where(inside, pulse, 0.0)
    return np.clip(np.round(samples), -8192, 8191).astype(np.int64)


@pytest.mark.parametrize("f_demod_mhz,nco_phase", [
    (5.0, 0),
    (4.9, (0x12345678, 0x9ABCDEF1, 0x0F0F0F0F)),
], ids=["on-grid", "off-grid"])
def test_output_accuracy_against_float_das(f_demod_mhz, nco_phase):
    fs = 40e6
    c_mps = 1540.0
    depth = 1024
    model = km.SliceModel()
    host = kh.Beamformer(model.apb_write)
    setup = host.line(depth=depth, steer_deg=(-1.5, 0.0, 1.5), dax=None, holdoff="auto",
                      gain_shift=8, fnum=1.5, f_demod_mhz=f_demod_mhz, nco_phase=nco_phase)
    probe = setup.probe
    scatterers = [np.array([0.0, z]) for z in (4.0, 8.0, 12.0, 16.0)] + [np.array([0.5, 10.0])]
    periods = depth + setup.holdoff + 40
    samples = echo_samples(probe, np.zeros(2), scatterers, fs, c_mps, periods)
    for period in range(periods):
        model.period(samples[period], int(period == 0))
    model.flush()
    desc = model.lines[0].desc
    lines = beats_by_line(model.beats, 3)
    assert len(lines) == 1

    # Float reference: positions from float64 geometry rounded to 1/16
    geometry = setup.geometry[0]
    outputs = np.arange(depth)
    tau = geometry.tau(outputs)
    active = geometry.active(outputs)
    grid = np.floor(tau * 16 + 0.5) / 16
    base = np.floor(grid).astype(int)
    frac = grid - base
    lateral = geometry.lateral()
    window_table = model.win[0]
    decim = desc["decim"]
    coefficients = model.fir[0] / 16384.0
    total_error = 0.0
    total_signal = 0.0
    for beam in range(3):
        main = np.zeros(depth)
        for channel in range(64):
            mu = frac[channel, beam]
            taps = np.stack([-mu * (mu - 1) * (mu - 2) / 6, (mu + 1) * (mu - 1) * (mu - 2) / 2,
                             -(mu + 1) * mu * (mu - 2) / 2, (mu + 1) * mu * (mu - 1) / 6])
            index = base[channel, beam][None, :] + np.arange(-1, 3)[:, None]
            valid = (index >= 0) & (index < periods)
            values = np.where(valid, samples[np.clip(index, 0, periods - 1), channel], 0)
            interp = (taps * values).sum(axis=0)
            with np.errstate(divide="ignore"):
                normalized = 4 * 1.5 * lateral[channel, beam] / outputs
            slot = np.clip(np.floor(64 + 64 * np.nan_to_num(normalized, posinf=2.0, neginf=-2.0)), 0, 127).astype(int)
            weight = window_table[slot]
            main += np.where(active[channel, beam], interp * weight / 64.0, 0.0)
        theta = 2 * np.pi * ((desc["beam"][beam]["nco_phase"] + outputs * desc["nco_inc"]) % 2 ** 32) / 2 ** 32
        mixed = main / 2 ** desc["gain_shift"] * np.exp(-1j * theta)
        kernel = np.ones(decim)
        cic = signal.lfilter(np.convolve(np.convolve(kernel, kernel), kernel), [1.0], mixed)
        decimated = cic[decim - 1::decim] / 2 ** desc["cic_shift"]
        filtered = signal.lfilter(coefficients, [1.0], decimated) / 4.0
        beats = lines[0][beam]
        got = np.array([ka.to_signed(b.tdata & 0xFFFF, 16) + 1j * ka.to_signed(b.tdata >> 16, 16)
                        for b in beats])
        total_error += float(np.sum(np.abs(got - filtered) ** 2))
        total_signal += float(np.sum(np.abs(filtered) ** 2))
    ratio_db = 10 * np.log10(total_signal / total_error)
    print(f"model I/Q error energy {ratio_db:.1f} dB below signal (NCO {f_demod_mhz} MHz)")
    assert np.max(np.abs(got)) > 2000
    assert ratio_db >= 60.0


def test_fifo_overflow_terminations_and_line_drop():
    model = km.SliceModel()
    host = kh.Beamformer(model.apb_write)
    lines = 10
    host.line(depth=256, decim=2, holdoff=256, dax=None, line_id=0)
    blocked = range(256, 256 + 7 * 256)
    for period in range(256 * (lines + 2)):
        if len(model.queue) < 2 and model.commit_seq + len(model.queue) < lines:
            host.line(depth=256, decim=2, dax=None)
        pops = 0 if period in blocked else None
        model.period(np.full(64, 300), int(period % 256 == 0 and period < 256 * lines), pops=pops)
    model.flush()
    assert model.flags >> km.FLAG_BIT["fifo_full"] & 1
    assert model.flags >> km.FLAG_BIT["line_drop"] & 1
    per_line = beats_by_line(model.beats, 4)
    dropped = model.counters["LINES_DROPPED"]
    assert dropped >= 1
    assert len(per_line) + dropped == lines
    assert model.counters["LINES_OUT"] == len(per_line)
    # Every delivered beam ends with exactly one tlast, the overflowed ones with the mark
    for line in per_line:
        for beam in range(4):
            assert [b.tlast for b in line[beam]].count(1) == 1
    overflowed = [line for line in per_line if len(line[0]) != 128]
    assert overflowed and all(line[b][-1].tuser & 2 for line in overflowed for b in range(4))
    assert model.counters["LINES_MARKED"] == len(overflowed)
    # The FIFO held exactly 2048 beats before the first overflow
    first_mark = next(i for i, b in enumerate(model.beats) if b.tuser & 2)
    assert first_mark == 2048
