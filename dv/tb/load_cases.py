#!/usr/bin/env python3
# =============================================================================
# load_cases.py
# Writes the full-load and report latency cases
# =============================================================================

import argparse
import math
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from ftr_model import expect  # noqa: E402
from ftr_model.case import Arrival, Case  # noqa: E402

# =============================================================================
# Constants
# =============================================================================

GENERATOR = "dv/tb/load_cases.py"
MINISLOT_TICKS = 64
REPORT_LIMIT = 512
TAIL_SAMPLES = 8
GRANT_LEAD_SAMPLES = 1024
FIRST_BURST_SAMPLE = 200

# Full load: 15 grants of 64 symbols per channel, about 200 us at k = 1
LOAD_CHANNELS = 32
LOAD_GRANTS = 15
LOAD_LENGTH = 64
LOAD_OFFSET_SYMBOLS = 2.0
STAGGER_TICKS = 4.5
STAGGER_FIRST_TICKS = -64

# A 72-symbol grant spacing is off the 32-symbol minislot grid at k = 1. The
# pattern below spaces grants by 64, 64, 64 and 96 symbols, which keeps one
# grant per 72 symbols on average.
LOAD_SPACING_MINISLOTS = (2, 2, 2, 3)

# Report latency shapes
LATENCY_LENGTHS = (33, 40, 48, 64, 256)
LATENCY_WINDOWS = (4, 8)
LATENCY_GRANTS = 3
LATENCY_GAP_SYMBOLS = 64
LANE_CHANNELS = tuple(range(0, 32, 2))
EMPTY_LENGTH = 33
EMPTY_WINDOW = 4

# =============================================================================
# Grants
# =============================================================================


def add_grant(case, channel, tag, minislot, length, profile, offset_ticks, phase, sent=True):
    """Data grant on a minislot, offered GRANT_LEAD_SAMPLES ahead of its start."""
    period = 1 << (case.regs.profiles[profile].k - 1)
    first = case.first_instant(channel)
    sample = (minislot * MINISLOT_TICKS - first) // period
    offer = max(2, sample - GRANT_LEAD_SAMPLES)
    arrivals = [Arrival(offset_ticks, phase=phase)] if sent else []
    slot = case.grant(channel, tag, sample, length, expect.CLASS_DATA, profile,
                      arrivals=arrivals, offer=offer)
    slot.grant.minislot = minislot
    return slot


def first_minislot(case, channel):
    return math.ceil((case.first_instant(channel) + FIRST_BURST_SAMPLE) / MINISLOT_TICKS)


# =============================================================================
# Report deadlines
# =============================================================================

# The last window position and the 62 filtered samples that it spans
WINDOW_TAIL_SAMPLES = 8 - 1 + 62
CLOSE_FIXED_CYCLES = 120 + 170
ROUND_TRIP_CYCLES = 22
SECOND_ESTIMATE_CYCLES = 30
LANE_CHANNELS_MAX = 16

# At k >= 3 the last symbol reads ring samples up to four sample periods past
# the burst's last sample. A grant shorter than PRE_LENGTH is allowed six, and
# one more cycle after its window's close.
SLOW_READ_CYCLES = 150
SHORT_READ_CYCLES = 225
SHORT_CLOSE_CYCLES = 1
SLOW_FIXED_CYCLES = 170


def last_sample_cycle(case, slot):
    """Case cycle of the burst's last sample, 8 samples after its last symbol."""
    period = 1 << (case.regs.profiles[slot.grant.profile].k - 1)
    offset = slot.arrivals[0].offset if slot.arrivals else 0.0
    last_symbol = slot.x + offset / period + 2 * (slot.grant.length - 1)
    index = math.ceil(last_symbol + TAIL_SAMPLES - 1e-9)
    return case.sample_cycle(slot.grant.channel, index)


def close_cycle(case, slot):
    """Case cycle of the window's close, the last sample the last position needs."""
    return case.sample_cycle(slot.grant.channel, slot.span[1] + WINDOW_TAIL_SAMPLES)


def close_allowance(length, pre_length, lane_load, found):
    """T_close of a burst with n grants in progress on its lane."""
    preamble = min(pre_length, length)
    start = 2 * min(preamble // 2, 16)
    first_loop = preamble if pre_length >= 2 or not found else 0
    held = max(first_loop - 1, 0)
    second_estimate = 0
    if found and first_loop >= 2 and length > first_loop:
        second_estimate = SECOND_ESTIMATE_CYCLES
    rate = max(3.0, 1.15 * lane_load)
    return math.ceil(CLOSE_FIXED_CYCLES + rate * (start + held)
                     + ROUND_TRIP_CYCLES * (length - held) + second_estimate)


def after_last_sample(k, length, pre_length):
    """Cycles after the burst's last sample that the report latency table allows."""
    if k <= 2:
        return REPORT_LIMIT
    period = 1 << (k - 1)
    if length >= pre_length:
        return math.ceil(SLOW_READ_CYCLES * period + SLOW_FIXED_CYCLES)
    return math.ceil(SHORT_READ_CYCLES * period + SLOW_FIXED_CYCLES)


def shape_report_by(case, slot, lane_load, found):
    """Report-by cycle of a data burst, from the specification's report latency table."""
    profile = case.regs.profiles[slot.grant.profile]
    allowance = close_allowance(slot.grant.length, profile.pre_length, lane_load, found)
    if profile.k >= 3 and slot.grant.length < profile.pre_length:
        allowance += SHORT_CLOSE_CYCLES
    after = after_last_sample(profile.k, slot.grant.length, profile.pre_length)
    return max(close_cycle(case, slot) + allowance, last_sample_cycle(case, slot) + after)


def write_expect(case, folder):
    """expect.txt with the report-by and last-sample cycles of every demodulated grant."""
    header = f"# {case.generator} {case.name}"
    lines = [header, "# channel tag flags mask offset offset_tol symbols report_by last_sample"]
    for slot, report in zip(case.port_order(), case.reports()):
        line = report.line()
        found = bool(report.flags & expect.FOUND)
        if found or (report.symbols > 0 and case.lane_load is not None):
            last = last_sample_cycle(case, slot)
            due = last + REPORT_LIMIT
            if case.lane_load is not None:
                due = shape_report_by(case, slot, case.lane_load, found)
            line += f" {due} {last}"
        lines.append(line)
    (folder / "expect.txt").write_text("\n".join(lines) + "\n")

    # Soft-symbol values are left to the other top-level tests
    (folder / "symbols.txt").write_text(header + "\n# channel tag n i q tol\n")


# =============================================================================
# Cases
# =============================================================================


def full_load(name, staggered, seed):
    case = Case(name, seed=seed, generator=GENERATOR)
    case.profile(0, k=1)
    for channel in range(LOAD_CHANNELS):
        calibration = 0
        if staggered:
            calibration = round((STAGGER_FIRST_TICKS + channel * STAGGER_TICKS) * 256)
        case.channel(channel, calibration=calibration)

    # One arrival offset per channel, so bursts behind a zero guard never overlap
    offsets = case.rng.uniform(-LOAD_OFFSET_SYMBOLS, LOAD_OFFSET_SYMBOLS, LOAD_CHANNELS) * 2
    minislot = first_minislot(case, 0)
    for n in range(LOAD_GRANTS):
        for channel in range(LOAD_CHANNELS):
            tag = (channel << 8) | n
            add_grant(case, channel, tag, minislot, LOAD_LENGTH, 0, offsets[channel],
                      case.rng.uniform(-math.pi, math.pi))
        minislot += LOAD_SPACING_MINISLOTS[n % len(LOAD_SPACING_MINISLOTS)]
    case.keys["report_limit"] = REPORT_LIMIT
    case.lane_load = None
    return case.build()


def latency_shape(name, length, window, channels, seed, empty=False):
    case = Case(name, seed=seed, generator=GENERATOR)
    case.profile(0, k=1, window_pre=window, window_post=window)
    for channel in channels:
        case.channel(channel)
    minislot = first_minislot(case, channels[0])
    spacing = math.ceil((length + LATENCY_GAP_SYMBOLS + 2 * window) * 2 / MINISLOT_TICKS)
    reach = (window - 1.5) * 2
    for n in range(LATENCY_GRANTS):
        for channel in channels:
            tag = (channel << 8) | n
            sent = not empty or (n + channel // 2) % 2 == 0
            add_grant(case, channel, tag, minislot, length, 0, case.rng.uniform(-reach, reach),
                      case.rng.uniform(-math.pi, math.pi), sent)
        minislot += spacing

    # Aligned windows keep every channel of the lane busy together, so the
    # table's bound for any load applies to them.
    case.lane_load = 1 if len(channels) == 1 else LANE_CHANNELS_MAX
    return case.build()


def all_cases():
    cases = {
        "load_aligned": lambda: full_load("load_aligned", False, 41),
        "load_staggered": lambda: full_load("load_staggered", True, 42),
    }
    for length in LATENCY_LENGTHS:
        for window in LATENCY_WINDOWS:
            for where, channels in (("one", (0,)), ("lane", LANE_CHANNELS)):
                name = f"latency_{where}_{length}_w{window}"
                seed = 1000 + length * 10 + window + (0 if where == "one" else 5)
                cases[name] = (lambda n=name, l=length, w=window, c=channels, s=seed:
                               latency_shape(n, l, w, c, s))

    # Every other grant without a burst, on the tightest shape
    for where, channels in (("one", (0,)), ("lane", LANE_CHANNELS)):
        name = f"latency_{where}_{EMPTY_LENGTH}_w{EMPTY_WINDOW}_empty"
        seed = 1500 + EMPTY_LENGTH * 10 + EMPTY_WINDOW + (0 if where == "one" else 5)
        cases[name] = (lambda n=name, c=channels, s=seed:
                       latency_shape(n, EMPTY_LENGTH, EMPTY_WINDOW, c, s, empty=True))
    return cases


# =============================================================================
# Main
# =============================================================================


def main():
    cases = all_cases()
    parser = argparse.ArgumentParser(description="Write the full-load and report latency cases.")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "cases")
    parser.add_argument("names", nargs="*", default=sorted(cases))
    options = parser.parse_args()
    for name in options.names:
        case = cases[name]()
        folder = options.out / name
        case.write(folder)
        write_expect(case, folder)
        print(f"wrote {folder}")


if __name__ == "__main__":
    main()
