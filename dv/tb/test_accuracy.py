"""Output accuracy on scatterer echoes, coherence off, four geometries."""

import cocotb
import numpy as np

from kdb_accuracy import (ACCURACY_GAIN_SHIFT, GEOMETRY_CASES, TARGET_DB, line_echoes, line_error,
                          reference_line)
from kdb_env import check_against_model, make_env, push_line, read_status

TAIL = 120


async def accuracy_case(dut, geom):
    args = dict(GEOMETRY_CASES[geom])
    k = args.pop("k")
    env = await make_env(dut, k=k, name=f"accuracy_{geom}", watchdog_cycles=40000 * k)
    args["steer_deg"] = tuple(args["steer_deg"])[:env.beams]
    setup = await push_line(env, holdoff="auto", gain_shift=ACCURACY_GAIN_SHIFT, **args)
    env.results.check(not setup.failed, f"{geom}: every register write accepted")
    periods = args["depth"] + setup.holdoff + TAIL
    echo = line_echoes(setup, periods, k)
    env.log.info("%s: depth %d, hold-off %d, %d periods of echoes, peak %d", geom, args["depth"],
                 setup.holdoff, periods, int(np.abs(echo).max()))
    await env.run_periods(echo, triggers={0: 0})
    await env.drain()
    status = await read_status(env)
    check_against_model(env, geom)
    env.results.check(status["FLAGS"] == 0, f"{geom}: no flag raised (0x{status['FLAGS']:03x})")
    reference = reference_line(setup, echo)

    # The model's figure, for telling a datapath slip from a model one
    try:
        model_error = line_error(reference, env.expected_beats(), setup)
        env.log.info("%s: model I/Q error energy against the float reference: %.2f dB", geom,
                     model_error)
    except ValueError as problem:
        env.log.error("%s: model stream does not hold the line (%s)", geom, problem)

    try:
        error = line_error(reference, env.seen_beats(), setup)
    except ValueError as problem:
        env.results.check(False, f"{geom}: stream does not hold the line ({problem})")
    else:
        env.log.info("ACCURACY %s: I/Q error energy %.2f dB against the float reference "
                     "(target %.1f dB)", geom, error, TARGET_DB)
        env.results.check(error <= TARGET_DB, f"{geom}: error energy {error:.2f} dB, "
                                              f"target {TARGET_DB} dB")
    env.results.finish()
    env.stop()


@cocotb.test()
async def accuracy_phased(dut):
    """The requirements' example line, shortened."""
    await accuracy_case(dut, "phased")


@cocotb.test()
async def accuracy_linear(dut):
    await accuracy_case(dut, "linear")


@cocotb.test()
async def accuracy_convex(dut):
    await accuracy_case(dut, "convex")


@cocotb.test()
async def accuracy_linear_tie(dut):
    """Pitch 0.308 mm at 40 MS/s with F 1.5: exact window index quotients."""
    await accuracy_case(dut, "linear_tie")


@cocotb.test()
async def accuracy_fixed(dut):
    """The example line with a 12 mm fixed aperture in place of the F-number."""
    await accuracy_case(dut, "fixed")
