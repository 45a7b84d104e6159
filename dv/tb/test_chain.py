"""Four-slice chain against the chain model."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from kdb_env import (REGS, SAMPLE_W, CascadeMonitor, KdbEnv, ModelPort, Results, case_seed,
                     check_against_model, cycle_now, flag_mask, flag_names, random_samples,
                     stream_lines, stream_rules)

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
        return (int(signal.value) >> (width * self.link)) & ((1 << width) - 1)

    async def _run(self):
        while True:
            await RisingEdge(self.clock)
            if self.valid.value.is_resolvable and self.field(self.valid, 1):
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

    # Reset slice 1 after it sent the first beats of a period, so the rest never leave it
    while len(env.enable_cycles) <= reset_period:
        await RisingEdge(env.clock)
    first_beat = env.enable_cycles[reset_period] + latency
    await ClockCycles(env.clock, first_beat + kept - 1 - cycle_now())
    dut.slice_rst_n.value = 0b1101
    env.model_port.log(env.enable_cycles[reset_period], -1, "reset_slice", 1, kept)

    # Log the data lines of the dropped beats, which the downstream must not add
    dropped = []
    for _ in range(4):
        await RisingEdge(env.clock)
        dropped.append(slice_one.field(slice_one.data, 64))
    env.log.info("slice 1 data lines in the cycles after its reset: %s",
                 [hex(value) for value in dropped[:beats_per_period - kept]])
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
    before = [beat[:4] for beat in seen if beat[4] < reset_cycle]
    after = [beat for beat in seen if beat[4] >= reset_cycle]
    delivered = beams * ((reset_cycle - stream_start - 1) // instant_cycles + 1)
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
