"""Dual-apodization groups of a slice at each chain position."""

import cocotb
import numpy as np

from kdb_env import check_against_model, make_env, push_line, read_status

K = 8
DEPTH = 256
HOLDOFF = 256
TAIL = 120
LARGEST_LOG2G = 7
SLICES = 4


def nonzero_samples(rng, periods, channels, amplitude=4000):
    magnitude = rng.integers(1, amplitude + 1, size=(periods, channels))
    return magnitude * rng.choice([-1, 1], size=(periods, channels))


def in_group_b(channels, position, log2g):
    """Pattern bit of every channel from the global element index g = channels * position + j."""
    return [((channels * position + channel) // (1 << log2g)) % 2 == 1
            for channel in range(channels)]


async def groups_at_position(dut, position):
    name = f"dual_apodization_position_{position}"
    env = await make_env(dut, k=K, name=name, position=position, terminal=True)
    rng = np.random.default_rng(env.seed + 80 + position)
    channels, beams = env.channels, env.beams
    args = dict(geom="phased", pitch_mm=0.15, elements=SLICES * channels,
                steer_deg=tuple(np.linspace(-8.0, 8.0, beams)), aperture_mm=40.0, window="hann",
                decim=4, holdoff=HOLDOFF, coh_window=16)
    groups = list(range(LARGEST_LOG2G + 1))
    line_ids = {log2g: 16 * position + log2g for log2g in groups}

    # Queue two lines, then run them back to back and push the rest while they run
    for log2g in groups[:2]:
        await push_line(env, depth=DEPTH, line_id=line_ids[log2g], dax=(1 << log2g, 0.05), **args)
    for index, log2g in enumerate(groups):
        await env.run_periods(nonzero_samples(rng, DEPTH, channels), triggers={0: 0})
        if index + 2 < len(groups):
            following = groups[index + 2]
            await push_line(env, depth=DEPTH, line_id=line_ids[following],
                            dax=(1 << following, 0.05), **args)
    await env.run_periods(nonzero_samples(rng, HOLDOFF + TAIL, channels))
    await env.drain()
    await read_status(env)
    check_against_model(env, name)

    # Check the model's pattern bits against the rule
    env.sync_model()
    wrong = []
    for line in env.model.lines:
        wanted = in_group_b(channels, position, line.desc["dax_log2g"])
        bits = line.contexts.consts["dax_b"]
        for beam in range(beams):
            if [bool(bit) for bit in bits[:, beam]] != wanted:
                wrong.append(f"line {line.line_id} beam {beam}")
    env.results.check(len(env.model.lines) == len(groups) and not wrong,
                      f"model puts channel j in sum B when floor(({channels}*{position} + j) / "
                      f"2^dax_log2g) is odd, for dax_log2g 0 to {LARGEST_LOG2G}", wrong[:8])

    # Check from the rule which of the sums A and B the slice filled
    periods = env.cascade_monitor.periods(3 * beams // 2)
    for log2g in groups:
        words = [period[3] for period in periods if period[0] == line_ids[log2g]]
        pattern = in_group_b(channels, position, log2g)
        filled = [(any(word[3 * beam + 1] != 0 for word in words),
                   any(word[3 * beam + 2] != 0 for word in words)) for beam in range(beams)]
        wanted = [(not all(pattern), any(pattern))] * beams
        env.results.check(len(words) == DEPTH and filled == wanted,
                          f"dax_log2g {log2g}: {sum(pattern)} of {channels} channels in B, sums "
                          f"(A, B) filled per beam {filled}",
                          [f"expected {wanted} over {DEPTH} periods, seen {len(words)} periods"])
    env.results.finish()
    env.stop()


@cocotb.test()
async def dual_apodization_position_0(dut):
    """Head position, every group size."""
    await groups_at_position(dut, 0)


@cocotb.test()
async def dual_apodization_position_1(dut):
    """Position 1, where groups of 16 put every channel of the layout slice in B."""
    await groups_at_position(dut, 1)


@cocotb.test()
async def dual_apodization_position_2(dut):
    """Position 2, every group size."""
    await groups_at_position(dut, 2)


@cocotb.test()
async def dual_apodization_position_3(dut):
    """Position 3, every group size."""
    await groups_at_position(dut, 3)
