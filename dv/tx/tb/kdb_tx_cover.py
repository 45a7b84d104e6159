"""Cover points of the transmit test plan."""

import os
from pathlib import Path

import yaml

GEOMETRIES = ("phased", "linear", "convex")
MODES = ("focused", "plane")
WAVEFORMS = ("pulse", "golay_a", "golay_b", "barker13", "chirp", "raw")
FILE_NAME = "cover.yml"

# Bins of each test, as the test plan lists them
PLAN = {
    "fire_time_random_events": [f"{geom}_{mode}" for geom in GEOMETRIES for mode in MODES] + [
        "steer_beyond_40_deg", "focus_within_10_mm", "sound_speed_below_1450",
        "sound_speed_above_1600", "partial_aperture", "position_above_0"],
    "timing_repeats_frames_minimum_pri": [
        "back_to_back_at_pri_512", "trigger_at_start", "trigger_at_pri_minus_1",
        "triggers_in_adjacent_cycles", "event_without_trigger", "repeated_event",
        "frame_start_words", "stop_after_run_cleared", "receive_only_event_with_trigger",
        "tx_active_held_across_a_start"],
    "coded_excitation_every_element": [f"waveform_{name}" for name in WAVEFORMS] + [
        "one_clock_runs_back_to_back", "clamp_run_inside_waveform", "run_of_1024_clocks",
        "sixty_four_runs_without_end_code"],
    "reset_mid_traffic_then_first_cycle_access": [
        "elements_driving_before_reset", "access_in_first_cycle_out_of_reset",
        "events_from_kept_descriptors"],
    "fault_pulse_ending_in_reset_and_fault_high_at_release": [
        "fault_ending_in_reset", "fault_high_at_release", "events_after_the_faults"],
}

HITS = {test: dict.fromkeys(bins, 0) for test, bins in PLAN.items()}


def record(test, points, optional=()):
    """Add one test's counts and rewrite the run's cover file, listing every bin of the plan.

    A test that stops before its count keeps its bins at zero, so make coverage reports them.
    Returns a problem when the counted names differ from the plan's.
    """
    expected = set(PLAN[test])
    counted = set(points) - set(optional)
    for name in expected & counted:
        HITS[test][name] += int(points[name])
    data = {f"tx.{name}": {"bins:_hits": dict(bins)} for name, bins in HITS.items()}
    Path(os.getcwd(), FILE_NAME).write_text(yaml.safe_dump(data, sort_keys=True))
    problems = []
    if counted != expected:
        problems.append(f"cover points of {test} differ from the plan: "
                        f"not counted {sorted(expected - counted)}, not in the plan {sorted(counted - expected)}")
    return problems
