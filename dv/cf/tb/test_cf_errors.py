"""Error table rows, stopping, filter page release, discard and recovery."""

import cocotb
import numpy as np

import kdb_cf_arith as ka
import kdb_cf_flowsim as fs
import kdb_cf_model as km
from kdb_cf_cases import restart, run_ensembles
from kdb_cf_env import CfEnv, bit, ensemble_beats, out_count
from kdb_cf_model import rm

ALL_FLAGS = (1 << km.FLAG_NAMES.__len__()) - 1


def line_beats(x_i, x_q, n, line, beam, gates):
    return [(ka.pack_beat(x_i[n, line, beam, g], x_q[n, line, beam, g]), beam, int(g == 0),
             int(g == gates - 1)) for g in range(gates)]


def random_arrays(env, n, lines, beams, gates, amplitude=5000):
    generator = np.random.default_rng(env.rng.randrange(1 << 30))
    shape = (n, lines, beams, gates)
    return (generator.integers(-amplitude, amplitude + 1, size=shape),
            generator.integers(-amplitude, amplitude + 1, size=shape))


async def read_counters(env):
    values = {}
    for name in km.COUNTERS + ("FLAGS", "STATUS"):
        values[name] = await env.read_reg(name)
    return values


@cocotb.test(timeout_time=60, timeout_unit="sec")
async def error_rows(dut):
    """Every line shape row of the error table in one ensemble, idle and armed beats, irq."""
    env = CfEnv(dut, "error_rows")
    await env.start()
    n, lines, beams, gates = 4, 2, 2, 16
    options = dict(n=n, m=3, beams=beams, lines=lines, gates=gates, window=3,
                   filter=("regression", 0))
    env.send([(1, 0, 1, 0), (2, 1, 0, 0), (3, 0, 0, 1)])
    await env.input_done()
    setup = await env.setup(**options)
    await env.write_reg("IRQ_MASK", ALL_FLAGS)
    env.send([(4, 1, 1, 0), (5, 1, 0, 1)])
    x_i, x_q = random_arrays(env, n, lines, beams, gates)
    beats = []
    for number in range(n * lines):
        rnd, line = divmod(number, lines)
        first = line_beats(x_i, x_q, rnd, line, 0, gates)
        second = line_beats(x_i, x_q, rnd, line, 1, gates)
        if number == 0:
            first[-1] = first[-1][:2] + (first[-1][2] | 2, 1)
        elif number == 1:
            second = second[:10]
            second[-1] = second[-1][:3] + (1,)
        elif number == 2:
            extra = [(ka.pack_beat(7, -7), 0, 0, 0)] * 3
            first = first[:-1] + [first[-1][:3] + (0,)] + extra + [(ka.pack_beat(9, 9), 0, 0, 1)]
        elif number == 3:
            first = first[:5]
            second = []
        elif number == 4:
            first = [(11, 3, 1, 0), (12, 1, 0, 0)] + first
        beats += first + second
    env.send(beats)
    await env.input_done()
    await env.outputs(out_count(setup))
    await env.cycles(40)
    values = await read_counters(env)
    irq_high = bit(dut.irq)
    await env.write_reg("FLAGS", ALL_FLAGS)
    await env.cycles(2)
    irq_after = bit(dut.irq)
    model = env.check()
    dut._log.info("cf: counters %s", {name: value for name, value in values.items()
                                      if value and name in km.COUNTERS})
    counts = {name: model.regs[name] for name in km.COUNTERS}
    for name, least in (("LINES_MARKED", 1), ("LINES_SHORT", 2), ("LINES_LONG", 1),
                        ("LINES_FILLED", 2), ("BEATS_DROPPED", 2), ("BEATS_IDLE", 5),
                        ("ENS_DELIVERED", 1)):
        assert counts[name] >= least, f"{name} is {counts[name]}, the case needs {least}"
    faults = [ka.unpack_out(beat.data)["fault"] for beat in env.outs[::gates]]
    dut._log.info("cf: slot fault flags %s, irq %d with every flag enabled, %d after clearing",
                  faults, irq_high, irq_after)
    assert faults == [1, 0, 1, 1] and irq_high == 1 and irq_after == 0


@cocotb.test(timeout_time=60, timeout_unit="sec")
async def register_rules(dut):
    """Refused settings, writes while running, strobes, unmapped and read-only addresses."""
    env = CfEnv(dut, "register_rules")
    await env.start()
    refused = []
    good = dict(rounds=8, rows=4, lines=2, beams=2)
    cases = [("N 1", dict(rounds=1), 64, 3), ("N 17", dict(rounds=17), 64, 3),
             ("M 1", dict(rows=1), 64, 3), ("M above N", dict(rows=9), 64, 3),
             ("M above lanes", dict(rounds=16, rows=17), 64, 3), ("L 0", dict(lines=0), 64, 3),
             ("L 9", dict(lines=9), 64, 3), ("B 0", dict(beams=0), 64, 3),
             ("B 5", dict(beams=5), 64, 3), ("D 7", {}, 7, 3), ("D 1025", {}, 1025, 3),
             ("W 0", {}, 64, 0), ("W 9", {}, 64, 9),
             ("capacity", dict(rounds=16, rows=16, lines=8, beams=4), 33, 8)]
    for name, shape, gates, window in cases:
        await env.write_reg("SHAPE", **dict(good, **shape))
        await env.write_reg("GATES", gates=gates, window=window)
        access = await env.write_reg("CTRL", 1)
        refused.append((name, access.error))
    await env.write_reg("SHAPE", rounds=16, rows=16, lines=8, beams=4)
    await env.write_reg("GATES", gates=32, window=8)
    ok = await env.write_reg("CTRL", 1)
    refused.append(("capacity edge accepted", not ok.error))
    for reg in ("SHAPE", "GATES", "HOLD"):
        access = await env.write_reg(reg, 5)
        refused.append((f"{reg} while running", access.error))
    access = await env.write(rm.coef_address(0, 0, 0), 5)
    refused.append(("selected page while running", access.error))
    access = await env.write(rm.coef_address(1, 2, 3), 0x1234_8001)
    refused.append(("other page accepted", not access.error))
    await env.write_reg("CTRL", 0)
    await env.wait_idle()
    access = await env.write(rm.address("THRESHOLD"), 5, strb=0x7)
    refused.append(("partial strobes", access.error))
    for addr in (0x01C, 0x034, 0x064, 0x3FC, 0xC00, 0xFFC, 0x022, 0x401):
        access = await env.write(addr, 1)
        refused.append((f"write 0x{addr:03x}", access.error))
        access = await env.read(addr)
        refused.append((f"read 0x{addr:03x}", access.error))
    for reg in ("ID", "CONFIG", "VERSION", "STATUS") + km.COUNTERS:
        access = await env.write_reg(reg, 0xFFFFFFFF)
        refused.append((f"{reg} read only", access.error))
    for reg in rm.REGISTERS:
        await env.read_reg(reg)
    readback = await env.read(rm.coef_address(1, 2, 3))
    env.check()
    wrong = [name for name, ok in refused if not ok]
    dut._log.info("cf: %d register rules checked, coefficient read back 0x%08x", len(refused),
                  readback.rdata)
    assert not wrong, f"rules not met: {wrong}"
    assert readback.rdata == 0xFFFF8001


@cocotb.test(timeout_time=60, timeout_unit="sec")
async def run_clear_after_one_ensemble(dut):
    """RUN cleared after one ensemble: every beat out, tail included, then idle."""
    env = CfEnv(dut, "run_clear_after_one_ensemble")
    await env.start()
    options = dict(n=16, m=14, beams=4, lines=1, gates=256, window=5, filter=("regression", 2))
    setup = await env.setup(**options)
    beats, _, _ = ensemble_beats(env.rng, setup)
    env.send(beats)
    await env.input_done()
    await env.stop()
    status = await env.wait_idle(limit=100_000)
    count = len(env.outs)
    await env.cycles(100)
    model = env.check()
    last = env.outs[-1]
    dut._log.info("cf: idle with %d of %d beats out, last beat slot %d tlast %d", count,
                  out_count(setup), last.tid, last.tlast)
    assert count == out_count(setup) and last.tid == 3 and last.tlast == 1
    assert model.regs["ENS_DELIVERED"] == 1 and model.regs["ENS_STOPPED"] == 0
    assert status & 1


@cocotb.test(timeout_time=60, timeout_unit="sec")
async def run_clear_mid_ensemble(dut):
    """RUN cleared while an ensemble fills: it is discarded, later beats are idle beats."""
    env = CfEnv(dut, "run_clear_mid_ensemble")
    await env.start()
    options = dict(n=4, m=3, beams=2, lines=1, gates=32, window=2, filter=("regression", 0))
    setup = await env.setup(**options)
    first, _, _ = ensemble_beats(env.rng, setup)
    second, _, _ = ensemble_beats(env.rng, setup)
    env.send(first + second[:100])
    await env.quiet()
    await env.stop()
    await env.cycles(4)
    env.send(second[100:])
    await env.quiet()
    await env.wait_idle()
    await run_ensembles(env, options, count=1)
    model = env.check()
    dut._log.info("cf: stopped %d, idle beats %d, delivered %d", model.regs["ENS_STOPPED"],
                  model.regs["BEATS_IDLE"], model.regs["ENS_DELIVERED"])
    assert model.regs["ENS_STOPPED"] == 1 and model.regs["ENS_DELIVERED"] == 2
    assert model.regs["BEATS_IDLE"] == len(second) - 100


@cocotb.test(timeout_time=120, timeout_unit="sec")
async def page_write_around_release(dut):
    """Writes to a page from before to after the cycle its last ensemble releases it."""
    env = CfEnv(dut, "page_write_around_release")
    await env.start()
    n, m = 8, 6
    options = dict(n=n, m=m, beams=2, lines=1, gates=32, window=3, filter=("regression", 1))
    summary = []
    for phase in range(3):
        await restart(env)
        setup = await env.setup(page=0, **options)
        other = env.host.ensemble(**dict(options, filter=("fir", [1.0, -1.0, 0.5])), page=1)
        await env.apply(other.writes[:-2])
        await env.write_reg("PAGE_SEL", 0)
        beats, _, _ = ensemble_beats(env.rng, setup)
        base = len(env.outs)
        env.send(beats)
        await env.input_done()
        await env.write_reg("PAGE_SEL", 1)
        await env.cycles(phase)
        first = len(env.accesses)
        values = [(rm.coef_address(0, row, n - 1), env.rng.randint(-20000, 20000) & 0xFFFF)
                  for row in range(m)]
        writes = [values[index % m] for index in range(300)]
        done = await env.apply(writes)
        await env.outputs(base + out_count(setup))
        last_offer = env.outs[-1].offer
        errors = [access.error for access in done]
        switches = sum(1 for a, b in zip(errors, errors[1:]) if a != b)
        fails = [access.cycle for access in done if access.error]
        passes = [access.cycle for access in done if not access.error]
        summary.append((phase, fails[-1] if fails else None, passes[0] if passes else None,
                        last_offer, switches))
        dut._log.info("cf: phase %d: last refused write in cycle %s, first accepted in %s, last "
                      "beat of the ensemble offered in %d", phase, summary[-1][1], summary[-1][2],
                      last_offer)
        # The next ensemble on page 0 uses what was accepted
        await env.write_reg("PAGE_SEL", 0)
        more, _, _ = ensemble_beats(env.rng, setup)
        base = len(env.outs)
        env.send(more)
        await env.input_done()
        await env.outputs(base + out_count(setup))
    env.check()
    for phase, last_fail, first_pass, last_offer, switches in summary:
        assert last_fail is not None and first_pass is not None, "no refusal or no acceptance"
        assert switches == 1, f"phase {phase}: refusals and acceptances interleave"
        assert first_pass <= last_offer, (f"phase {phase}: page still locked in cycle {first_pass}, "
                                          f"after the last beat was offered in {last_offer}")
    releases = {item[2] - item[3] for item in summary}
    dut._log.info("cf: first accepted write relative to the last beat offered: %s", releases)


@cocotb.test(timeout_time=120, timeout_unit="sec")
async def discard_with_output_held(dut):
    """Output held low until both buffers are full: the third ensemble is lost after HOLD
    cycles, and the one after it is bit-exact."""
    env = CfEnv(dut, "discard_with_output_held")
    await env.start()
    options = dict(n=4, m=3, beams=2, lines=1, gates=64, window=3, filter=("regression", 0),
                   hold=300)
    setup = await env.setup(**options)
    env.set_ready("low")
    ensembles = [ensemble_beats(env.rng, setup)[0] for _ in range(4)]
    env.send(ensembles[0] + ensembles[1] + ensembles[2][:200])
    await env.input_done(limit=10_000)
    await env.cycles(20)
    status = await env.read_reg("STATUS")
    env.send(ensembles[2][200:])
    await env.input_done(limit=10_000)
    await env.cycles(20)
    env.set_ready("random", 0.5)
    await env.outputs(2 * out_count(setup))
    await env.cycles(100)
    env.set_ready("high")
    env.send(ensembles[3])
    await env.input_done()
    await env.outputs(3 * out_count(setup))
    model = env.check()
    fields = rm.unpack("STATUS", status)
    dut._log.info("cf: STATUS while discarding %s, ensembles lost %d, delivered %d, hold-offs %s",
                  {k: v for k, v in fields.items() if v}, model.regs["ENS_LOST"],
                  model.regs["ENS_DELIVERED"], [item["waited"] for item in model.holds])
    assert model.regs["ENS_LOST"] == 1 and model.regs["ENS_DELIVERED"] == 3
    assert fields["discarding"] == 1


@cocotb.test(timeout_time=120, timeout_unit="sec")
async def lost_firing_then_rearm(dut):
    """A firing missing whole shifts the order; stop, drain and re-arm realign it."""
    env = CfEnv(dut, "lost_firing_then_rearm")
    await env.start()
    n, lines, beams, gates = 8, 2, 4, 16
    options = dict(n=n, m=6, beams=beams, lines=lines, gates=gates, window=3,
                   filter=("regression", 1))
    setup = await env.setup(**options)
    arrays = [random_arrays(env, n, lines, beams, gates) for _ in range(4)]
    first = fs.beats(*arrays[0])
    per_firing = beams * gates
    missing = (3 * lines + 1) * per_firing
    env.send(first[:missing] + first[missing + per_firing:] + fs.beats(*arrays[1]))
    await env.input_done()
    await env.quiet()
    await env.stop()
    await env.quiet()
    await env.wait_idle()
    shifted = len(env.outs)
    await env.write_reg("CTRL", 1)
    env.host.running = True
    base = len(env.outs)
    env.send(fs.beats(*arrays[2]) + fs.beats(*arrays[3]))
    await env.input_done()
    await env.outputs(base + 2 * out_count(setup))
    model = env.check()
    good = []
    for index in (2, 3):
        s_i, s_q = fs.stored(*arrays[index])
        words, _ = ka.ensemble_words(s_i, s_q, setup.coef, 6, 3, 0, np.zeros(8, dtype=np.int64))
        good += [int(w) for w in words.ravel()]
    seen = [beat.data for beat in env.outs[base:]]
    dut._log.info("cf: %d beats before the re-arm, %d ensembles stopped, %d after it match the "
                  "aligned ensembles", shifted, model.regs["ENS_STOPPED"],
                  sum(a == b for a, b in zip(good, seen)))
    assert seen == good, "ensembles after the re-arm are not aligned"


@cocotb.test(timeout_time=60, timeout_unit="sec")
async def long_line_in_last_firing(dut):
    """N 2, L 1, B 1, D 8: the round-1 line has nine beats. Fault on the slot, bit-exact."""
    env = CfEnv(dut, "long_line_in_last_firing")
    await env.start()
    options = dict(n=2, m=2, beams=1, lines=1, gates=8, window=1, filter=("fir", [1.0]))
    setup = await env.setup(**options)
    x_i, x_q = random_arrays(env, 2, 1, 1, 8)
    beats = fs.beats(x_i, x_q)
    beats[-1] = beats[-1][:3] + (0,)
    beats.append((ka.pack_beat(1234, -1234), 0, 0, 1))
    following, _, _ = ensemble_beats(env.rng, setup)
    env.send(beats + following)
    await env.input_done()
    await env.outputs(2 * out_count(setup))
    model = env.check()
    faults = [ka.unpack_out(beat.data)["fault"] for beat in env.outs]
    dut._log.info("cf: fault flags %s, long lines %d", faults, model.regs["LINES_LONG"])
    assert faults == [1] * 8 + [0] * 8 and model.regs["LINES_LONG"] == 1


@cocotb.test(timeout_time=60, timeout_unit="sec")
async def armed_quiet_and_live(dut):
    """Armed with the stream quiet, the first ensemble is bit-exact. Armed on a live stream,
    beats are idle until a first beat of beam 0."""
    env = CfEnv(dut, "armed_quiet_and_live")
    await env.start()
    options = dict(n=4, m=4, beams=3, lines=2, gates=16, window=4, filter=("fir", [1.0]))
    setup = await env.setup(**options)
    first, _, _ = ensemble_beats(env.rng, setup, interleave=False)
    env.send(first)
    await env.input_done()
    await env.outputs(out_count(setup))
    await restart(env)
    second, _, _ = ensemble_beats(env.rng, setup)
    live = second[5:40]
    env.send(live)
    await env.cycles(10)
    await env.write_reg("CTRL", 1)
    env.host.running = True
    await env.input_done()
    third, _, _ = ensemble_beats(env.rng, setup)
    env.send(third)
    await env.input_done()
    await env.outputs(2 * out_count(setup))
    model = env.check()
    dut._log.info("cf: idle beats %d while the live stream was discarded", model.regs["BEATS_IDLE"])
    assert model.regs["ENS_DELIVERED"] == 2 and model.regs["BEATS_IDLE"] >= 1


async def wait_inputs(env, count, limit=100_000):
    """Wait until count input beats in total have been taken."""
    start = env.cycle
    while len(env.ins) < count:
        await env.cycles(1)
        if env.cycle - start > limit:
            raise AssertionError(f"{len(env.ins)} of {count} input beats after {limit} cycles")


@cocotb.test(timeout_time=60, timeout_unit="sec")
async def closure_of_full_and_short_lines(dut):
    """A closure ends a line that has D beats and no tlast, and another beam's short line:
    both count in LINES_FILLED only, both slots are faulty, the full line keeps its beats."""
    env = CfEnv(dut, "closure_of_full_and_short_lines")
    await env.start()
    n, beams, gates = 2, 2, 16
    options = dict(n=n, m=2, beams=beams, lines=1, gates=gates, window=3, filter=("fir", [1.0]))
    setup = await env.setup(**options)
    x_i, x_q = random_arrays(env, n, 1, beams, gates)
    full = line_beats(x_i, x_q, 0, 0, 0, gates)
    full[-1] = full[-1][:3] + (0,)
    short = line_beats(x_i, x_q, 0, 0, 1, gates)[:5]
    later = line_beats(x_i, x_q, 1, 0, 0, gates) + line_beats(x_i, x_q, 1, 0, 1, gates)
    following, _, _ = ensemble_beats(env.rng, setup)
    env.send(full + short + later + following)
    await env.input_done()
    await env.outputs(2 * out_count(setup))
    await env.cycles(20)
    await read_counters(env)
    model = env.check()
    counts = {name: model.regs[name] for name in km.COUNTERS if model.regs[name]}
    faults = [ka.unpack_out(beat.data)["fault"] for beat in env.outs[::gates]]
    dut._log.info("cf: counters %s, slot fault flags %s", counts, faults)
    assert counts == {"ENS_DELIVERED": 2, "LINES_FILLED": 2}, counts
    assert faults == [1, 1, 0, 0]


@cocotb.test(timeout_time=120, timeout_unit="sec")
async def lost_ensemble_faults_and_stop(dut):
    """With the output held, ensemble 2 is lost with a marked line, a short line and a dropped
    beat, all counted, and PAGE_SEL written in its hold-off claims no page. Ensemble 3 is lost
    and RUN is cleared while it is discarded: it stays counted as lost, not stopped."""
    env = CfEnv(dut, "lost_ensemble_faults_and_stop")
    await env.start()
    n, beams, gates = 2, 2, 64
    options = dict(n=n, m=2, beams=beams, lines=1, gates=gates, window=1, filter=("fir", [1.0]),
                   hold=20)
    setup = await env.setup(**options)
    env.set_ready("low")
    ensembles = []
    for _ in range(4):
        x_i, x_q = random_arrays(env, n, 1, beams, gates)
        ensembles.append(fs.beats(x_i, x_q, interleave=False))
    base = len(env.ins)
    env.send(ensembles[0] + ensembles[1])
    await env.input_done()

    # Put the line faults into ensemble 2 and select the other page in its hold-off
    lost = list(ensembles[2])
    lost[gates - 1] = lost[gates - 1][:2] + (2, 1)
    lost = lost[:gates + 9] + [lost[2 * gates - 1]] + [(5, 3, 1, 0)] + lost[2 * gates:]
    env.send(lost[:100])
    await wait_inputs(env, base + 2 * len(ensembles[0]) + 1)
    await env.write_reg("PAGE_SEL", 1)
    await env.input_done()
    await env.cycles(20)
    status = await env.read_reg("STATUS")
    env.send(lost[100:])
    await env.input_done()

    # Clear RUN while ensemble 3 is discarded after its hold-off
    env.send(ensembles[3][:40])
    await env.input_done()
    await env.cycles(30)
    await env.stop()
    await env.cycles(4)
    env.send(ensembles[3][40:])
    await env.input_done()
    env.set_ready("high")
    await env.outputs(2 * out_count(setup))
    await env.wait_idle()
    await read_counters(env)
    model = env.check()
    fields = rm.unpack("STATUS", status)
    counts = {name: model.regs[name] for name in km.COUNTERS if model.regs[name]}
    dut._log.info("cf: STATUS in the discard %s, counters %s",
                  {key: value for key, value in fields.items() if value}, counts)
    assert fields["discarding"] == 1 and fields["page_busy"] == 1
    assert counts["ENS_LOST"] == 2 and "ENS_STOPPED" not in counts
    assert counts["LINES_MARKED"] == 1 and counts["LINES_SHORT"] == 1
    assert counts["BEATS_DROPPED"] == 1 and counts["BEATS_IDLE"] == len(ensembles[3]) - 40


@cocotb.test(timeout_time=60, timeout_unit="sec")
async def run_clear_in_zero_fill(dut):
    """RUN cleared in the zero fill of the second of two missing lines: one line counts in
    LINES_FILLED, the closing beat is an idle beat, the ensemble is stopped, the next run
    is bit-exact."""
    env = CfEnv(dut, "run_clear_in_zero_fill")
    await env.start()
    n, beams, gates = 2, 3, 256
    options = dict(n=n, m=2, beams=beams, lines=1, gates=gates, window=2, filter=("fir", [1.0]))
    await env.setup(**options)
    x_i, x_q = random_arrays(env, n, 1, beams, gates)
    env.send(line_beats(x_i, x_q, 0, 0, 0, gates))
    await env.input_done()
    await env.cycles(4)
    later = line_beats(x_i, x_q, 1, 0, 0, gates)
    env.send(later[:1])
    await env.input_done()
    closing = env.ins[-1].cycle
    await env.cycles(gates + gates // 2)
    await env.stop()
    stopped = env.accesses[-1].cycle
    env.send(later[1:])
    await env.input_done()
    await env.wait_idle()
    await read_counters(env)
    await run_ensembles(env, options, count=1)
    model = env.check()
    dut._log.info("cf: closing beat taken in cycle %d, RUN cleared in cycle %d, stopped %d, "
                  "lines filled %d, idle beats %d", closing, stopped,
                  model.regs["ENS_STOPPED"], model.regs["LINES_FILLED"], model.regs["BEATS_IDLE"])
    assert model.regs["ENS_STOPPED"] == 1 and model.regs["LINES_FILLED"] == 1
    assert model.regs["BEATS_IDLE"] == len(later) and model.regs["ENS_DELIVERED"] == 1


@cocotb.test(timeout_time=120, timeout_unit="sec")
async def page_select_in_hold_off(dut):
    """At one beat a cycle, PAGE_SEL written early in the hold-off of ensemble 3 applies to
    it, because its start cycle is the end of the hold-off."""
    env = CfEnv(dut, "page_select_in_hold_off")
    await env.start()
    options = dict(n=8, m=4, beams=2, lines=1, gates=32, window=8, filter=("regression", 1),
                   hold=1024)
    setup = await env.setup(page=0, **options)
    other = env.host.ensemble(**dict(options, filter=("fir", [1.0, -1.0, 0.5])), page=1)
    await env.apply(other.writes[:-2])
    await env.write_reg("PAGE_SEL", 0)
    env.set_ready("high")
    env.set_gaps("full")
    base = len(env.ins)
    per = setup.settings.beats
    for _ in range(4):
        beats, _, _ = ensemble_beats(env.rng, setup)
        env.send(beats)
    await wait_inputs(env, base + 3 * per + 2)
    await env.cycles(3)
    write = await env.write_reg("PAGE_SEL", 1)
    await env.input_done()
    await env.outputs(4 * out_count(setup))
    model = env.check()
    held = model.holds[-1]
    pages = [ens.settings.page for ens in model.ensembles[-4:]]
    dut._log.info("cf: ensemble 3 first beat effective in cycle %d, held %s cycles, PAGE_SEL "
                  "written in cycle %d, pages of ensembles 0 to 3 %s", held["cycle"],
                  held["waited"], write.cycle, pages)
    assert held["waited"] and write.cycle + 1 < held["cycle"] + held["waited"]
    assert pages == [0, 0, 0, 1]
