# Delay tracking against the float64 geometric model

import numpy as np

import kdb_geom as kg
import kdb_host as kh
import kdb_model as km

GEOMETRIES = 60
OUTPUTS = 2048


def random_line(rng):
    geom = ("phased", "linear", "convex")[int(rng.integers(0, 3))]
    beams = int(rng.integers(1, 5))
    kwargs = dict(
        geom=geom,
        pitch_mm=float(rng.uniform(0.1, 0.5)),
        elements=64,
        steer_deg=tuple(rng.uniform(-45, 45, beams)),
        c_mps=float(rng.uniform(1400, 1650)),
        k=int(rng.integers(8, 21)),
        depth=OUTPUTS,
        fnum=float(rng.uniform(0.5, 4.0)),
        t_start=tuple(rng.uniform(-20, 20, beams)),
    )
    if geom == "convex":
        kwargs["radius_mm"] = float(rng.uniform(10, 80))
    if geom != "phased":
        kwargs["beam_x_mm"] = tuple(rng.uniform(-8, 8, beams))
        kwargs["steer_deg"] = tuple(rng.uniform(-20, 20, beams))
    return kwargs


def read_positions(model, setup, outputs):
    desc = model.queue[-1]
    consts = km.context_constants(model.elem, desc, 0, 64, 4)
    contexts = km.LineContexts(consts, [desc["beam"][b]["t_start"] for b in range(4)])
    positions = np.empty((outputs, 64, 4), dtype=np.int64)
    for n in range(outputs):
        positions[n] = contexts.t_start[None, :] + 8 * n + contexts.delay(n)
    return positions, contexts


def test_probe_shapes():
    convex = kg.Probe("convex", 0.3, 128, radius_mm=40)
    positions = convex.positions()
    normals = convex.normals()
    # Every element lies on the arc and its normal points away from the centre
    centre = np.array([0.0, -40.0])
    assert np.allclose(np.linalg.norm(positions - centre, axis=1), 40)
    assert np.allclose((positions - centre) / 40, normals)
    assert np.allclose(np.diff(np.arctan2(normals[:, 0], normals[:, 1])), 0.3 / 40)
    flat = kg.Probe("linear", 0.2, 256)
    index, elements, normal, present = flat.slice_elements(2, 64)
    assert list(index[[0, -1]]) == [128, 191]
    assert np.allclose(elements[0], [(128 - 127.5) * 0.2, 0])
    assert present.all()
    _, _, normal, present = kg.Probe("phased", 0.3, 64).slice_elements(1, 64)
    assert not present.any() and not normal.any()


def test_beam_geometry():
    probe = kg.Probe("convex", 0.3, 128, radius_mm=50)
    origins, directions = kg.beam_geometry(probe, (0.0, 10.0), beam_x_mm=(5.0, 5.0))
    arc = 5.0 / 50
    assert np.allclose(origins[0], [50 * np.sin(arc), 50 * np.cos(arc) - 50])
    assert np.allclose(directions[0], [np.sin(arc), np.cos(arc)])
    assert np.allclose(directions[1], [np.sin(arc + np.radians(10)), np.cos(arc + np.radians(10))])
    phased = kg.Probe("phased", 0.3, 64)
    origins, directions = kg.beam_geometry(phased, (-30.0, 30.0))
    assert not origins.any()
    assert np.allclose(directions[:, 0], [-0.5, 0.5])


def test_delay_accuracy_random_geometries():
    rng = np.random.default_rng(2024)
    total = 0
    within = 0
    misses = []
    limited = 0
    for geometry in range(GEOMETRIES):
        model = km.SliceModel()
        host = kh.Beamformer(model.apb_write)
        kwargs = random_line(rng)
        setup = host.line(**kwargs)
        positions, contexts = read_positions(model, setup, OUTPUTS)
        limited += contexts.limited_steps
        reference = setup.geometry[0]
        outputs = np.arange(OUTPUTS)
        tau = reference.tau(outputs)
        active = reference.active(outputs)
        beams = len(kwargs["steer_deg"])
        error = positions.transpose(1, 2, 0)[:, :beams] / 16.0 - tau
        considered = active & np.isfinite(tau)
        total += int(considered.sum())
        within += int((np.abs(error[considered]) <= 1 / 32).sum())
        worst = float(np.abs(error[considered]).max()) if considered.any() else 0.0
        if worst > 1 / 32:
            count = int((np.abs(error[considered]) > 1 / 32).sum())
            misses.append((geometry, kwargs["geom"], count, worst))
        assert worst <= 1 / 16, f"geometry {geometry} {kwargs} misses by {worst}"
        # Read positions never decrease and advance at most one sample
        steps = np.diff(positions, axis=0)[:, :, :beams]
        assert steps.min() >= 0 and steps.max() <= 16
    for geometry, geom, count, worst in misses:
        print(f"geometry {geometry} ({geom}): {count} reads beyond 1/32, worst {worst:.6f}")
    print(f"{within} of {total} read positions within 1/32 sample")
    assert limited == 0
    assert within >= 0.999 * total


def test_required_holdoff_covers_steered_phased():
    model = km.SliceModel()
    host = kh.Beamformer(model.apb_write)
    setup = host.line(steer_deg=(-45.0, 45.0), depth=1024, k=8, holdoff="auto")
    assert 256 <= setup.holdoff <= 1014
    assert model.apb_read(0x018) == (setup.holdoff, True)
