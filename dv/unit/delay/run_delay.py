#!/usr/bin/env python3
"""Delay unit test: directed cases and the random geometry sweep against the harness."""

import argparse
import math
import random
import subprocess
import sys
import time

import numpy as np

import delay_model as dm

CHANNELS = 64
CFG_BEAMS = 4
LANES = CHANNELS * CFG_BEAMS // dm.SLOTS
HEADER = 0xA5A5A5A5
TRAILER = 0x5A5A5A5A
SETUP_LIMIT = 700
TOP_HOLDOFF = 256


def flat_array(total, pitch, position):
    g = np.arange(64 * position, 64 * position + CHANNELS)
    x = (g - (total - 1) / 2.0) * pitch
    return list(x), [0.0] * CHANNELS, [0.0] * CHANNELS, [1.0] * CHANNELS


def convex_array(total, pitch, radius, position):
    g = np.arange(64 * position, 64 * position + CHANNELS)
    phi = (g - (total - 1) / 2.0) * pitch / radius
    return (list(radius * np.sin(phi)), list(radius * np.cos(phi) - radius),
            list(np.sin(phi)), list(np.cos(phi)))


def make_probe(elems, origin, steer, t_start, k, c_mps, beams, **kw):
    ex, ez, nx, nz = elems
    return dm.Probe(elem_x=ex, elem_z=ez, norm_x=nx, norm_z=nz, origin=origin, steer=steer,
                    t_start=t_start, fs_mhz=400.0 / k, c_mps=c_mps, beams=beams, **kw)


def fit_holdoff(probe):
    """Hold-off suited to the probe: the largest active delay plus the top guard."""
    dm.encode(probe, CFG_BEAMS)
    probe.table = dm.context_table(probe, CHANNELS, CFG_BEAMS)
    if getattr(probe, "fixed_holdoff", None):
        probe.holdoff = probe.fixed_holdoff
        return True
    tau = dm.geometric(probe, probe.table["chan"], probe.table["beam"])
    n = np.arange(probe.depth)[:, None, None]
    delta = (tau - n)[dm.otherwise_active(probe, probe.table)]
    if delta.size == 0:
        return False
    holdoff = max(256, int(math.ceil(delta.max() + 0.0625)) + 10)
    if holdoff > 1014 or delta.min() - 0.0625 < holdoff - 1014:
        return False
    probe.holdoff = holdoff
    return True


def random_probe(rng, index):
    kind = rng.choice(["phased", "linear", "convex"])
    k = rng.randint(8, 20)
    c_mps = rng.uniform(1400, 1650)
    beams = rng.randint(1, 4)
    spread = math.radians(rng.uniform(0.2, 1.0))
    t_start = [rng.randint(-48, 48) for _ in range(CFG_BEAMS)]
    if kind == "phased":
        pitch = rng.uniform(0.15, 0.3)
        elems = flat_array(64, pitch, 0)
        position = 0
        centre = math.radians(rng.uniform(-45, 45))
        origin = [(0.0, 0.0)]
    elif kind == "linear":
        total = rng.choice([128, 192, 256])
        pitch = rng.uniform(0.2, 0.3)
        position = rng.randrange(total // 64)
        elems = flat_array(total, pitch, position)
        half = (total - 1) / 2.0 * pitch
        origin = [(rng.uniform(-half, half), 0.0)]
        centre = math.radians(rng.uniform(-30, 30))
    else:
        radius = rng.uniform(10, 80)
        pitch = rng.uniform(0.2, 0.5)
        totals = [t for t in (64, 128, 192, 256) if t * pitch / radius <= 2.0] or [64]
        total = rng.choice(totals)
        position = rng.randrange(total // 64)
        elems = convex_array(total, pitch, radius, position)
        span = (total - 1) / 2.0 * pitch / radius
        phi = rng.uniform(-span, span)
        origin = [(radius * math.sin(phi), radius * math.cos(phi) - radius)]
        centre = phi + math.radians(rng.uniform(-10, 10))
    steer = [centre + (b - (beams - 1) / 2.0) * spread for b in range(CFG_BEAMS)]
    kw = dict(position=position, depth=rng.randint(256, 1024), dax_log2g=rng.randint(0, 7),
              name=f"sweep {index} {kind}")
    probe = make_probe(elems, origin, steer, t_start, k, c_mps, beams, **kw)
    if rng.random() < 0.2:
        probe.fixed_h = rng.uniform(2, 15) * probe.scale
    else:
        probe.fnum = rng.uniform(0.5, 4.0)
    return probe


def near_tie(nu):
    """Fixed-aperture nu within 2^17 below a multiple of 2^41."""
    return (nu % (1 << 41)) >= (1 << 41) - (1 << 17)


def tie_inv_h(probe):
    """Smallest 1/h, for h from 8 to 40 samples, that puts some context's nu on a tie."""
    dm.encode(probe, CFG_BEAMS)
    lats = sorted({dm.constants(probe, j, b)["l"] for j in range(CHANNELS) for b in range(probe.beams)})
    found = []
    for lat in lats:
        if lat == 0:
            continue
        for k in range(-62, 63):
            low, high = k * (1 << 41) - (1 << 17), k * (1 << 41) - 1
            first, last = (-(-low // lat), high // lat) if lat > 0 else (-(-high // lat), low // lat)
            for inv_h in range(max(first, (1 << 31) // 40), min(last, (1 << 31) // 8) + 1):
                if abs(lat * inv_h) <= 1 << 47:
                    found.append(inv_h)
    if not found:
        raise SystemExit(f"{probe.name}: no 1/h puts a context on a tie")
    return min(found)


def directed_probes():
    probes = []

    # Origin on an element, and a hair off it
    elems = flat_array(128, 0.3, 0)
    on = elems[0][10]
    p = make_probe(elems, [(on, 0.0), (on + 5e-4, 0.0), (on, 0.0), (on + 5e-4, 0.0)],
                   [0.0, 0.0, math.radians(20), math.radians(-20)], [0, 0, 0, 0], 10, 1540, 4,
                   depth=512, fnum=1.0, name="origin on an element")
    # Let the focal line of beam 3 cross the element at output 10, so D returns to 0
    p.origin[3] = (on, -5.0 / p.scale)
    p.steer[3] = 0.0
    probes.append(p)

    # Single active element at shallow depth
    on = elems[0][20]
    probes.append(make_probe(elems, [(on, 0.0)], [0.0] * 4, [0] * 4, 8, 1540, 1, depth=384,
                             fnum=4.0, name="single active element"))

    # Convex elements facing away from the focus, with a wide fixed aperture
    radius = 12.0
    elems = convex_array(128, 0.2, radius, 0)
    phi = -63.5 * 0.2 / radius
    p = make_probe(elems, [(radius * math.sin(phi), radius * math.cos(phi) - radius)],
                   [phi, phi + 0.01, phi + 0.02, phi + 0.03], [0] * 4, 12, 1540, 4, depth=512,
                   name="convex facing away")
    p.fixed_h = 40.0 * p.scale
    probes.append(p)

    # Steering to 45 degrees either way in the near field
    elems = flat_array(64, 0.3, 0)
    steer = [math.radians(a) for a in (-45, -44, 44, 45)]
    probes.append(make_probe(elems, [(0.0, 0.0)], steer, [-640] * 4, 8, 1400, 4, depth=1024,
                             fnum=0.5, name="45 degree near field"))

    # Pitch of exactly 8 samples at F = 1.5, so that lambda / 4n is often a whole number of
    # either sign: 50 MHz and 1,562.5 m/s give 32 samples per millimetre
    elems = flat_array(128, 0.25, 0)
    origin = [(elems[0][j], 0.0) for j in (10, 27, 40, 57)]
    probes.append(make_probe(elems, origin, [0.0] * 4, [0] * 4, 8, 1562.5, 4, depth=1024,
                             fnum=1.5, name="window ties"))

    # Positions on the top of the buffer window and one above it: with the origin on
    # an element and no steering D(n) = 8n, so t_b = 16 L - 145 gives P = P_hi(n + L)
    elems = flat_array(128, 0.3, 0)
    on = elems[0][32]
    top = 16 * TOP_HOLDOFF - 145
    p = make_probe(elems, [(on, 0.0)] * 4, [0.0] * 4, [top, top + 1, top - 1, 0], 8, 1540, 3,
                   depth=512, fnum=1.0, name="window top")
    p.fixed_holdoff = TOP_HOLDOFF
    probes.append(p)

    # Fixed aperture with nu just below a multiple of 2^41, where the rounding term of the
    # product carries into the window index
    elems = flat_array(128, 0.3, 0)
    on = elems[0][32]
    p = make_probe(elems, [(on, 0.0)], [0.0] * 4, [0] * 4, 8, 1540, 4, depth=256,
                   name="fixed aperture ties")
    p.fixed_h = (1 << 31) / tie_inv_h(p)
    probes.append(p)

    # Convex R = 60 mm, 256 elements at 0.3 mm, one slice per position
    for position in range(4):
        elems = convex_array(256, 0.3, 60.0, position)
        probes.append(make_probe(elems, [(0.0, 0.0)], [0.0] * 4, [0] * 4, 8, 1400, 1,
                                 depth=5632, fnum=1.0, position=position,
                                 name=f"convex R60 position {position}"))
    return probes


def write_stimulus(path, probes, rng):
    with open(path, "w") as f:
        f.write(f"lines {len(probes)}\n")
        for i, p in enumerate(probes):
            period = 8 if rng.random() < 0.85 else rng.randint(8, 20)
            idle = rng.randint(0, 2)
            drop = 1 if rng.random() < 0.05 else 0
            decoy = 1 if (i > 0 and rng.random() < 0.05) else 0
            f.write(f"line {p.depth} {p.holdoff} {period} {i % 8} {i % 2} {p.position} "
                    f"{idle} {drop} {decoy}\n")
            f.write("tstart " + " ".join(str(t) for t in p.regs["t_start"]) + "\n")
            f.write("desc " + " ".join(f"{w:x}" for w in dm.desc_words(p, CFG_BEAMS)) + "\n")
            f.write("elem " + " ".join(f"{w:x}" for w in dm.elem_words(p)) + "\n")


def read_exact(stream, count):
    data = stream.read(4 * count)
    if len(data) != 4 * count:
        raise EOFError("harness stream ended early")
    return np.frombuffer(data, dtype=np.uint32)


FIELDS = [("tap0", 0, 18), ("phase", 18, 4), ("active", 22, 1), ("win_idx", 23, 7),
          ("dax_b", 30, 1), ("valid", 31, 1)]


def describe_mismatch(got, want, index, shape):
    n, s, e = np.unravel_index(index, shape)
    parts = []
    for name, lo, width in FIELDS:
        mask = (1 << width) - 1
        g, w = (int(got) >> lo) & mask, (int(want) >> lo) & mask
        if g != w:
            parts.append(f"{name} {g} expected {w}")
    return f"n {n} slot {s} lane {e}: " + ", ".join(parts)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--harness", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--sweep", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    passed = failed = 0

    def check(ok, what):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            print(f"FAIL {what}", flush=True)

    # Build the line list
    t0 = time.time()
    probes = directed_probes()
    for p in probes:
        if not fit_holdoff(p):
            print(f"FAIL {p.name}: no hold-off fits the probe", flush=True)
            return 1
    directed = len(probes)
    rejected = 0
    while len(probes) < directed + args.sweep:
        p = random_probe(rng, len(probes) - directed)
        if fit_holdoff(p):
            probes.append(p)
        else:
            rejected += 1
    print(f"{directed} directed and {args.sweep} sweep lines prepared "
          f"({rejected} draws had no fitting hold-off), {time.time() - t0:.1f} s", flush=True)

    stim = f"{args.work}/stimulus.txt"
    write_stimulus(stim, probes, rng)

    proc = subprocess.Popen([args.harness, stim], stdout=subprocess.PIPE)
    total = within32 = beyond16 = clamped_active = 0
    misses = []
    setup_max = 0
    step_notes = 0
    directed_ok = {}
    try:
        for i, p in enumerate(probes):
            head = read_exact(proc.stdout, 4)
            if head[0] != HEADER or head[1] != i or head[2] != p.depth:
                check(False, f"line {i}: stream header {head}")
                break
            words = read_exact(proc.stdout, p.depth * dm.SLOTS * LANES)
            tail = read_exact(proc.stdout, 4)
            setup_cycles = int(head[3])
            setup_max = max(setup_max, setup_cycles)
            exp = dm.expected(p, p.table)
            want = exp["word"].reshape(-1)
            bad = np.nonzero(words != want)[0]
            if bad.size:
                shape = exp["word"].shape
                for index in bad[:4]:
                    print(f"  line {i} ({p.name}): "
                          + describe_mismatch(words[index], want[index], index, shape))
            check(bad.size == 0, f"line {i} ({p.name}): {bad.size} requests differ from the model")
            check(int(tail[1]) == exp["clamp_events"],
                  f"line {i}: {int(tail[1])} clamp events, model {exp['clamp_events']}")
            check(setup_cycles < SETUP_LIMIT, f"line {i}: setup took {setup_cycles} cycles")
            step_notes += exp["step_out_of_range"]

            # Accuracy against the float64 geometry, from the positions the design produced.
            # The window top line clamps on purpose and stays out of the figures.
            pos_c = ((words.astype(np.int64) & 0x3FFFF) ^ 0x20000) - 0x20000
            pos_c = (pos_c + 1) * 16 + ((words.astype(np.int64) >> 18) & 15)
            pos_c = pos_c.reshape(exp["word"].shape)
            tau = dm.geometric(p, exp["chan"], exp["beam"])
            sel = exp["otherwise"] & (getattr(p, "fixed_holdoff", None) is None)
            err = np.abs(pos_c / 16.0 - tau)[sel]
            clamp = exp["clamped"][sel]
            miss = (err > 1 / 32) | clamp
            total += err.size
            within32 += int(np.sum(~miss))
            beyond16 += int(np.sum((err > 1 / 16) | clamp))
            clamped_active += int(np.sum(clamp))
            if np.any(miss):
                where = np.argwhere(sel)[miss]
                for (n, s, e), value in list(zip(where, err[miss]))[:3]:
                    misses.append(f"line {i} ({p.name}) n {n} channel {exp['chan'][s, e]} "
                                  f"beam {exp['beam'][s, e]}: error {value:.5f} samples")

            # Conditions that the directed cases must show
            if i < directed:
                act = exp["otherwise"] & ~exp["clamped"]
                note = f"hold-off {p.holdoff}, setup {setup_cycles} cycles"
                if p.name == "origin on an element":
                    c = [dm.constants(p, 10, b)["c"] for b in range(2)]
                    note += f", c of element 10 is {c[0]} and {c[1]} (1/1024 is 64)"
                    check(c[0] == 0 and 0 < c[1] < 64, f"{p.name}: c = 0 and c < 1/1024 not both hit")
                    table = p.table
                    k = np.argwhere((table["chan"] == 10) & (table["beam"] == 3))[0]
                    x = table["c"][k[0], k[1]] + 10 * table["a"][k[0], k[1]] + 16384 * 100
                    note += f", beam 3 reaches D = 0 at output 10 (X = {x})"
                    check(x < 64, f"{p.name}: focal line misses the element")
                if p.name == "single active element":
                    single = int(np.sum(act[1:].sum(axis=(1, 2)) == 1))
                    note += f", {single} outputs with exactly one active context"
                    check(single > 0, f"{p.name}: never exactly one active element")
                if p.name == "convex facing away":
                    away = int(np.sum(~exp["otherwise"][:, :, :] & (exp["beam"] < p.beams)))
                    note += f", {away} enabled context reads not facing the focus"
                    check(away > 0, f"{p.name}: no element faced away")
                if p.name == "45 degree near field":
                    early = int(np.sum(act & (pos_c < 16)))
                    note += f", {early} active reads with taps before the trigger"
                    check(early > 0, f"{p.name}: no taps before the trigger")
                if p.name == "window ties":
                    n = np.arange(p.depth)[:, None, None]
                    lam = p.table["lambda"]
                    divisor = 4 * np.maximum(n, 1)
                    tie = (n > 0) & (lam % divisor == 0) & exp["otherwise"]
                    ties = [int(np.sum(tie & (lam > 0))), int(np.sum(tie & (lam < 0)))]
                    note += f", {ties[0]} and {ties[1]} active exact quotients of positive and negative lambda"
                    check(min(ties) > 0, f"{p.name}: no exact quotient of both signs")
                if p.name == "window top":
                    n = np.arange(p.depth)[:, None, None]
                    top = 16 * (n + p.holdoff - dm.WINDOW_HI) + 15
                    x = p.table["c"] + n * p.table["a"] + 16384 * n * n
                    pos = p.table["t_start"] + 8 * n + dm.delay_index(x)
                    on_top = exp["otherwise"] & (pos == top)
                    above = exp["otherwise"] & (pos == top + 1)
                    counts = [int(np.sum(on_top)), int(np.sum(on_top & ~exp["clamped"])),
                              int(np.sum(above)), int(np.sum(above & exp["clamped"]))]
                    note += (f", {counts[0]} active reads exactly on the window top ({counts[1]} "
                             f"left unclamped), {counts[2]} one above it ({counts[3]} clamped), "
                             f"{exp['clamp_events']} clamp events")
                    check(counts[0] > 0 and counts[1] == counts[0],
                          f"{p.name}: no unclamped read on the window top")
                    check(counts[2] > 0 and counts[3] == counts[2] and exp["clamp_events"] > 0,
                          f"{p.name}: no clamped and flagged read above the window top")
                if p.name == "fixed aperture ties":
                    nu = np.zeros_like(p.table["fixed_idx"])
                    for (s, e), chan in np.ndenumerate(p.table["chan"]):
                        nu[s, e] = dm.constants(p, int(chan), int(p.table["beam"][s, e]))["l"] * p.regs["inv_h"]
                    tie = near_tie(nu) & p.table["fixed_active"] & (p.table["beam"] < p.beams)
                    reads = int(np.sum(exp["otherwise"] & tie[None, :, :]))
                    note += (f", 1/h {p.regs['inv_h']}, {int(np.sum(tie))} contexts within 2^17 below "
                             f"a multiple of 2^41, {reads} active reads of them")
                    check(reads > 0, f"{p.name}: no active read of a context on a tie")
                if p.name.startswith("convex R60"):
                    edge = int(np.max(np.where(act, pos_c / 16.0 - np.arange(p.depth)[:, None, None],
                                               -1e9)))
                    note += f", largest active delay {edge} samples"
                    check(int(np.sum(exp["clamped"] & exp["otherwise"])) == 0,
                          f"{p.name}: clamped active context")
                    hit = 1.0 - np.mean(miss)
                    worst = float(np.max(err)) if err.size else 0.0
                    note += f", {100 * hit:.4f}% within 1/32, worst {worst:.5f} samples"
                    check(hit >= 0.999 and worst <= 1 / 16, f"{p.name}: delay target missed")
                print(f"line {i} {p.name}: {note}", flush=True)
            elif i % 100 == 0:
                print(f"line {i}: {p.name}, {p.depth} outputs, hold-off {p.holdoff}, "
                      f"{time.time() - t0:.0f} s", flush=True)
    except EOFError as exc:
        check(False, str(exc))
    rest = proc.stdout.read()
    if rest:
        print(rest.decode(errors="replace").strip())
    rc = proc.wait()
    check(rc == 0, f"harness exit status {rc}")

    # Accuracy figures
    fraction = within32 / total if total else 0.0
    print(f"delay accuracy: {total} active read positions, {100 * fraction:.4f}% within 1/32 "
          f"sample, {beyond16} beyond 1/16, {clamped_active} clamped while otherwise active")
    for line in misses[:20]:
        print("  miss: " + line)
    if len(misses) > 20:
        print(f"  ... {len(misses) - 20} more lines with misses")
    check(total > 0 and fraction >= 0.999, "at least 99.9% within 1/32 sample")
    check(total > 0 and beyond16 == 0, "no read position beyond 1/16 sample")
    print(f"setup: longest {setup_max} cycles (limit {SETUP_LIMIT})")
    if step_notes:
        print(f"note: the exact D stepped outside -8..8 {step_notes} times")
    print(f"{time.time() - t0:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
