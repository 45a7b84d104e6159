"""Output accuracy: the slice's I/Q against the float64 reference."""

import json
from pathlib import Path

import numpy as np

import kdb_arith as ka
import kdb_ref
import kdb_scatter
from kdb_host import Beamformer
from kdb_map import REGMAP
from kdb_model import SliceModel

TAIL = 120

# Gain for echoes at half of full scale, so the output spans about 2^13
ACCURACY_GAIN_SHIFT = 7

# The requirements' example line with coherence off, deep enough for the 40 mm cyst
CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"
EXAMPLE_LINE = json.loads((CASES / "example_line.json").read_text())
EXAMPLE_LINE["steer_deg"] = tuple(EXAMPLE_LINE["steer_deg"])

# Target of the requirements: I/Q error energy at least 60 dB below signal
TARGET_DB = -60.0

# Depth of the top-level runs, past the 20 mm cyst at k = 10
ACCURACY_DEPTH = 1280

# The example line on three probe kinds, linear and convex beams one pitch apart,
# and linear_tie: pitch 0.308 mm at 40 MS/s and F 1.5 make 4F.l a multiple of
# 48 samples, so window indices fall on exact quotients of lambda / 4n.
# Fixed: the example line with a 12 mm fixed aperture in place of the F-number
GEOMETRY_CASES = {
    "phased": dict(EXAMPLE_LINE, depth=ACCURACY_DEPTH),
    "linear": dict(EXAMPLE_LINE, geom="linear", pitch_mm=0.3, steer_deg=(0.0,) * 4,
                   depth=ACCURACY_DEPTH),
    "convex": dict(EXAMPLE_LINE, geom="convex", pitch_mm=0.3, radius_mm=40.0,
                   steer_deg=(0.0,) * 4, depth=ACCURACY_DEPTH),
    "linear_tie": dict(EXAMPLE_LINE, geom="linear", pitch_mm=0.308, k=10, fnum=1.5,
                       steer_deg=(0.0,) * 4, depth=ACCURACY_DEPTH),
    "fixed": dict(EXAMPLE_LINE, aperture_mm=12.0, depth=ACCURACY_DEPTH),
}


def field(setup, register, name):
    return REGMAP[register].fields[name].get(setup.regs[register])


def line_echoes(setup, periods, k, seed=1):
    """Scatterer echoes of the slice's elements at fs = 400/k MS/s."""
    _index, positions, _normals, _present = setup.probe.slice_elements(0, len(setup.tables["ELEM"][0]))
    return kdb_scatter.cached_echoes(positions, periods, 400.0 / k, seed=seed)


def model_line(depth=1024, k=10, seed=1, channels=64, beams=4, **line_args):
    """Run one scatterer line through the bit-exact model.

    Returns the host's LineSetup, the echoes and the model's beats.
    """
    line_args.setdefault("dax", None)
    line_args.setdefault("coh_en", False)
    line_args.setdefault("holdoff", "auto")
    line_args.setdefault("gain_shift", ACCURACY_GAIN_SHIFT)
    host = Beamformer(None, channels=channels, beams=beams)
    setup = host.line(depth=depth, k=k, elements=channels, **line_args)
    model = SliceModel(channels=channels, beams=beams)
    for addr, value in setup.writes[0]:
        if not model.apb_write(addr, value):
            raise RuntimeError(f"model refused the write of 0x{value:08x} to 0x{addr:03x}")
    periods = depth + (setup.holdoff or 512) + TAIL
    echo = line_echoes(setup, periods, k, seed)
    for index in range(periods):
        model.period(echo[index], triggers_before=int(index == 0))
    return setup, echo, list(model.beats)


def line_lambdas(setup, channels=64, beams=4):
    """The model's scaled lateral offsets lambda (channels, beams) of a line."""
    model = SliceModel(channels=channels, beams=beams)
    for addr, value in setup.writes[0]:
        if not model.apb_write(addr, value):
            raise RuntimeError(f"model refused the write of 0x{value:08x} to 0x{addr:03x}")
    model.period(np.zeros(channels, dtype=np.int64), triggers_before=1)
    return np.array(model.lines[0].contexts.consts["lam"])


def reference_line(setup, echo):
    """Float64 I/Q of the line (beams, instants)."""
    geometry = setup.geometry[0]
    beams = field(setup, "DESC_LINE", "beams")
    depth = setup.regs["DESC_DEPTH"]
    coef = setup.tables["COEF"] if setup.tables["COEF"] is not None else ka.lagrange_table()
    inv_half = None if geometry.half_aperture is None else 1.0 / geometry.half_aperture
    main = kdb_ref.delay_and_sum(echo, geometry, depth, beams, np.asarray(coef), setup.tables["WIN"],
                                 fnum=geometry.fnum, inv_half=inv_half)
    phases = [setup.regs[f"DESC_NCO_PHASE[{b}]"] for b in range(beams)]
    return kdb_ref.baseband(main, field(setup, "DESC_BB", "decim"),
                            field(setup, "DESC_BB", "gain_shift"),
                            field(setup, "DESC_BB", "cic_shift"), setup.regs["DESC_NCO_INC"],
                            phases, setup.tables["FIR"])


def line_error(reference, beats, setup):
    """Error energy of the delivered I/Q against the reference, in dB."""
    beams = reference.shape[0]
    measured = kdb_ref.beats_to_iq(beats, beams)
    for beam in range(beams):
        if len(measured[beam]) != reference.shape[1]:
            raise ValueError(f"beam {beam}: {len(measured[beam])} outputs, "
                             f"the reference has {reference.shape[1]}")
    return kdb_ref.error_db(reference, np.array(measured))
