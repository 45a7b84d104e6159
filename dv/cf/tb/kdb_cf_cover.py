"""Cover points of the color-flow test plan."""

import os
from pathlib import Path

from cocotb_coverage.coverage import CoverPoint, coverage_db

ERROR_ROWS = ["marked_line", "short_line", "long_line", "closed", "no_start", "tid", "lost",
              "stopped", "idle_beat", "settings", "page"]
HANDOVER = ["free", "held", "lost"]


def _range(value, edges):
    """Name of the bin of value: edges is a list of (name, low, high)."""
    for name, low, high in edges:
        if low <= value <= high:
            return name
    return None


@CoverPoint("cf.settings.rounds", xf=lambda s: _range(s.rounds, [("2", 2, 2), ("3-8", 3, 8),
                                                                ("9-15", 9, 15), ("16", 16, 16)]),
            bins=["2", "3-8", "9-15", "16"])
@CoverPoint("cf.settings.rows", xf=lambda s: "2" if s.rows == 2 else ("N" if s.rows == s.rounds
                                                                      else "between"),
            bins=["2", "between", "N"])
@CoverPoint("cf.settings.lines", xf=lambda s: _range(s.lines, [("1", 1, 1), ("2-7", 2, 7),
                                                              ("8", 8, 8)]),
            bins=["1", "2-7", "8"])
@CoverPoint("cf.settings.beams", xf=lambda s: s.beams, bins=[1, 2, 3, 4])
@CoverPoint("cf.settings.gates", xf=lambda s: _range(s.gates, [("8", 8, 8), ("9-255", 9, 255),
                                                              ("256-1023", 256, 1023),
                                                              ("1024", 1024, 1024)]),
            bins=["8", "9-255", "256-1023", "1024"])
@CoverPoint("cf.settings.window", xf=lambda s: s.window, bins=list(range(1, 9)))
@CoverPoint("cf.settings.capacity", xf=lambda s: "full" if s.beats == 16384 else "below",
            bins=["full", "below"])
def sample_settings(settings):
    """Sample the settings of one delivered ensemble."""


@CoverPoint("cf.error_rows", xf=lambda name: name, bins=ERROR_ROWS)
def sample_error(name):
    """Sample a flag seen set by a test."""


@CoverPoint("cf.handover", xf=lambda kind: kind, bins=HANDOVER)
def sample_handover(kind):
    """Sample how an ensemble found its buffer."""


@CoverPoint("cf.backpressure", xf=lambda mode: mode, bins=["high", "random", "low"])
def sample_ready(mode):
    """Sample the m_axis_tready rule of a stream."""


@CoverPoint("cf.input_gaps", xf=lambda mode: mode, bins=["full", "half", "random"])
def sample_gaps(mode):
    """Sample the s_axis_tvalid rule of a stream."""


def sample_model(model):
    """Sample what a replayed model saw: settings, flags and handovers."""
    for ens in model.ensembles:
        if ens.kept and ens.out_end > ens.out_start:
            sample_settings(ens.settings)
    flags = model.flags_seen
    names = [entry for entry in ERROR_ROWS]
    import kdb_cf_model as km
    for name in names:
        if flags >> km.FLAG[name] & 1:
            sample_error(name)
    for item in model.holds:
        if not item["kept"]:
            sample_handover("lost")
        elif item["waited"]:
            sample_handover("held")
        else:
            sample_handover("free")


def export(log=None):
    """Write the cover points to the run folder and log them."""
    folder = Path(os.environ.get("KDB_BUILD", "."))
    coverage_db.export_to_yaml(filename=str(folder / "cover.yml"))
    if log is None:
        return
    for name in sorted(coverage_db):
        item = coverage_db[name]
        if not isinstance(item, CoverPoint):
            continue
        hits = item.detailed_coverage
        empty = [str(key) for key, count in hits.items() if count == 0]
        log.info("cf: cover %s: %d of %d bins%s", name, len(hits) - len(empty), len(hits),
                 f", missing {', '.join(empty)}" if empty else "")
