"""Kigoma-DBF color-flow processor cocotb environment."""

import os
import random
import sys
from collections import deque
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster

ROOT = Path(__file__).resolve().parents[3]
for _folder in ("dv/cf/model", "dv/cf/tb", "sw"):
    if str(ROOT / _folder) not in sys.path:
        sys.path.insert(0, str(ROOT / _folder))

import kdb_cf_arith as ka  # noqa: E402
import kdb_cf_cover as cover  # noqa: E402
import kdb_cf_host as kh  # noqa: E402
import kdb_cf_model as km  # noqa: E402
from kdb_cf_model import rm  # noqa: E402

CLOCK_PS = 2500
SEED = int(os.environ.get("KDB_SEED", "1"))
REPORT_LIMIT = 8
RESET_CYCLES = 2


def bit(handle):
    """A one-bit port as 0 or 1, or -1 when unknown."""
    text = str(handle.value)
    return int(text) if text in ("0", "1") else -1


def word(handle):
    value = handle.value
    return int(value) if value.is_resolvable else -1


@dataclass
class InEvent:
    cycle: int
    data: int
    tid: int
    tuser: int
    tlast: int
    stall: int


@dataclass
class OutEvent:
    cycle: int
    data: int
    tid: int
    tuser: int
    tlast: int
    offer: int


@dataclass
class ApbEvent:
    cycle: int
    addr: int
    write: bool
    data: int
    strb: int
    error: int
    rdata: int


@dataclass
class ResetEvent:
    cycle: int
    release: int

    def holds(self, cycle):
        """Whether the outputs sampled at edge cycle are the block's reset values."""
        end = self.release + RESET_CYCLES if self.release is not None else None
        return cycle >= self.cycle + 2 and (end is None or cycle <= end)


class Source:
    """Input beats with a gap rule: every cycle ('full'), every second cycle
    ('half') or each cycle with probability p."""

    def __init__(self, rng):
        self.rng = rng
        self.queue = deque()
        self.mode = "full"
        self.probability = 1.0
        self.current = None
        self.stall = 0
        self.not_before = 0

    def reset(self):
        self.queue.clear()
        self.current = None
        self.stall = 0
        self.not_before = 1 << 60

    def set_gaps(self, mode="full", probability=1.0):
        self.mode, self.probability = mode, probability

    def next_valid(self, cycle, accepted_now):
        if self.current is not None:
            return True
        if not self.queue or cycle + 1 < self.not_before:
            return False
        if self.mode == "half" and accepted_now:
            return False
        if self.mode == "random" and self.rng.random() >= self.probability:
            return False
        self.current = self.queue.popleft()
        self.stall = 0
        return True


class CfEnv:
    """One kdb_cf instance with a clock, the APB requester, an input source,
    an output sink and a recorder of every transfer, replayed on the model by
    check()."""

    def __init__(self, dut, name="test"):
        self.dut = dut
        self.name = name
        self.log = dut._log
        self.rng = random.Random(SEED * 7919 + sum(map(ord, name)))
        self.cycle_rng = random.Random(SEED * 104729 + sum(map(ord, name)))
        self.cycle = 0
        self.events = []
        self.resets = []
        self.outs = []
        self.ins = []
        self.dropped = []
        self.accesses = []
        self.problems = []
        self.source = Source(self.cycle_rng)
        self.ready_mode = "high"
        self.ready_probability = 1.0
        self.ready_pattern = None
        self.ready = 0
        self.out_offer = None
        self.out_hold = None
        self.rst_previous = 0
        self.release_cycle = None
        self.tready_low_with_valid = 0
        self.watch_tready = False
        self.watchdog = 2_000_000
        self.host = kh.CfHost()
        self.model = None
        self.cycle_hooks = []
        self.tready_trace = None

    # Start the clock, drive idle inputs and reset
    async def start(self, reset=True):
        dut = self.dut
        # Start the clock low, so that rst_n is already low at the first rising edge. A clock
        # that starts high gives a rising edge at time 0, in the same step as the rst_n write,
        # and the block's assertions fail on that race.
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start(start_high=False))
        dut.rst_n.value = 0
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tid.value = 0
        dut.s_axis_tuser.value = 0
        dut.s_axis_tlast.value = 0
        dut.m_axis_tready.value = 0
        self.apb = ApbMaster(Apb4Bus.from_prefix(dut, "s_apb"), dut.clk)
        self.apb.pslverr_present = False
        self.apb.log.setLevel("WARNING")
        dut.s_apb_pprot.value = 0
        self.resets.append(ResetEvent(1, None))
        await Timer(1, unit="ns")
        cocotb.start_soon(self._loop())
        if reset:
            await self.release_reset(4)

    async def release_reset(self, cycles=4):
        await self.cycles(cycles)
        self.dut.rst_n.value = 1
        await self.cycles(RESET_CYCLES + 3)

    async def reset(self, cycles=4):
        """Assert rst_n for cycles, mid-traffic if there is any, and release it."""
        self.dut.rst_n.value = 0
        await RisingEdge(self.dut.clk)
        await self.release_reset(cycles)

    def in_reset(self, cycle):
        return any(event.holds(cycle) for event in self.resets[-2:])

    # Per-cycle sampling and driving
    async def _loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            if cycle > self.watchdog:
                self.problems.append(f"watchdog: cycle {cycle} reached")
                raise RuntimeError(f"watchdog at cycle {cycle}")
            # Track rst_n as sampled at this edge
            rst = bit(dut.rst_n)
            if rst != 1 and self.rst_previous == 1:
                self.resets.append(ResetEvent(cycle, None))
            if rst == 1 and self.rst_previous != 1:
                self.resets[-1].release = cycle
            self.rst_previous = rst
            last = self.resets[-1]

            # The block acts on the inputs up to the first edge that samples rst_n low and
            # holds its reset values from the next edge, so outputs sampled at that next edge
            # still come from normal operation and a transfer there is lost to the reset.
            lost = cycle == last.cycle + 1
            held = self.in_reset(cycle)
            tready = bit(dut.s_axis_tready)
            tvalid = bit(dut.m_axis_tvalid)
            pready = bit(dut.s_apb_pready)
            if held:
                for name, value in (("s_axis_tready", tready), ("m_axis_tvalid", tvalid),
                                    ("s_apb_pready", pready), ("irq", bit(dut.irq))):
                    if value != 0:
                        self.problems.append(f"cycle {cycle}: {name} is {value} in reset")

            # Input handshake
            accepted = False
            current = self.source.current
            if current is not None:
                if tready == 1:
                    if held:
                        self.problems.append(f"cycle {cycle}: beat taken in reset")
                    event = InEvent(cycle, *current, self.source.stall)
                    (self.dropped if lost else self.ins).append(event)
                    self.source.current = None
                    accepted = True
                elif tready == 0:
                    self.source.stall += 1
                    if self.watch_tready:
                        self.tready_low_with_valid += 1
                else:
                    self.problems.append(f"cycle {cycle}: s_axis_tready unknown")
            if self.tready_trace is not None:
                self.tready_trace.append((cycle, tready))

            # Output handshake and stability
            if tvalid == 1:
                if self.out_offer is None:
                    self.out_offer = cycle
                if self.ready:
                    if held:
                        self.problems.append(f"cycle {cycle}: beat left in reset")
                    self.outs.append(OutEvent(cycle, word(dut.m_axis_tdata), word(dut.m_axis_tid),
                                              word(dut.m_axis_tuser), bit(dut.m_axis_tlast),
                                              self.out_offer))
                    self.out_offer = None
                    self.out_hold = None
                else:
                    seen = (word(dut.m_axis_tdata), word(dut.m_axis_tid), word(dut.m_axis_tuser),
                            bit(dut.m_axis_tlast))
                    if self.out_hold is not None and seen != self.out_hold:
                        self.problems.append(f"cycle {cycle}: output beat changed while "
                                             f"m_axis_tready was low")
                    self.out_hold = seen
            elif tvalid == 0:
                if self.out_hold is not None and not held:
                    self.problems.append(f"cycle {cycle}: m_axis_tvalid fell before the beat left")
                self.out_hold = None
                self.out_offer = None
            elif not held and cycle > self.resets[0].cycle + 1:
                self.problems.append(f"cycle {cycle}: m_axis_tvalid unknown")

            # APB completion
            if pready == 1 and bit(dut.s_apb_psel) == 1 and bit(dut.s_apb_penable) == 1:
                write = bit(dut.s_apb_pwrite) == 1
                if held:
                    self.problems.append(f"cycle {cycle}: APB access completed in reset")
                self.accesses.append(ApbEvent(cycle, word(dut.s_apb_paddr), write,
                                              word(dut.s_apb_pwdata) if write else 0,
                                              word(dut.s_apb_pstrb) if write else 0,
                                              bit(dut.s_apb_pslverr),
                                              0 if write else word(dut.s_apb_prdata)))

            for hook in self.cycle_hooks:
                hook(cycle)

            # Stop the source with the block, as a sender in the same reset domain does
            if lost:
                self.source.reset()
            if last.release is not None:
                self.source.not_before = last.release + RESET_CYCLES

            # Drive the next cycle
            valid = self.source.next_valid(cycle, accepted)
            if valid:
                data, tid, tuser, tlast = self.source.current
                dut.s_axis_tdata.value = data
                dut.s_axis_tid.value = tid
                dut.s_axis_tuser.value = tuser
                dut.s_axis_tlast.value = tlast
            dut.s_axis_tvalid.value = int(valid)
            ready = self._next_ready(cycle)
            dut.m_axis_tready.value = ready
            self.ready = ready

    def _next_ready(self, cycle):
        if self.ready_pattern is not None:
            return int(self.ready_pattern(cycle + 1))
        if self.ready_mode == "high":
            return 1
        if self.ready_mode == "low":
            return 0
        return int(self.cycle_rng.random() < self.ready_probability)

    def set_ready(self, mode="high", probability=1.0, pattern=None):
        self.ready_mode, self.ready_probability, self.ready_pattern = mode, probability, pattern
        cover.sample_ready("random" if pattern is not None else mode)

    def set_gaps(self, mode="full", probability=1.0):
        self.source.set_gaps(mode, probability)
        cover.sample_gaps(mode)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # Register access
    async def write(self, addr, value, strb=-1):
        count = len(self.accesses)
        await self.apb.write(addr, value & 0xFFFFFFFF, strb=strb)
        while len(self.accesses) == count:
            await RisingEdge(self.dut.clk)
        return self.accesses[-1]

    async def read(self, addr):
        count = len(self.accesses)
        await self.apb.read(addr)
        while len(self.accesses) == count:
            await RisingEdge(self.dut.clk)
        return self.accesses[-1]

    async def write_reg(self, name, value=None, **fields):
        if value is None:
            value = rm.pack(name, **fields)
        return await self.write(rm.address(name), value)

    async def read_reg(self, name):
        return (await self.read(rm.address(name))).rdata

    async def apply(self, writes):
        """Issue host writes back to back and return their completions."""
        count = len(self.accesses)
        for addr, value in writes:
            self.apb.write_nowait(addr, value & 0xFFFFFFFF)
        while len(self.accesses) < count + len(writes):
            await RisingEdge(self.dut.clk)
        return self.accesses[count:]

    async def setup(self, **options):
        """The host call over APB; every write must succeed."""
        setup = self.host.ensemble(**options)
        done = await self.apply(setup.writes)
        refused = [access for access in done if access.error]
        if refused:
            raise AssertionError(f"host write refused: addr 0x{refused[0].addr:03x} in cycle "
                                 f"{refused[0].cycle}")
        return setup

    async def stop(self):
        self.host.running = False
        return await self.write_reg("CTRL", 0)

    # Streams
    def send(self, beats):
        self.source.queue.extend(beats)

    async def input_done(self, limit=1_000_000):
        start = self.cycle
        while self.source.queue or self.source.current is not None:
            await RisingEdge(self.dut.clk)
            if self.cycle - start > limit:
                raise AssertionError(f"input not taken within {limit} cycles")

    async def outputs(self, count, limit=400_000):
        """Wait until count output beats in total have left."""
        start = self.cycle
        while len(self.outs) < count:
            await RisingEdge(self.dut.clk)
            if self.cycle - start > limit:
                raise AssertionError(f"{len(self.outs)} of {count} output beats after {limit} "
                                     f"cycles")

    async def wait_idle(self, limit=400_000):
        start = self.cycle
        while True:
            status = await self.read_reg("STATUS")
            if status & 1:
                return status
            if self.cycle - start > limit:
                raise AssertionError(f"STATUS.idle not set within {limit} cycles")

    async def quiet(self, cycles=20):
        await self.input_done()
        previous = -1
        while previous != len(self.outs):
            previous = len(self.outs)
            await self.cycles(cycles)

    # Replay on the model
    def replay(self, strict_end=True):
        """Run the recorded transfers through the model; returns the mismatches."""
        problems = list(self.problems)
        items = []
        for event in self.ins:
            items.append((event.cycle + 1, 0, event))
        for event in self.accesses:
            items.append((event.cycle, 1, event))
        for event in self.outs:
            items.append((event.cycle, 2, event))
        # Place each reset after every transfer at the edge after the one that first samples
        # rst_n low. A beat taken up to that first edge takes effect at the next one and is
        # cleared there, so it stays in the epoch before the reset.
        for event in self.resets[1:]:
            items.append((event.cycle + 1, 3, event))
        items.sort(key=lambda item: (item[0], item[1]))

        # Split the output handshakes by reset epoch for the timing rules
        bounds = [event.cycle + 2 for event in self.resets[1:]] + [1 << 60]
        epochs = [[] for _ in bounds]
        for event in self.outs:
            index = next(number for number, bound in enumerate(bounds) if event.cycle < bound)
            epochs[index].append(event)

        def timeline(number):
            return km.Timeline([event.cycle for event in epochs[number]],
                               [event.offer for event in epochs[number]])

        model = km.CfModel(timeline=timeline(0))
        model.now = 0
        epoch = 0
        mismatches = []
        out_bad = 0
        apb_bad = 0
        models = []

        def close_epoch(final):
            left = len(model.expected) - model.taken
            if final and strict_end and left > 0:
                problems.append(f"{left} expected output beats never left (epoch {epoch})")

        try:
            for cycle, kind, event in items:
                if kind == 3:
                    close_epoch(False)
                    models.append(model)
                    epoch += 1
                    model.reset(cycle, timeline(epoch))
                elif kind == 0:
                    model.beat(event.data, event.tid, event.tuser, event.tlast, cycle=cycle,
                               stall=event.stall)
                elif kind == 1:
                    result = model.access(event.addr, event.write, event.data, event.strb,
                                          cycle=cycle, observed=(event.error, event.rdata))
                    if result.certain:
                        expected = (int(result.error), 0 if event.write else result.rdata)
                        seen = (event.error, 0 if event.write else event.rdata)
                        if expected != seen:
                            apb_bad += 1
                            if apb_bad <= REPORT_LIMIT:
                                name = model._mapped(event.addr)
                                mismatches.append(
                                    f"APB {'write' if event.write else 'read'} {name} "
                                    f"0x{event.addr:03x} data 0x{event.data:08x} in cycle {cycle}: "
                                    f"expected pslverr {expected[0]} rdata 0x{expected[1]:08x}, "
                                    f"seen pslverr {seen[0]} rdata 0x{seen[1] & 0xFFFFFFFF:08x}"
                                    f"{' (' + result.note + ')' if result.note else ''}")
                else:
                    expected = model.take(cycle)
                    seen = (event.data, event.tid, event.tuser, event.tlast)
                    if expected is None or expected.key() != seen:
                        out_bad += 1
                        if out_bad <= REPORT_LIMIT:
                            got = km.OutBeat(*seen)
                            mismatches.append(f"output beat {model.taken - 1} in cycle {cycle}: "
                                              f"expected {expected}, seen {got}")
        except km.Ambiguous as error:
            problems.append(f"inconclusive: {error}")
        close_epoch(True)
        models.append(model)
        if out_bad:
            mismatches.append(f"{out_bad} of {len(self.outs)} output beats differ")
        if apb_bad:
            mismatches.append(f"{apb_bad} APB responses differ")

        # Hold-off bound at each ensemble start
        for item in model.holds:
            if item["waited"] is None or not item["busy"] >= 2:
                continue
            if item["kept"] and item["waited"] > item["hold"]:
                problems.append(f"ensemble {item['ensemble']}: held {item['waited']} cycles, "
                                f"above HOLD {item['hold']}")
            if not item["kept"] and item["waited"] != item["hold"]:
                problems.append(f"ensemble {item['ensemble']} lost after {item['waited']} cycles "
                                f"of hold-off, HOLD is {item['hold']}")
        self.model = model
        self.models = models
        return problems + mismatches

    def check(self, strict_end=True):
        """Replay, log every problem and fail the test on any."""
        found = self.replay(strict_end)
        for model in self.models:
            cover.sample_model(model)
        cover.export(None)
        for line in found[:3 * REPORT_LIMIT]:
            self.log.error("cf: %s", line)
        verdict = "pass" if not found else "FAIL"
        self.log.info("cf: %s %s: %d input beats, %d lost to a reset, %d output beats, "
                      "%d accesses, %d problems", verdict, self.name, len(self.ins),
                      len(self.dropped), len(self.outs), len(self.accesses), len(found))
        assert not found, found[0]
        return self.model


def ensemble_beats(rng, setup, amplitude=4000, interleave=True):
    """Random I/Q beats of one ensemble of the host setup, with its arrays."""
    import numpy as np
    import kdb_cf_flowsim as fs
    s = setup.settings
    shape = (s.rounds, s.lines, s.beams, s.gates)
    generator = np.random.default_rng(rng.randrange(1 << 30))
    x_i = generator.integers(-amplitude, amplitude + 1, size=shape)
    x_q = generator.integers(-amplitude, amplitude + 1, size=shape)
    order = None
    if not interleave:
        order = [0] + generator.permutation(list(range(1, s.beams))).tolist()
    return fs.beats(x_i, x_q, interleave=interleave, beam_order=order), x_i, x_q


def out_count(setup, ensembles=1):
    return setup.settings.slots * setup.settings.gates * ensembles


def unpack(word_value):
    return ka.unpack_out(word_value)
