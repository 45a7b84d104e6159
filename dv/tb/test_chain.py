"""Four-slice chain against the chain model."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from kdb_env import (CLOCK_PS, REGS, SAMPLE_W, CascadeMonitor, ChangeTimes, KdbEnv, ModelPort,
                     Results, bits, case_seed, check_against_model, cycle_now, field_value,
                     flag_mask, flag_names, random_samples, stream_lines, stream_rules, to_signed,
                     whole)
from kdb_model import beats_sent

SLICES = 4
CHANNELS = 64
BEAMS = 4
TAIL = 140


async def make_chain_env(dut, k=10, name="chain"):
    from kdb_host import Beamformer
    from kdb_model import ChainModel

    # Product or layout slices, from the width of the sample port
    channels = len(dut.sample_data) // SAMPLE_W // SLICES
    beams = BEAMS if channels == CHANNELS else 2

    def factory():
        return ChainModel(n=SLICES, channels=channels, beams=beams)

    env = KdbEnv(dut, k=k, seed=case_seed(), model_factory=factory, chain=True, name=name)
    env.host = Beamformer([None] * SLICES, channels=channels, beams=beams)
    env.beams = beams
    env.slice_channels = channels
    env.results = Results(dut._log)
    await env.start(watchdog_cycles=400000)
    env.beams_built = lambda: beams
    return env


class LinkMonitor(CascadeMonitor):
    """Records the beats on one cascade link inside the chain (link p + 1 is slice p's output)."""

    def __init__(self, dut, link):
        self.clock = dut.clk
        chain = getattr(dut, "u_chain", dut)
        self.link = link
        self.valid = chain.link_valid
        self.data = chain.link_data
        self.tag = chain.link_tag
        self.first = chain.link_first
        self.mark = chain.link_mark
        self.beats = []
        cocotb.start_soon(self._run())

    def field(self, signal, width):
        return field_value(signal.value, width * self.link, width)

    async def _run(self):
        while True:
            await RisingEdge(self.clock)
            if self.field(self.valid, 1) == 1:
                self.beats.append((cycle_now(), self.field(self.data, 64), self.field(self.tag, 8),
                                   self.field(self.first, 1), self.field(self.mark, 1)))

    def count(self, start, stop):
        return sum(1 for beat in self.beats if start <= beat[0] < stop)


async def first_cycle_access(env, position):
    """Read STATUS of a slice whose reset ended, sampled in the first cycle out of reset."""
    _value, ok = await env.read(REGS["STATUS"], select=position)
    env.results.check(ok and env.wait_states[-1] == 1,
                      f"STATUS read of slice {position} in the first cycle after its reset "
                      f"({env.wait_states[-1]} wait states)")


async def push_chain_line(env, skip=(), **line_args):
    line_args.setdefault("elements", SLICES * env.slice_channels)
    line_args.setdefault("k", env.k)
    setup = env.host.line(**line_args)
    for position in range(SLICES):
        if position in skip:
            continue
        for addr, value in setup.writes[position]:
            await env.write(addr, value, select=position)
    return setup


@cocotb.test()
async def chain_bit_exact(dut):
    """Two 256-element lines through four slices."""
    env = await make_chain_env(dut, name="chain_bit_exact")
    rng = np.random.default_rng(env.seed + 40)
    args = dict(geom="phased", pitch_mm=0.15, steer_deg=(-20.0, -5.0, 5.0, 20.0), dax=(32, 0.05),
                decim=4)
    await push_chain_line(env, depth=256, line_id=20, **args)
    await push_chain_line(env, depth=256, line_id=21, **dict(args, dax=None))
    await env.run_periods(random_samples(rng, 256, SLICES * CHANNELS), triggers={0: 0})
    await env.run_periods(random_samples(rng, 256 + 512 + TAIL, SLICES * CHANNELS),
                          triggers={0: 0})
    await env.drain()
    for position in range(SLICES):
        await env.read(REGS["FLAGS"], select=position)
        await env.read(REGS["LINES_DONE"], select=position)
    check_against_model(env, "chain", cascade=False)
    env.sync_model()
    words = [(w.tag, int(w.first), int(w.mark), w.sums) for w in env.model.terminal.cascade_out]
    errors = env.compare_cascade(words, "terminal cascade")
    env.results.check(not errors, f"terminal cascade: {len(words)} periods bit-exact", errors)
    env.results.finish()
    env.stop()


@cocotb.test()
async def chain_withheld_descriptor(dut):
    """Slice 0 misses the second line's descriptor, so the line is marked."""
    env = await make_chain_env(dut, name="chain_withheld_descriptor")
    rng = np.random.default_rng(env.seed + 41)
    args = dict(geom="linear", pitch_mm=0.2, steer_deg=(0.0,) * BEAMS, dax=None, decim=4)
    await push_chain_line(env, depth=256, line_id=30, **args)
    await push_chain_line(env, depth=256, line_id=31, skip=(0,), **args)
    await env.run_periods(random_samples(rng, 256, SLICES * CHANNELS), triggers={0: 0})
    await env.run_periods(random_samples(rng, 256 + 512 + TAIL, SLICES * CHANNELS),
                          triggers={0: 0})
    await env.drain()
    flags = []
    for position in range(SLICES):
        value, _ok = await env.read(REGS["FLAGS"], select=position)
        flags.append(value)
    env.log.info("flags per slice: %s", [flag_names(v) for v in flags])
    env.results.check(flags[0] & flag_mask("trig_empty"), "slice 0 saw an empty queue")
    env.results.check(flags[1] & flag_mask("cascade"), "slice 1 flags the cascade disagreement")
    check_against_model(env, "withheld", cascade=False)
    lines = stream_lines(env.seen_beats())
    marks = [record.get("mark") for record in lines]
    env.results.check(marks == [0] * BEAMS + [1] * BEAMS,
                      f"first line clean, second line marked ({marks})")
    env.results.finish()
    env.stop()


@cocotb.test()
async def chain_reset_one_slice(dut):
    """Slice 1 is reset alone while a line streams out, then rejoins for the next line."""
    env = await make_chain_env(dut, name="chain_reset_one_slice")
    rng = np.random.default_rng(env.seed + 42)
    beams = env.beams
    args = dict(geom="phased", pitch_mm=0.15, steer_deg=(-12.0, -4.0, 4.0, 12.0)[:beams],
                dax=None, decim=4)
    holdoff, depth = 512, 256
    reset_period, second_trigger = holdoff + 90, holdoff + 400
    periods = second_trigger + holdoff + depth + TAIL
    beats_per_period = 3 * beams // 2
    await push_chain_line(env, depth=depth, line_id=80, **args)
    runner = cocotb.start_soon(env.run_periods(random_samples(rng, periods, len(dut.sample_data)
                                                              // SAMPLE_W),
                                               triggers={0: 0, second_trigger: 0}))

    # Latency of the terminal cascade from the first output period's enable
    while not env.cascade_monitor.beats:
        await RisingEdge(env.clock)
    latency = env.cascade_monitor.beats[0][0] - env.enable_cycles[holdoff]
    env.log.info("terminal cascade %d cycles after the enable", latency)

    # Reset slice 1 right after it sent the last beat of a period, two hops before the terminal
    while len(env.enable_cycles) <= reset_period:
        await RisingEdge(env.clock)
    last_beat = env.enable_cycles[reset_period] + latency - 4 + beats_per_period - 1
    await ClockCycles(env.clock, last_beat - cycle_now())
    dut.slice_rst_n.value = 0b1101
    env.model_port.log(env.enable_cycles[reset_period] + 1, 0, "reset_slice", 1)
    await ClockCycles(env.clock, 4)
    dut.slice_rst_n.value = 0b1111
    await ClockCycles(env.clock, 3)
    await first_cycle_access(env, 1)
    reset_cycle = last_beat + 1
    env.log.info("slice 1 reset in cycle %d, after period %d", reset_cycle, reset_period)

    # Program slice 1 again from its reset values, then push the next line to every slice
    env.host.forget(reset=True, positions=[1])
    await push_chain_line(env, depth=depth, line_id=81, **args)
    pushed = cycle_now()
    await runner
    env.results.check(pushed < env.trigger_cycles[1],
                      f"next line pushed to every slice before its trigger ({pushed} < "
                      f"{env.trigger_cycles[1]})")
    await env.drain()
    flags = []
    for position in range(SLICES):
        value, _ok = await env.read(REGS["FLAGS"], select=position)
        flags.append(value)
        await env.read(REGS["STATUS"], select=position)
        await env.read(REGS["LINES_DONE"], select=position)
    env.log.info("flags per slice: %s", [flag_names(v) for v in flags])
    # Slice 1 after its reset sees slice 0 send the line it lost, slice 2 misses slice 1
    env.results.check(flags[1] == flags[2] == flag_mask("cascade"),
                      "slices 1 and 2 flag the cascade disagreement and nothing else")
    env.results.check(not (flags[0] | flags[3]), "slices 0 and 3 raise no flag")

    # Line in flight marked, next line clean and bit-exact through all four slices
    check_against_model(env, "reset one slice", cascade=False)
    env.sync_model()
    words = [(w.tag, int(w.first), int(w.mark), w.sums) for w in env.model.terminal.cascade_out]
    errors = env.compare_cascade(words, "terminal cascade")
    env.results.check(not errors, f"terminal cascade: {len(words)} periods bit-exact", errors)
    lines = stream_lines(env.seen_beats())
    marks = [record.get("mark") for record in lines]
    env.results.check(marks == [1] * beams + [0] * beams,
                      f"line in flight marked, next line clean ({marks})")
    second = [w for w in env.cascade_monitor.periods(beats_per_period) if w[0] == 81]
    env.results.check(len(second) == depth and not any(w[2] for w in second),
                      f"next line: {len(second)} terminal cascade periods, none marked")
    env.results.finish()
    env.stop()


@cocotb.test()
async def chain_reset_inside_period(dut):
    """Slice 1 is reset between the first and the last beat of a period, then rejoins."""
    env = await make_chain_env(dut, name="chain_reset_inside_period")
    rng = np.random.default_rng(env.seed + 43)
    beams = env.beams
    args = dict(geom="phased", pitch_mm=0.15, steer_deg=(-12.0, -4.0, 4.0, 12.0)[:beams],
                dax=None, decim=4)
    holdoff, depth = 512, 256
    reset_period, second_trigger = holdoff + 90, holdoff + 400
    periods = second_trigger + holdoff + depth + TAIL
    beats_per_period = 3 * beams // 2
    kept = beats_per_period // 2
    slice_one = LinkMonitor(dut, 2)
    await push_chain_line(env, depth=depth, line_id=82, **args)
    runner = cocotb.start_soon(env.run_periods(random_samples(rng, periods, len(dut.sample_data)
                                                              // SAMPLE_W),
                                               triggers={0: 0, second_trigger: 0}))

    # Measure slice 1's cascade output latency from the first output period's enable
    while not slice_one.beats:
        await RisingEdge(env.clock)
    latency = slice_one.beats[0][0] - env.enable_cycles[holdoff]
    env.log.info("slice 1 cascade output %d cycles after the enable", latency)

    # Reset slice 1 after it registered the first beats of a period, so the rest never leave it
    while len(env.enable_cycles) <= reset_period:
        await RisingEdge(env.clock)
    first_beat = env.enable_cycles[reset_period] + latency
    first_low = first_beat + kept - 2
    await ClockCycles(env.clock, first_low - 1 - cycle_now())
    dut.slice_rst_n.value = 0b1101
    env.model_port.log(env.enable_cycles[reset_period], -1, "reset_slice", 1,
                       beats_sent(first_low, first_beat, beats_per_period))

    # Log the data lines of the dropped beats, which the downstream must not add
    await ClockCycles(env.clock, 3)
    dropped = []
    for _ in range(beats_per_period - kept):
        dropped.append(slice_one.field(slice_one.data, 64))
        await RisingEdge(env.clock)
    env.log.info("slice 1 data lines in the cycles after its reset: %s",
                 [hex(value) for value in dropped])
    dut.slice_rst_n.value = 0b1111
    await ClockCycles(env.clock, 3)
    await first_cycle_access(env, 1)
    sent = slice_one.count(first_beat - 1, first_beat + beats_per_period)
    env.results.check(sent == kept and slice_one.count(first_beat, first_beat + 1) == 1,
                      f"slice 1 sent {sent} of the {beats_per_period} beats of period "
                      f"{reset_period}, from cycle {first_beat}")

    # Program slice 1 again from its reset values, then push the next line to every slice
    env.host.forget(reset=True, positions=[1])
    await push_chain_line(env, depth=depth, line_id=83, **args)
    pushed = cycle_now()
    await runner
    env.results.check(pushed < env.trigger_cycles[1],
                      f"next line pushed to every slice before its trigger ({pushed} < "
                      f"{env.trigger_cycles[1]})")
    await env.drain()
    flags = []
    for position in range(SLICES):
        value, _ok = await env.read(REGS["FLAGS"], select=position)
        flags.append(value)
        await env.read(REGS["STATUS"], select=position)
        await env.read(REGS["LINES_DONE"], select=position)
    env.log.info("flags per slice: %s", [flag_names(v) for v in flags])
    env.results.check(flags[1] == flags[2] == flag_mask("cascade"),
                      "slices 1 and 2 flag the cascade disagreement and nothing else")
    env.results.check(not (flags[0] | flags[3]), "slices 0 and 3 raise no flag")

    # Check the line in flight marked from the cut period on and the next line clean
    check_against_model(env, "reset inside a period", cascade=False)
    env.sync_model()
    words = [(w.tag, int(w.first), int(w.mark), w.sums) for w in env.model.terminal.cascade_out]
    errors = env.compare_cascade(words, "terminal cascade")
    env.results.check(not errors, f"terminal cascade: {len(words)} periods bit-exact", errors)
    first_line = [w for w in env.cascade_monitor.periods(beats_per_period) if w[0] == 82]
    cut = reset_period - holdoff
    marks = [w[2] for w in first_line]
    env.results.check(len(marks) == depth and marks == [0] * cut + [1] * (depth - cut),
                      f"in-flight line marked from its output {cut} on, in which slice 1 stopped "
                      f"({marks.index(1) if 1 in marks else None} is the first marked of "
                      f"{len(marks)})")
    lines = stream_lines(env.seen_beats())
    marks = [record.get("mark") for record in lines]
    env.results.check(marks == [1] * beams + [0] * beams,
                      f"line in flight marked, next line clean ({marks})")
    second = [w for w in env.cascade_monitor.periods(beats_per_period) if w[0] == 83]
    env.results.check(len(second) == depth and not any(w[2] for w in second),
                      f"next line: {len(second)} terminal cascade periods, none marked")
    env.results.finish()
    env.stop()


@cocotb.test()
async def chain_reset_terminal(dut):
    """The terminal slice is reset alone while it delivers a line, then rejoins."""
    env = await make_chain_env(dut, name="chain_reset_terminal")
    rng = np.random.default_rng(env.seed + 44)
    beams = env.beams
    decim = 4
    args = dict(geom="phased", pitch_mm=0.15, steer_deg=(-12.0, -4.0, 4.0, 12.0)[:beams],
                dax=None, decim=decim)
    holdoff, depth = 512, 256
    second_trigger = holdoff + 400
    periods = second_trigger + holdoff + depth + TAIL
    beats_per_period = 3 * beams // 2
    instant_cycles = decim * env.k
    await push_chain_line(env, depth=depth, line_id=84, **args)
    runner = cocotb.start_soon(env.run_periods(random_samples(rng, periods, len(dut.sample_data)
                                                              // SAMPLE_W),
                                               triggers={0: 0, second_trigger: 0}))

    # Measure the latencies of the terminal cascade and of the stream
    while not env.beat_monitor.beats:
        await RisingEdge(env.clock)
    latency = env.cascade_monitor.beats[0][0] - env.enable_cycles[holdoff]
    stream_start = env.beat_monitor.beats[0][4]
    env.log.info("terminal cascade %d cycles and first beat %d cycles after the first enable",
                 latency, stream_start - env.enable_cycles[holdoff])

    # Pick the terminal's last cascade beat of a period half-way between two stream instants
    middle = stream_start + 24 * instant_cycles + instant_cycles // 2
    enable_zero = env.enable_cycles[holdoff]
    reset_period = holdoff + (middle - enable_zero - latency - beats_per_period + 1) // env.k
    while len(env.enable_cycles) <= reset_period:
        await RisingEdge(env.clock)
    last_beat = env.enable_cycles[reset_period] + latency + beats_per_period - 1
    offset = (last_beat + 1 - stream_start) % instant_cycles
    env.results.check(beams < offset < instant_cycles - 2,
                      f"reset {offset} cycles after a stream instant, none of its beats on the "
                      f"stream")
    await ClockCycles(env.clock, last_beat - cycle_now())
    dut.slice_rst_n.value = 0b0111
    env.model_port.log(env.enable_cycles[reset_period] + 1, 0, "reset_slice", SLICES - 1)
    reset_cycle = last_beat + 1
    last_out = reset_cycle + 1
    await ClockCycles(env.clock, 4)
    dut.slice_rst_n.value = 0b1111
    await ClockCycles(env.clock, 3)
    await first_cycle_access(env, SLICES - 1)
    env.log.info("terminal reset in cycle %d, after period %d", reset_cycle, reset_period)

    # Program the terminal again from its reset values, then push the next line to every slice
    env.host.forget(reset=True, positions=[SLICES - 1])
    await push_chain_line(env, depth=depth, line_id=85, **args)
    pushed = cycle_now()
    await runner
    env.results.check(pushed < env.trigger_cycles[1],
                      f"next line pushed to every slice before its trigger ({pushed} < "
                      f"{env.trigger_cycles[1]})")
    await env.drain()
    flags = []
    for position in range(SLICES):
        value, _ok = await env.read(REGS["FLAGS"], select=position)
        flags.append(value)
        for name in ("STATUS", "LINES_DONE", "LINES_OUT", "LINES_MARKED"):
            await env.read(REGS[name], select=position)
    env.log.info("flags per slice: %s", [flag_names(v) for v in flags])
    env.results.check(flags[SLICES - 1] == flag_mask("cascade"),
                      "the terminal flags the cascade of the line it lost and nothing else")
    env.results.check(not any(flags[:SLICES - 1]), "slices 0 to 2 raise no flag")

    # Replay the model without the reset for the stream of the line in flight
    events = list(env.model_port.events)
    whole = ModelPort(env.model_port.factory)
    whole.events = [event for event in events if event[3] != "reset_slice"]
    whole.sync()
    line_beats = depth // decim * beams
    unreset = [tuple(int(v) for v in beat[:4]) for beat in whole.model.beats[:line_beats]]

    # Compare the beats before the reset with its prefix up to the last instant out in time
    env.sync_model()
    seen = env.beat_monitor.beats
    before = [beat[:4] for beat in seen if beat[4] <= last_out]
    after = [beat for beat in seen if beat[4] > last_out]
    delivered = beams * ((last_out - stream_start) // instant_cycles + 1)
    errors = env.compare_beats(unreset[:delivered], before, "before the reset")
    env.results.check(not errors, f"{len(before)} beats before the reset, {delivered} expected "
                      f"from the stream latency, bit-exact", errors)
    broken = stream_lines(before)
    env.results.check(all(record["broken"] for record in broken) and len(broken) == beams,
                      "line in flight got no tlast on any beam")

    # Expect only the next line after the reset, whole and clean
    position, beat_index, _words = env.model.resets[-1]
    expected = [tuple(int(v) for v in beat[:4]) for beat in env.model.beats[beat_index:]]
    first_after = after[0][4] if after else None
    env.results.check(position == SLICES - 1 and (first_after is None or
                                                  first_after > env.trigger_cycles[1]),
                      f"no beat between the reset and the next line (first in cycle "
                      f"{first_after}, trigger in {env.trigger_cycles[1]})")
    got = [beat[:4] for beat in after]
    errors = [] if expected == got else env.compare_beats(expected, got, "after the reset")
    env.results.check(not errors and len(got) == line_beats,
                      f"next line: {len(got)} of {len(expected)} beats bit-exact", errors)
    rules = stream_rules(got)
    env.results.check(not rules, "stream rules hold after the reset", rules)
    marks = [record.get("mark") for record in stream_lines(got)]
    env.results.check(marks == [0] * beams, f"next line clean ({marks})")

    # Compare the terminal cascade up to the reset and for the next line
    words = [(w.tag, int(w.first), int(w.mark), w.sums) for w in env.model.terminal.cascade_out]
    errors = env.compare_cascade(words, "terminal cascade")
    env.results.check(not errors, f"terminal cascade: {len(words)} periods bit-exact", errors)
    second = [w for w in env.cascade_monitor.periods(beats_per_period) if w[0] == 85]
    env.results.check(len(second) == depth and not any(w[2] for w in second),
                      f"next line: {len(second)} terminal cascade periods, none marked")
    odd = sorted(set(w for w in env.wait_states if w != 1))
    env.results.check(not odd, "every APB access took exactly one wait state",
                      [f"wait states seen: {odd}"])
    mismatches = env.apb_errors()
    env.results.check(not mismatches, "APB responses match the model", mismatches[:8])
    env.results.finish()
    env.stop()


# Resets between clock edges and dual apodization, on short lines
SHORT_HOLDOFF = 256
SHORT_TAIL = 60


def rejoin_periods(env):
    """Periods from a reset to the next trigger, room to rewrite the slice and push everywhere."""
    return 160 + 2 * env.slice_channels


def reset_line_args(beams):
    return dict(geom="phased", pitch_mm=0.15, steer_deg=(-12.0, -4.0, 4.0, 12.0)[:beams],
                dax=None, decim=4, holdoff=SHORT_HOLDOFF)


def slice_outputs(dut, position):
    """Cascade outputs of one slice, taken from the chain's packed link vectors."""
    chain = getattr(dut, "u_chain", dut)
    link = position + 1
    return [("cascade_out_valid", chain.link_valid, bits(link, 1)),
            ("cascade_out_tag", chain.link_tag, bits(8 * link, 8)),
            ("cascade_out_first", chain.link_first, bits(link, 1)),
            ("cascade_out_mark", chain.link_mark, bits(link, 1)),
            ("cascade_out_data", chain.link_data, bits(64 * link, 64))]


def stream_outputs(dut):
    return [(name, getattr(dut, name), whole) for name in
            ("m_axis_tvalid", "m_axis_tdata", "m_axis_tid", "m_axis_tuser", "m_axis_tlast")]


async def set_between_edges(env, mask, edge, delay_ps=CLOCK_PS // 2):
    """Drive slice_rst_n to mask delay_ps after edge - 1, so that edge is the first to sample it."""
    wait = edge - 1 - cycle_now()
    if wait < 1:
        raise AssertionError(f"edge {edge} is too close to cycle {cycle_now()} to place a reset")
    await ClockCycles(env.clock, wait)
    await Timer(delay_ps, unit="ps")
    env.dut.slice_rst_n.value = mask


async def release_between_edges(env, position):
    """Release every slice_rst_n half a period after an edge and read the slice's STATUS at once.

    The read's setup phase is sampled at edge r + 2, the first edge that the slice acts on
    after rst_n was first sampled high at edge r.
    """
    await RisingEdge(env.clock)
    await Timer(CLOCK_PS // 2, unit="ps")
    env.dut.slice_rst_n.value = (1 << SLICES) - 1
    await ClockCycles(env.clock, 2)
    _value, ok = await env.read(REGS["STATUS"], select=position)
    env.results.check(ok and env.wait_states[-1] == 1,
                      f"STATUS read of slice {position} whose setup phase is sampled at the first "
                      f"edge after reset ({env.wait_states[-1]} wait states)")


def compare_link(env, monitor, words, label):
    """Compare one link's periods with the model's words, a cut word by its valid beats."""
    beats = 3 * env.beams // 2
    seen = monitor.periods(beats)
    errors = []
    if len(seen) != len(words):
        errors.append(f"{label}: {len(words)} periods expected, {len(seen)} seen")
    for index, (want, got) in enumerate(zip(words, seen)):
        kept = beats if want.valid_beats is None else want.valid_beats
        want_words = [int(value) & 0xFFFFFFFF for value in want.sums][:2 * kept]
        if (want.tag, int(want.first), int(want.mark)) != got[:3] or want_words != got[3] \
                or got[5] != kept:
            errors.append(f"{label} period {index} (cycle {got[4]}): expected tag {want.tag} first "
                          f"{int(want.first)} mark {int(want.mark)} in {kept} beats, words "
                          f"{[to_signed(w, 32) for w in want_words]}, seen tag {got[0]} first "
                          f"{got[1]} mark {got[2]} in {got[5]} beats, words "
                          f"{[to_signed(w, 32) for w in got[3]]}")
        if len(errors) >= 8:
            break
    return errors


async def first_beat_latency(env, monitor, period):
    while not monitor.beats:
        await RisingEdge(env.clock)
    return monitor.beats[0][0] - env.enable_cycles[period]


async def wait_for_enable(env, period):
    while len(env.enable_cycles) <= period:
        await RisingEdge(env.clock)
    return env.enable_cycles[period]


async def rejoin_and_finish(env, runner, position, line_id, args, depth):
    """Rewrite the reset slice, push the next line everywhere and read every slice's flags."""
    env.host.forget(reset=True, positions=[position])
    await push_chain_line(env, depth=depth, line_id=line_id, **args)
    pushed = cycle_now()
    await runner
    env.results.check(pushed < env.trigger_cycles[1],
                      f"next line pushed to every slice before its trigger ({pushed} < "
                      f"{env.trigger_cycles[1]})")
    await env.drain()
    flags = []
    for slice_position in range(SLICES):
        value, _ok = await env.read(REGS["FLAGS"], select=slice_position)
        flags.append(value)
        for name in ("STATUS", "LINES_DONE", "LINES_OUT", "LINES_MARKED", "LINES_DROPPED"):
            await env.read(REGS[name], select=slice_position)
    env.log.info("flags per slice: %s", [flag_names(value) for value in flags])
    return flags


def check_edges_only(env, changes, label, needed):
    changes.stop()
    names = sorted(set(change[1] for change in changes.changes))
    env.results.check(not changes.off_edge() and set(needed) <= set(names),
                      f"{label}: {len(changes.changes)} value changes, each at a rising edge of clk "
                      f"({', '.join(names)})", changes.report() + [f"needed changes of {needed}"])


def check_slice_one_cut(env, slice_one, slice_two, first_beat, kept, stop, line_ids, cut, depth,
                        flags):
    """Slice 1 sends kept beats and then nothing, slice 2 keeps them and marks from the cut on."""
    beats = 3 * env.beams // 2
    sent = slice_one.count(first_beat, first_beat + beats)
    quiet = slice_one.count(first_beat + kept, stop)
    env.results.check(sent == kept and quiet == 0 and slice_one.count(first_beat, first_beat + 1),
                      f"slice 1 sent {sent} of the {beats} beats of its cut period from cycle "
                      f"{first_beat}, {kept} expected, and {quiet} beats after them until the "
                      f"reset ends")
    env.results.check(flags[1] == flags[2] == flag_mask("cascade") and not (flags[0] | flags[3]),
                      f"slices 1 and 2 flag cascade alone, slices 0 and 3 nothing "
                      f"({[flag_names(value) for value in flags]})")

    # Check slice 1's and slice 2's links bit for bit against the chain model
    env.sync_model()
    for position, monitor in ((1, slice_one), (2, slice_two)):
        errors = compare_link(env, monitor, env.model.slices[position].cascade_out,
                              f"slice {position} cascade")
        env.results.check(not errors, f"slice {position} cascade output: "
                          f"{len(env.model.slices[position].cascade_out)} periods bit-exact, the "
                          f"cut one included", errors)
    marks = [period[2] for period in slice_two.periods(beats) if period[0] == line_ids[0]]
    env.results.check(marks == [0] * cut + [1] * (depth - cut),
                      f"slice 2 marks the line in flight from its output {cut} on "
                      f"({marks.index(1) if 1 in marks else None} is the first marked of "
                      f"{len(marks)})")

    # Check the stream and the terminal cascade, the next line clean
    check_against_model(env, "reset of slice 1", cascade=False)
    words = [(w.tag, int(w.first), int(w.mark), w.sums) for w in env.model.terminal.cascade_out]
    errors = env.compare_cascade(words, "terminal cascade")
    env.results.check(not errors, f"terminal cascade: {len(words)} periods bit-exact", errors)
    lines = stream_lines(env.seen_beats())
    marks = [record.get("mark") for record in lines]
    env.results.check(marks == [1] * env.beams + [0] * env.beams,
                      f"line in flight marked, next line clean ({marks})")
    second = [w for w in env.cascade_monitor.periods(beats) if w[0] == line_ids[1]]
    env.results.check(len(second) == depth and not any(w[2] for w in second),
                      f"next line: {len(second)} terminal cascade periods, none marked")


@cocotb.test()
async def chain_reset_between_edges(dut):
    """Slice 1's rst_n falls half a period after an edge inside a period and rises the same way."""
    env = await make_chain_env(dut, k=8, name="chain_reset_between_edges")
    rng = np.random.default_rng(env.seed + 45)
    beams = env.beams
    beats = 3 * beams // 2
    kept = beats - 1
    depth = 256
    reset_period = SHORT_HOLDOFF + 60
    second_trigger = reset_period + rejoin_periods(env)
    periods = second_trigger + SHORT_HOLDOFF + depth + SHORT_TAIL
    args = reset_line_args(beams)
    slice_one = LinkMonitor(dut, 2)
    slice_two = LinkMonitor(dut, 3)
    await push_chain_line(env, depth=depth, line_id=86, **args)
    runner = cocotb.start_soon(env.run_periods(random_samples(rng, periods, len(dut.sample_data)
                                                              // SAMPLE_W),
                                               triggers={0: 0, second_trigger: 0}))
    latency = await first_beat_latency(env, slice_one, SHORT_HOLDOFF)
    env.log.info("slice 1 cascade output sampled %d cycles after the enable", latency)

    # Drop rst_n half a period before the edge that registers the cut period's last kept beat
    first_beat = await wait_for_enable(env, reset_period) + latency
    first_low = first_beat + kept - 2
    changes = ChangeTimes(env.clock, slice_outputs(dut, 1))
    await set_between_edges(env, 0b1101, first_low)
    env.model_port.log(env.enable_cycles[reset_period], -1, "reset_slice", 1,
                       beats_sent(first_low, first_beat, beats))
    env.log.info("slice 1 rst_n first sampled low at edge %d, the period's first beat sampled "
                 "downstream at edge %d", first_low, first_beat)

    # Hold the reset for four edges, then release it between edges and read at once
    await ClockCycles(env.clock, 3)
    await release_between_edges(env, 1)
    stop = cycle_now()
    await ClockCycles(env.clock, 16)
    check_edges_only(env, changes, "slice 1 cascade outputs around its reset",
                     ("cascade_out_valid", "cascade_out_data"))

    flags = await rejoin_and_finish(env, runner, 1, 87, args, depth)
    check_slice_one_cut(env, slice_one, slice_two, first_beat, kept, stop, (86, 87),
                        reset_period - SHORT_HOLDOFF, depth, flags)
    env.results.finish()
    env.stop()


@cocotb.test()
async def chain_reset_pulse_one_edge(dut):
    """A low pulse of slice 1's rst_n that no edge samples, then one that exactly one edge samples."""
    env = await make_chain_env(dut, k=8, name="chain_reset_pulse_one_edge")
    rng = np.random.default_rng(env.seed + 46)
    beams = env.beams
    beats = 3 * beams // 2
    kept = 1
    depth = 256
    glitch_period, reset_period = SHORT_HOLDOFF + 30, SHORT_HOLDOFF + 60
    second_trigger = reset_period + rejoin_periods(env)
    periods = second_trigger + SHORT_HOLDOFF + depth + SHORT_TAIL
    args = reset_line_args(beams)
    slice_one = LinkMonitor(dut, 2)
    slice_two = LinkMonitor(dut, 3)
    await push_chain_line(env, depth=depth, line_id=88, **args)
    runner = cocotb.start_soon(env.run_periods(random_samples(rng, periods, len(dut.sample_data)
                                                              // SAMPLE_W),
                                               triggers={0: 0, second_trigger: 0}))
    latency = await first_beat_latency(env, slice_one, SHORT_HOLDOFF)
    changes = ChangeTimes(env.clock, slice_outputs(dut, 1))

    # Pulse rst_n low from 0.2 to 0.8 of a period after an edge inside a period, sampled by no edge
    glitch_beat = await wait_for_enable(env, glitch_period) + latency
    await set_between_edges(env, 0b1101, glitch_beat + 1, CLOCK_PS // 5)
    await Timer(3 * CLOCK_PS // 5, unit="ps")
    dut.slice_rst_n.value = 0b1111
    env.log.info("slice 1 rst_n low between edges %d and %d only", glitch_beat, glitch_beat + 1)

    # Pulse it low for one period, so that exactly one edge samples it low
    first_beat = await wait_for_enable(env, reset_period) + latency
    first_low = first_beat + kept - 2
    await set_between_edges(env, 0b1101, first_low)
    env.model_port.log(env.enable_cycles[reset_period], -1, "reset_slice", 1,
                       beats_sent(first_low, first_beat, beats))
    await release_between_edges(env, 1)
    stop = cycle_now()
    await ClockCycles(env.clock, 16)
    env.log.info("slice 1 rst_n sampled low at edge %d alone", first_low)
    check_edges_only(env, changes, "slice 1 cascade outputs around both pulses",
                     ("cascade_out_valid", "cascade_out_data"))

    flags = await rejoin_and_finish(env, runner, 1, 89, args, depth)
    check_slice_one_cut(env, slice_one, slice_two, first_beat, kept, stop, (88, 89),
                        reset_period - SHORT_HOLDOFF, depth, flags)
    env.results.finish()
    env.stop()


@cocotb.test()
async def chain_reset_terminal_between_edges(dut):
    """The terminal's rst_n falls half a period before the edge of a stream beat of beam 0."""
    env = await make_chain_env(dut, k=8, name="chain_reset_terminal_between_edges")
    rng = np.random.default_rng(env.seed + 47)
    beams = env.beams
    beats = 3 * beams // 2
    depth = 256
    args = reset_line_args(beams)
    decim = args["decim"]
    second_trigger = SHORT_HOLDOFF + 60 + rejoin_periods(env)
    periods = second_trigger + SHORT_HOLDOFF + depth + SHORT_TAIL
    await push_chain_line(env, depth=depth, line_id=92, **args)
    runner = cocotb.start_soon(env.run_periods(random_samples(rng, periods, len(dut.sample_data)
                                                              // SAMPLE_W),
                                               triggers={0: 0, second_trigger: 0}))

    # Measure the terminal cascade latency and the stream latency of beam 0's first beat
    cascade_latency = await first_beat_latency(env, env.cascade_monitor, SHORT_HOLDOFF)
    while not env.beat_monitor.beats:
        await RisingEdge(env.clock)
    stream_latency = env.beat_monitor.beats[0][4] - env.enable_cycles[SHORT_HOLDOFF + decim - 1]
    env.log.info("terminal cascade %d cycles and beam 0's first beat %d cycles after their enables",
                 cascade_latency, stream_latency)

    # Place the edge that first samples rst_n low on beam 0's beat of instant 12
    instant = 12
    first_low = (await wait_for_enable(env, SHORT_HOLDOFF + instant * decim + decim - 1)
                 + stream_latency)
    changes = ChangeTimes(env.clock, slice_outputs(dut, SLICES - 1) + stream_outputs(dut))
    await set_between_edges(env, 0b0111, first_low)

    # Cut the terminal's cascade word whose beats the reset meets
    period = SHORT_HOLDOFF
    while beats_sent(first_low, env.enable_cycles[period] + cascade_latency, beats) == beats:
        period += 1
    kept = beats_sent(first_low, env.enable_cycles[period] + cascade_latency, beats)
    if env.enable_cycles[period] <= first_low:
        env.model_port.log(env.enable_cycles[period], -1, "reset_slice", SLICES - 1, kept)
    else:
        env.model_port.log(env.enable_cycles[period - 1], 1, "reset_slice", SLICES - 1)
    env.log.info("terminal rst_n first sampled low at edge %d, its cascade period %d keeps %d "
                 "beats", first_low, period - SHORT_HOLDOFF, kept)
    await ClockCycles(env.clock, 3)
    await release_between_edges(env, SLICES - 1)
    await ClockCycles(env.clock, 16)
    check_edges_only(env, changes, "terminal stream and cascade outputs around its reset",
                     ("m_axis_tvalid", "cascade_out_valid"))

    flags = await rejoin_and_finish(env, runner, SLICES - 1, 93, args, depth)
    env.results.check(flags[SLICES - 1] == flag_mask("cascade") and not any(flags[:SLICES - 1]),
                      f"the terminal flags cascade alone, slices 0 to 2 nothing "
                      f"({[flag_names(value) for value in flags]})")

    # Replay the model without the reset for the stream of the line in flight
    whole_run = ModelPort(env.model_port.factory)
    whole_run.events = [event for event in env.model_port.events if event[3] != "reset_slice"]
    whole_run.sync()
    line_beats = -(-depth // decim) * beams
    unreset = [tuple(int(v) for v in beat[:4]) for beat in whole_run.model.beats[:line_beats]]

    # Expect every beat up to edge first_low + 1 and none of that line later
    env.sync_model()
    seen = env.beat_monitor.beats
    first_line = [beat for beat in seen if beat[4] < env.trigger_cycles[1]]
    late = [beat for beat in first_line if beat[4] > first_low + 1]
    delivered = [beat[:4] for beat in first_line]
    least = beams * instant + 1
    errors = env.compare_beats(unreset[:len(delivered)], delivered, "before the reset")
    env.results.check(not errors and not late and least <= len(delivered) <= least + beams - 1,
                      f"{len(delivered)} beats of the line in flight, the last at cycle "
                      f"{first_line[-1][4] if first_line else None}, {least} to "
                      f"{least + beams - 1} expected up to edge {first_low + 1}, bit-exact",
                      errors + [f"late beats {late[:4]}"])
    env.results.check(not any(beat[3] for beat in delivered) and
                      all(record["broken"] for record in stream_lines(delivered)),
                      "line in flight got no tlast on any beam")

    # Expect the next line whole and clean, the terminal cascade bit-exact
    _position, beat_index, _words = env.model.resets[-1]
    expected = [tuple(int(v) for v in beat[:4]) for beat in env.model.beats[beat_index:]]
    got = [beat[:4] for beat in seen if beat[4] >= env.trigger_cycles[1]]
    errors = [] if expected == got else env.compare_beats(expected, got, "after the reset")
    env.results.check(not errors and len(got) == line_beats,
                      f"next line: {len(got)} of {len(expected)} beats bit-exact", errors)
    marks = [record.get("mark") for record in stream_lines(got)]
    env.results.check(marks == [0] * beams and not stream_rules(got), f"next line clean ({marks})")
    words = env.model.terminal.cascade_out
    errors = compare_link(env, env.cascade_monitor, words, "terminal cascade")
    env.results.check(not errors, f"terminal cascade: {len(words)} periods bit-exact, the cut one "
                      f"included", errors)
    mismatches = env.apb_errors()
    env.results.check(not mismatches, "APB responses match the model", mismatches[:8])
    env.results.finish()
    env.stop()


@cocotb.test()
async def chain_dual_apodization(dut):
    """Groups of 16 and 32 elements with coherence on, read at every link of the chain."""
    env = await make_chain_env(dut, k=8, name="chain_dual_apodization")
    rng = np.random.default_rng(env.seed + 48)
    beams = env.beams
    beats = 3 * beams // 2
    channels = env.slice_channels
    depth = 256
    links = [LinkMonitor(dut, link) for link in range(1, SLICES + 1)]
    # Keep the array 9.6 mm wide in both builds, so that no element reads outside the buffer
    args = dict(geom="phased", pitch_mm=9.6 / (SLICES * channels),
                steer_deg=(-10.0, -3.0, 3.0, 10.0)[:beams], aperture_mm=40.0, decim=4,
                holdoff=SHORT_HOLDOFF, coh_window=16)
    groups = {90: 4, 91: 5}
    for line_id, log2g in groups.items():
        await push_chain_line(env, depth=depth, line_id=line_id, dax=(1 << log2g, 0.05), **args)
    await env.run_periods(random_samples(rng, depth, SLICES * channels), triggers={0: 0})
    await env.run_periods(random_samples(rng, depth + SHORT_HOLDOFF + SHORT_TAIL,
                                         SLICES * channels), triggers={0: 0})
    await env.drain()
    for position in range(SLICES):
        await env.read(REGS["FLAGS"], select=position)
    check_against_model(env, "dual apodization", cascade=False)
    env.sync_model()
    words = [(w.tag, int(w.first), int(w.mark), w.sums) for w in env.model.terminal.cascade_out]
    errors = env.compare_cascade(words, "terminal cascade")
    env.results.check(not errors, f"terminal cascade: {len(words)} periods bit-exact", errors)

    # Check at every link which of A and B the slices so far filled, from g = channels * p + j
    for line_id, log2g in groups.items():
        for position, monitor in enumerate(links):
            pattern = [((channels * part + channel) >> log2g) & 1
                       for part in range(position + 1) for channel in range(channels)]
            wanted = (0 in pattern, 1 in pattern)
            periods = [period[3] for period in monitor.periods(beats) if period[0] == line_id]
            filled = [(any(word[3 * beam + 1] != 0 for word in periods),
                       any(word[3 * beam + 2] != 0 for word in periods)) for beam in range(beams)]
            env.results.check(len(periods) == depth and filled == [wanted] * beams,
                              f"line {line_id} (groups of {1 << log2g}) after slice {position}: "
                              f"sums (A, B) filled {filled}, {wanted} expected per beam",
                              [f"{len(periods)} periods seen of {depth}"])
    env.results.finish()
    env.stop()
