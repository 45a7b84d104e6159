#!/usr/bin/env python3
"""Stimulus and expected results for the coherence weighting testbench.

The reference follows the formulas of the coherence weighting section of
the interface specification directly: window sums over the line, the
normalization, q = isqrt(2^62 // m), t, rho and the weighted main sum. A and
B enter the window narrowed to 24 bits, the width of a 256-channel sum of
16-bit terms.
"""

import argparse
import math
import os
import random

TICK_FIELDS = ("valid", "first", "last", "drop", "mark", "entry", "line_id", "n")
ENTRIES = 8
DELAY = 16
WEIGHT_ONE = 32768


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & 0x80000000 else value


def sat(value, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return max(low, min(high, value))


def rsqrt(x):
    """Return (q, e) with e = floor(floor(log2 x) / 2) and q = floor(2^31 / sqrt(m))."""
    e = (x.bit_length() - 1) // 2
    shift = 2 * e - 14
    m = x >> shift if shift >= 0 else x << -shift
    assert (1 << 14) <= m < (1 << 16)
    return math.isqrt((1 << 62) // m), e


def weight(a_line, b_line, n, window, eps):
    """Coherence weight of output n of a line with A and B sums a_line, b_line."""
    half = window // 2
    ks = [k for k in range(n - half, n + half) if 0 <= k < len(a_line)]
    s_ab = sum(a_line[k] * b_line[k] for k in ks)
    s_aa = sum(a_line[k] * a_line[k] for k in ks)
    s_bb = sum(b_line[k] * b_line[k] for k in ks)
    if s_aa == 0 or s_bb == 0:
        return eps
    q_aa, e_aa = rsqrt(s_aa)
    q_bb, e_bb = rsqrt(s_bb)
    t = (s_ab * q_aa) >> (e_aa + e_bb + 8)
    rho = min((t * q_bb) >> 25, WEIGHT_ONE)
    return rho if rho >= eps else eps


def weighted_main(main, w):
    return sat((main * w + (1 << 14)) >> 15, 32)


def draw_line_table(rng, unwritten):
    """Line table; the last unwritten entries hold no line (None)."""
    table = []
    windows = [4, 16, 32, 4, 16, 32, rng.randrange(2, 17) * 2, rng.randrange(2, 17) * 2]
    for entry in range(ENTRIES):
        eps = rng.choice([0, 0, 1000, 16384, 32768, rng.randrange(0, WEIGHT_ONE + 1)])
        coh_en = 0 if entry == 5 else 1
        table.append({"window": windows[entry], "eps": eps, "coh_en": coh_en})
    for entry in range(ENTRIES - unwritten, ENTRIES):
        table[entry] = None
    return table


def draw_sums(rng, style, count, beams):
    """A, B and M per beam for count ticks of one line."""
    rows = []
    scale = rng.choice([1 << 23, 1 << 16, 1 << 8, 3])
    for _ in range(count):
        row = []
        for _beam in range(beams):
            a = rng.randrange(-scale, scale)
            b = rng.randrange(-scale, scale)
            if style == "zero_a":
                a = 0
            elif style == "zero_both":
                a = b = 0
            elif style == "same":
                b = a
            elif style == "opposite":
                b = -a
            elif style == "partial":
                b = a + rng.randrange(-scale, scale) // rng.choice([1, 2, 4, 16])
            elif style == "wide" and rng.random() < 0.3:
                a = rng.randrange(-(1 << 31), 1 << 31)
            main = rng.randrange(-(1 << 31), 1 << 31)
            row.append((main, a, b))
        rows.append(row)
    return rows


def idle_tick(rng, beams, entry):
    row = [(rng.randrange(-(1 << 31), 1 << 31), rng.randrange(-(1 << 20), 1 << 20),
            rng.randrange(-(1 << 20), 1 << 20)) for _ in range(beams)]
    return {"valid": 0, "first": 0, "last": 0, "drop": 0, "mark": 0, "entry": entry,
            "line_id": 0, "n": 0, "sums": row, "line": None}


def draw_stream(rng, ticks, beams, unwritten, tail):
    """Ticks of lines, idle gaps and dropped turns, each with its sums.

    With unwritten entries, lines use only the written ones and idle ticks
    name any entry, as the sequencer's next slot may hold no line yet. A tail
    of idle ticks follows the last line.
    """
    stream = []
    line_id = 0
    entry = 0
    styles = ["random"] * 3 + ["partial"] * 4 + ["zero_a", "zero_both", "same", "opposite", "wide"]
    while len(stream) < ticks:
        kind = rng.choices(["line", "gap", "drop"], weights=[8, 2, 1])[0]
        if kind == "gap":
            for _ in range(rng.randrange(1, 6)):
                stream.append(idle_tick(rng, beams, rng.randrange(ENTRIES) if unwritten else 0))
            continue
        entry = (entry + 1) % (ENTRIES - unwritten)
        line_id = (line_id + 1) % 256
        if kind == "drop":
            row = [(0, rng.randrange(-(1 << 20), 1 << 20), rng.randrange(-(1 << 20), 1 << 20))
                   for _ in range(beams)]
            stream.append({"valid": 1, "first": 1, "last": 1, "drop": 1, "mark": 1,
                           "entry": entry, "line_id": line_id, "n": 0, "sums": row,
                           "line": None})
            continue
        length = rng.choice([16, 17, 20, 33, 40, 64, rng.randrange(16, 100)])
        rows = draw_sums(rng, rng.choice(styles), length, beams)
        line = {"entry": entry, "rows": rows}
        mark = 1 if rng.random() < 0.2 else 0
        for n in range(length):
            stream.append({"valid": 1, "first": int(n == 0), "last": int(n == length - 1),
                           "drop": 0, "mark": mark, "entry": entry, "line_id": line_id,
                           "n": n, "sums": rows[n], "line": line})
    for _ in range(tail):
        stream.append(idle_tick(rng, beams, ENTRIES - 1 if unwritten else 0))
    return stream


def expected_outputs(stream, table, beams, enable):
    """wsum of every tick: the weighted sample 16 ticks earlier."""
    outputs = []
    for index in range(len(stream)):
        source = index - DELAY
        if source < 0:
            outputs.append({"tag": dict.fromkeys(TICK_FIELDS, 0), "main": [0] * beams})
            continue
        tick = stream[source]
        tag = {field: tick[field] for field in TICK_FIELDS}
        line = tick["line"]
        if line is None:
            outputs.append({"tag": tag, "main": [0] * beams})
            continue
        params = table[line["entry"]]
        mains = []
        for beam in range(beams):
            main = tick["sums"][beam][0]
            if enable and params["coh_en"]:
                a_line = [sat(row[beam][1], 24) for row in line["rows"]]
                b_line = [sat(row[beam][2], 24) for row in line["rows"]]
                w = weight(a_line, b_line, tick["n"], params["window"], params["eps"])
            else:
                w = WEIGHT_ONE
            mains.append(weighted_main(main, w))
        outputs.append({"tag": tag, "main": mains})
    return outputs


def count_narrowing(stream):
    count = 0
    for tick in stream:
        if tick["valid"] and not tick["drop"]:
            if any(sat(a, 24) != a or sat(b, 24) != b for _m, a, b in tick["sums"]):
                count += 1
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--beams", type=int, default=4)
    parser.add_argument("--ticks", type=int, default=2000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--enable", type=int, default=1)
    parser.add_argument("--unwritten", type=int, default=0,
                        help="last line table entries that hold no line")
    parser.add_argument("--tail", type=int, default=0, help="idle ticks after the last line")
    parser.add_argument("--out", required=True, help="output folder")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    if not 0 <= args.unwritten < ENTRIES:
        parser.error("--unwritten must leave at least one entry")
    table = draw_line_table(rng, args.unwritten)
    stream = draw_stream(rng, args.ticks, args.beams, args.unwritten, args.tail)
    outputs = expected_outputs(stream, table, args.beams, args.enable)
    os.makedirs(args.out, exist_ok=True)

    with open(os.path.join(args.out, "line_table.txt"), "w", encoding="ascii") as handle:
        for params in table:
            if params is None:
                handle.write("-1 -1 -1\n")
            else:
                handle.write(f"{params['window']} {params['eps']} {params['coh_en']}\n")

    with open(os.path.join(args.out, "stimulus.txt"), "w", encoding="ascii") as handle:
        for tick in stream:
            fields = " ".join(str(tick[field]) for field in TICK_FIELDS)
            sums = " ".join(f"{m & 0xFFFFFFFF:08x} {a & 0xFFFFFFFF:08x} {b & 0xFFFFFFFF:08x}"
                            for m, a, b in tick["sums"])
            handle.write(f"{fields} {sums}\n")

    with open(os.path.join(args.out, "expected.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{len(outputs)} {count_narrowing(stream)}\n")
        for output in outputs:
            fields = " ".join(str(output["tag"][field]) for field in TICK_FIELDS)
            mains = " ".join(f"{value & 0xFFFFFFFF:08x}" for value in output["main"])
            handle.write(f"{fields} {mains}\n")

    lines = sum(1 for tick in stream if tick["first"] and not tick["drop"])
    print(f"coh_model: {len(stream)} ticks, {lines} lines, {args.beams} beams, "
          f"enable {args.enable}, seed {args.seed}")


if __name__ == "__main__":
    main()
