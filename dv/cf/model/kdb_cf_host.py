"""Kigoma-DBF color-flow host call."""

from dataclasses import dataclass, field
from math import log10

import numpy as np

import kdb_cf_model as km
from kdb_cf_model import rm

COEF_ONE = 1 << 14
COEF_MIN = -(1 << 15)
COEF_MAX = (1 << 15) - 1
DB_PER_OCTAVE = 10 * log10(2)


class HostError(RuntimeError):
    pass


# Filter matrices
def regression_matrix(n, order, m=None):
    """Rows of the projection onto the orthogonal complement of polynomials of
    the given order over n points, m consecutive rows centred in slow time."""
    if order < 0 or n - order - 1 < 2:
        raise HostError(f"regression of order {order} leaves fewer than 2 rows at N = {n}")
    rows = n - order - 1 if m is None else m
    t = np.arange(n, dtype=np.float64)
    t = (t - t.mean()) / max(1.0, t.std() * np.sqrt(n))
    basis = np.vander(t, order + 1, increasing=True)
    q, _ = np.linalg.qr(basis)
    projection = np.eye(n) - q @ q.T
    first = (n - rows) // 2
    return projection[first:first + rows]


def fir_matrix(n, taps, m=None):
    """Valid part of the convolution of the taps with n samples."""
    taps = np.asarray(taps, dtype=np.float64)
    rows = n - len(taps) + 1 if m is None else m
    if rows < 2 or rows > n - len(taps) + 1:
        raise HostError(f"{len(taps)} taps give no {rows} valid outputs at N = {n}")
    matrix = np.zeros((rows, n))
    for row in range(rows):
        for k, tap in enumerate(taps):
            matrix[row, row + len(taps) - 1 - k] = tap
    return matrix


def quantize(matrix):
    """Signed Q2.14 coefficients, rounded to nearest and saturated."""
    scaled = np.floor(np.asarray(matrix, dtype=np.float64) * COEF_ONE + 0.5)
    return np.clip(scaled, COEF_MIN, COEF_MAX).astype(np.int64)


def filter_matrix(n, spec, m=None):
    kind = spec[0]
    if kind == "regression":
        return regression_matrix(n, spec[1], m)
    if kind == "fir":
        return fir_matrix(n, spec[1], m)
    if kind == "matrix":
        matrix = np.asarray(spec[1], dtype=np.float64)
        if matrix.ndim != 2 or matrix.shape[1] != n:
            raise HostError(f"matrix of shape {matrix.shape} for N = {n}")
        if np.issubdtype(np.asarray(spec[1]).dtype, np.integer):
            return matrix / COEF_ONE
        return matrix
    raise HostError(f"unknown filter {kind}")


def threshold_from_db(power_db):
    """THRESHOLD word for a power in dB re 1 LSB², unsigned Q6.10 log2."""
    if power_db is None:
        return 0
    value = int(np.floor(power_db / DB_PER_OCTAVE * 1024 + 0.5))
    return max(0, min(0xFFFF, value))


@dataclass
class EnsembleSetup:
    settings: km.Settings
    matrix: np.ndarray
    coef: np.ndarray
    hold: int
    writes: list = field(default_factory=list)

    @property
    def float_matrix(self):
        return self.coef.astype(np.float64) / COEF_ONE


class CfHost:
    """Register writes of ensembles, through a bus with write(addr, value).

    A bus returns False for pslverr. The same writes drive the model (its
    own bus below) and a testbench, which queues them for APB.
    """

    def __init__(self, bus=None):
        self.bus = bus
        self.running = False
        self.page = 0
        self.shape = None

    def ensemble(self, n=8, m=None, beams=1, lines=1, gates=256, filter=("regression", 1),
                 window=1, power_db=None, hold=None, page=None, run=True):
        """Set up the next ensembles and return what was written."""
        matrix = filter_matrix(n, filter, m)
        rows = matrix.shape[0]
        coef = quantize(matrix)
        full = np.zeros((km.PAGE_ROWS, km.PAGE_ROWS), dtype=np.int64)
        full[:rows, :n] = coef
        threshold = threshold_from_db(power_db)
        settings = km.Settings(rounds=n, rows=rows, lines=lines, beams=beams, gates=gates,
                               window=window, threshold=threshold)
        shape = (n, rows, lines, beams, gates, window, hold)
        writes = []
        if self.running and shape != self.shape:
            raise HostError("the shape changes only while stopped: call stop() first")
        if self.running:
            target = 1 - self.page if page is None else page
        else:
            target = self.page if page is None else page
            writes.append((rm.address("SHAPE"), rm.pack("SHAPE", rounds=n, rows=rows,
                                                          lines=lines, beams=beams)))
            writes.append((rm.address("GATES"), rm.pack("GATES", gates=gates, window=window)))
            if hold is not None:
                writes.append((rm.address("HOLD"), rm.pack("HOLD", cycles=hold)))
        for column in range(km.PAGE_ROWS):
            for row in range(km.PAGE_ROWS):
                writes.append((rm.coef_address(target, row, column),
                               int(full[row, column]) & 0xFFFF))
        writes.append((rm.address("PAGE_SEL"), target))
        writes.append((rm.address("THRESHOLD"), threshold))
        if run and not self.running:
            writes.append((rm.address("CTRL"), 1))
        settings.page = target
        setup = EnsembleSetup(settings, matrix, full, hold if hold is not None else 1024, writes)
        self.page = target
        self.shape = shape
        self.running = self.running or run
        if self.bus is not None:
            self.apply(setup.writes)
        return setup

    def stop(self):
        self.running = False
        writes = [(rm.address("CTRL"), 0)]
        if self.bus is not None:
            self.apply(writes)
        return writes

    def apply(self, writes):
        for addr, value in writes:
            if self.bus.write(addr, value) is False:
                raise HostError(f"write 0x{value:08x} to 0x{addr:03x} refused")


class ModelBus:
    """The host's bus on a model, one access per call."""

    def __init__(self, model):
        self.model = model

    def write(self, addr, value):
        return not self.model.access(addr, True, value).error

    def read(self, addr):
        return self.model.access(addr, False).rdata
