"""Throughput target: four back-to-back 4,096-sample lines at k = 8."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

from kdb_env import (REGS, check_against_model, cycle_now, flag_mask, flag_names, make_env,
                     push_line, random_samples, read_status)

K = 8
DEPTH = 4096
LINES = 4
DECIM = 2
TREADY_LOW = 0.3
PUSH_LEAD = 700
PUSH_LEAD_MAX = 750
HOLDOFF = 512
TAIL = 160
LEAD_PERIODS = 100


@cocotb.test()
async def throughput(dut):
    env = await make_env(dut, k=K, name="throughput", tready_low=TREADY_LOW,
                         watchdog_cycles=(LEAD_PERIODS + LINES * DEPTH + HOLDOFF + 2 * TAIL) * K + 40000)
    rng = np.random.default_rng(env.seed + 20)
    beams = env.beams
    args = dict(geom="phased", steer_deg=tuple(np.linspace(-30, 30, beams)), dax=None,
                decim=DECIM, holdoff=HOLDOFF)
    periods = LEAD_PERIODS + LINES * DEPTH + HOLDOFF + TAIL
    samples = random_samples(rng, periods, env.channels)
    triggers = {LEAD_PERIODS + line * DEPTH: 0 for line in range(LINES)}

    # Stage the first line's tables and fields, then stream every period from one task
    await push_line(env, depth=DEPTH, line_id=0, push=False, **args)
    start = cycle_now()
    runner = cocotb.start_soon(env.run_periods(samples, triggers=triggers))
    push_cycles = [None] * LINES
    for line in range(LINES):
        trigger_cycle = start + (LEAD_PERIODS + line * DEPTH + 1) * K

        # Stage the fields early, then push so that the write completes mid-window
        if line:
            await ClockCycles(env.clock, max(1, trigger_cycle - PUSH_LEAD_MAX - 600 - cycle_now()))
            await push_line(env, depth=DEPTH, line_id=line, push=False, **args)
        target = trigger_cycle - (PUSH_LEAD + PUSH_LEAD_MAX) // 2
        await ClockCycles(env.clock, max(1, target - 2 - cycle_now()))
        _data, error, push_cycles[line], waits = await env.apb.access(REGS["DESC_PUSH"], 1)
        env.wait_states.append(waits)
        env.model_port.log(push_cycles[line], 1, "write", REGS["DESC_PUSH"], 1, 0xF, error, None)
        env.results.check(not error, f"line {line} descriptor pushed")
    await runner

    # Lead of each push over the trigger that commits it
    for line in range(LINES):
        lead = env.trigger_cycles[line] - push_cycles[line]
        env.log.info("THROUGHPUT line %d descriptor pushed %d cycles before its trigger", line, lead)
        env.results.check(PUSH_LEAD <= lead <= PUSH_LEAD_MAX,
                          f"line {line} descriptor committed {lead} cycles ahead "
                          f"({PUSH_LEAD} to {PUSH_LEAD_MAX})")
    env.set_backpressure(0.0)
    await env.drain()
    status = await read_status(env)

    # No sample dropped and no error
    bad = flag_mask("fifo_full", "line_drop", "setup_late", "abort", "spacing", "clamp",
                    "saturate", "trig_empty", "trig_full")
    env.results.check(not (status["FLAGS"] & bad), f"no error flag ({flag_names(status['FLAGS'])})")
    env.results.check(status["LINES_OUT"] == LINES and status["LINES_MARKED"] == 0,
                      f"{LINES} lines delivered unmarked")
    expected_beats = LINES * beams * (DEPTH // DECIM)
    expected, seen = check_against_model(env, "throughput")
    env.results.check(len(seen) == expected_beats, f"{len(seen)} beats of {expected_beats}")

    # No dead time: one cascade period per enable from the first output to the last
    cascade = env.cascade_monitor.periods(3 * env.beams_built() // 2)
    first_out = [p for p in cascade if p[1]]
    spans = []
    if first_out:
        begin = cascade.index(first_out[0])
        run = cascade[begin:begin + LINES * DEPTH]
        steps = np.diff([p[4] for p in run])
        spans = sorted(set(int(s) for s in steps))
        env.log.info("cascade periods from the first output: %d, cycle steps %s", len(run), spans)
    env.results.check(spans == [K], f"cascade words every {K} cycles across the line boundaries")
    sent = len(env.beat_monitor.beats)
    env.log.info("stream: %d beats, %d stall cycles, %d valid cycles", sent,
                 env.beat_monitor.stall_cycles, env.beat_monitor.valid_cycles)
    env.results.finish()
    env.stop()
