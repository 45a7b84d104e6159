#!/usr/bin/env python3
"""Fire delay vectors and the float64 error check for the delay calculator test.

The integer model follows the "Fire delays" section of the transmit sequencer
specification with Python's unbounded integers. The float64 model takes the
physical geometry in mm and m/s.
"""

import argparse
import json
import math
import random
import sys

ELEMENTS = 64
PROBE = 256
F_CLK = 400e6
UNIT_MM = 2.0**-17
DELAY_MAX = 65535
KIND_WAIT = 0
KIND_ABANDON = 1


def signed_fits(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def element_delays(case):
    """Enable, saturated delay, tau16 and saturation of each element."""
    t16 = 4 * case["t_ref"]
    out = []
    for i, (disabled, x, z) in enumerate(case["elements"]):
        index = 64 * case["position"] + i
        enable = case["first"] <= index <= case["last"] and not disabled
        if case["mode"] == 0:
            dx = case["term_x"] - x
            dz = case["term_z"] - z
            assert signed_fits(dx, 28) and signed_fits(dz, 28)
            square_sum = dx * dx + dz * dz
            assert square_sum < 2**55
            root = math.isqrt(16 * square_sum)
            assert root < 2**30
            path = rnd(case["scale"] * root, 20)
            tau16 = t16 - path
        else:
            q = case["term_x"] * x + case["term_z"] * z
            assert signed_fits(q, 55)
            tau16 = t16 + rnd(q, 18)
        assert signed_fits(tau16, 40)
        whole = rnd(tau16, 16)
        delay = min(max(whole, 0), DELAY_MAX)
        saturated = enable and delay != whole
        out.append((int(enable), delay if enable else 0, tau16, int(saturated)))
    return out


def summary(delays):
    enabled = [d for e, d, _, _ in delays if e]
    return (max(enabled) if enabled else 0, int(bool(enabled)), sum(s for _, _, _, s in delays))


def new_case(group, **fields):
    case = {
        "group": group,
        "kind": KIND_WAIT,
        "gap": 2,
        "position": 0,
        "mode": 0,
        "first": 0,
        "last": 255,
        "t_ref": 0,
        "scale": 0,
        "term_x": 0,
        "term_z": 0,
        "elements": [(0, 0, 0)] * ELEMENTS,
    }
    case.update(fields)
    return case


# Physical geometry
def probe_positions(kind, pitch_mm, radius_mm):
    positions = []
    for i in range(PROBE):
        offset = (i - (PROBE - 1) / 2) * pitch_mm
        if kind == "convex":
            angle = offset / radius_mm
            positions.append((radius_mm * math.sin(angle), radius_mm * math.cos(angle) - radius_mm))
        else:
            positions.append((offset, 0.0))
    return positions


def to_unit(mm):
    return round(mm / UNIT_MM)


def physical_case(group, rng, probe, c_mps, mode, steer_deg, depth_mm=None, position=None,
                  aperture=None, disabled=()):
    kind, pitch_mm, radius_mm = probe
    positions = probe_positions(kind, pitch_mm, radius_mm)
    clocks_per_mm = F_CLK / c_mps / 1000.0
    scale = round(clocks_per_mm * UNIT_MM * 2.0**34)
    theta = math.radians(steer_deg)
    first, last = aperture if aperture else (0, PROBE - 1)
    active = range(first, last + 1)
    if mode == 0:
        focus = (depth_mm * math.sin(theta), depth_mm * math.cos(theta))
        term_x, term_z = to_unit(focus[0]), to_unit(focus[1])
        latest = max(clocks_per_mm * math.dist(focus, positions[i]) for i in active)
        exact = [lambda t, p=p: t - clocks_per_mm * math.dist(focus, p) for p in positions]
    else:
        sine, cosine = math.sin(theta), math.cos(theta)
        term_x = round(clocks_per_mm * UNIT_MM * sine * 2.0**34)
        term_z = round(clocks_per_mm * UNIT_MM * cosine * 2.0**34)
        latest = max(0.0, max(-clocks_per_mm * (sine * positions[i][0] + cosine * positions[i][1])
                              for i in active))
        exact = [lambda t, p=p: t + clocks_per_mm * (sine * p[0] + cosine * p[1]) for p in positions]
    t_ref = math.ceil(latest * 2.0**14)
    if position is None:
        position = rng.randrange(4)
    elements = []
    times = []
    for i in range(ELEMENTS):
        x_mm, z_mm = positions[64 * position + i]
        elements.append((int(i in disabled), to_unit(x_mm), to_unit(z_mm)))
        times.append(exact[64 * position + i](t_ref / 2.0**14))
    case = new_case(group, position=position, mode=mode, first=first, last=last, t_ref=t_ref,
                    scale=scale, term_x=term_x, term_z=term_z, elements=elements)
    case["exact"] = times
    case["geometry"] = (f"{kind} pitch {pitch_mm:.3f} mm"
                        + (f" radius {radius_mm:.1f} mm" if kind == "convex" else "")
                        + f", {'focused' if mode == 0 else 'plane'} {steer_deg:+.1f} deg"
                        + (f" at {depth_mm:.1f} mm" if mode == 0 else "") + f", {c_mps:.0f} m/s")
    return case


def random_probe(rng):
    kind = rng.choice(["linear", "phased", "convex"])
    if kind == "phased":
        return (kind, rng.uniform(0.08, 0.15), 0.0)
    if kind == "convex":
        return (kind, rng.uniform(0.2, 0.5), rng.uniform(20.0, 80.0))
    return (kind, rng.uniform(0.1, 0.3), 0.0)


def random_geometry(group, rng):
    mode = rng.randrange(2)
    aperture = None
    if rng.random() < 0.5:
        first = rng.randrange(PROBE)
        aperture = (first, rng.randrange(first, PROBE))
    disabled = set(rng.sample(range(ELEMENTS), rng.randrange(4)))
    return physical_case(group, rng, random_probe(rng), rng.uniform(1400.0, 1650.0), mode,
                         rng.uniform(-45.0, 45.0), rng.uniform(5.0, 200.0), aperture=aperture,
                         disabled=disabled)


def random_raw(group, rng):
    elements = [(int(rng.random() < 0.1), rng.randrange(-2**25, 2**25), rng.randrange(-2**25, 2**25))
                for _ in range(ELEMENTS)]
    first = rng.randrange(PROBE)
    return new_case(group, position=rng.randrange(4), mode=rng.randrange(2), first=first,
                    last=rng.randrange(first, PROBE), t_ref=rng.randrange(2**32),
                    scale=rng.randrange(2**26), term_x=rng.randrange(-2**26, 2**26),
                    term_z=rng.randrange(-2**26, 2**26), elements=elements)


def extreme_cases():
    low, high = -2**25, 2**25 - 1
    corners = [(0, x, z) for x in (low, high, 0, 1, -1) for z in (low, high, 0, 1, -1)]
    elements = (corners * 3)[:ELEMENTS]
    cases = []
    for term_x in (-2**26, 2**26 - 1):
        for term_z in (-2**26, 2**26 - 1):
            for scale, t_ref in ((2**26 - 1, 2**32 - 1), (2**26 - 1, 0), (0, 2**32 - 1),
                                 (37449143, 2**31)):
                cases.append(new_case("extremes", mode=0, scale=scale, t_ref=t_ref, term_x=term_x,
                                      term_z=term_z, elements=elements))
    for term_x in (-2**26, 2**26 - 1):
        for term_z in (-2**26, 2**26 - 1):
            for t_ref in (0, 2**32 - 1, 2**33 // 4):
                cases.append(new_case("extremes", mode=1, t_ref=t_ref, term_x=term_x,
                                      term_z=term_z, elements=elements))
    return cases


def rounding_cases():
    ramp = [(0, i, 0) for i in range(ELEMENTS)]
    ramp4 = [(0, 4 * i, 0) for i in range(ELEMENTS)]
    cases = [
        # Plane-wave term at exact halves, both signs
        new_case("rounding", mode=1, t_ref=1000 << 14, term_x=2**17, elements=ramp),
        new_case("rounding", mode=1, t_ref=1000 << 14, term_x=-2**17, elements=ramp),
        new_case("rounding", mode=1, t_ref=1000 << 14, term_z=-2**17,
                 elements=[(0, 0, i) for i in range(ELEMENTS)]),
        # Final rounding crossing the half at element 32
        new_case("rounding", mode=1, t_ref=(1000 << 14) + 2**13 - 32, term_x=2**18, elements=ramp4),
        new_case("rounding", mode=1, t_ref=(1000 << 14) + 2**13 + 32, term_x=-2**18, elements=ramp4),
        # Path product at exact halves, focus at the origin
        new_case("rounding", mode=0, t_ref=1000 << 14, scale=2**17, elements=ramp),
        new_case("rounding", mode=0, t_ref=(1000 << 14) + 2**13 - 4, scale=2**17,
                 elements=[(0, 0, -8 * i) for i in range(ELEMENTS)]),
        new_case("rounding", mode=0, t_ref=(1000 << 14) + 2**13, scale=2**16 + 1,
                 elements=[(0, 3 * i, 4 * i) for i in range(ELEMENTS)]),
    ]
    for k in (0, 1, 40000, 65534):
        for offset in (2**13 - 1, 2**13):
            cases.append(new_case("rounding", mode=1, t_ref=(k << 14) + offset, elements=ramp))
    return cases


def saturation_cases():
    ramp = [(0, 2**15 + i - 32, 0) for i in range(ELEMENTS)]
    top = (65535 << 14) + 2**13 - 8
    cases = [
        # Exactly -1/2 clock rounds to 0, one unit less saturates
        new_case("saturation", mode=1, t_ref=0, term_x=-2**18, elements=ramp),
        # 65,535 + 1/2 clock rounds to 65,536 and saturates
        new_case("saturation", mode=1, t_ref=top, term_x=2**18,
                 elements=[(0, i, 0) for i in range(ELEMENTS)]),
        new_case("saturation", mode=1, t_ref=top, term_x=2**18, first=10, last=40,
                 elements=[(int(i % 5 == 0), i, 0) for i in range(ELEMENTS)]),
        new_case("saturation", mode=0, t_ref=100 << 14, scale=37449143,
                 elements=[(0, 2**20 * (i - 32), 2**21) for i in range(ELEMENTS)]),
        new_case("saturation", mode=0, t_ref=(70000 << 14), scale=31775030, term_z=2**21,
                 elements=[(0, 2**19 * (i - 32), 0) for i in range(ELEMENTS)]),
    ]
    return cases


def physical_cases(rng):
    linear = ("linear", 0.3, 0.0)
    phased = ("phased", 0.1, 0.0)
    convex = ("convex", 0.5, 80.0)
    cases = []
    for c_mps in (1400.0, 1650.0):
        for depth_mm in (5.0, 200.0):
            for steer_deg in (-45.0, 0.0, 45.0):
                probe = phased if depth_mm == 5.0 else linear
                cases.append(physical_case("physical", rng, probe, c_mps, 0, steer_deg, depth_mm))
    # Longest path, a convex probe with the focus at 200 mm and 45 degrees
    for position in range(4):
        for steer_deg in (-45.0, 45.0):
            cases.append(physical_case("longest", rng, convex, 1400.0, 0, steer_deg, 200.0,
                                       position=position))
    for c_mps in (1400.0, 1650.0):
        for steer_deg in (-45.0, -20.0, 0.0, 20.0, 45.0):
            for probe in (linear, convex):
                cases.append(physical_case("plane", rng, probe, c_mps, 1, steer_deg))
    return cases


def aperture_cases(rng):
    linear = ("linear", 0.2, 0.0)
    cases = []
    for position in range(4):
        start = 64 * position
        for first, last in ((start + 17, start + 17), (start, start + 63), (start + 5, start + 40),
                            ((start + 64) % 256, (start + 64) % 256 + 10), (start + 30, start + 20),
                            (0, 255)):
            case = physical_case("aperture", rng, linear, 1540.0, rng.randrange(2), 10.0, 40.0,
                                 position=position, disabled={3, 17, 40, 63})
            case["first"], case["last"] = first, last
            cases.append(case)
    every = physical_case("aperture", rng, linear, 1540.0, 0, 0.0, 30.0, position=1,
                          disabled=set(range(ELEMENTS)))
    cases.append(every)
    return cases


def sequence_cases(rng):
    cases = []
    for _ in range(6):
        case = random_geometry("back_to_back", rng)
        case["gap"] = 0
        cases.append(case)
    for mode, offsets in ((0, (1, 2, 3, 5, 10, 40, 43, 44, 45, 60, 100, 106, 107, 108)),
                          (1, (1, 2, 5, 8, 9, 10, 30, 60, 71, 72, 73))):
        for offset in offsets:
            abandoned = random_raw("abandon", rng)
            abandoned["mode"] = mode
            abandoned["kind"] = KIND_ABANDON
            abandoned["gap"] = offset
            follower = random_geometry("abandon", rng)
            follower["gap"] = rng.choice((0, 1, 3))
            cases += [abandoned, follower]
    return cases


def write_vectors(cases, path):
    with open(path, "w") as out:
        out.write(f"{len(cases)}\n")
        for case in cases:
            delays = element_delays(case)
            largest, any_enabled, saturations = summary(delays)
            out.write(f"{case['group']} {case['kind']} {case['gap']} {case['position']} "
                      f"{case['mode']} {case['first']} {case['last']} {case['t_ref']} "
                      f"{case['scale']} {case['term_x']} {case['term_z']}\n")
            for disabled, x, z in case["elements"]:
                out.write(f"{disabled} {x} {z}\n")
            for enable, delay, tau16, saturated in delays:
                out.write(f"{enable} {delay} {tau16} {saturated}\n")
            out.write(f"{largest} {any_enabled} {saturations}\n")


def generate(args):
    rng = random.Random(args.seed)
    cases = (extreme_cases() + rounding_cases() + saturation_cases() + physical_cases(rng)
             + aperture_cases(rng) + sequence_cases(rng)
             + [random_raw("random_raw", rng) for _ in range(args.raw)]
             + [random_geometry("geometry", rng) for _ in range(args.geometries)])
    write_vectors(cases, args.vectors)
    meta = [{"index": n, "group": c["group"], "geometry": c.get("geometry", ""),
             "exact": c.get("exact"), "enable": [e for e, _, _, _ in element_delays(c)],
             "delay": [d for _, d, _, _ in element_delays(c)]}
            for n, c in enumerate(cases)]
    with open(args.meta, "w") as out:
        json.dump(meta, out)
    groups = sorted({c["group"] for c in cases})
    print(f"delay vectors: {len(cases)} requests in {len(groups)} groups, seed {args.seed}")
    return 0


def check(args):
    """Compare the design's tau before rounding with the float64 fire time."""
    with open(args.meta) as source:
        meta = json.load(source)
    observed = {}
    with open(args.taus) as source:
        for line in source:
            fields = line.split()
            if len(fields) != 3:
                print(f"FAIL float64: unreadable line in {args.taus}: {line.strip()}")
                return 1
            case, index, tau = (int(f) for f in fields)
            observed[(case, index)] = tau
    limit = 1.0 / 128
    worst = {"all": (0.0, None), "geometry": (0.0, None)}
    counted = {"all": 0, "geometry": 0}
    fire_misses = 0
    missing = 0
    for case in meta:
        if case["exact"] is None:
            continue
        for index in range(ELEMENTS):
            if not case["enable"][index]:
                continue
            key = (case["index"], index)
            if key not in observed:
                missing += 1
                continue
            # The design's register holds tau16 plus half a clock
            tau = (observed[key] - 2**15) / 2.0**16
            exact = case["exact"][index]
            error = tau - exact
            where = f"request {case['index']} element {index}, {case['geometry']}"
            for scope in ("all", case["group"]):
                if scope in worst:
                    counted[scope] += 1
                    if abs(error) > abs(worst[scope][0]):
                        worst[scope] = (error, where)
            delay = case["delay"][index]
            nearest = math.floor(exact + 0.5)
            boundary = abs(exact - math.floor(exact) - 0.5) < 1.0 / 64
            if not 0 <= nearest <= DELAY_MAX:
                continue
            if delay != nearest and not (boundary and abs(delay - nearest) == 1):
                fire_misses += 1
                print(f"fire clock miss: request {case['index']} element {index}: delay {delay}, "
                      f"float64 {exact:.6f}")
    passed = failed = 0
    for scope, title in (("geometry", "random geometries"), ("all", "every physical request")):
        error, where = worst[scope]
        if counted[scope] == 0 or missing:
            print(f"FAIL float64 {title}: {counted[scope]} elements compared, "
                  f"{missing} without a tau from the design")
            failed += 1
            continue
        verdict = "pass" if abs(error) <= limit else "FAIL"
        print(f"{verdict} float64 {title}: largest error before rounding {error:+.6f} clocks "
              f"({abs(error) * 128:.3f} of the 1/128 allowance) over {counted[scope]} elements, "
              f"at {where}")
        passed += verdict == "pass"
        failed += verdict != "pass"
    elements = counted["all"]
    verdict = "pass" if fire_misses == 0 and elements else "FAIL"
    print(f"{verdict} fire clock: {fire_misses} of {elements} elements off the rounded float64 time")
    passed += verdict == "pass"
    failed += verdict != "pass"
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("gen")
    gen.add_argument("--vectors", required=True)
    gen.add_argument("--meta", required=True)
    gen.add_argument("--seed", type=int, default=1)
    gen.add_argument("--geometries", type=int, default=300)
    gen.add_argument("--raw", type=int, default=60)
    chk = sub.add_parser("check")
    chk.add_argument("--meta", required=True)
    chk.add_argument("--taus", required=True)
    args = parser.parse_args()
    return generate(args) if args.command == "gen" else check(args)


if __name__ == "__main__":
    sys.exit(main())
