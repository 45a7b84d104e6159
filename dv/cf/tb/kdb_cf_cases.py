"""Shared stimulus of the color-flow top-level tests."""

import numpy as np

import kdb_cf_flowsim as fs
from kdb_cf_env import ensemble_beats, out_count


def random_filter(rng, n, m):
    """A filter of m rows over n rounds, of a random kind."""
    kinds = ["matrix", "fir"] + (["regression"] if m <= n - 1 else [])
    kind = rng.choice(kinds)
    if kind == "regression":
        return ("regression", n - m - 1)
    if kind == "fir":
        taps = [rng.uniform(-1.5, 1.5) for _ in range(n - m + 1)]
        return ("fir", taps)
    extreme = rng.random() < 0.3
    values = [[rng.choice([-32768, 32767]) if extreme else rng.randint(-32768, 32767)
               for _ in range(n)] for _ in range(m)]
    return ("matrix", np.array(values, dtype=np.int64))


def random_options(rng, max_beats=4096):
    """Random settings over the whole range, of at most max_beats per ensemble."""
    while True:
        n = rng.randint(2, 16)
        m = rng.randint(2, n)
        lines = rng.randint(1, 8)
        beams = rng.randint(1, 4)
        most = min(1024, max_beats // (n * lines * beams))
        if most >= 8:
            break
    gates = rng.randint(8, most)
    return dict(n=n, m=m, lines=lines, beams=beams, gates=gates, window=rng.randint(1, 8),
                filter=random_filter(rng, n, m),
                power_db=None if rng.random() < 0.3 else rng.uniform(0, 90))


async def restart(env):
    """Stop, let every beat out and wait for idle."""
    if env.host.running:
        await env.stop()
    await env.quiet()
    await env.wait_idle()


async def run_ensembles(env, options, count=2, interleave=True, amplitude=4000, second=None,
                        arrays=None):
    """Set up, send count ensembles and wait for their beats. With second,
    the ensembles after the first use that filter, written to the other page
    while the first streams. Returns the setups and the beat arrays."""
    await restart(env)
    base = len(env.outs)
    setup = await env.setup(**options)
    setups, sent = [], []
    for number in range(count):
        if number == 1 and second is not None:
            setup = env.host.ensemble(**dict(options, filter=second))
            done = await env.apply(setup.writes)
            assert not any(access.error for access in done), "filter page write refused"
        if arrays is not None:
            x_i, x_q = arrays[number]
            beats = fs.beats(x_i, x_q, interleave=interleave)
        else:
            beats, x_i, x_q = ensemble_beats(env.rng, setup, amplitude=amplitude,
                                             interleave=interleave)
        env.send(beats)
        setups.append(setup)
        sent.append((x_i, x_q))
    target = base + sum(out_count(item) for item in setups)
    await env.input_done()
    await env.outputs(target)
    return setups, sent
