"""Error budget of the output accuracy."""

import argparse
import sys
import time

import numpy as np
from scipy import signal

import kdb_arith as ka
import kdb_ref
from kdb_accuracy import ACCURACY_GAIN_SHIFT, GEOMETRY_CASES, TAIL, field, line_echoes, reference_line
from kdb_host import Beamformer, window_weights
from kdb_model import SliceModel

# Band-limited interpolator that stands in for the exact fractional delay
SINC_HALF = 48
SINC_BETA = 10.0

# Highest allowed error floor of that interpolator
SINC_FLOOR_DB = -90.0

# Largest allowed gap between the sum of the parts and the total
ADD_TOLERANCE_DB = 1.0

# Steps from the float64 chain to the hardware, in order
STEPS = (
    ("delay", "1/16-sample grid", dict(position="grid")),
    ("interp", "Four-tap 16-phase filter, Q1.14 coefficients", dict(filter="table")),
    ("window", "128-entry Q1.15 table", dict(window="table")),
    ("delay", "integer delay tracking", dict(position="hw")),
    ("interp", "interpolator rounding", dict(filter="rounded")),
    ("window", "integer window index and aperture", dict(window="hw")),
    ("window", "main term rounding", dict(main_round=True)),
    ("baseband", "gain rounding", dict(gain=True)),
    ("baseband", "NCO table", dict(nco=True)),
    ("baseband", "mixer rounding", dict(mixer=True)),
    ("baseband", "CIC rounding", dict(cic=True)),
    ("baseband", "FIR rounding", dict(fir=True)),
)
GROUPS = ("delay", "interp", "window", "baseband")
GROUP_TITLES = {"delay": "delay grid", "interp": "interpolation filter",
                "window": "window and apodization", "baseband": "baseband"}

# The accuracy test's reference holds the first three steps
REFERENCE_STEPS = 3

IDEAL = dict(position="exact", filter="sinc", window="exact", main_round=False,
             gain=False, nco=False, mixer=False, cic=False, fir=False)
HARDWARE = dict(position="hw", filter="rounded", window="hw", main_round=True,
                gain=True, nco=True, mixer=True, cic=True, fir=True)

# Each source alone on the float64 chain. The filter is taken at the hardware's read
# positions, because a 16-phase filter has no form at exact delays.
ALONE = {
    "delay": (dict(), dict(position="hw")),
    "interp": (dict(position="hw"), dict(position="hw", filter="rounded")),
    "window": (dict(), dict(window="hw", main_round=True)),
    "baseband": (dict(), dict(gain=True, nco=True, mixer=True, cic=True, fir=True)),
}

WINDOW_SHAPES = {
    "rect": lambda x: np.ones_like(x),
    "boxcar": lambda x: np.ones_like(x),
    "hann": lambda x: 0.5 * (1.0 + np.cos(np.pi * x)),
    "hamming": lambda x: 0.54 + 0.46 * np.cos(np.pi * x),
    "blackman": lambda x: 0.42 + 0.5 * np.cos(np.pi * x) + 0.08 * np.cos(2.0 * np.pi * x),
    "tukey": lambda x: np.where(np.abs(x) > 0.5,
                                0.5 * (1.0 + np.cos(np.pi * (np.abs(x) - 0.5) / 0.5)), 1.0),
}


def energy_db(error, reference):
    return 10.0 * np.log10(np.sum(np.abs(error) ** 2) / np.sum(np.abs(reference) ** 2))


def band_limited(samples, positions):
    """Kaiser-windowed sinc interpolation of samples (L, J) at positions (J, N), zero outside."""
    length = samples.shape[0]
    base = np.floor(positions).astype(np.int64)
    offsets = np.arange(-SINC_HALF + 1, SINC_HALF + 1)
    index = base[..., None] + offsets
    distance = positions[..., None] - index
    taper = np.i0(SINC_BETA * np.sqrt(np.clip(1.0 - (distance / SINC_HALF) ** 2, 0.0, 1.0)))
    weights = np.sinc(distance) * taper / np.i0(SINC_BETA)
    channel = np.arange(samples.shape[1])[:, None, None]
    inside = (index >= 0) & (index < length)
    values = samples[np.clip(index, 0, length - 1), np.broadcast_to(channel, index.shape)]
    return np.sum(weights * np.where(inside, values, 0.0), axis=-1)


def sinc_floor():
    """Worst error of the band-limited interpolator on tones of 1 to 15 MHz at 40 MS/s."""
    rng = np.random.default_rng(5)
    worst = -np.inf
    for tone in np.arange(1.0, 15.5, 0.5):
        frequency = tone / 40.0
        phase = rng.uniform(0.0, 2.0 * np.pi)
        samples = np.sin(2.0 * np.pi * frequency * np.arange(2048) + phase)[:, None]
        positions = rng.uniform(200.0, 1800.0, (1, 4096))
        exact = np.sin(2.0 * np.pi * frequency * positions + phase)
        worst = max(worst, energy_db(band_limited(samples, positions) - exact, exact))
    return worst


def hardware_line(args, seed=1):
    """Run the line through the bit-exact model and keep its read positions."""
    args = dict(args)
    args.setdefault("dax", None)
    args.setdefault("coh_en", False)
    args.setdefault("holdoff", "auto")
    args.setdefault("gain_shift", ACCURACY_GAIN_SHIFT)
    host = Beamformer(None, channels=64, beams=4)
    setup = host.line(elements=64, **args)
    model = SliceModel(channels=64, beams=4, record_reads=True)
    for addr, value in setup.writes[0]:
        if not model.apb_write(addr, value):
            raise RuntimeError(f"model refused the write of 0x{value:08x} to 0x{addr:03x}")
    periods = args["depth"] + setup.holdoff + TAIL
    echo = line_echoes(setup, periods, args["k"], seed)
    for index in range(periods):
        model.period(echo[index], triggers_before=int(index == 0))
    return setup, echo, model


class Chain:
    """The line's float64 chain, with each source switchable to the hardware's version."""

    def __init__(self, setup, echo, model):
        self.setup = setup
        self.echo = np.asarray(echo, dtype=float)
        self.raw = np.asarray(echo, dtype=np.int64)
        self.geometry = setup.geometry[0]
        self.beams = field(setup, "DESC_LINE", "beams")
        self.depth = setup.regs["DESC_DEPTH"]
        self.decim = field(setup, "DESC_BB", "decim")
        if self.depth % self.decim:
            raise ValueError("the float CIC here needs a depth that is a multiple of R")
        self.coef = np.asarray(setup.tables["COEF"] if setup.tables["COEF"] is not None
                               else ka.lagrange_table(), dtype=np.int64)
        self.win = np.asarray(setup.tables["WIN"], dtype=np.int64)
        self.fir = np.asarray(setup.tables["FIR"], dtype=np.int64)
        n = np.arange(self.depth)
        geometry = self.geometry

        # Collect the model's read positions, activity and window index
        log = [entry for entry in model.read_log if entry["line_id"] == model.lines[0].line_id]
        if [entry["n"] for entry in log] != list(range(self.depth)):
            raise RuntimeError("the model's read log does not hold every output of the line once")
        take = lambda name: np.stack([entry[name] for entry in log], axis=-1)[:, :self.beams]
        self.hw_position = take("position")
        self.hw_active = take("active").astype(bool)
        self.hw_window = take("window")
        self.model_main = np.array([[model.lines[0].outputs[k][3 * b] for k in range(self.depth)]
                                    for b in range(self.beams)], dtype=np.int64)

        # Form the float positions, activity and window weights
        self.tau = geometry.tau(n)[:, :self.beams, :]
        self.grid_position = kdb_ref.read_positions(self.tau)
        self.float_active = geometry.active(n)[:, :self.beams, :]
        inv_half = None if geometry.half_aperture is None else 1.0 / geometry.half_aperture
        self.float_index = kdb_ref.window_index(geometry, n, geometry.fnum, inv_half)[:, :self.beams, :]
        lateral = geometry.lateral()[:, :self.beams, None]
        if geometry.fnum is not None:
            with np.errstate(divide="ignore", invalid="ignore"):
                offset = np.where(n > 0, 4.0 * geometry.fnum * lateral / np.maximum(n, 1.0), 0.0)
        else:
            offset = np.broadcast_to(lateral * inv_half, self.float_index.shape)
        shape = WINDOW_SHAPES[setup_window(setup)]
        self.weights = {
            "exact": (shape(np.clip(offset, -1.0, 1.0)), self.float_active),
            "table": (self.win[self.float_index] / kdb_ref.WIN_ONE, self.float_active),
            "hw": (self.win[self.hw_window] / kdb_ref.WIN_ONE, self.hw_active),
        }
        self.interp_cache = {}

    def positions(self, kind):
        if kind == "exact":
            return self.tau
        if kind == "grid":
            return self.grid_position / 16.0
        return self.hw_position / 16.0

    def interp(self, position, kind):
        key = (position, kind)
        if key not in self.interp_cache:
            self.interp_cache[key] = self._interp(position, kind)
        return self.interp_cache[key]

    def _interp(self, position, kind):
        if kind == "sinc":
            places = self.positions(position)
            return np.stack([band_limited(self.echo, places[:, beam]) for beam in range(self.beams)],
                            axis=1)
        if position == "exact":
            raise ValueError("the 16-phase filter needs positions on the 1/16-sample grid")
        sixteenths = self.grid_position if position == "grid" else self.hw_position
        base = sixteenths >> 4
        taps = np.zeros(sixteenths.shape + (4,), dtype=np.int64)
        channel = np.broadcast_to(np.arange(self.raw.shape[1])[:, None, None], sixteenths.shape)
        for tap in range(4):
            index = base - 1 + tap
            inside = (index >= 0) & (index < len(self.raw))
            taps[..., tap] = np.where(inside, self.raw[np.clip(index, 0, len(self.raw) - 1), channel], 0)
        total = np.sum(self.coef[sixteenths & 15] * taps, axis=-1)
        if kind == "table":
            return total / kdb_ref.COEF_ONE
        rounded, _ = ka.np_sat(ka.np_rnd(total, 13), 16)
        return rounded / 2.0

    def main_sums(self, options):
        interp = self.interp(options["position"], options["filter"])
        weight, active = self.weights[options["window"]]
        term = kdb_ref.MAIN_SCALE * interp * weight
        if options["main_round"]:
            term, _ = ka.np_sat(np.floor(term + 0.5), 24)
        return np.sum(np.where(active, term, 0.0), axis=0)

    def output(self, options):
        return self.baseband(self.main_sums(options), options)

    def baseband(self, main, options):
        regs = self.setup.regs
        gain_shift = field(self.setup, "DESC_BB", "gain_shift")
        cic_shift = field(self.setup, "DESC_BB", "cic_shift")
        increment = regs["DESC_NCO_INC"]
        n = np.arange(self.depth, dtype=np.int64)
        instants = np.arange(self.decim - 1, self.depth, self.decim)
        out = []
        for beam in range(self.beams):
            phase = regs[f"DESC_NCO_PHASE[{beam}]"]

            # Apply the gain
            x = main[beam] / 2.0 ** gain_shift
            if options["gain"]:
                x, _ = ka.np_sat(np.floor(x + 0.5), 18)

            # Look up the NCO, in units of 2^-15
            turns = (phase + n * increment) % (1 << 32)
            if options["nco"]:
                index = ((turns + (1 << 19)) % (1 << 32)) >> 20
                sine = np.array([ka.nco_sin(int(k)) for k in index], dtype=float)
                cosine = np.array([ka.nco_cos(int(k)) for k in index], dtype=float)
            else:
                theta = 2.0 * np.pi * turns / 2.0 ** 32
                sine, cosine = 32768.0 * np.sin(theta), 32768.0 * np.cos(theta)

            # Mix
            rails = [x * cosine / 32768.0, -x * sine / 32768.0]
            if options["mixer"]:
                rails = [ka.np_sat(np.floor(rail + 0.5), 18)[0] for rail in rails]

            result = []
            for rail in rails:
                # Decimate with the CIC. Float integrators would lose the low bits, so an
                # unrounded mixer goes through the boxcar cascade instead.
                if options["mixer"]:
                    integrated = np.cumsum(np.cumsum(np.cumsum(rail.astype(np.int64))))
                    combed = np.diff(integrated[instants], n=3, prepend=[0, 0, 0]).astype(float)
                else:
                    filtered = rail
                    for _stage in range(3):
                        filtered = signal.lfilter(np.ones(self.decim), 1.0, filtered)
                    combed = filtered[instants]
                decimated = combed / 2.0 ** cic_shift
                if options["cic"]:
                    decimated, _ = ka.np_sat(np.floor(decimated + 0.5), 18)

                # Filter with the FIR
                if options["fir"] and options["cic"]:
                    total = np.convolve(decimated.astype(np.int64), self.fir)[:len(decimated)]
                    filtered, _ = ka.np_sat(ka.np_rnd(total, 16), 16)
                else:
                    filtered = signal.lfilter(self.fir / 2.0 ** 16, 1.0, decimated)
                    if options["fir"]:
                        filtered, _ = ka.np_sat(np.floor(filtered + 0.5), 16)
                result.append(np.asarray(filtered, dtype=float))
            out.append(result[0] + 1j * result[1])
        return np.array(out)


def setup_window(setup):
    raw = list(setup.tables["WIN"])
    for name in WINDOW_SHAPES:
        if window_weights(name) == raw:
            return name
    raise ValueError("the line's window table is none of the named shapes")


def cumulative(options, step):
    merged = dict(options)
    merged.update(step)
    return merged


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", default="convex", choices=sorted(GEOMETRY_CASES))
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    started = time.time()
    results = []

    def check(ok, text):
        results.append(ok)
        print(f"{'PASS' if ok else 'FAIL'} {text}", flush=True)

    # Check the exact fractional delay
    print("measuring the floor of the band-limited interpolator", flush=True)
    floor = sinc_floor()
    check(floor <= SINC_FLOOR_DB, f"band-limited interpolator floor {floor:.1f} dB "
                                  f"(limit {SINC_FLOOR_DB:.0f} dB)")

    # Run the line through the model
    line_args = dict(GEOMETRY_CASES[args.case])
    print(f"running the {args.case} line through the bit-exact model", flush=True)
    setup, echo, model = hardware_line(line_args, args.seed)
    print(f"  depth {line_args['depth']}, hold-off {setup.holdoff}, flags 0x{model.flags:03x}, "
          f"saturated at {sorted(model.saturated_at) or 'none'}", flush=True)
    measured = np.array(kdb_ref.beats_to_iq(model.beats, field(setup, "DESC_LINE", "beams")))
    reference = reference_line(setup, echo)
    total_vs_reference = kdb_ref.error_db(reference, measured)
    print(f"  model against the accuracy test's reference: {total_vs_reference:.2f} dB", flush=True)

    # Walk from the float64 chain to the hardware one step at a time
    print("building the chain step by step", flush=True)
    chain = Chain(setup, echo, model)
    options = dict(IDEAL)
    outputs = [chain.output(options)]
    for index, (_group, name, step) in enumerate(STEPS):
        options = cumulative(options, step)
        outputs.append(chain.output(options))
        if index + 1 == REFERENCE_STEPS:
            reference_point = outputs[-1]
        if step.get("main_round"):
            main_sums = chain.main_sums(options)
    ideal, hardware = outputs[0], outputs[-1]

    # Compare the reference point and the hardware end
    point_db = energy_db(reference_point - reference, reference)
    check(point_db < -200.0, f"chain after {REFERENCE_STEPS} steps against the reference: "
                             f"{point_db:.1f} dB")
    slips = int(np.count_nonzero(main_sums != chain.model_main))
    check(slips == 0, f"chain's main sums against the model's: {slips} of {main_sums.size} differ")
    slips = int(np.count_nonzero(hardware != measured)) if hardware.shape == measured.shape else -1
    check(slips == 0, f"chain's I/Q against the model's stream: {slips} of {measured.size} differ")

    # Count the reads where the hardware parts from the float reference
    both = chain.hw_active & chain.float_active
    print(f"  {int(both.sum())} reads active in both, {int(np.count_nonzero(chain.hw_active != chain.float_active))} "
          f"differ in activity, {int(np.count_nonzero((chain.hw_position != chain.grid_position)[both]))} "
          f"in read position, {int(np.count_nonzero((chain.hw_window != chain.float_index)[both]))} in window index",
          flush=True)

    # Measure how coherently the channels of the float64 chain add up
    weight, active = chain.weights["exact"]
    terms = np.where(active, weight * chain.interp("exact", "sinc"), 0.0)
    coherence = np.sum(terms.sum(axis=0) ** 2) / np.sum(active.sum(axis=0) * np.sum(terms ** 2, axis=0))
    print(f"  coherence factor of the float64 chain's sums {coherence:.3f}", flush=True)

    # Measure every step and each source alone
    step_energy = [np.sum(np.abs(outputs[i + 1] - outputs[i]) ** 2) for i in range(len(STEPS))]
    signal_energy = np.sum(np.abs(ideal) ** 2)
    to_db = lambda value: 10.0 * np.log10(value / signal_energy) if value > 0 else -np.inf
    alone = {}
    for group, (before, after) in ALONE.items():
        alone[group] = np.sum(np.abs(chain.output(cumulative(IDEAL, after))
                                     - chain.output(cumulative(IDEAL, before))) ** 2)

    print(f"\nerror energy against the signal, {args.case} line, "
          f"signal is the float64 chain with exact delays", flush=True)
    print(f"  {'step':58s} {'dB':>8s}")
    for index, (group, name, _step) in enumerate(STEPS):
        if index == REFERENCE_STEPS:
            print("  -- accuracy test's reference --")
        print(f"  {GROUP_TITLES[group] + ': ' + name:58s} {to_db(step_energy[index]):8.2f}")
    print(f"\n  {'source':26s} {'steps':>8s} {'alone':>8s} {'in test':>8s}")
    for group in GROUPS:
        members = [i for i, step in enumerate(STEPS) if step[0] == group]
        seen = [i for i in members if i >= REFERENCE_STEPS]
        in_test = to_db(sum(step_energy[i] for i in seen)) if seen else -np.inf
        print(f"  {GROUP_TITLES[group]:26s} {to_db(sum(step_energy[i] for i in members)):8.2f} "
              f"{to_db(alone[group]):8.2f} {in_test:8.2f}")

    # Compare the sums of the parts with the totals
    total = np.sum(np.abs(hardware - ideal) ** 2)
    test_total = np.sum(np.abs(hardware - reference_point) ** 2)
    parts = sum(step_energy)
    test_parts = sum(step_energy[REFERENCE_STEPS:])
    print(f"\n  total against the float64 chain {to_db(total):8.2f} dB, "
          f"sum of the steps {to_db(parts):8.2f} dB, sum alone {to_db(sum(alone.values())):8.2f} dB")
    print(f"  total against the test's reference {to_db(test_total):8.2f} dB "
          f"({total_vs_reference:.2f} dB of the reference's own energy), "
          f"sum of its steps {to_db(test_parts):8.2f} dB\n", flush=True)
    gap = to_db(parts) - to_db(total)
    check(abs(gap) <= ADD_TOLERANCE_DB, f"steps add up to the total against the float64 chain "
                                        f"within {ADD_TOLERANCE_DB} dB ({gap:+.2f} dB)")
    gap = to_db(test_parts) - to_db(test_total)
    check(abs(gap) <= ADD_TOLERANCE_DB, f"steps add up to the total against the test's reference "
                                        f"within {ADD_TOLERANCE_DB} dB ({gap:+.2f} dB)")

    print(f"finished in {time.time() - started:.0f} s")
    passed = sum(results)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
