"""Rows of the error table, seen at the slice's ports."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from kdb_env import (REGS, check_against_model, cycle_now, flag_mask, flag_names, make_env, push_line,
                     random_samples, read_status, stream_lines, stream_rules)

TAIL = 120
SHORT_LINE = dict(geom="linear", dax=None, decim=4, window="hann", fir="comp")


def line_args(env, **extra):
    args = dict(SHORT_LINE, steer_deg=(0.0,) * env.beams)
    args.update(extra)
    return args


async def expect_flags(env, label, wanted, unwanted=0):
    value = await env.flags()
    env.results.check((value & wanted) == wanted and not (value & unwanted),
                      f"{label}: flags {flag_names(value)}",
                      [f"wanted {flag_names(wanted)}, not {flag_names(unwanted)}"])
    return value


@cocotb.test()
async def trigger_with_empty_queue(dut):
    """A trigger with nothing queued starts no line, then a pushed line runs in full."""
    env = await make_env(dut, k=10, name="trigger_with_empty_queue")
    rng = np.random.default_rng(env.seed)
    await env.run_periods(random_samples(rng, 40, env.channels), triggers={5: 0})
    await expect_flags(env, "empty queue", flag_mask("trig_empty"))
    await env.write(REGS["FLAGS"], flag_mask("trig_empty"))
    await push_line(env, depth=256, **line_args(env))
    await env.run_periods(random_samples(rng, 256 + 512 + TAIL, env.channels), triggers={0: -2})
    await env.drain()
    await read_status(env)
    check_against_model(env, "empty queue")
    env.results.finish()
    env.stop()


@cocotb.test()
async def abort_drop_and_truncate(dut):
    """Retriggers 20 and 300 samples after a trigger drop and truncate lines."""
    env = await make_env(dut, k=8, name="abort_drop_and_truncate")
    rng = np.random.default_rng(env.seed + 1)
    for line in range(2):
        await push_line(env, depth=512, line_id=line, **line_args(env))
    await env.run_periods(random_samples(rng, 20, env.channels), triggers={0: 0})
    await push_line(env, depth=512, line_id=2, **line_args(env))
    await env.run_periods(random_samples(rng, 300, env.channels), triggers={0: 0})
    await env.run_periods(random_samples(rng, 512 + 512 + TAIL, env.channels), triggers={0: -4})
    await env.drain()
    await expect_flags(env, "abort", flag_mask("abort"))
    await read_status(env)
    expected, seen = check_against_model(env, "abort")
    lines = stream_lines(seen)
    marks = [record.get("mark") for record in lines]
    env.log.info("delivered beam lines: %d, marks %s", len(lines), marks)
    env.results.check(len(lines) == 3 * env.beams and marks == [1] * (2 * env.beams) + [0] * env.beams,
                      "abort: dropped and truncated lines marked, the next one delivered clean")
    env.results.finish()
    env.stop()


@cocotb.test()
async def line_table_full(dut):
    """Retriggers every 30 samples at the largest hold-off fill the line table."""
    env = await make_env(dut, k=10, name="line_table_full", watchdog_cycles=600000)
    rng = np.random.default_rng(env.seed + 2)
    await push_line(env, depth=256, line_id=0, holdoff=1014, **line_args(env))
    for line in range(1, 11):
        await push_line(env, depth=256, line_id=line, **line_args(env))
        await env.run_periods(random_samples(rng, 30, env.channels), triggers={0: 0})
    await env.run_periods(random_samples(rng, 1014 + 256 + TAIL, env.channels), triggers={0: 0})
    await env.drain()
    await expect_flags(env, "table full", flag_mask("trig_full", "abort"))
    await read_status(env)
    check_against_model(env, "table full")
    env.results.finish()
    env.stop()


@cocotb.test()
async def sample_spacing(dut):
    """Enables closer than eight cycles are rejected and mark the line."""
    env = await make_env(dut, k=10, name="sample_spacing")
    rng = np.random.default_rng(env.seed + 3)
    await push_line(env, depth=256, **line_args(env))
    periods = 256 + 512 + TAIL
    gaps = [10] * periods
    gaps[40] = 5
    gaps[41] = 7
    gaps[100] = 1
    await env.run_periods(random_samples(rng, periods, env.channels), triggers={0: 0}, gaps=gaps)
    await env.drain()
    await expect_flags(env, "spacing", flag_mask("spacing"))
    await read_status(env)
    check_against_model(env, "spacing")
    env.results.finish()
    env.stop()


@cocotb.test()
async def fifo_overflow(dut):
    """tready held low across several lines: overflow, owed terminations, dropped lines."""
    env = await make_env(dut, k=8, name="fifo_overflow", watchdog_cycles=600000)
    rng = np.random.default_rng(env.seed + 4)
    depth = 256
    env.hold_tready(True)
    await push_line(env, depth=depth, line_id=0, **dict(line_args(env), decim=2))
    await push_line(env, depth=depth, line_id=1, **dict(line_args(env), decim=2))
    lines = 10
    for line in range(lines):
        await env.run_periods(random_samples(rng, depth, env.channels), triggers={0: 0})
        if line + 2 < lines:
            await push_line(env, depth=depth, line_id=line + 2, **dict(line_args(env), decim=2))
    await env.run_periods(random_samples(rng, 512 + TAIL, env.channels))
    stalled = len(env.beat_monitor.beats)
    env.hold_tready(False)
    await env.idle_periods(600)
    await env.drain()
    await expect_flags(env, "overflow", flag_mask("fifo_full", "line_drop"))
    status = await read_status(env)

    # Delivered lines are the model's lines, each maybe cut short by one termination
    env.sync_model()
    expected = env.expected_beats()
    seen = env.seen_beats()
    errors = stream_rules(seen) + overflow_errors(expected, seen)
    control = overflow_errors([(0,) + tuple(b[1:4]) for b in expected],
                              [(0,) + tuple(b[1:4]) for b in seen])
    env.results.check(not control, "overflow: beam lines match model lines in tid, tuser and tlast",
                      control)
    env.results.check(stalled == 0, "overflow: no beat while tready is low")
    delivered = [line for line in stream_lines(seen) if not line["broken"]]
    fit = 2048 // (env.beams * depth // 2)
    env.results.check(len(delivered) >= fit * env.beams,
                      f"overflow: {len(delivered)} beam lines delivered after release, "
                      f"at least the {fit * env.beams} that fit the FIFO")
    env.results.check(not errors, f"overflow: {len(seen)} beats are model lines or cut lines", errors)
    env.results.check(status["LINES_DROPPED"] >= 1 and status["LINES_OUT"] + status["LINES_DROPPED"]
                      <= lines, "overflow: dropped lines counted")
    mismatches = [m for m in env.apb_errors() if "0x010" not in m and "0x02c" not in m
                  and "0x030" not in m and "0x034" not in m]
    env.results.check(not mismatches, "overflow: other APB responses match the model", mismatches[:8])
    env.results.finish()
    env.stop()


def overflow_errors(expected, seen):
    """Each delivered beam line must be a model line, whole or cut by one termination."""
    model_lines = stream_lines(expected)
    seen_lines = stream_lines(seen)
    errors = []
    cursor = {beam: 0 for beam in range(4)}
    per_beam = {beam: [line for line in model_lines if line["beam"] == beam] for beam in range(4)}
    for record in seen_lines:
        beam = record["beam"]
        beats = [tuple(b[:4]) for b in record["beats"]]
        candidates = per_beam[beam]
        matched = False
        while cursor[beam] < len(candidates):
            model = [tuple(b[:4]) for b in candidates[cursor[beam]]["beats"]]
            cursor[beam] += 1
            if beats == model:
                matched = True
                break
            body, last = beats[:-1], beats[-1]
            first = 1 if not body else 0
            if (body == model[:len(body)] and last[0] == 0 and last[3] == 1
                    and (last[2] >> 1) == 1 and (last[2] & 1) == first and len(body) < len(model)):
                matched = True
                break
        if not matched:
            errors.append(f"beam {beam} line at beat {record['first_index']}: no model line matches")
            if len(errors) > 6:
                break
    return errors


@cocotb.test()
async def register_errors(dut):
    """Bad pushes, a full queue, tables in use, unmapped and partial accesses."""
    env = await make_env(dut, k=10, name="register_errors")
    rng = np.random.default_rng(env.seed + 5)
    results = env.results

    # Check accesses that fail or read zero
    for addr in (0x03C, 0x0FC, 0x1A4, 0x3FC):
        _value, ok = await env.read(addr)
        results.check(not ok, f"read of unmapped 0x{addr:03x} fails")
    results.check(not await env.write(REGS["ID"], 1), "write to ID fails")
    results.check(not await env.write(REGS["IRQ_MASK"], 0x3FF, strb=0x3), "partial write fails")
    value, ok = await env.read(REGS["CTRL"])
    results.check(ok and value == 0, "CTRL reads 0")
    value, ok = await env.read(REGS["DESC_PUSH"])
    results.check(ok and value == 0, "DESC_PUSH reads 0")
    await env.write(REGS["HOLDOFF"], 100)
    await env.write(REGS["HOLDOFF"], 1015)

    # Push descriptors with one field out of range
    await push_line(env, depth=256, push=False, **line_args(env))
    good_line = (await env.read(REGS["DESC_LINE"]))[0]
    bad_fields = [("DESC_DEPTH", 100), ("DESC_DEPTH", 16385), ("DESC_LINE", good_line & ~0x700),
                  ("DESC_LINE", (good_line & ~0x700) | (5 << 8)), ("DESC_BB", 0x60001),
                  ("DESC_BB", 0x60011), ("DESC_COH", 3), ("DESC_COH", 34), ("DESC_COH", 5),
                  ("DESC_FNUM", 0x0100), ("DESC_FNUM", 0x4001), ("DESC_SCALE", 0),
                  ("DESC_COH", (32769 << 16) | 16)]
    for name, bad in bad_fields:
        original = (await env.read(REGS[name]))[0]
        await env.write(REGS[name], bad)
        pushed = await env.write(REGS["DESC_PUSH"], 1)
        results.check(not pushed, f"push with {name} = 0x{bad:x} fails")
        await env.write(REGS[name], original)
    status = (await env.read(REGS["STATUS"]))[0]
    results.check(status & 3 == 0, "queue still empty after failed pushes")

    # Fill the queue, then push once more
    results.check(await env.write(REGS["DESC_PUSH"], 1), "first push")
    results.check(await env.write(REGS["DESC_PUSH"], 1), "second push")
    results.check(not await env.write(REGS["DESC_PUSH"], 1), "push on a full queue fails")

    # Tables held by queued lines
    results.check(not await env.write(0x400, 5), "element table write while queued fails")
    results.check(not await env.write(0x800, 100), "window bank 0 write while held fails")
    results.check(await env.write(0xA00, 100), "window bank 1 write succeeds")
    results.check(not await env.write(0xC00, 100), "coefficient write while held fails")
    results.check(not await env.write(REGS["HOLDOFF"], 600), "HOLDOFF write while held fails")
    await env.read(REGS["STATUS"])

    # Flush, then the tables are free again
    await env.write(REGS["CTRL"], 1)
    results.check(await env.write(0x400, 5), "element table write after flush succeeds")
    await env.write(0x400, 0)
    await env.write(0xA00, 32768)

    # Raise irq through its mask and clear it
    await env.write(REGS["IRQ_MASK"], flag_mask("trig_empty"))
    await env.run_periods(random_samples(rng, 10, env.channels), triggers={2: 0})
    await ClockCycles(env.clock, 4)
    results.check(int(dut.irq.value) == 1, "irq follows an enabled flag")
    await env.write(REGS["FLAGS"], flag_mask("trig_empty"))
    await ClockCycles(env.clock, 4)
    results.check(int(dut.irq.value) == 0, "irq drops when the flag is cleared")
    await read_status(env)
    check_against_model(env, "register errors", cascade=False)
    results.finish()
    env.stop()


async def write_with_trigger(env, addr, data):
    """Complete an APB write in the cycle that samples a trigger."""
    dut = env.dut
    await RisingEdge(env.clock)
    access = cocotb.start_soon(env.apb.access(addr, data, True))
    await ClockCycles(env.clock, 2)
    dut.trigger.value = 1
    await RisingEdge(env.clock)
    dut.trigger.value = 0
    trigger_cycle = cycle_now()
    _rdata, error, cycle, waits = await access
    env.wait_states.append(waits)
    env.results.check(cycle == trigger_cycle, f"write to 0x{addr:03x} completes in the trigger's cycle")
    env.model_port.log(trigger_cycle, 0, "trigger_only")
    env.model_port.log(cycle, 1, "write", addr, data, 0xF, error, None)
    return error == 0


@cocotb.test()
async def requests_that_meet(dut):
    """Push or flush in a trigger's cycle, and two triggers with no enable between."""
    env = await make_env(dut, k=10, name="requests_that_meet")
    rng = np.random.default_rng(env.seed + 6)
    for line in range(2):
        await push_line(env, depth=256, line_id=40 + line, **line_args(env))

    # Push on a full queue in the trigger's cycle still fails
    pushed = await write_with_trigger(env, REGS["DESC_PUSH"], 1)
    env.results.check(not pushed, "push in the trigger's cycle is judged on the full queue")
    await env.read(REGS["STATUS"])
    await env.run_periods(random_samples(rng, 300, env.channels))

    # Flush in the trigger's cycle acts after the commit
    await write_with_trigger(env, REGS["CTRL"], 1)
    await env.read(REGS["STATUS"])
    await env.run_periods(random_samples(rng, 300, env.channels))

    # Two triggers with no accepted enable between them
    for line in range(2):
        await push_line(env, depth=256, line_id=42 + line, **line_args(env))
    await env.pulse_trigger()
    await ClockCycles(env.clock, 3)
    await env.pulse_trigger()
    await env.run_periods(random_samples(rng, 256 + 512 + TAIL, env.channels))
    await env.drain()
    await read_status(env)
    check_against_model(env, "meetings")
    env.results.finish()
    env.stop()
