#!/usr/bin/env python3
"""Write the stimulus and expected beats of every baseband scenario.

Each scenario folder holds cfg.txt (stream ready pattern and check mode),
stim.txt (table writes and period ticks) and exp.txt (expected beats and
event counts), all computed by bb_model from the specification.
"""

import argparse
import os
import random
import sys

import bb_model as model

ENTRIES = 8
MAX_BEAMS = 4
FULL_SCALE = (1 << 17) - 1

# Check modes of the testbench
EXACT = 0
OVERFLOW = 1
DISABLED = 2
RESET = 3

# Ready patterns of the testbench
READY_HIGH = 0
READY_RANDOM = 1
READY_HOLD = 2
READY_STIM = 3


class Scenario:
    def __init__(self, name, period, ready_mode=READY_HIGH, ready_low_pct=0, hold=(0, 0), check=EXACT):
        self.name = name
        self.period = period
        self.ready_mode = ready_mode
        self.ready_low_pct = ready_low_pct
        self.hold = hold
        self.check = check
        self.coefs = [list(model.FIR_RESET), list(model.FIR_RESET)]
        self.coef_writes = []
        self.items = []

    def set_bank(self, bank, values):
        self.coefs[bank] = list(values)
        for tap, value in enumerate(values):
            self.coef_writes.append((bank, tap, value))

    def add_line(self, line):
        self.items.append(("line", line))

    def add_idle(self, periods):
        self.items.append(("idle", periods))

    def set_ready(self, ready):
        self.items.append(("ready", ready))


def random_line(rng, depth, decim, beams, mark_rate=0.0, spike_rate=0.01):
    gain_shift = rng.randrange(0, 16)
    cic_shift = min(31, max(0, 3 * (decim - 1).bit_length() + rng.randrange(-1, 3)))
    scale = 1 << (16 + gain_shift)
    main = []
    for _ in range(depth):
        row = []
        for _ in range(MAX_BEAMS):
            if rng.random() < spike_rate:
                value = rng.randrange(-(1 << 31), 1 << 31)
            else:
                value = rng.randrange(-scale, scale)
            row.append(value)
        main.append(row)
    marks = [1 if rng.random() < mark_rate else 0 for _ in range(depth)]
    return model.Line(
        beams=beams,
        gain_shift=gain_shift,
        decim=decim,
        cic_shift=cic_shift,
        fir_bank=rng.randrange(2),
        nco_inc=rng.randrange(1 << 32),
        nco_phase=[rng.randrange(1 << 32) for _ in range(MAX_BEAMS)],
        main=main,
        marks=marks,
    )


def drop_line(beams):
    return model.Line(beams, 0, 2, 0, 0, 0, [0] * MAX_BEAMS, [[0] * MAX_BEAMS], [1], drop=True)


def random_coefs(rng, peak):
    return [rng.randrange(-peak, peak) for _ in range(model.FIR_TAPS)]


def write_scenario(root, scen):
    folder = os.path.join(root, scen.name)
    os.makedirs(folder, exist_ok=True)
    stream = model.Stream()
    model.SATURATIONS[0] = 0
    with open(os.path.join(folder, "cfg.txt"), "w") as cfg:
        cfg.write(f"{scen.ready_mode} {scen.ready_low_pct} {scen.hold[0]} {scen.hold[1]} {scen.check}\n")
    with open(os.path.join(folder, "stim.txt"), "w") as stim, open(os.path.join(folder, "exp.txt"), "w") as exp:
        for bank, tap, value in scen.coef_writes:
            stim.write(f"C {bank} {tap} {value & 0xFFFF}\n")
        for bank in range(2):
            for tap in range(model.FIR_TAPS):
                stim.write(f"R {bank} {tap} {scen.coefs[bank][tap] & 0xFFFF}\n")
        tick = 0
        entry = 0
        line_index = 0
        for kind, item in scen.items:
            if kind == "idle":
                for _ in range(item):
                    stim.write(f"T {scen.period} 0 0 0 0 0 0 0 0 0 0 0\n")
                    tick += 1
                continue
            if kind == "ready":
                stim.write(f"Y {item}\n")
                if item:
                    stream.release()
                else:
                    stream.hold()
                continue
            line = item
            phases = " ".join(str(p) for p in line.nco_phase)
            stim.write(
                f"L {entry} {line.beams} {line.gain_shift} {line.decim} {line.cic_shift} "
                f"{line.fir_bank} {line.nco_inc} {phases}\n"
            )
            first_tick = tick
            for n in range(line.depth):
                first = 1 if n == 0 else 0
                last = 1 if n == line.depth - 1 else 0
                mains = " ".join(str(v) for v in line.main[n])
                drop = 1 if line.drop else 0
                stim.write(
                    f"T {scen.period} 1 {first} {last} {drop} {line.marks[n]} {entry} {n} {mains}\n"
                )
                if n == 0:
                    stim.write(f"X {entry}\n")
                tick += 1
            instants = line.instants()
            beats = []
            for beam, i_value, q_value, user, last, j in model.line_beats(line, scen.coefs[line.fir_bank]):
                n = 0 if line.drop else instants[j]
                regular = 0 if line.drop else int((n + 1) % line.decim == 0)
                beats.append((line_index, beam, i_value, q_value, user, last, first_tick + n, regular))
            # The overflow scenarios check structure against every line in full
            if scen.check == OVERFLOW:
                stream.beats.extend(beats)
                stream.lines_out += 1
                stream.lines_marked += 1 if line.drop or line.marked() else 0
            else:
                stream.add(line_index, line, beats)
            line_index += 1
            entry = (entry + 1) % ENTRIES
        stim.write("E\n")
        for index, beam, i_value, q_value, user, last, beat_tick, regular in stream.beats:
            exp.write(
                f"B {index} {beam} {i_value & 0xFFFF} {q_value & 0xFFFF} {user} {last} {beat_tick} {regular}\n"
            )
        exp.write(
            f"S {stream.lines_out} {stream.lines_marked} {stream.lines_dropped} {len(stream.beats)} "
            f"{model.SATURATIONS[0]} {stream.overflows} {stream.released_owed}\n"
        )
    print(
        f"scenario {scen.name}: {len(scen.items)} items, {len(stream.beats)} beats, "
        f"{stream.lines_dropped} lines dropped whole, {stream.overflows} overflows"
    )


def build(seed):
    rng = random.Random(seed)
    scenarios = []

    # Random lines at several decimations and beam counts, stream always ready
    scen = Scenario("random", period=8)
    scen.set_bank(1, random_coefs(rng, 4096))
    for decim, beams in [(2, 4), (3, 1), (5, 2), (16, 3), (7, 4), (2, 2)]:
        scen.add_line(random_line(rng, rng.randrange(300, 420), decim, beams, mark_rate=0.002))
        if rng.random() < 0.5:
            scen.add_idle(rng.randrange(1, 4))
    scen.add_line(drop_line(3))
    scen.add_line(random_line(rng, 520, 16, 4))
    scenarios.append(scen)

    # Odd depths at decimation 2 and the shortest period: a tail instant follows
    # one period after the previous instant, then a drop turn and a new line
    scen = Scenario("tail", period=8)
    scen.set_bank(0, random_coefs(rng, 2048))
    for depth in (257, 301, 256, 263):
        scen.add_line(random_line(rng, depth, 2, 4))
    scen.add_line(drop_line(4))
    scen.add_line(random_line(rng, 259, 2, 4))
    scen.add_line(random_line(rng, 260, 3, 4))
    scenarios.append(scen)

    # Backpressure with tready low at random
    scen = Scenario("backpressure", period=9, ready_mode=READY_RANDOM, ready_low_pct=60)
    scen.set_bank(1, random_coefs(rng, 8192))
    for decim, beams in [(2, 4), (4, 3), (2, 1), (9, 4)]:
        scen.add_line(random_line(rng, rng.randrange(256, 330), decim, beams, mark_rate=0.003))
    scenarios.append(scen)

    # Overflow: tready held low across several lines, then released
    # Random coefficients in both banks give every line a distinct first beat,
    # which is how the testbench tells delivered lines apart
    scen = Scenario("overflow", period=8, ready_mode=READY_HOLD, hold=(0, 20000), check=OVERFLOW)
    scen.set_bank(0, random_coefs(rng, 8192))
    scen.set_bank(1, random_coefs(rng, 8192))
    for index in range(13):
        scen.add_line(random_line(rng, 256 + (index % 3), 2, 4))
        if index == 6:
            scen.add_line(drop_line(4))
    scenarios.append(scen)

    # Overflow inside a line's first instant: 2,050 beats fill all but two places,
    # so the next four-beam line writes two first beats and owes two terminations
    # that are also first beats
    scen = Scenario("overflow_edge", period=8, ready_mode=READY_HOLD, hold=(0, 14000), check=OVERFLOW)
    scen.set_bank(0, random_coefs(rng, 8192))
    scen.set_bank(1, random_coefs(rng, 8192))
    scen.add_line(random_line(rng, 16, 16, 2))
    for index in range(8):
        scen.add_line(random_line(rng, 256, 2, 4))
    scenarios.append(scen)

    # Overflow inside a line's last instant: beams 0 and 1 end normally, beams 2
    # and 3 owe terminations
    scen = Scenario("overflow_last", period=8, ready_mode=READY_HOLD, hold=(0, 12000), check=OVERFLOW)
    scen.set_bank(0, random_coefs(rng, 8192))
    scen.set_bank(1, random_coefs(rng, 8192))
    scen.add_line(random_line(rng, 16, 16, 2))
    for index in range(3):
        scen.add_line(random_line(rng, 256, 2, 4))
    for index in range(4):
        scen.add_line(random_line(rng, 258, 2, 4))
    scenarios.append(scen)

    # A slice that is not terminal keeps the stream and the events quiet
    scen = Scenario("disabled", period=8, check=DISABLED)
    for decim, beams in [(2, 4), (3, 2)]:
        scen.add_line(random_line(rng, 300, decim, beams, spike_rate=0.05))
    scenarios.append(scen)

    # Reset with beats in flight, after bank 0 was rewritten
    scen = Scenario("reset_mid", period=8, ready_mode=READY_RANDOM, ready_low_pct=70, hold=(2500, 0), check=RESET)
    scen.set_bank(0, random_coefs(rng, 4096))
    for decim in (2, 2):
        scen.add_line(random_line(rng, 400, decim, 4))
    scenarios.append(scen)

    # Full-scale DC over the longest line, positive at R = 2, negative at R = 16,
    # with the k = 20, 20 MHz case: nco_inc = 0 and a phase that keeps cos at full scale
    scen = Scenario("dc_full_scale", period=20)
    for decim, level, cic_shift in [(2, FULL_SCALE, 3), (16, -FULL_SCALE - 1, 12)]:
        depth = 16384
        line = model.Line(
            beams=4,
            gain_shift=0,
            decim=decim,
            cic_shift=cic_shift,
            fir_bank=0,
            nco_inc=0,
            nco_phase=[0, 0x000FFFFF, 0, 0x000ABCDE],
            main=[[level] * MAX_BEAMS for _ in range(depth)],
            marks=[0] * depth,
        )
        peaks = model.baseband_beam(line, 0, model.FIR_RESET)[1]
        print(f"dc R={decim}: integrator peaks {peaks[0]:#x} {peaks[1]:#x} {peaks[2]:#x}")
        scen.add_line(line)
    scenarios.append(scen)

    # Dropped lines back to back behind a line whose last instant follows the
    # previous one by a period, so the second turn reaches the writer while the
    # first one's terminations are still being written
    scen = Scenario("drop_pair", period=8)
    scen.set_bank(0, random_coefs(rng, 2048))
    scen.add_line(random_line(rng, 265, 11, 4))
    scen.add_line(drop_line(4))
    scen.add_line(drop_line(4))
    scen.add_line(random_line(rng, 300, 11, 4))
    scen.add_line(random_line(rng, 257, 2, 4))
    scen.add_line(drop_line(4))
    scen.add_line(drop_line(4))
    scen.add_line(drop_line(4))
    scen.add_line(random_line(rng, 259, 2, 4))
    scen.add_line(random_line(rng, 266, 5, 4))
    scen.add_line(drop_line(4))
    scen.add_line(drop_line(2))
    scen.add_line(random_line(rng, 256, 3, 4))
    scenarios.append(scen)

    # Dropped lines that meet a full FIFO with tready low: 2,050 beats leave room
    # for two of the four terminations, then 2,052 beats leave room for none.
    # The terminations that do not fit are owed, and the lines that follow
    # while they are owed are dropped whole.
    scen = Scenario("drop_owed", period=8, ready_mode=READY_STIM)
    scen.set_bank(1, random_coefs(rng, 8192))
    scen.set_ready(0)
    scen.add_line(random_line(rng, 16, 16, 2))
    scen.add_line(random_line(rng, 1024, 2, 4))
    scen.add_line(drop_line(4))
    scen.add_line(drop_line(3))
    scen.add_line(random_line(rng, 256, 2, 4))
    scen.add_idle(8)
    scen.set_ready(1)
    scen.add_idle(4)
    scen.add_line(random_line(rng, 300, 4, 4))
    scen.add_idle(300)
    scen.set_ready(0)
    scen.add_line(random_line(rng, 1026, 2, 4))
    scen.add_line(drop_line(4))
    scen.add_idle(8)
    scen.set_ready(1)
    scen.add_idle(4)
    scen.add_line(drop_line(4))
    scen.add_line(random_line(rng, 260, 2, 4))
    scenarios.append(scen)

    # A real overflow with tready low, inside a regular instant and then inside
    # a line's last instant, followed by a dropped line and a line that both
    # find the terminations owed
    scen = Scenario("overflow_drop", period=8, ready_mode=READY_STIM)
    scen.set_bank(0, random_coefs(rng, 8192))
    scen.set_ready(0)
    scen.add_line(random_line(rng, 16, 16, 2))
    scen.add_line(random_line(rng, 1030, 2, 4))
    scen.add_line(drop_line(4))
    scen.add_idle(8)
    scen.set_ready(1)
    scen.add_idle(4)
    scen.add_line(random_line(rng, 280, 7, 4))
    scen.add_idle(300)
    scen.set_ready(0)
    scen.add_line(random_line(rng, 16, 16, 2))
    scen.add_line(random_line(rng, 1025, 2, 4))
    scen.add_line(drop_line(4))
    scen.add_line(random_line(rng, 256, 2, 4))
    scen.add_idle(8)
    scen.set_ready(1)
    scen.add_idle(4)
    scen.add_line(random_line(rng, 261, 2, 4))
    scenarios.append(scen)
    return scenarios


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()
    names = []
    for scen in build(args.seed):
        if args.only and scen.name not in args.only:
            continue
        write_scenario(args.out, scen)
        names.append(scen.name)
    with open(os.path.join(args.out, "index.txt"), "w") as index:
        for name in names:
            index.write(name + "\n")
    print(f"wrote {len(names)} scenarios", file=sys.stderr)


if __name__ == "__main__":
    main()
