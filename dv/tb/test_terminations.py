"""Termination beats of dropped lines behind a short last group."""

import cocotb
import numpy as np

from kdb_env import (REGS, check_against_model, flag_mask, flag_names, make_env, push_line,
                     random_samples, read_status, stream_lines)

FIRST_DEPTH = 434
DEPTH = 256
TAIL = 40


def instants(depth, decim):
    return -(-depth // decim)


def line_args(beams, decim, holdoff):
    return dict(geom="linear", steer_deg=(0.0,) * beams, dax=None, decim=decim, window="hann",
                fir="pass", holdoff=holdoff)


def expected_records(beams, decim, truncated):
    """Beam lines of one case in tlast order, as (beats, mark), from the specification."""
    records = []
    for beats, mark in ((instants(truncated, decim), 1), (1, 1), (1, 1),
                        (instants(DEPTH, decim), 0)):
        records += [(beats, mark)] * beams
    return records


class Case:
    """Lines A to D: A truncated with a last group of one output, B and C dropped, D whole."""

    def __init__(self, env, decim, truncated, beams, holdoff, first_id):
        self.env = env
        self.decim = decim
        self.truncated = truncated
        self.beams = min(beams, env.beams)
        self.args = line_args(self.beams, decim, holdoff)
        self.ids = {name: first_id + index for index, name in enumerate("ABCD")}
        self.failed = []
        self.label = (f"R = {decim}, hold-off {holdoff}, {self.beams} beams, A truncated to "
                      f"{truncated}")

    async def push(self, name, depth=DEPTH):
        setup = await push_line(self.env, depth=depth, line_id=self.ids[name], **self.args)
        self.failed += setup.failed
        return setup

    async def queue_first_lines(self):
        await self.push("A", FIRST_DEPTH)
        await self.push("B")

    async def stage_later_lines(self):
        # Stage D behind C, so that D needs only its push inside B's one period
        setup = await self.push("C")
        value = (setup.regs["DESC_LINE"] & ~0xFF) | self.ids["D"]
        if not await self.env.write(REGS["DESC_LINE"], value):
            self.failed.append(REGS["DESC_LINE"])

    async def run(self, rng):
        """Run the four lines and the hold-off after them, then check the case."""
        env = self.env
        env.log.info("case %s: %d mod %d = %d", self.label, self.truncated, self.decim,
                     self.truncated % self.decim)
        start_beat = len(env.beat_monitor.beats)
        start = await read_status(env)
        await self.queue_first_lines()

        # Commit A, queue C and stage D while A acquires
        await env.run_periods(random_samples(rng, 1, env.channels), triggers={0: 0})
        staging = cocotb.start_soon(self.stage_later_lines())
        await env.run_periods(random_samples(rng, self.truncated - 1, env.channels))
        await staging

        # Truncate A and commit B, push D inside B's period, then drop B and C after one sample each
        await env.run_periods(random_samples(rng, 1, env.channels), triggers={0: 0})
        push = cocotb.start_soon(env.write(REGS["DESC_PUSH"], 1))
        await env.run_periods(random_samples(rng, 1, env.channels), triggers={0: 0})
        pushed = await push
        await env.run_periods(random_samples(rng, 1, env.channels), triggers={0: 0})
        env.results.check(pushed and not self.failed,
                          f"{self.label}: lines pushed, D inside B's one period",
                          [f"failed writes to {[hex(addr) for addr in self.failed]}"])

        # Let D run to its depth and its line table entry be freed
        holdoff = self.args["holdoff"]
        await env.run_periods(random_samples(rng, DEPTH - 1 + holdoff + 64 + TAIL, env.channels))
        await env.drain()
        end = await read_status(env)
        self.check(start, end, env.seen_beats(start_beat))

    def check(self, start, end, seen):
        env = self.env
        delta = {name: end[name] - start[name] for name in end if name.startswith("LINES")}
        env.results.check(not end["FLAGS"] & flag_mask("line_drop") and delta["LINES_DROPPED"] == 0,
                          f"{self.label}: no line dropped at the output (flags "
                          f"{flag_names(end['FLAGS'])}, {delta['LINES_DROPPED']} dropped)")
        env.results.check(delta["LINES_OUT"] == 4 and delta["LINES_MARKED"] == 3,
                          f"{self.label}: A to D counted in LINES_OUT ({delta['LINES_OUT']} of 4), "
                          f"A to C in LINES_MARKED ({delta['LINES_MARKED']} of 3)")
        env.results.check(delta["LINES_ABORTED"] == 3 and delta["LINES_DONE"] == 2,
                          f"{self.label}: A, B and C aborted ({delta['LINES_ABORTED']}), A and D "
                          f"done ({delta['LINES_DONE']})")

        # Check the beam lines and C's termination beats against the specification
        records = stream_lines(seen)
        wanted = expected_records(self.beams, self.decim, self.truncated)
        got = [(len(record["beats"]), record.get("mark")) for record in records]
        env.results.check(got == wanted, f"{self.label}: beam lines of A, B, C and D",
                          [f"expected (beats, mark) {wanted}", f"seen {got}"])
        turn = records[2 * self.beams:3 * self.beams]
        beats = [tuple(record["beats"][0]) for record in turn if len(record["beats"]) == 1]
        env.results.check(beats == [(0, beam, 3, 1) for beam in range(self.beams)],
                          f"{self.label}: C writes one termination beat per beam (tdata 0, "
                          f"tuser 3, tlast 1)", [f"seen {beats}"])


async def run_cases(dut, name, k, cases):
    env = await make_env(dut, k=k, name=name, watchdog_cycles=1000000)
    rng = np.random.default_rng(env.seed + 70)
    for index, (decim, truncated, beams, holdoff) in enumerate(cases):
        case = Case(env, decim, truncated, beams, holdoff, 100 + 4 * index)
        await case.run(rng)
        await env.write(REGS["FLAGS"], 0x3FF)
    check_against_model(env, name)
    env.results.finish()
    env.stop()


@cocotb.test()
async def dropped_lines_after_short_group(dut):
    """k = 8, R = 11 and every beam built, at hold-offs of 256 and 300."""
    await run_cases(dut, "dropped_lines_after_short_group", 8,
                    ((11, 265, 4, 256), (11, 265, 4, 300)))


@cocotb.test()
async def dropped_lines_after_short_group_k9(dut):
    """The same lines at k = 9."""
    await run_cases(dut, "dropped_lines_after_short_group_k9", 9, ((11, 265, 4, 300),))


@cocotb.test()
async def dropped_lines_after_short_group_fewer_beams(dut):
    """The same lines with two beams."""
    await run_cases(dut, "dropped_lines_after_short_group_fewer_beams", 8, ((11, 265, 2, 300),))


@cocotb.test()
async def dropped_lines_after_short_group_decimations(dut):
    """R = 2 and R = 16, each with a last group of one output (265 and 257 samples)."""
    await run_cases(dut, "dropped_lines_after_short_group_decimations", 8,
                    ((2, 265, 4, 280), (16, 257, 4, 256)))
