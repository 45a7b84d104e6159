"""Reference model of the baseband, written from the interface specification.

Every step uses Python integers, so no intermediate value can wrap.
"""

import math

MIX_W = 18
CIC_OUT_W = 18
IQ_W = 16
SINE_ENTRIES = 1024
CIC_WIDTHS = (32, 46, 58)
FIR_TAPS = 31
FIR_RESET = [16384 if tap == 15 else 0 for tap in range(FIR_TAPS)]


def rnd(value, shift):
    """Round half up to ``shift`` fewer fraction bits."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


SATURATIONS = [0]


def sat(value, width):
    """Saturate to a signed width and count the values that were clipped."""
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    if value > high or value < low:
        SATURATIONS[0] += 1
    return min(max(value, low), high)


def fits(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


def _round_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


SINE_TABLE = [_round_away(32767 * math.sin(2 * math.pi * j / 4096)) for j in range(SINE_ENTRIES + 1)]


def sine(index):
    quadrant = (index >> 10) & 3
    entry = index & 1023
    if quadrant == 0:
        return SINE_TABLE[entry]
    if quadrant == 1:
        return SINE_TABLE[1024 - entry]
    if quadrant == 2:
        return -SINE_TABLE[entry]
    return -SINE_TABLE[1024 - entry]


def cosine(index):
    return sine((index + 1024) % 4096)


class Line:
    """One line as the baseband sees it.

    ``main[n][b]`` is the weighted main sum of output n and beam b, ``marks[n]``
    the mark of the period that carried output n.
    """

    def __init__(self, beams, gain_shift, decim, cic_shift, fir_bank, nco_inc, nco_phase, main, marks, drop=False):
        self.beams = beams
        self.gain_shift = gain_shift
        self.decim = decim
        self.cic_shift = cic_shift
        self.fir_bank = fir_bank
        self.nco_inc = nco_inc
        self.nco_phase = list(nco_phase)
        self.main = main
        self.marks = marks
        self.drop = drop

    @property
    def depth(self):
        return len(self.main)

    def instants(self):
        """Output indices of the decimation instants."""
        depth = self.depth
        result = [n for n in range(depth) if (n + 1) % self.decim == 0]
        if depth % self.decim != 0:
            result.append(depth - 1)
        return result

    def marked(self):
        return any(self.marks)


def baseband_beam(line, beam, coefs):
    """Return (I, Q) FIR outputs of one beam, one pair per decimation instant,
    and a record of the largest integrator magnitudes."""
    instants = set(line.instants())
    integ = [[0, 0, 0], [0, 0, 0]]
    comb = [[0, 0, 0], [0, 0, 0]]
    history = [[], []]
    outputs = []
    peaks = [0, 0, 0]
    for n in range(line.depth):
        x = sat(rnd(line.main[n][beam], line.gain_shift), MIX_W)
        theta = (line.nco_phase[beam] + n * line.nco_inc) % (1 << 32)
        index = ((theta + (1 << 19)) % (1 << 32)) >> 20
        mixed = (
            sat(rnd(x * cosine(index), 15), MIX_W),
            sat(rnd(-x * sine(index), 15), MIX_W),
        )
        for ch in range(2):
            integ[ch][0] += mixed[ch]
            integ[ch][1] += integ[ch][0]
            integ[ch][2] += integ[ch][1]
            for stage in range(3):
                peaks[stage] = max(peaks[stage], abs(integ[ch][stage]))
                assert fits(integ[ch][stage], CIC_WIDTHS[stage]), "model integrator exceeds its width"
        if n not in instants:
            continue
        pair = []
        for ch in range(2):
            value = integ[ch][2]
            c1 = value - comb[ch][0]
            c2 = c1 - comb[ch][1]
            c3 = c2 - comb[ch][2]
            comb[ch] = [value, c1, c2]
            z = sat(rnd(c3, line.cic_shift), CIC_OUT_W)
            history[ch].insert(0, z)
            acc = sum(coefs[tap] * history[ch][tap] for tap in range(min(FIR_TAPS, len(history[ch]))))
            pair.append(sat(rnd(acc, 16), IQ_W))
        outputs.append(tuple(pair))
    return outputs, peaks


def line_beats(line, coefs):
    """Stream beats of a line in order: (beam, I, Q, user, last, instant index)."""
    if line.drop:
        return [(beam, 0, 0, 0b11, 1, 0) for beam in range(line.beams)]
    per_beam = [baseband_beam(line, beam, coefs)[0] for beam in range(line.beams)]
    count = len(per_beam[0])
    mark = 1 if line.marked() else 0
    beats = []
    for j in range(count):
        last = 1 if j == count - 1 else 0
        for beam in range(line.beams):
            i_value, q_value = per_beam[beam][j]
            user = (1 if j == 0 else 0) | ((mark & last) << 1)
            beats.append((beam, i_value, q_value, user, last, j))
    return beats


# The FIFO holds 2,048 beats and the port four more ahead of it
OUTPUT_BEATS = 2048 + 4


class Stream:
    """Beats written to the output FIFO, with the counters of the Output
    stream section.

    ``room`` is the count of free places, or None while the port drains faster
    than beats arrive. Beats are (line, beam, I, Q, user, last, tick, regular).
    """

    def __init__(self):
        self.room = None
        self.beats = []
        self.owed = []
        self.owner = None
        self.released_owed = 0
        self.lines_out = 0
        self.lines_marked = 0
        self.lines_dropped = 0
        self.overflows = 0

    def _put(self, beat):
        if self.room is not None:
            if self.room == 0:
                return False
            self.room -= 1
        self.beats.append(beat)
        return True

    def add(self, index, line, beats):
        """Write the beats of one line in order, ``beats`` as above."""
        if self.owed:
            self.lines_dropped += 1
            return
        started = set()
        ended = set()
        for beat in beats:
            beam, last = beat[1], beat[5]
            if not self._put(beat):
                # A dropped line's terminations that do not fit are owed, without fifo_full
                if not line.drop:
                    self.overflows += 1
                self.owed = [(b, 0 if b in started else 1) for b in range(line.beams) if b not in ended]
                self.owner = (index, beat[6])
                return
            started.add(beam)
            if last:
                ended.add(beam)
        self.lines_out += 1
        if line.drop or line.marked():
            self.lines_marked += 1

    def hold(self):
        """Stop the port. The scenario holds it only while the FIFO is empty."""
        self.room = OUTPUT_BEATS

    def release(self):
        """Start the port again: owed terminations go first, in beam order."""
        self.room = None
        if not self.owed:
            return
        index, tick = self.owner
        for beam, first in self.owed:
            self._put((index, beam, 0, 0, 0b10 | first, 1, tick, 0))
            self.released_owed += 1
        self.owed = []
        self.lines_out += 1
        self.lines_marked += 1
