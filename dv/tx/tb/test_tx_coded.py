"""Coded excitation: pulse, Golay pair, Barker 13 and chirp on every element."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import kdb_tx_model as km
from kdb_tx_env import TxEnv, cover_check, level_runs, model_check, report, start_cycles
from kdb_tx_host import TxHost

GOLAY_CHIPS = 8
CARRIER_MHZ = 5.0
CHIP_CLOCKS = 80
GOLAY_ELEMENT = 21


def raw_runs():
    """64 runs, no end code: one-clock runs, clamp runs and a 1,024-clock run."""
    levels = [km.LEVEL_POS, km.LEVEL_NEG, km.LEVEL_POS, km.LEVEL_CLAMP, km.LEVEL_NEG]
    lengths = [1] * 12 + [1024] + [1, 2, 3, 5, 8] * 10 + [2]
    return [levels[run % len(levels)] << 10 | (length - 1) for run, length in enumerate(lengths)]


def host_levels(words):
    runs, _ = km.waveform_runs(words + [km.LEVEL_END << 10])
    return [level for level, length in runs for _ in range(length)]


def signed(levels):
    return np.array([{0: 0, 1: 1, 2: -1, 3: 0}[level] for level in levels], dtype=np.int64)


def check_waveforms(say, log, starts, plays, times_of):
    """Every element plays its waveform exactly from its first clock."""
    problems = []
    checked = 0
    for number, (start, (name, levels, setup)) in enumerate(zip(starts, plays)):
        times, active = times_of(setup)
        for element in range(64):
            trace = log.elements[element]
            first = next((cycle for cycle, level in trace if cycle >= start and level), None)
            if not active[element]:
                if first is not None and first < start + setup.fields["pri"]:
                    problems.append(f"{name}: element {element} off the aperture drives in cycle {first}")
                continue
            if first is None:
                problems.append(f"{name}: element {element} never drives")
                continue
            seen = level_runs(trace, first, len(levels) + 1)
            checked += 1
            if seen[:-1] != levels or seen[-1] != 0:
                where = next((i for i, (a, b) in enumerate(zip(seen, levels + [0])) if a != b), None)
                problems.append(f"{name}: element {element} from cycle {first}, clock {where} "
                                f"of the waveform: expected level {(levels + [0])[where]}, seen {seen[where]}")
    say(f"{checked} element waveforms compared with the host's runs")
    return problems


def golay_sidelobes(say, log, starts, plays):
    """Summed autocorrelation of one element's Golay A and B outputs."""
    total = None
    for start, (name, levels, _) in zip(starts, plays):
        if name not in ("golay_a", "golay_b"):
            continue
        trace = log.elements[GOLAY_ELEMENT]
        first = next(cycle for cycle, level in trace if cycle >= start and level)
        values = signed(level_runs(trace, first, len(levels)))
        correlation = np.correlate(values, values, mode="full")
        total = correlation if total is None else total + correlation
    centre = len(total) // 2
    lags = np.abs(np.arange(len(total)) - centre)
    sidelobes = total[lags >= CHIP_CLOCKS]
    peak = int(total[centre])
    worst = int(np.max(np.abs(sidelobes)))
    say(f"Golay pair on element {GOLAY_ELEMENT}: main lobe {peak}, largest sidelobe {worst} "
        f"over {sidelobes.size} lags")
    problems = []
    if peak != 2 * GOLAY_CHIPS * CHIP_CLOCKS:
        problems.append(f"Golay main lobe {peak}, expected {2 * GOLAY_CHIPS * CHIP_CLOCKS}")
    if worst != 0:
        lag = int(np.flatnonzero(np.abs(total) == worst)[0]) - centre
        problems.append(f"Golay summed autocorrelation {worst} at lag {lag}, expected 0 off the main lobe")
    return problems


@cocotb.test(timeout_time=200, timeout_unit="us")
async def coded_excitation_every_element(dut):
    """Pulse, Golay A and B, Barker 13, then a chirp, steered so every element has its own delay."""
    say = dut._log.info
    env = TxEnv(dut)
    await env.start()
    host = TxHost(env.bus)
    probe = dict(geom="linear", pitch_mm=0.3, elements=64, c_mps=1540.0, mode="plane")
    kinds = [("pulse", CARRIER_MHZ, 3), ("golay_a", CARRIER_MHZ, GOLAY_CHIPS),
             ("golay_b", CARRIER_MHZ, GOLAY_CHIPS), ("barker13", CARRIER_MHZ, 1)]
    plays = []
    for index, (kind, f_mhz, cycles) in enumerate(kinds):
        words = host.waveform(index, kind, f_mhz=f_mhz, cycles=cycles)
        setup = host.event(**probe, steer_deg=-12.0 + 7.0 * index, waveform=index, index=index,
                           last_in_frame=(index == len(kinds) - 1), trigger_us=0.25)
        plays.append((kind, host_levels(words), setup))
    host.run(frames=1)
    await env.drain()
    first = env.cycle()
    say(f"pulse, Golay A and B and Barker 13 from cycle {first}")
    await ClockCycles(dut.clk, sum(p[2].fields["pri"] for p in plays) + 1000)

    # Play a chirp and 64 raw runs without an end code in a second run
    words = host.waveform(0, "chirp", f_mhz=(3.0, 7.0), cycles=10)
    raw = raw_runs()
    host.waveform(1, words=raw)
    chirp = host.event(**probe, steer_deg=20.0, waveform=0, index=7, last_in_frame=False)
    odd = host.event(**probe, steer_deg=-30.0, waveform=1, index=8, last_in_frame=True)
    host.run(frame_first=7, frames=1)
    await env.drain()
    say(f"chirp and raw runs from cycle {env.cycle()}")
    await ClockCycles(dut.clk, chirp.fields["pri"] + odd.fields["pri"] + 1000)
    plays.append(("chirp", host_levels(words), chirp))
    plays.append(("raw", host_levels(raw), odd))

    # Check the outputs
    log = await env.port_log()
    starts = [cycle for cycle in start_cycles(log) if cycle >= first]
    problems = []
    if len(starts) != len(plays):
        problems.append(f"{len(starts)} events started, expected {len(plays)}")
    problems += check_waveforms(say, log, starts, plays, lambda setup: setup.instance_times(0))
    problems += golay_sidelobes(say, log, starts, plays)
    _, differences = model_check(log, say)

    # Count cover points
    raw_lengths = [length for _, length in km.waveform_runs(raw)[0]]
    raw_levels = [level for level, _ in km.waveform_runs(raw)[0]]
    points = {f"waveform_{name}": int(any(setup.active.any() for n, _, setup in plays if n == name))
              for name in ("pulse", "golay_a", "golay_b", "barker13", "chirp", "raw")}
    points.update({
        "one_clock_runs_back_to_back": sum(1 for a, b in zip(raw_lengths, raw_lengths[1:]) if a == b == 1),
        "clamp_run_inside_waveform": raw_levels[1:].count(km.LEVEL_CLAMP),
        "run_of_1024_clocks": raw_lengths.count(1024),
        "sixty_four_runs_without_end_code": int(len(raw_lengths) == km.RUNS),
    })
    problems += cover_check(say, "coded_excitation_every_element", points)
    report(say, "ports against the model", differences)
    report(say, "waveforms", problems)
    assert not problems and not differences
