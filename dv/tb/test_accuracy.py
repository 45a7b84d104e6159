"""Output accuracy target on scatterer echoes, coherence off."""

import cocotb
import numpy as np

from kdb_accuracy import ACCURACY_GAIN_SHIFT, EXAMPLE_LINE, line_echoes, line_error, reference_line
from kdb_env import check_against_model, make_env, push_line, read_status

TARGET_DB = -60.0
TAIL = 120


@cocotb.test()
async def output_accuracy(dut):
    args = dict(EXAMPLE_LINE)
    k = args.pop("k")
    env = await make_env(dut, k=k, name="output_accuracy", watchdog_cycles=80000 * k)
    beams = env.beams
    args["steer_deg"] = args["steer_deg"][:beams]
    setup = await push_line(env, holdoff="auto", gain_shift=ACCURACY_GAIN_SHIFT, **args)
    periods = args["depth"] + setup.holdoff + TAIL
    echo = line_echoes(setup, periods, k)
    env.log.info("echoes: %d periods, peak %d", periods, int(np.abs(echo).max()))
    await env.run_periods(echo, triggers={0: 0})
    await env.drain()
    status = await read_status(env)
    check_against_model(env, "accuracy")
    env.results.check(status["FLAGS"] == 0, f"no flag raised (0x{status['FLAGS']:03x})")
    reference = reference_line(setup, echo)
    seen = env.seen_beats()
    try:
        error = line_error(reference, seen, setup)
    except ValueError as problem:
        env.results.check(False, f"accuracy: stream does not hold the line ({problem})")
    else:
        env.log.info("I/Q error energy against the float reference: %.2f dB", error)
        env.results.check(error <= TARGET_DB, f"error energy {error:.2f} dB, target {TARGET_DB} dB")
    env.results.finish()
    env.stop()
