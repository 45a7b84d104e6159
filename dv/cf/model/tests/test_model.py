"""Registers, ingest rules and ensemble handling of the model."""

import numpy as np
import pytest

import kdb_cf_arith as ka
import kdb_cf_flowsim as fs
import kdb_cf_host as kh
import kdb_cf_model as km
from helpers import expected_words, noise_ensemble, out_words, running
from kdb_cf_model import rm


def counters(model):
    return {name: model.regs[name] for name in km.COUNTERS if model.regs[name]}


def flags(model):
    return {name for name, bit in km.FLAG.items() if model.regs["FLAGS"] >> bit & 1}


# Registers
def test_reset_values_and_read_only_registers():
    model = km.CfModel()
    assert model.read("ID") == 0x4B444346
    assert model.read("CONFIG") == 16384 | 16 << 16 | 64 << 24
    assert model.read("VERSION") == 1
    assert model.read("STATUS") == 1
    assert model.read("SHAPE") == rm.pack("SHAPE", rounds=8, rows=2, lines=1, beams=1)
    assert model.read("HOLD") == 1024
    for name in ("ID", "CONFIG", "VERSION", "STATUS") + km.COUNTERS:
        assert model.write(name, 0xFFFFFFFF).error
    assert model.read("ID") == 0x4B444346


def test_unmapped_misaligned_and_strobes():
    model = km.CfModel()
    for addr in (0x01C, 0x034, 0x03C, 0x064, 0x3FC, 0xC00, 0xFFC, 0x021, 0x402):
        assert model.access(addr, False).error
        assert model.access(addr, True, 1).error
    assert model.access(rm.address("THRESHOLD"), True, 5, strb=0x7).error
    assert model.read("THRESHOLD") == 0
    assert not model.access(rm.address("THRESHOLD"), True, 0xFFFF0005).error
    assert model.read("THRESHOLD") == 5


def test_run_refused_for_each_setting_out_of_range():
    good = dict(rounds=8, rows=4, lines=2, beams=2, gates=64)
    cases = [dict(rounds=1), dict(rounds=17), dict(rows=1), dict(rows=9), dict(lines=0),
             dict(lines=9), dict(beams=0), dict(beams=5), dict(gates=7), dict(gates=1025),
             dict(rounds=16, rows=16, lines=8, beams=4, gates=32 + 1)]
    for case in cases:
        model = km.CfModel()
        shape = {key: case.get(key, good[key]) for key in ("rounds", "rows", "lines", "beams")}
        assert not model.write("SHAPE", **shape).error
        assert not model.write("GATES", gates=case.get("gates", good["gates"]), window=3).error
        assert model.write("CTRL", 1).error, case
        assert model.read("CTRL") == 0 and "settings" in flags(model)
    for window in (0, 9):
        model = km.CfModel()
        model.write("GATES", gates=64, window=window)
        assert model.write("CTRL", 1).error
    model = km.CfModel()
    model.write("SHAPE", rounds=16, rows=16, lines=8, beams=4)
    model.write("GATES", gates=32, window=8)
    assert not model.write("CTRL", 1).error
    assert model.write("GATES", gates=16, window=8).error
    assert model.write("HOLD", 5).error
    assert model.read("GATES") == rm.pack("GATES", gates=32, window=8)
    assert not model.write("CTRL", 0).error
    assert not model.write("HOLD", 5).error


def test_rows_above_lanes_refused():
    model = km.CfModel(lanes=8)
    model.write("SHAPE", rounds=16, rows=9, lines=1, beams=1)
    assert model.write("CTRL", 1).error


def test_flags_clear_by_writing_one_and_irq():
    model = km.CfModel()
    model.write("SHAPE", rounds=1)
    model.write("CTRL", 1)
    model.beat(0, 0, 1, 0)
    assert flags(model) == {"settings", "idle_beat"}
    assert model.irq == 0
    model.write("IRQ_MASK", 1 << km.FLAG["idle_beat"])
    assert model.irq == 1
    model.write("FLAGS", 1 << km.FLAG["settings"])
    assert flags(model) == {"idle_beat"}
    model.write("FLAGS", 0xFFF)
    assert model.irq == 0 and model.read("FLAGS") == 0


def test_coefficients_sign_extend_and_lock_while_selected():
    model = km.CfModel()
    addr = rm.coef_address(1, 3, 5)
    assert not model.access(addr, True, 0x12348001).error
    assert model.access(addr, False).rdata == 0xFFFF8001
    model.write("PAGE_SEL", 1)
    model.write("CTRL", 1)
    assert model.access(addr, True, 7).error and "page" in flags(model)
    assert model.access(addr, False).rdata == 0xFFFF8001
    assert not model.access(rm.coef_address(0, 3, 5), True, 7).error
    model.write("CTRL", 0)
    assert not model.access(addr, True, 7).error


# Ingest and datapath
@pytest.mark.parametrize("interleave", [True, False])
def test_one_ensemble_bit_exact_in_both_beam_orders(interleave):
    rng = np.random.default_rng(10)
    model, host, setup = running(n=6, beams=3, lines=2, gates=16, filter=("regression", 1),
                                 window=3, power_db=60)
    x_i, x_q = noise_ensemble(rng, setup)
    model.push(fs.beats(x_i, x_q, interleave=interleave, beam_order=None if interleave
                        else [0, 2, 1]))
    assert out_words(model) == list(expected_words(setup, x_i, x_q).ravel())
    beats = model.expected
    assert [beat.tid for beat in beats[::16]] == list(range(6))
    assert beats[0].tuser == 3 and beats[16].tuser == 1 and beats[1].tuser == 0
    assert [beat.tlast for beat in beats[:16]] == [0] * 15 + [1]
    assert counters(model) == {"ENS_DELIVERED": 1}


def test_armed_discards_until_first_beat_of_beam_zero():
    rng = np.random.default_rng(11)
    model, host, setup = running(n=2, beams=2, gates=8)
    x_i, x_q = noise_ensemble(rng, setup)
    model.push([(5, 1, 1, 0), (6, 1, 0, 0), (7, 0, 0, 1)])
    assert model.mode == km.ARMED and model.regs["BEATS_IDLE"] == 3
    model.push(fs.beats(x_i, x_q))
    assert out_words(model) == list(expected_words(setup, x_i, x_q).ravel())


def test_beats_while_idle_are_counted():
    model = km.CfModel()
    model.push([(1, 0, 1, 0)] * 5)
    assert counters(model) == {"BEATS_IDLE": 5} and flags(model) == {"idle_beat"}


def make_lines(x_i, x_q, n, line, beams, gates):
    return [[(ka.pack_beat(x_i[n, line, b, g], x_q[n, line, b, g]), b, int(g == 0),
              int(g == gates - 1)) for g in range(gates)] for b in range(beams)]


def test_short_long_marked_lines():
    rng = np.random.default_rng(12)
    model, host, setup = running(n=2, beams=2, gates=8)
    x_i, x_q = noise_ensemble(rng, setup)
    beats = []
    for n in range(2):
        lines = make_lines(x_i, x_q, n, 0, 2, 8)
        if n == 0:
            lines[0] = lines[0][:5]
            lines[0][-1] = lines[0][-1][:3] + (1,)
            lines[1] = lines[1][:7] + [(lines[1][7][0], 1, 0, 0), (123, 1, 0, 0), (9, 1, 2, 1)]
        beats += lines[0] + lines[1]
    model.push(beats)
    x_i2, x_q2 = x_i.copy(), x_q.copy()
    x_i2[0, 0, 0, 5:] = 0
    x_q2[0, 0, 0, 5:] = 0
    assert out_words(model) == list(expected_words(setup, x_i2, x_q2, fault=[1, 1]).ravel())
    assert counters(model) == {"ENS_DELIVERED": 1, "LINES_SHORT": 1, "LINES_LONG": 1,
                               "LINES_MARKED": 1}


def test_repeated_first_beat_closes_the_firing():
    rng = np.random.default_rng(13)
    model, host, setup = running(n=2, beams=3, gates=8)
    x_i, x_q = noise_ensemble(rng, setup)
    first = make_lines(x_i, x_q, 0, 0, 3, 8)
    second = make_lines(x_i, x_q, 1, 0, 3, 8)
    # beam 0 whole, beam 1 open after 3 beats, beam 2 missing, then beam 0 starts again
    model.push(first[0] + first[1][:3] + second[0] + second[1] + second[2])
    x_i2, x_q2 = x_i.copy(), x_q.copy()
    x_i2[0, 0, 1, 3:] = 0
    x_q2[0, 0, 1, 3:] = 0
    x_i2[0, 0, 2] = 0
    x_q2[0, 0, 2] = 0
    assert out_words(model) == list(expected_words(setup, x_i2, x_q2, fault=[0, 1, 1]).ravel())
    assert counters(model) == {"ENS_DELIVERED": 1, "LINES_FILLED": 2}
    assert "closed" in flags(model)


def test_closing_beat_ends_its_own_open_line_as_short():
    rng = np.random.default_rng(14)
    model, host, setup = running(n=2, beams=1, gates=8)
    x_i, x_q = noise_ensemble(rng, setup)
    first = make_lines(x_i, x_q, 0, 0, 1, 8)
    second = make_lines(x_i, x_q, 1, 0, 1, 8)
    model.push(first[0][:4] + second[0])
    assert counters(model) == {"ENS_DELIVERED": 1, "LINES_FILLED": 1, "LINES_SHORT": 1}


def test_dropped_beats_change_no_line():
    rng = np.random.default_rng(15)
    model, host, setup = running(n=2, beams=2, gates=8)
    x_i, x_q = noise_ensemble(rng, setup)
    beats = fs.beats(x_i, x_q)
    # a tid out of range, then a beam-1 beat with no first-beat mark between the firings
    beats = beats[:3] + [(77, 3, 1, 0)] + beats[3:16] + [(79, 1, 0, 0)] + beats[16:]
    model.push(beats)
    assert out_words(model) == list(expected_words(setup, x_i, x_q).ravel())
    assert counters(model) == {"ENS_DELIVERED": 1, "BEATS_DROPPED": 2}
    assert {"tid", "no_start"} <= flags(model)


def test_long_line_in_last_firing_sets_its_slot_fault():
    rng = np.random.default_rng(16)
    model, host, setup = running(n=2, beams=1, lines=1, gates=8)
    x_i, x_q = noise_ensemble(rng, setup)
    beats = fs.beats(x_i, x_q)
    beats[-1] = beats[-1][:3] + (0,)
    beats.append((ka.pack_beat(999, -999), 0, 0, 1))
    model.push(beats)
    assert out_words(model) == list(expected_words(setup, x_i, x_q, fault=[1]).ravel())
    assert counters(model) == {"ENS_DELIVERED": 1, "LINES_LONG": 1}
    assert all(ka.unpack_out(word)["fault"] for word in out_words(model))


def test_settings_and_page_sampled_at_first_beat():
    rng = np.random.default_rng(17)
    model, host, setup = running(n=4, beams=1, gates=8, filter=("regression", 0))
    x_i, x_q = noise_ensemble(rng, setup)
    beats = fs.beats(x_i, x_q)
    model.push(beats[:3])
    model.write("THRESHOLD", 0xFFFF)
    second = host.ensemble(n=4, beams=1, gates=8, filter=("fir", [1, -1]), power_db=30)
    model.push(beats[3:])
    assert out_words(model) == list(expected_words(setup, x_i, x_q).ravel())
    model.push(beats)
    assert out_words(model, 8) == list(expected_words(second, x_i, x_q).ravel())


def test_run_clear_discards_the_ensemble_being_filled():
    rng = np.random.default_rng(18)
    model, host, setup = running(n=2, beams=1, gates=8)
    x_i, x_q = noise_ensemble(rng, setup)
    beats = fs.beats(x_i, x_q)
    model.push(beats + beats[:5])
    host.stop()
    model.push(beats[5:])
    assert counters(model) == {"ENS_DELIVERED": 1, "ENS_STOPPED": 1, "BEATS_IDLE": 11}
    assert model.read("STATUS") & 1
    assert len(model.expected) == 8


def test_lost_ensemble_with_output_held():
    """With no output beat leaving, the third ensemble finds no free buffer."""
    rng = np.random.default_rng(19)
    model, host, setup = running(timeline=km.Timeline(), n=2, beams=1, gates=128, hold=10)
    x_i, x_q = noise_ensemble(rng, setup)
    beats = fs.beats(x_i, x_q)
    cycle = model.now + 10
    for number in range(4):
        for index, beat in enumerate(beats):
            stall = 10 if index == 1 and number >= 2 else 0
            cycle += 1 + stall
            model.beat(*beat, cycle=cycle, stall=stall)
    assert [item["kept"] for item in model.holds] == [True, True, False, False]
    assert [item["waited"] for item in model.holds] == [0, 0, 10, 10]
    assert model.regs["ENS_LOST"] == 2 and len(model.expected) == 256


def test_lost_decision_open_when_release_unknown():
    rng = np.random.default_rng(20)
    model, host, setup = running(timeline=km.Timeline(), n=2, beams=1, gates=128, hold=100)
    # the first ensemble's beats leave one every 4 cycles from 300 cycles on
    takes = [model.now + 300 + 4 * index for index in range(256)]
    model.timeline = km.Timeline(takes, takes)
    x_i, x_q = noise_ensemble(rng, setup)
    beats = fs.beats(x_i, x_q)
    cycle = model.now + 10
    with pytest.raises(km.Ambiguous):
        for number in range(3):
            for beat in beats:
                cycle += 1
                model.beat(*beat, cycle=cycle)


def test_host_rejects_shape_change_while_running():
    model, host, setup = running(n=4, gates=8)
    with pytest.raises(kh.HostError):
        host.ensemble(n=5, gates=8)


def test_counter_stops_at_its_top_and_the_flag_still_sets():
    model, host, setup = running(n=2, beams=1, gates=8)
    model.write("CTRL", 0)
    model.regs["BEATS_IDLE"] = km.COUNT_MAX - 1
    model.push([(1, 0, 0, 0)] * 2)
    model.write("FLAGS", 1 << km.FLAG["idle_beat"])
    model.push([(1, 0, 0, 0)])
    assert model.regs["BEATS_IDLE"] == km.COUNT_MAX
    assert "idle_beat" in flags(model)


def test_closure_of_a_line_with_d_beats_and_of_another_beam_short_line():
    rng = np.random.default_rng(21)
    model, host, setup = running(n=2, beams=2, gates=8)
    x_i, x_q = noise_ensemble(rng, setup)
    first = make_lines(x_i, x_q, 0, 0, 2, 8)
    second = make_lines(x_i, x_q, 1, 0, 2, 8)
    # beam 0 has all D beats but no tlast, beam 1 three beats, then beam 0 starts round 1
    first[0][-1] = first[0][-1][:3] + (0,)
    model.push(first[0] + first[1][:3] + second[0] + second[1])
    x_i2, x_q2 = x_i.copy(), x_q.copy()
    x_i2[0, 0, 1, 3:] = 0
    x_q2[0, 0, 1, 3:] = 0
    assert out_words(model) == list(expected_words(setup, x_i2, x_q2, fault=[1, 1]).ravel())
    assert counters(model) == {"ENS_DELIVERED": 1, "LINES_FILLED": 2}


def timed_beats(model, beats, cycle, stall_at=None, stall=0):
    for index, beat in enumerate(beats):
        extra = stall if index == stall_at else 0
        cycle += 1 + extra
        model.beat(*beat, cycle=cycle, stall=extra)
    return cycle


def test_line_faults_in_a_lost_ensemble_are_counted():
    rng = np.random.default_rng(22)
    model, host, setup = running(timeline=km.Timeline(), n=2, beams=2, gates=64, hold=10)
    x_i, x_q = noise_ensemble(rng, setup)
    beats = fs.beats(x_i, x_q, interleave=False)
    cycle = timed_beats(model, beats + beats, model.now + 10)
    # the third ensemble: a marked line, a short line and a dropped beat
    lost = list(beats)
    lost[63] = lost[63][:2] + (2, 1)
    lost = lost[:64] + lost[64:73] + [lost[127]] + [(5, 3, 1, 0)] + lost[128:]
    timed_beats(model, lost, cycle, stall_at=2, stall=10)
    assert [item["kept"] for item in model.holds] == [True, True, False]
    assert counters(model) == {"ENS_LOST": 1, "LINES_MARKED": 1, "LINES_SHORT": 1,
                               "BEATS_DROPPED": 1}
    assert len(model.expected) == 256


def test_lost_ensemble_stopped_after_the_decision_stays_lost():
    rng = np.random.default_rng(23)
    model, host, setup = running(timeline=km.Timeline(), n=2, beams=1, gates=128, hold=10)
    x_i, x_q = noise_ensemble(rng, setup)
    beats = fs.beats(x_i, x_q)
    cycle = timed_beats(model, beats + beats, model.now + 10)
    cycle = timed_beats(model, beats[:40], cycle, stall_at=2, stall=10)
    model.access(rm.address("CTRL"), True, 0, cycle=cycle + 5)
    timed_beats(model, beats[40:], cycle + 10)
    assert counters(model) == {"ENS_LOST": 1, "BEATS_IDLE": 216}


def test_lost_ensemble_stopped_in_its_hold_off_is_not_counted():
    rng = np.random.default_rng(24)
    model, host, setup = running(timeline=km.Timeline(), n=2, beams=1, gates=128, hold=50)
    x_i, x_q = noise_ensemble(rng, setup)
    beats = fs.beats(x_i, x_q)
    cycle = timed_beats(model, beats + beats, model.now + 10)
    cycle = timed_beats(model, beats[:1], cycle)
    model.access(rm.address("CTRL"), True, 0, cycle=cycle + 20)
    timed_beats(model, beats[1:], cycle + 30)
    assert counters(model) == {"BEATS_IDLE": 256}


def test_run_cleared_during_a_zero_fill():
    rng = np.random.default_rng(25)
    model, host, setup = running(timeline=km.Timeline(), n=2, beams=3, gates=128)
    x_i, x_q = noise_ensemble(rng, setup)
    first = make_lines(x_i, x_q, 0, 0, 3, 128)
    second = make_lines(x_i, x_q, 1, 0, 3, 128)
    # beams 1 and 2 missing: 256 cycles of fill, RUN cleared in the second line's fill
    cycle = timed_beats(model, first[0], model.now + 10)
    cycle = timed_beats(model, second[0][:2], cycle)
    model.access(rm.address("CTRL"), True, 0, cycle=cycle + 190)
    timed_beats(model, second[0][2:], cycle + 300)
    assert counters(model) == {"ENS_STOPPED": 1, "LINES_FILLED": 1, "BEATS_IDLE": 128}
    assert "closed" in flags(model)
