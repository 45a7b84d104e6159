"""Cover points of the top-level test plan."""

from cocotb_coverage.coverage import CoverPoint, coverage_db

from kdb_env import FLAG_BITS

GEOMETRIES = ["phased", "linear", "convex"]
FLAGS_REACHABLE = ["trig_empty", "trig_full", "abort", "spacing", "clamp", "saturate", "fifo_full",
                   "line_drop"]
MEETINGS = ["flag set and clear", "counter and read", "table write and release",
            "table write and free"]


@CoverPoint("top.line.beams", xf=lambda args: args["beams"], bins=["one", "all built"])
@CoverPoint("top.line.decim", xf=lambda args: args["decim"], bins=[2, 4, 8, 16])
@CoverPoint("top.line.k", xf=lambda args: args["k"], bins=[8, 9, 10])
@CoverPoint("top.line.geometry", xf=lambda args: args["geom"], bins=GEOMETRIES)
@CoverPoint("top.line.aperture", xf=lambda args: args["aperture"], bins=["fnum", "fixed"])
@CoverPoint("top.line.coherence", xf=lambda args: args["coh"], bins=[0, 4, 16, 32])
def sample_line(args):
    """Sample one pushed line."""


@CoverPoint("top.flags", xf=lambda name: name, bins=FLAGS_REACHABLE)
def sample_flag(name):
    """Sample one flag seen set."""


@CoverPoint("top.stream.tready", xf=lambda mode: mode, bins=["high", "random", "held low"])
def sample_tready(mode):
    """Sample the backpressure used for a stream."""


@CoverPoint("top.meeting", xf=lambda kind, offset: (kind, offset),
            bins=[(kind, offset) for kind in MEETINGS for offset in (-1, 0, 1)])
def sample_meeting(kind, offset):
    """Sample an access placed offset cycles from the cycle in which a trigger takes effect."""


def line_args_seen(line_args, beams, built):
    coh = 0
    if line_args.get("coh_en", line_args.get("dax") is not None) and line_args.get("dax") is not None:
        coh = line_args.get("coh_window", 16)
    beams = "one" if beams == 1 else ("all built" if beams == built else "some")
    sample_line({"beams": beams, "decim": line_args.get("decim", 4), "k": line_args.get("k", 10),
                 "geom": line_args.get("geom", "phased"),
                 "aperture": "fixed" if line_args.get("aperture_mm") else "fnum", "coh": coh})


def flags_seen(value):
    for name, bit in FLAG_BITS.items():
        if (value >> bit) & 1 and name in FLAGS_REACHABLE:
            sample_flag(name)


def report(log, path=None):
    """Log every cover point and return the names of those not fully hit."""
    missing = []
    for name in sorted(coverage_db):
        item = coverage_db[name]
        if not isinstance(item, CoverPoint):
            continue
        hits = item.detailed_coverage
        empty = [str(bin_name) for bin_name, count in hits.items() if count == 0]
        log.info("cover %s: %d of %d bins hit%s", name, len(hits) - len(empty), len(hits),
                 f", missing {', '.join(empty)}" if empty else "")
        if empty:
            missing.append(f"{name}: {', '.join(empty)}")
    if path:
        coverage_db.export_to_yaml(filename=str(path))
    return missing
