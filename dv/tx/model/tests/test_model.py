"""Register file, timeline, pages, halts, links and reset of the model."""

import pytest

import kdb_tx_model as km
from kdb_tx_model import rm

from helpers import four, single

PROBE = dict(geom="phased", pitch_mm=0.2, elements=64, c_mps=1540.0)


def read(bus, name, index=0):
    value, ok = bus.read(rm.address(name, index))
    assert ok
    return value


def value_at(trace, cycle):
    return [value for at, value in trace if at <= cycle][-1]


def test_reset_values_of_every_register():
    _, _, bus, _ = single()
    for name, register in rm.REGISTERS.items():
        for index in range(register["count"]):
            value, ok = bus.read(rm.address(name, index))
            assert ok, name
            expected = 0 if register["access"] == "WO" else rm.reset_word(name)
            if name == "CONFIG":
                expected = 64 | 1 << 14
            if name == "STATUS":
                expected = 1 << 8
            assert value == expected, name


def test_version_reads_one_zero():
    _, _, bus, _ = single()
    value = read(bus, "VERSION")
    assert (value >> 8 & 0xFF, value & 0xFF) == (1, 0)
    assert not bus.write(rm.address("VERSION"), 0x0200)
    assert read(bus, "VERSION") == 0x0100


def test_failed_accesses_change_nothing():
    _, _, bus, _ = single()
    assert not bus.write(rm.address("ID"), 1)
    assert not bus.write(0x070, 1)
    assert not bus.write(0x402, 1)
    assert not bus.write(0x40C, 1)
    assert not bus.write(rm.address("FRAMES"), 5, strb=0x7)
    assert read(bus, "FRAMES") == 0
    assert bus.read(0x03C)[1] is False
    assert not bus.write(rm.address("CMD"), 2)


def test_element_coordinates_read_sign_extended():
    _, model, bus, _ = single()
    assert bus.write(rm.table_address("ELEM", 5, 0), 0x3FFFFFF)
    assert bus.write(rm.table_address("ELEM", 5, 1), 0xFC000000 | 12345)
    assert bus.read(rm.table_address("ELEM", 5, 0))[0] == 0xFFFFFFFF
    assert bus.read(rm.table_address("ELEM", 5, 1))[0] == 12345
    assert model.elem_x[5] == -1


def test_wave_len_follows_the_table():
    _, _, bus, host = single()
    host.waveform(2, "pulse", f_mhz=5.0, cycles=2)
    assert read(bus, "WAVE_LEN", 2) == 160
    assert bus.write(rm.table_address("WAVE", 1, bank=2), 3 << 10)
    assert read(bus, "WAVE_LEN", 2) == 40


def run_frames(host, bus, system, events, frames, frame_first=0):
    host.run(frame_first=frame_first, frames=frames)
    run_write = bus.cycle - 1
    total = sum(e.fields["pri"] * (e.fields["repeats"] + 1) for e in events)
    system.run_until(bus.cycle + frames * total + 2000)
    return run_write


def test_first_run_timeline():
    system, model, bus, host = single(ready_delay=90)
    host.waveform(0, "pulse", f_mhz=5.0, cycles=1)
    event = host.event(**PROBE, mode="plane", steer_deg=3.0, pri=700, trigger_us=1.0)
    w = run_frames(host, bus, system, [event], 1)
    words = model.trace("sync_out")
    prepare = words[1][0]
    assert km.sync_fields(words[1][1])[0] == km.SYNC_PREPARE
    assert prepare == w + 3
    start = model.starts[0].cycle
    assert start - 5 == prepare + 2 + 90
    assert model.trace("tx_active")[1] == (start, 1)
    assert model.trace("line_trigger")[1] == (start + 400, 1)
    assert (prepare, 0) in model.trace("ready_out")
    assert model.stops and model.flags >> km.FLAG["stopped"] & 1
    assert read(bus, "EVENTS") == 1 and read(bus, "FRAMES_STARTED") == 1
    assert read(bus, "STATUS") & 1 == 0 and read(bus, "CTRL") == 0


def test_repeats_frames_and_minimum_pri():
    system, model, bus, host = single()
    host.waveform(0, "pulse", f_mhz=10.0, cycles=1)
    events = [host.event(**PROBE, mode="plane", steer_deg=1.0, pri=512, repeat=3, index=0,
                         last_in_frame=False, trigger_us=0.0),
              host.event(**PROBE, mode="plane", steer_deg=-1.0, pri=600, repeat=2, index=1,
                         last_in_frame=True, trigger_us=511 / 400)]
    run_frames(host, bus, system, events, 2)
    starts = [s.cycle for s in model.starts]
    assert [s.index for s in model.starts] == [0, 0, 0, 1, 1] * 2
    gaps = [b - a for a, b in zip(starts, starts[1:])]
    assert gaps == [512, 512, 512, 600, 600, 512, 512, 512, 600]
    assert [s.frame for s in model.starts] == [True, False, False, False, False] * 2
    triggers = [cycle for cycle, value in model.trace("line_trigger") if value]
    assert len(triggers) == 10
    assert read(bus, "EVENTS") == 10 and read(bus, "FRAMES_STARTED") == 2


def test_clear_run_stops_at_frame_end():
    system, model, bus, host = single()
    host.waveform(0, "pulse", f_mhz=10.0, cycles=1)
    events = [host.event(**PROBE, mode="plane", steer_deg=0.0, pri=1000, index=i,
                         last_in_frame=(i == 2)) for i in range(3)]
    host.run(frames=0)
    system.run_until(bus.cycle + 4500)
    assert bus.write(rm.address("CTRL"), 0)
    system.run_until(bus.cycle + 8000)
    assert len(model.starts) % 3 == 0
    stop_word = [c for c, w in model.trace("sync_out") if km.sync_fields(w)[0] == km.SYNC_STOP]
    assert len(stop_word) == 1
    assert stop_word[0] + 4 == model.starts[-1].cycle + 1000
    assert model.halts == []
    del events


def test_commit_to_page_in_use_fails_and_flip_applies_at_frame():
    system, model, bus, host = single()
    host.waveform(0, "pulse", f_mhz=10.0, cycles=1)
    for index in range(2):
        host.event(**PROBE, mode="plane", steer_deg=0.0, pri=800, index=index,
                   last_in_frame=(index == 1), page=0)
    host.event(**PROBE, mode="plane", steer_deg=5.0, pri=900, index=0, last_in_frame=True,
               page=1)
    host.run(frames=0)
    system.run_until(bus.cycle + 1000)
    assert not bus.write(rm.address("COMMIT"), rm.pack("COMMIT", index=3, page=0))
    assert bus.write(rm.address("COMMIT"), rm.pack("COMMIT", index=3, page=1))
    assert bus.write(rm.address("CMD"), 2)
    flip = bus.cycle - 1
    system.run_until(bus.cycle + 5000)
    pages = [(s.cycle, s.page) for s in model.starts]
    changed = [cycle for (cycle, page), (_, before) in zip(pages[1:], pages) if page != before]
    assert len(changed) == 1
    assert all(page == 1 for _, page in pages if _ >= changed[0])
    assert changed[0] - 5 >= flip + 1
    assert read(bus, "STATUS") >> 4 & 1 == 1 and read(bus, "PAGE") == 1


def test_range_error_halts_before_the_event():
    system, model, bus, host = single()
    host.waveform(0, "pulse", f_mhz=10.0, cycles=1)
    host.event(**PROBE, mode="plane", pri=600, index=0, last_in_frame=False)
    host.event(**PROBE, mode="plane", pri=600, trigger_us=2.0, index=1, last_in_frame=True)
    system.run_until(bus.cycle + 10)
    assert bus.write(rm.address("IRQ_MASK"), 1)
    host.run(frames=1)
    system.run_until(bus.cycle + 3000)
    assert [s.index for s in model.starts] == [0]
    assert model.halts[0][1] == "range"
    assert model.halts[0][0] == model.starts[0].cycle
    halt = read(bus, "HALT_EVENT")
    assert halt == 1 | 0 << 12 | 1 << 15
    assert read(bus, "HALTS", 0) == 1
    assert model.trace("irq")[-1][1] == 1
    h = model.halts[0][0]
    assert (h + 1, 1) in model.trace("halt_out")
    assert (h + 2, 1) in model.trace("irq")


def test_overrun_halts_before_any_output():
    system, model, bus, host = single()
    host.waveform(0, "pulse", f_mhz=5.0, cycles=1)
    host.event(geom="linear", pitch_mm=0.3, elements=64, c_mps=1540.0, mode="plane",
               steer_deg=10.0, pri=512, index=0)
    host.run(frames=1)
    system.run_until(bus.cycle + 2000)
    assert model.starts == [] and model.halts[0][1] == "overrun"
    assert all(len(changes) == 1 for changes in model.element_changes())


def test_abort_clamps_from_w_plus_4():
    system, model, bus, host = single()
    host.waveform(0, "pulse", f_mhz=1.0, cycles=4)
    host.event(**PROBE, mode="plane", steer_deg=0.0, pri=3000, index=0)
    host.run(frames=0)
    system.run_until(model.starts[0].cycle + 500 if model.starts else bus.cycle + 700)
    while not model.starts:
        system.run_until(system.cycle + 100)
    bus.idle(max(0, model.starts[0].cycle + 300 - bus.cycle))
    assert bus.write(rm.address("CMD"), 1)
    w = bus.cycle - 1
    system.run_until(bus.cycle + 100)
    assert model.halts == [(w + 1, "abort")]
    assert model.trace("tx_active")[-1] == (w + 4, 0)
    for changes in model.element_changes():
        assert changes[-1][0] <= w + 4 and changes[-1][1] == 0


def test_reset_keeps_event_memory_and_clears_registers():
    system, model, bus, host = single()
    host.event(**PROBE, mode="plane", pri=777, index=9)
    assert bus.write(rm.address("FRAMES"), 5)
    first = bus.cycle + 5
    system.reset(0, first, first + 7)
    system.run_until(first + 3)
    assert model.trace("halt_out")[-1] == (first + 2, 1)
    bus.idle(first + 7 - bus.cycle)
    assert model.trace("halt_out")[-1] == (first + 8, 0)
    assert bus.write(rm.address("READBACK"), rm.pack("READBACK", index=9))
    assert read(bus, "FRAMES") == 0
    value, _ = bus.read(rm.table_address("DESC", 1))
    assert value == 777


def test_halt_out_drops_one_cycle_after_reset():
    model = km.TxModel()
    system = km.TxSystem([model])
    system.reset(0, 0, 10)
    system.run_until(30)
    assert model.trace("halt_out") == [(0, 1), (11, 0)]


def test_reset_of_one_slave_takes_effect_two_edges_after_the_fall():
    system, buses, host = four()
    host.waveform(0, "pulse", f_mhz=1.0, cycles=3)
    host.event(geom="linear", pitch_mm=0.3, elements=256, c_mps=1540.0, mode="plane",
               steer_deg=0.0, pri=3000, index=0, trigger_us=0.5)
    host.run(frames=0)
    while not system.models[0].starts:
        system.run_until(system.cycle + 50)
    start = system.models[0].starts[0].cycle
    fall = start + 100
    system.reset(2, fall, fall + 8)
    system.run_until(fall + 40)
    slave = system.models[2]

    # Clear the pulsers at once and the rest of the slave two edges later
    assert slave.trace("tx_active")[-1] == (fall, 0)
    assert all(changes[-1] == (fall, 0) for changes in slave.element_changes())
    assert (fall + 2, 1) in slave.trace("halt_out")
    assert (fall + 2, 0) in slave.trace("ready_out")
    assert value_at(slave.trace("halt_out"), fall + 1) == 0

    # Halt the others through halt_in, which they see from fall + 2
    for position in (0, 1, 3):
        other = system.models[position]
        assert other.halts == [(fall + 3, "halt_in")]
        assert other.trace("tx_active")[-1] == (fall + 4, 0)
        assert all(changes[-1] == (fall + 4, 0) for changes in other.element_changes())
        assert (fall + 4, 1) in other.trace("halt_out")


def test_reset_sampled_at_one_edge_holds_halt_out_for_two_cycles():
    system, buses, host = four()
    host.waveform(0, "pulse", f_mhz=1.0, cycles=3)
    host.event(geom="linear", pitch_mm=0.3, elements=256, c_mps=1540.0, mode="plane",
               steer_deg=0.0, pri=3000, index=0)
    host.run(frames=0)
    while not system.models[0].starts:
        system.run_until(system.cycle + 50)
    fall = system.models[0].starts[0].cycle + 100
    system.reset(0, fall, fall + 3)
    system.run_until(fall + 40)
    master = system.models[0]
    assert master.trace("halt_out")[-2:] == [(fall + 2, 1), (fall + 4, 0)]
    assert master.trace("tx_active")[-1] == (fall, 0)
    for position in (1, 2, 3):
        assert system.models[position].halts == [(fall + 3, "halt_in")]


def test_four_instances_fire_together():
    system, buses, host = four()
    host.waveform(0, "pulse", f_mhz=5.0, cycles=1)
    setup = host.event(geom="linear", pitch_mm=0.3, elements=256, c_mps=1540.0, mode="focused",
                       focus_mm=(40.0, 0.0), fnum=1.0, pri=5000, index=0)
    host.run(frames=2, start=False)
    assert buses[0].write(rm.address("CTRL"), 1)
    for position in (3, 1, 2):
        buses[position].idle(400 + 37 * position)
        assert buses[position].write(rm.address("CTRL"), 1)
    system.run_until(system.cycle + 15000)
    starts = [[s.cycle for s in m.starts] for m in system.models]
    assert len(starts[0]) == 2 and all(s == starts[0] for s in starts)
    fired = 0
    for position, model in enumerate(system.models):
        times, active = setup.instance_times(position)
        changes = model.element_changes()
        for i in range(64):
            if active[i]:
                fired += 1
                assert changes[i][1][0] - starts[0][0] in range(int(times[i]), int(times[i]) + 2)
            else:
                assert len(changes[i]) == 1
    assert fired == setup.active.sum()
    assert all(m.stops for m in system.models)


def test_slave_abort_halts_every_instance_together():
    system, buses, host = four()
    host.waveform(0, "pulse", f_mhz=1.0, cycles=3)
    host.event(geom="linear", pitch_mm=0.3, elements=256, c_mps=1540.0, mode="plane",
               steer_deg=0.0, pri=3000, index=0)
    host.run(frames=0)
    system.run_until(system.cycle + 1000)
    while not system.models[0].starts:
        system.run_until(system.cycle + 50)
    buses[2].idle(max(0, system.models[0].starts[0].cycle + 100 - buses[2].cycle))
    assert buses[2].write(rm.address("CMD"), 1)
    w = buses[2].cycle - 1
    system.run_until(system.cycle + 200)
    assert system.models[2].halts == [(w + 1, "abort")]
    for position in (0, 1, 3):
        assert system.models[position].halts == [(w + 3, "halt_in")]
    ends = {m.trace("tx_active")[-1] for m in system.models}
    assert ends == {(w + 4, 0)}


def test_halted_slave_ignores_the_start_word_on_the_link():
    system, buses, host = four()
    host.waveform(0, "pulse", f_mhz=5.0, cycles=1)
    host.event(geom="linear", pitch_mm=0.3, elements=256, c_mps=1540.0, mode="plane",
               steer_deg=0.0, pri=1000, index=0)
    host.run(frames=0)
    while len(system.models[0].starts) < 1:
        system.run_until(system.cycle + 50)
    next_start = system.models[0].starts[0].cycle + 1000
    buses[2].until(next_start - 8)
    assert buses[2].write(rm.address("CMD"), 1)
    w = buses[2].cycle - 1
    assert w + 1 == next_start - 5
    system.run_until(system.cycle + 100)
    slave = system.models[2]
    assert slave.halts == [(w + 1, "abort")]
    assert slave.flags >> km.FLAG["sync"] & 1 == 0
    assert slave.halt_count[km.FLAG["abort"]] == 1 and sum(slave.halt_count) == 1
    assert all(len(m.starts) == 1 for m in system.models)


def test_hv_fault_clears_at_once_and_halts_two_cycles_later():
    system, model, bus, host = single()
    host.waveform(0, "pulse", f_mhz=1.0, cycles=4)
    host.event(**PROBE, mode="plane", steer_deg=0.0, pri=3000, index=0)
    host.run(frames=0)
    while not model.starts:
        system.run_until(system.cycle + 50)
    rise = model.starts[0].cycle + 100
    system.hv_fault(0, rise, rise + 40)
    system.run_until(rise + 10)
    assert model.trace("tx_active")[-1] == (rise, 0)
    assert all(changes[-1] == (rise, 0) for changes in model.element_changes())
    assert model.halts == [(rise + 2, "hv_fault")]
    assert model.trace("halt_out")[-1] == (rise + 3, 1)
    bus.until(rise + 20)
    assert not bus.write(rm.address("CTRL"), 1)
    assert bus.write(rm.address("FLAGS"), 1 << km.FLAG["hv_fault"])
    assert read(bus, "FLAGS") >> km.FLAG["hv_fault"] & 1
    bus.until(rise + 60)
    assert bus.write(rm.address("FLAGS"), 1 << km.FLAG["hv_fault"])
    assert read(bus, "FLAGS") >> km.FLAG["hv_fault"] & 1 == 0
    assert bus.write(rm.address("CTRL"), 1)


def test_status_tx_active_reads_one_until_the_fault_halt_clamps():
    for setup, active in ((None, None), (0, 1), (3, 1), (4, 0)):
        system, model, bus, host = single()
        host.waveform(0, "pulse", f_mhz=1.0, cycles=4)
        host.event(**PROBE, mode="plane", steer_deg=0.0, pri=3000, index=0)
        host.run(frames=0)
        while not model.starts:
            system.run_until(system.cycle + 50)
        rise = model.starts[0].cycle + 100
        if setup is None:
            bus.until(rise - 3)
            assert rm.unpack("STATUS", read(bus, "STATUS"))["tx_active"] == 1
            continue

        # Sample cycle rise + setup + 1: the halt in rise + 2 clamps from rise + 5
        bus.until(rise)
        system.hv_fault(0, rise, rise + 2)
        bus.until(rise + setup)
        assert rm.unpack("STATUS", read(bus, "STATUS"))["tx_active"] == active
        assert model.trace("tx_active")[-1] == (rise, 0)


def test_two_halt_causes_in_one_cycle_count_the_lowest():
    system, model, bus, host = single()
    host.waveform(0, "pulse", f_mhz=1.0, cycles=4)
    host.event(**PROBE, mode="plane", steer_deg=0.0, pri=3000, index=0)
    host.run(frames=0)
    while not model.starts:
        system.run_until(system.cycle + 50)
    rise = model.starts[0].cycle + 100
    bus.until(rise - 2)
    assert bus.write(rm.address("CMD"), 1)
    w = bus.cycle - 1
    assert w + 1 == rise + 1
    system.hv_fault(0, rise - 1, rise + 40)
    system.run_until(rise + 10)
    assert model.halts == [(rise + 1, "hv_fault")]
    assert model.flags >> km.FLAG["hv_fault"] & 1 and model.flags >> km.FLAG["abort"] & 1
    assert model.halt_count[km.FLAG["hv_fault"]] == 1 and sum(model.halt_count) == 1
    assert model.halt_event >> 12 & 7 == km.FLAG["hv_fault"]


def test_clear_on_armed_slave_meeting_the_first_prepare_word_halts_for_sync():
    for reach in (1, 2):
        system, buses, host = four()
        host.waveform(0, "pulse", f_mhz=5.0, cycles=1)
        host.event(geom="linear", pitch_mm=0.3, elements=256, c_mps=1540.0, mode="plane",
                   steer_deg=0.0, pri=1000, index=0)
        host.run(frames=1, start=False)
        for position in (1, 2, 3):
            assert buses[position].write(rm.address("CTRL"), 1)
        buses[0].until(max(bus.cycle for bus in buses))
        assert buses[0].write(rm.address("CTRL"), 1)
        prepare = buses[0].cycle - 1 + 3
        buses[1].until(prepare + reach - 3)
        assert buses[1].write(rm.address("CTRL"), 0)
        assert buses[1].cycle - 1 + 1 == prepare + reach
        system.run_until(system.cycle + 300)
        slave = system.models[1]
        expected = "abort" if reach == 2 else "sync"
        assert slave.halts == [(prepare + max(reach, 1), expected)], reach
        assert all(model.halts for model in system.models), reach
        assert not any(model.starts for model in system.models), reach


PREPARE_AT = 100
PREPARED_INDEX = 5


class PlayedLink(km.TxSystem):
    """A lone slave whose sync_in and halt_in the test plays.

    The prepare word for page 0 index PREPARED_INDEX comes in cycle
    PREPARE_AT and the word second in the cycle after it. halt_in is high
    from first up to end (None holds it), and first None keeps it low.
    """

    def __init__(self, first=None, end=None, second=0):
        super().__init__([km.TxModel(position=1, master=False, ready_delay=90)])
        self.halt_in = (first, end)
        self.words = {PREPARE_AT: km.sync_word(km.SYNC_PREPARE, 0, PREPARED_INDEX),
                      PREPARE_AT + 1: second}
        self.now = 0

    def _cycle(self, cycle):
        self.now = cycle
        super()._cycle(cycle)

    def _inputs(self, position):
        first, end = self.halt_in
        halt = int(first is not None and first <= self.now and (end is None or self.now < end))
        return self.words.get(self.now, 0), 1, halt


def armed_slave_on_played_link(first=None, end=None, second=0):
    system = PlayedLink(first, end, second)
    slave = system.models[0]
    system.reset(0, 0, 4)
    bus = system.bus(0)
    bus.idle(8)

    # Commit a good event and arm the slave before the word
    for word, value in enumerate(km.pack_descriptor(mode=1, pri=1000)):
        assert bus.write(rm.table_address("DESC", word), value)
    assert bus.write(rm.address("COMMIT"), rm.pack("COMMIT", index=PREPARED_INDEX, page=0))
    assert bus.write(rm.address("CTRL"), 1)
    system.run_until(PREPARE_AT)
    assert slave.state == km.ARMED

    # Step the slave in every cycle around the word
    for cycle in range(PREPARE_AT, PREPARE_AT + 8):
        slave._wake(cycle)
    return system, slave


def test_slave_ignores_halt_in_in_the_cycle_after_the_prepare_word():
    system, slave = armed_slave_on_played_link(PREPARE_AT + 1, PREPARE_AT + 2)
    system.run_until(PREPARE_AT + 300)
    fetch = PREPARE_AT + 2
    assert slave.halts == []
    assert slave.state == km.ACTIVE
    assert value_at(slave.trace("ready_out"), PREPARE_AT) == 1
    assert value_at(slave.trace("ready_out"), PREPARE_AT + 1) == 0
    assert (fetch + 90 + 1, 1) in slave.trace("ready_out")


def test_slave_halts_on_halt_in_held_from_the_cycle_after_the_prepare_word():
    system, slave = armed_slave_on_played_link(PREPARE_AT + 1, None)
    system.run_until(PREPARE_AT + 300)
    assert slave.halts == [(PREPARE_AT + 3, "halt_in")]
    assert (PREPARE_AT + 4, 1) in slave.trace("halt_out")
    assert slave.halt_event == PREPARED_INDEX | km.FLAG["halt_in"] << 12 | 1 << 15


SECOND_WORDS = {
    "prepare_same": km.sync_word(km.SYNC_PREPARE, 0, PREPARED_INDEX),
    "prepare_other": km.sync_word(km.SYNC_PREPARE, 0, PREPARED_INDEX + 1),
    "start": km.sync_word(km.SYNC_START, 0, PREPARED_INDEX + 1, frame=1),
    "stop": km.sync_word(km.SYNC_STOP),
}


@pytest.mark.parametrize("name", SECOND_WORDS)
def test_slave_halts_on_any_word_in_the_cycle_after_the_prepare_word(name):
    system, slave = armed_slave_on_played_link(second=SECOND_WORDS[name])
    system.run_until(PREPARE_AT + 300)
    assert slave.halts == [(PREPARE_AT + 2, "sync")]
    assert slave.flags == 1 << km.FLAG["sync"]
    assert slave.halt_count[km.FLAG["sync"]] == 1 and sum(slave.halt_count) == 1
    assert slave.halt_event == PREPARED_INDEX | km.FLAG["sync"] << 12 | 1 << 15
    assert value_at(slave.trace("halt_out"), PREPARE_AT + 2) == 0
    assert value_at(slave.trace("halt_out"), PREPARE_AT + 3) == 1
    assert slave.state == km.IDLE and slave.ctrl_run == 0
    assert not slave.starts and not slave.stops
    assert all(len(changes) == 1 for changes in slave.element_changes())


def test_slave_without_a_second_word_fetches_and_readies_the_prepared_event():
    system, slave = armed_slave_on_played_link()
    system.run_until(PREPARE_AT + 300)
    assert slave.halts == [] and slave.flags == 0
    assert slave.state == km.ACTIVE
    assert (slave.prepared.page, slave.prepared.index) == (0, PREPARED_INDEX)
    assert slave.prepared.fetch == PREPARE_AT + 2
    assert slave.prepared.ready == PREPARE_AT + 2 + 90


def test_slave_reads_armed_up_to_the_cycle_after_the_prepare_word():
    for after, armed in ((1, 1), (2, 0)):
        system, buses, host = four()
        host.waveform(0, "pulse", f_mhz=5.0, cycles=1)
        host.event(geom="linear", pitch_mm=0.3, elements=256, c_mps=1540.0, mode="plane",
                   steer_deg=0.0, pri=1000, index=0)
        host.run(frames=1, start=False)
        for position in (1, 2, 3):
            assert buses[position].write(rm.address("CTRL"), 1)
        buses[0].until(max(bus.cycle for bus in buses))
        assert buses[0].write(rm.address("CTRL"), 1)
        prepare = buses[0].cycle - 1 + 3

        # Sample STATUS of slave 1 in P + after
        buses[1].until(prepare + after - 1)
        status = rm.unpack("STATUS", read(buses[1], "STATUS"))
        assert (prepare, km.sync_word(km.SYNC_PREPARE)) in system.models[0].trace("sync_out")
        assert (status["running"], status["armed"]) == (1, armed), after
        assert value_at(system.models[1].trace("ready_out"), prepare + after) == 0, after


def test_busy_halt_clamps_the_run_of_the_earlier_event():
    system, buses, host = four()
    host.waveform(2, "pulse", f_mhz=5.0, cycles=2)
    event = host.event(geom="linear", pitch_mm=0.3, elements=256, c_mps=1540.0, mode="plane",
                       steer_deg=0.0, waveform=2, repeat=3, index=0, last_in_frame=True,
                       pri=1000)

    # Give instance 2 a 1,200-clock waveform and a PRI of 3,000 for the same event
    for run, word in enumerate([1 << 10 | 1023, 2 << 10 | 175, 3 << 10]):
        assert buses[2].write(rm.table_address("WAVE", run, bank=2), word)
    for word, value in enumerate(km.pack_descriptor(**dict(event.fields, pri=3000))):
        assert buses[2].write(rm.table_address("DESC", word), value)
    assert buses[2].write(rm.address("COMMIT"), rm.pack("COMMIT", index=0, page=0))
    host.run(frames=1)
    system.run_until(system.cycle + 6000)

    second = system.models[0].starts[1].cycle
    slave = system.models[2]
    assert slave.halts == [(second - 2, "busy")]
    assert all(model.halts == [(second, "halt_in")] for model in system.models if model is not slave)
    driving = [i for i, segments in enumerate(slave.segments)
               if any(start <= second < end for start, end, _ in segments)]
    assert driving
    for model in system.models:
        for segments in model.segments:
            assert all(end <= second + 1 for _, end, _ in segments)
        assert model.trace("tx_active")[-1][1] == 0
        assert model.trace("tx_active")[-1][0] <= second + 1


def test_on_time_flag_reads_one_cycle_after_the_first_clamped_clock():
    system, model, bus, host = single()
    host.waveform(0, "pulse", f_mhz=5.0, cycles=2)
    host.event(**PROBE, mode="plane", steer_deg=0.0, pri=3000, index=0, last_in_frame=True)
    host.run(frames=1, irq_mask=1 << km.FLAG["on_time"], on_time=25)
    while not model.starts:
        system.run_until(system.cycle + 1)
    first = min(changes[1][0] for changes in model.element_changes() if len(changes) > 1)
    clamped = first + 25
    assert all(changes[2] == (changes[1][0] + 25, km.LEVEL_CLAMP)
               for changes in model.element_changes() if len(changes) > 1)
    bus.until(clamped - 1)
    assert read(bus, "FLAGS") >> km.FLAG["on_time"] & 1 == 0
    system.run_until(clamped + 10)
    rises = [cycle for cycle, value in model.trace("irq") if value]
    assert rises[0] == clamped + 2


def test_on_time_flag_stays_clear_when_a_halt_clamps_first():
    system, model, bus, host = single()
    host.waveform(0, "pulse", f_mhz=5.0, cycles=2)
    host.event(**PROBE, mode="plane", steer_deg=0.0, pri=3000, index=0, last_in_frame=True)
    host.run(frames=0, on_time=25)
    while not model.starts:
        system.run_until(system.cycle + 1)
    first = min(changes[1][0] for changes in model.element_changes() if len(changes) > 1)
    bus.until(first - 4)
    assert bus.write(rm.address("CMD"), 1)
    system.run_until(first + 400)
    assert model.halts[0][1] == "abort"
    assert model.flags >> km.FLAG["on_time"] & 1 == 0


def test_halt_lets_a_computation_in_progress_count_its_saturations():
    system, model, bus, host = single(ready_delay=90)
    for word, value in enumerate(km.pack_descriptor(mode=1, pri=3000, t_ref=0xFFFFFFFF)):
        assert bus.write(rm.table_address("DESC", word), value)
    assert bus.write(rm.address("COMMIT"), rm.pack("COMMIT", index=0, page=0))
    assert bus.write(rm.address("CTRL"), 1)
    while model.prepared is None:
        system.run_until(system.cycle + 1)
    fetch = model.prepared.fetch
    bus.until(fetch + 3)
    assert bus.write(rm.address("CMD"), 1)
    w = bus.cycle - 1
    system.run_until(w + 2)
    assert model.halts == [(w + 1, "abort")]
    assert model.saturated == 0
    system.run_until(fetch + 300)
    assert model.saturated == 64
    assert model.flags >> km.FLAG["saturate"] & 1


def test_hv_fault_level_and_clear_follow_the_edge_rules():
    rise = 100
    # Low again at e_3: level high for exactly 3 cycles, clear released at e_7
    assert km.fault_timeline([(rise, rise + 2)]) == [
        (rise + 2, "fault_on"), (rise + 5, "fault_off"), (rise + 7, "clear_off")]

    # A pulse that ends before e_2 still holds the level to e_5
    assert km.fault_timeline([(rise, rise + 1)]) == [
        (rise + 2, "fault_on"), (rise + 5, "fault_off"), (rise + 7, "clear_off")]

    # Long pulse: falls at f + 2, clear released at f + 4
    fall = rise + 40
    assert km.fault_timeline([(rise, fall)]) == [
        (rise + 2, "fault_on"), (fall + 3, "fault_off"), (fall + 5, "clear_off")]

    # A pulse rising while the level is high keeps it high to its own f + 2
    assert km.fault_timeline([(rise, fall), (fall + 1, fall + 2)]) == [
        (rise + 2, "fault_on"), (fall + 5, "fault_off"), (fall + 7, "clear_off")]

    # Read STATUS.fault in the last cycle of the level and the first after it
    for setup, level in ((fall + 1, 1), (fall + 2, 0)):
        system, model, bus, host = single()
        bus.until(rise)
        system.hv_fault(0, rise, fall)
        bus.until(setup)
        assert rm.unpack("STATUS", read(bus, "STATUS"))["fault"] == level


def test_fault_pulse_in_the_last_cycle_of_a_level_drops_it_for_one_cycle():
    rise = 100
    # The level falls at the second pulse's e_1, is high from its e_2 and falls at its f + 2
    changes = km.fault_timeline([(rise, rise + 2), (rise + 4, rise + 4)])
    assert changes == [(rise + 2, "fault_on"), (rise + 5, "fault_off"), (rise + 6, "fault_on"),
                       (rise + 7, "fault_off"), (rise + 9, "clear_off")]

    # A pulse between edges while the level is low counts as one that ends before e_1
    assert km.fault_timeline([(rise, rise)]) == km.fault_timeline([(rise, rise + 1)])

    # One in an earlier cycle of the level keeps it high to its own f + 2
    assert km.fault_timeline([(rise, rise + 2), (rise + 3, rise + 3)]) == [
        (rise + 2, "fault_on"), (rise + 6, "fault_off"), (rise + 8, "clear_off")]


def test_overlapping_runs_read_in_time_order_with_the_later_event_on_top():
    model = km.TxModel()
    model.segments[0] = [(100, 300, km.LEVEL_POS), (250, 260, km.LEVEL_NEG)]
    assert model.element_changes()[0] == [(0, 0), (100, 1), (250, 2), (260, 1), (300, 0)]
    model._clamp_outputs(255)
    assert model.element_changes()[0] == [(0, 0), (100, 1), (250, 2), (255, 0)]


def test_fault_pulse_that_ends_in_reset_leaves_no_level():
    # rst_n falls in cycle 10, so a = 11 and the synchronizer is held from edge 12 on
    changes = km.fault_timeline([(10, 15)], [(10, 20)])
    assert [kind for _, kind in changes if kind == "fault_on"] == []
    assert [cycle for cycle, kind in changes if kind == "clear_off"] == [24]

    # A pulse whose level reaches edge a shows it for that cycle only
    assert km.fault_timeline([(9, 15)], [(10, 20)])[:2] == [(11, "fault_on"), (12, "fault_off")]


def test_fault_high_at_release_counts_from_the_first_cycle_after_reset():
    # rst_n is first sampled high at r = 11, so a pulse still high at edge 12 rises in cycle 12
    held = km.fault_timeline([(5, 30)], [(0, 10)])
    fresh = km.fault_timeline([(12, 30)])
    assert [c for c in held if c[1] != "clear_off"] == [c for c in fresh if c[1] != "clear_off"]
    short = km.fault_timeline([(5, 12)], [(0, 10)])
    levels = [c for c in short if c[1] != "clear_off"]
    assert levels == [(14, "fault_on"), (17, "fault_off")]

    # One that is low again at edge 12 leaves no trace
    assert [c for c in km.fault_timeline([(5, 11)], [(0, 10)]) if c[1] != "clear_off"] == []
