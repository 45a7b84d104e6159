"""Shared set-up of the model self-tests."""

import numpy as np

import kdb_cf_arith as ka
import kdb_cf_flowsim as fs
import kdb_cf_host as kh
import kdb_cf_model as km


def running(timeline=None, **options):
    """A model with the host's settings written and RUN set."""
    if "filter" not in options and options.get("n", 8) < 4:
        options["filter"] = ("fir", [1.0])
    model = km.CfModel(timeline=timeline)
    host = kh.CfHost(kh.ModelBus(model))
    setup = host.ensemble(**options)
    return model, host, setup


def noise_ensemble(rng, setup, amplitude=3000):
    s = setup.settings
    shape = (s.rounds, s.lines, s.beams, s.gates)
    x_i = rng.integers(-amplitude, amplitude + 1, size=shape)
    x_q = rng.integers(-amplitude, amplitude + 1, size=shape)
    return x_i, x_q


def expected_words(setup, x_i, x_q, fault=None):
    """Output words computed straight from the datapath functions."""
    s = setup.settings
    s_i, s_q = fs.stored(x_i, x_q)
    fault = np.zeros(s.slots, dtype=np.int64) if fault is None else np.asarray(fault)
    words, _ = ka.ensemble_words(s_i, s_q, setup.coef, s.rows, s.window, s.threshold, fault)
    return words


def out_words(model, start=0, count=None):
    beats = model.expected[start:] if count is None else model.expected[start:start + count]
    return [beat.data for beat in beats]
