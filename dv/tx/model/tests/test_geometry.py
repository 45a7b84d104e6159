"""Fire delays of the model from the host call against the float64 geometry."""

import random

import numpy as np

import kdb_tx_geom as kg
import kdb_tx_host as kh
import kdb_tx_model as km


class Collect:
    def __init__(self):
        self.writes = []

    def write(self, addr, value):
        self.writes.append((addr, value))


def random_event(generator, host):
    geom = generator.choice(["phased", "linear", "convex"])
    elements = generator.choice([64, 128, 256])
    radius = generator.uniform(10.0, 80.0) if geom == "convex" else None
    pitch = {"phased": generator.uniform(0.1, 0.3), "linear": generator.uniform(0.2, 0.5),
             "convex": generator.uniform(0.2, 0.6)}[geom]
    if geom == "convex":
        pitch = min(pitch, 2.4 * radius / elements)
    c_mps = generator.uniform(1400.0, 1650.0)
    options = dict(geom=geom, pitch_mm=pitch, elements=elements, radius_mm=radius, c_mps=c_mps)
    if generator.random() < 0.5:
        options.update(mode="focused", focus_mm=(generator.uniform(5.0, 200.0),
                                                 generator.uniform(-45.0, 45.0)))
        if generator.random() < 0.5:
            options["fnum"] = generator.uniform(0.5, 4.0)
    else:
        options.update(mode="plane", steer_deg=generator.uniform(-45.0, 45.0))
    if "fnum" not in options and generator.random() < 0.3:
        first = generator.randrange(elements)
        options["aperture"] = (first, generator.randrange(first, elements))
    return host.event(**options, write_table=False), options


def test_fire_delays_meet_the_rounding_rule():
    generator = random.Random(11)
    host = kh.TxHost(Collect())
    host.wave_length[0] = 80
    checked = 0
    misses = []
    events = 0
    while events < 2000:
        setup, options = random_event(generator, host)
        if np.max(setup.exact.times[setup.active]) > 65000:
            continue
        events += 1
        desc = km.Descriptor(setup.words)
        for position in range(options["elements"] // 64):
            window = slice(64 * position, 64 * position + 64)
            x = [kh.to_units(v) for v in setup.x_mm[window]]
            z = [kh.to_units(v) for v in setup.z_mm[window]]
            delays = km.event_delays(desc, x, z, [0] * 64, position)
            times = setup.exact.times[window]
            active = setup.active[window]
            assert list(active) == delays.enabled
            for i in np.flatnonzero(active):
                checked += 1
                if not kg.check_fire(times[i], delays.delay[i]):
                    misses.append((events, position, i, times[i], delays.delay[i], options))
    for miss in misses[:10]:
        print("miss", miss)
    print(f"{events} events, {checked} elements checked, {len(misses)} misses")
    assert not misses


def test_t_ref_keeps_every_delay_at_or_above_zero():
    generator = random.Random(3)
    host = kh.TxHost(Collect())
    for _ in range(300):
        setup, options = random_event(generator, host)
        desc = km.Descriptor(setup.words)
        for position in range(options["elements"] // 64):
            window = slice(64 * position, 64 * position + 64)
            x = [kh.to_units(v) for v in setup.x_mm[window]]
            z = [kh.to_units(v) for v in setup.z_mm[window]]
            delays = km.event_delays(desc, x, z, [0] * 64, position)
            low = [d for d, s in zip(delays.delay, delays.saturated) if s and d == 0]
            assert not low
