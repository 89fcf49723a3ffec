#!/usr/bin/env python3
# =============================================================================
# hand_cases.py
# Writes the hand-made top-level case folders
# =============================================================================

import argparse
import copy
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from ftr_model import burst as model_burst  # noqa: E402
from ftr_model import case as model_case  # noqa: E402
from ftr_model import expect as model_expect  # noqa: E402
from ftr_model import ranging as model_ranging  # noqa: E402
from ftr_model import receiver as model_receiver  # noqa: E402
from ftr_model import regs as model_regs  # noqa: E402
from ftr_model import rate as model_rate  # noqa: E402
from ftr_model import reach as model_reach  # noqa: E402
from ftr_model import rrc as model_rrc  # noqa: E402
import check_case  # noqa: E402
import load_cases  # noqa: E402
import make_case  # noqa: E402
import stress_cases  # noqa: E402

# =============================================================================
# Block constants
# =============================================================================

CYCLES_PER_TICK = 37.5
SETTLE_CYCLE = 1500
SYMBOL_TOLERANCE = 819

# Report field bounds: cfo in 2^-20 cycle per symbol, power in 1/256 dB
CFO_TOLERANCE = 1024
POWER_TOLERANCE = 128
PREAMBLE_SYMBOLS = 32
DEADLINE_MARGIN = 256
REPORT_LATENCY = 512
REPORT_TAIL_SAMPLES = 8

# Exchange period, link-down count at reset, and a lock cycle with margin for
# the servo's reset settings
EXCHANGE_CYCLES = 6144
DOWN_FRAMES = 4
LINK_LOCK_CYCLE = 1_000_000

FOUND, NO_ENERGY, OUT_OF_WINDOW, COLLISION = 0x1, 0x2, 0x4, 0x8
TRUNCATED, LATE, EARLY, UNANCHORED, INVALID, DEADLINE = 0x10, 0x20, 0x40, 0x80, 0x100, 0x200
ALL_FLAGS = 0xFFFF

CLASS_DATA, CLASS_PERIODIC, CLASS_INITIAL = 0, 1, 2
ROLLOFF_OF_SET = {0: 0.25, 1: 0.5, 2: 1.0, 3: 0.25}

# =============================================================================
# Registers
# =============================================================================

REG_CTRL = 0x0010
REG_BURST_CTRL = 0x0140
REG_IRQ_ENABLE = 0x0084
REG_LINK_CTRL = 0x0200
REG_LINK_ASYMMETRY = 0x0204
LINK_STRIDE = 0x20
REG_CHANNEL = 0x0400
REG_PROFILE = 0x0800
PROFILE_STRIDE = 0x40
REG_COEFFICIENTS = 0x0C00
REG_PREAMBLE_STORE = 0x1000
PDET_SHIFT = 6

PROF_MODE, PROF_PREAMBLE, PROF_WINDOW, PROF_DETECT, PROF_LOOP, PROF_GAINS, PROF_RANGING = (
    0x00, 0x04, 0x08, 0x0C, 0x10, 0x18, 0x1C)
PROF_START = 0x20
LOOP_RESET = 0x9573
ENERGY_THR_RESET = 0x0100
PEAK_THR_RESET = COLLISION_THR_RESET = 0x80
MODULATION_BPSK, MODULATION_QPSK = 0, 1


def channel_register(channel, offset):
    return REG_CHANNEL + 0x10 * channel + offset


def profile_register(profile, offset):
    return REG_PROFILE + PROFILE_STRIDE * profile + offset


# =============================================================================
# Signals
# =============================================================================


def reset_preamble(count=PREAMBLE_SYMBOLS):
    """QPSK codes of the reset preamble store (1 + D^6 + D^7, seven ones)."""
    bits = [1] * 7
    while len(bits) < 2 * count:
        bits.append(bits[-6] ^ bits[-7])
    return np.array([bits[2 * m] | (bits[2 * m + 1] << 1) for m in range(count)])


def qpsk_points(codes):
    codes = np.asarray(codes)
    i = np.where(codes & 1, -1.0, 1.0)
    q = np.where(codes & 2, -1.0, 1.0)
    return (i + 1j * q) / math.sqrt(2.0)


def rrc(t, rolloff):
    """Root-raised-cosine pulse of unit energy, t in symbols."""
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    beta = rolloff
    for n, x in np.ndenumerate(t):
        if abs(x) < 1e-9:
            out[n] = 1.0 - beta + 4.0 * beta / math.pi
        elif beta > 0 and abs(abs(x) - 1.0 / (4.0 * beta)) < 1e-9:
            out[n] = beta / math.sqrt(2.0) * (
                (1 + 2 / math.pi) * math.sin(math.pi / (4 * beta))
                + (1 - 2 / math.pi) * math.cos(math.pi / (4 * beta)))
        else:
            out[n] = (math.sin(math.pi * x * (1 - beta))
                      + 4 * beta * x * math.cos(math.pi * x * (1 + beta))) / (
                          math.pi * x * (1 - (4 * beta * x) ** 2))
    return out


# =============================================================================
# Case description
# =============================================================================


class Channel:
    def __init__(self, number, k, profile, coef_set=0, detector=0, latency=3.5,
                 calibration=0, minislot_shift=0, start_cycle=SETTLE_CYCLE + 100):
        self.number = number
        self.start_cycle = start_cycle
        self.k = k
        self.profile = profile
        self.coef_set = coef_set
        self.detector = detector
        self.latency = latency
        self.calibration = calibration
        self.minislot_shift = minislot_shift
        self.bursts = []


class Burst:
    """One grant and what arrives for it.

    arrivals lists (delay in symbols, amplitude) pairs, the first the strongest.
    mode is (k, profile, coef_set, detector) where it differs from the channel's.
    guard_symbols places the burst that many of its symbols after the previous
    burst's last granted symbol. start_cycle places its window at or after a
    case cycle. jump_ticks gives its minislot in the time scale after a
    commanded jump of that many ticks, while it arrives on the case timeline.
    fields gives profile fields other than the mode's (pre_offset, bpsk,
    detector, loop, energy_thr and window), which the burst is sent with. rewritten marks a burst
    whose profile takes them from timed writes before its grant is offered.
    """

    def __init__(self, tag, length, arrivals, grant_class=CLASS_DATA, window=0,
                 lead_symbols=60, flags=None, mask=ALL_FLAGS, grant_cycle=None, mode=None,
                 guard_symbols=None, jump_ticks=0, start_cycle=None, fields=None,
                 rewritten=False):
        self.tag = tag
        self.fields = fields or {}
        self.rewritten = rewritten
        self.jump_ticks = jump_ticks
        self.start_cycle = start_cycle
        self.mode = mode
        self.guard_symbols = guard_symbols
        self.length = length
        self.arrivals = arrivals
        self.grant_class = grant_class
        self.window = window
        self.lead_symbols = lead_symbols
        self.flags = flags
        self.mask = mask
        self.grant_cycle = grant_cycle
        self.t_start = None
        self.minislot = None
        self.dropped = False
        self.symbols = []
        self.cut = None
        self.segment = 0
        self.reach = None


class Case:
    def __init__(self, name, ts_start, sync_shift=5, seed=1, window=(4, 4)):
        self.name = name
        self.ts_start = ts_start
        self.sync_shift = sync_shift
        self.seed = seed
        self.window = window
        self.channels = []
        self.keys = {}
        self.events = []
        self.irq_enable = 0
        self.link1_asymmetry_ns = 0.0
        self.strobes = False
        self.sync_register = None
        self.boundaries = {}
        self.symbol_values = True
        self.coefficient_gains = {}
        self.verify = None
        self.hold_reset_syncs = False

    def cycle_of(self, ticks):
        return math.ceil((ticks - self.ts_start) * CYCLES_PER_TICK)

    def ticks_of(self, cycle):
        return self.ts_start + cycle / CYCLES_PER_TICK


# =============================================================================
# Case writer
# =============================================================================


def resolve_mode(channel, burst):
    k, profile, coef_set, detector = burst.mode or (channel.k, channel.profile,
                                                    channel.coef_set, channel.detector)
    burst.k, burst.profile, burst.coef_set, burst.detector = k, profile, coef_set, detector
    burst.symbol_ticks = 2 ** k
    burst.sample_ticks = 2 ** (k - 1)


def window_ticks(case, burst):
    if burst.grant_class == CLASS_INITIAL:
        return burst.window * burst.sample_ticks, burst.window * burst.sample_ticks
    pre, post = burst.fields.get("window", case.window)
    return pre * burst.symbol_ticks, post * burst.symbol_ticks


def plan_channel(case, channel):
    """Places the grants of one channel.

    Returns the sample instants and the rate of each sample. The rate changes
    at the boundary of the specification's rate change rule.
    """
    for burst in channel.bursts:
        resolve_mode(channel, burst)
    case.boundaries[channel.number] = []
    first_burst = channel.bursts[0]
    sync_period = 2 ** case.sync_shift
    first = case.ticks_of(channel.start_cycle) - channel.latency
    first = math.ceil(first / first_burst.sample_ticks) * first_burst.sample_ticks
    first_sync = math.ceil(first / sync_period) * sync_period
    anchor_cycle = case.cycle_of(first_sync + channel.latency)

    minislot_ticks = 2 ** (6 + channel.minislot_shift)
    segments = [(first, first_burst.k)]
    cursor = first_sync + 24 * first_burst.sample_ticks
    end = cursor
    previous = None
    for burst in channel.bursts:
        pre_ticks, post_ticks = window_ticks(case, burst)
        if burst.grant_cycle is None:
            burst.grant_cycle = anchor_cycle + 200
            if burst.start_cycle is not None:
                burst.grant_cycle = max(burst.grant_cycle, burst.start_cycle - 4000)
        if burst.t_start is None:
            if burst.guard_symbols is not None and previous is not None:
                start = (previous.t_start + previous.length * previous.symbol_ticks
                         + burst.guard_symbols * burst.symbol_ticks)
            else:
                start = max(cursor, case.ticks_of(burst.grant_cycle))
                if burst.start_cycle is not None:
                    start = max(start, case.ticks_of(burst.start_cycle))
                start += pre_ticks + burst.lead_symbols * burst.symbol_ticks
            burst.minislot = math.ceil((start + burst.jump_ticks) / minislot_ticks)
            burst.t_start = burst.minislot * minislot_ticks - burst.jump_ticks
        if previous is not None and (burst.k, burst.coef_set) != (previous.k, previous.coef_set):
            previous_post = window_ticks(case, previous)[1]
            latest = (previous.t_start + channel.calibration / 256.0 + previous_post
                      + previous.length * previous.symbol_ticks)
            earliest = burst.t_start + channel.calibration / 256.0 - pre_ticks
            accepted = math.floor(case.ticks_of(burst.grant_cycle))
            boundary = model_rate.boundary(latest, earliest, accepted, max(previous.k, burst.k))
            segments.append((boundary, burst.k))
            case.boundaries.setdefault(channel.number, []).append((boundary, burst.k))

            # Window positions before the boundary are not searched
            opening = math.ceil(earliest / burst.sample_ticks) * burst.sample_ticks
            if boundary > opening:
                closing = burst.t_start + channel.calibration / 256.0 + post_ticks
                closing = math.ceil(closing / burst.sample_ticks) * burst.sample_ticks
                burst.cut = "late" if boundary >= closing else boundary
        burst.segment = len(segments) - 1
        post_samples = post_ticks // burst.sample_ticks
        burst.deadline = (burst.t_start + (post_samples // 2 + burst.length + 16)
                          * burst.symbol_ticks + DEADLINE_MARGIN)
        latest = burst.t_start + post_ticks + burst.length * burst.symbol_ticks
        cursor = max(cursor, latest + 8 * burst.symbol_ticks)
        end = max(end, burst.deadline)
        previous = burst

    last = end + 16 * channel.bursts[-1].sample_ticks
    instants, rates, starts = [], [], []
    for n, (start, k) in enumerate(segments):
        stop = segments[n + 1][0] if n + 1 < len(segments) else last
        grid = np.arange(start, stop, 2 ** (k - 1))
        instants.append(grid)
        rates.append(np.full(len(grid), k))
        starts.append(np.arange(len(grid)) == 0 if n > 0 else np.zeros(len(grid), dtype=bool))
    return np.concatenate(instants), np.concatenate(rates), np.concatenate(starts)


def waveform(channel, instants, rates, rng):
    signal = np.zeros(len(instants), dtype=complex)
    for burst in channel.bursts:
        offset = burst.fields.get("pre_offset", 0)
        preamble = qpsk_points(reset_preamble(offset + PREAMBLE_SYMBOLS)[offset:])
        count = max(burst.length - PREAMBLE_SYMBOLS, 0)
        if burst.fields.get("bpsk"):
            data = 1.0 - 2.0 * rng.integers(0, 2, count)
        else:
            data = qpsk_points(rng.integers(0, 4, count))
        burst.symbols = np.concatenate([preamble, data])[:burst.length]
        rolloff = ROLLOFF_OF_SET[burst.coef_set]
        own_rate = rates == burst.k
        for delay, amplitude in burst.arrivals:
            centre = (burst.t_start + channel.calibration / 256.0
                      + delay * burst.symbol_ticks)
            position = (instants - centre) / burst.symbol_ticks
            for m, symbol in enumerate(burst.symbols):
                t = position - m
                near = (np.abs(t) <= 12) & own_rate
                signal[near] += amplitude * symbol * rrc(t[near], rolloff)
    # The sampled pulse h/sqrt(2) has unit energy at two samples per symbol, so a
    # unit symbol leaves the matched filter at 8192 (Q2.13) and the input RMS is 4096.
    return np.round(signal * 8192.0 / math.sqrt(2.0))


def expected_report(channel, burst):
    if burst.cut == "late":
        return LATE, ALL_FLAGS, 0, 0, 0
    flags, mask, offset, tolerance, symbols = cut_report(channel, burst)
    if burst.reach is None:
        return flags, mask, offset, tolerance, symbols
    _, boundary, window, _ = burst.reach
    flags, mask, unbounded = model_reach.report_flags(flags, mask, boundary, window)
    if unbounded and flags & FOUND:
        tolerance = model_case.OFFSET_UNBOUNDED
    return flags, mask, offset, tolerance, symbols


def place_limits(channel, instants, rate_starts):
    """Rate limits of every burst and the outcome of each of its symbols.

    The reference instants are those of the strongest arrival, or of the
    expected index for a burst with none.
    """
    starts = [0] + [int(n) for n in np.flatnonzero(rate_starts)]
    for burst in channel.bursts:
        burst.reach = None
        if burst.cut == "late" or burst.flags is not None and burst.flags & (LATE | EARLY | UNANCHORED
                                                                              | INVALID):
            continue
        lower = starts[burst.segment] if burst.segment > 0 else None
        upper = starts[burst.segment + 1] if burst.segment + 1 < len(starts) else None
        if lower is None and upper is None:
            continue
        origin = starts[burst.segment]
        x = origin + (burst.t_start + channel.calibration / 256.0 - instants[origin]) / burst.sample_ticks
        flags = cut_report(channel, burst)[0]
        delay = burst.arrivals[0][0] * 2 if burst.arrivals and flags & FOUND else 0.0
        first = x + delay + model_case.MF_DELAY
        times = first + 2.0 * np.arange(burst.length)
        burst.reach = model_reach.burst_outcome(first, times, PREAMBLE_SYMBOLS, burst.length, lower, upper)


def cut_report(channel, burst):
    if burst.cut not in (None, "late"):
        # The correlator's first position is the boundary sample, which the strongest burst must follow
        centre = (burst.t_start + channel.calibration / 256.0
                  + burst.arrivals[0][0] * burst.symbol_ticks)
        if centre - burst.cut < burst.sample_ticks:
            raise ValueError(f"burst {burst.tag:#x} lies less than a sample after its cut window's start")
        flags, mask, offset, tolerance, symbols = found_report(burst)
        return flags | OUT_OF_WINDOW, mask, offset, tolerance, symbols
    return found_report(burst)


def found_report(burst):
    if burst.flags is not None:
        flags = burst.flags
    elif burst.arrivals:
        flags = FOUND | (COLLISION if len(burst.arrivals) > 1 else 0)
    else:
        flags = NO_ENERGY
    offset = 0
    tolerance = 0
    if flags & FOUND:
        offset = round(burst.arrivals[0][0] * burst.symbol_ticks * 256)
        tolerance = int(0.05 * burst.symbol_ticks * 256)
    symbols = 0 if flags & (LATE | EARLY | UNANCHORED | INVALID) else burst.length
    return flags, burst.mask, offset, tolerance, symbols


def last_sample_cycle(case, channel, burst):
    """Case cycle of the burst's last sample.

    It is the first sample at or after the instant REPORT_TAIL_SAMPLES samples
    past the burst's last symbol.
    """
    last_centre = (burst.t_start + channel.calibration / 256.0
                   + (burst.arrivals[0][0] + burst.length - 1) * burst.symbol_ticks)
    last_sample = math.ceil(last_centre / burst.sample_ticks + REPORT_TAIL_SAMPLES) \
        * burst.sample_ticks
    return case.cycle_of(last_sample + channel.latency)


def report_by_cycle(case, channel, burst):
    """Report-by and last-sample cycles of a found data burst.

    The report is due by the later of the window's close plus T_close and
    REPORT_LATENCY after the last sample. Every channel of the case is taken
    to share the burst's lane.
    """
    last = last_sample_cycle(case, channel, burst)
    post = window_ticks(case, burst)[1]
    stop = math.ceil((burst.t_start + channel.calibration / 256.0 + post) / burst.sample_ticks)
    close = case.cycle_of((stop + load_cases.WINDOW_TAIL_SAMPLES) * burst.sample_ticks
                          + channel.latency)
    lane_load = min(len(case.channels), load_cases.LANE_CHANNELS_MAX)
    allowance = load_cases.close_allowance(burst.length, PREAMBLE_SYMBOLS, lane_load, found=True)
    return max(close + allowance, last + REPORT_LATENCY), last


def strobe_windows(case, last_cycle):
    """Case cycles in which each strobe is checked, with the rate in effect.

    A channel has a rate once its first grant reaches the window queue, which
    follows its acceptance at once on an empty queue. The cycles next to a
    rate boundary are left out, because the timestamp output and the switch
    are not specified to the cycle there.
    """
    first = int(case.keys.get("lock_cycle", SETTLE_CYCLE)) + 10
    lines = []
    for channel in case.channels:
        lines.append(("minislot", channel.number, first, last_cycle, channel.minislot_shift))
        start = channel.bursts[0].grant_cycle + 1000
        k = channel.bursts[0].k
        for boundary, next_k in case.boundaries.get(channel.number, []):
            cycle = case.cycle_of(boundary)
            lines.append(("sym", channel.number, start, cycle - 3, k))
            start, k = cycle + 3, next_k
        lines.append(("sym", channel.number, start, last_cycle, k))
    return lines


def registers(case):
    lines = [(REG_CTRL, 0x0 if case.keys.get("time_source", "jump") == "jump" else 0x1),
             (REG_BURST_CTRL, (case.sync_register or case.sync_shift) | (PDET_SHIFT << 8))]
    if case.irq_enable:
        lines.append((REG_IRQ_ENABLE, case.irq_enable))
    if case.keys.get("time_source") == "link":
        forward = case.keys.get("cable_ns", 1000)
        reverse = case.keys.get("cable_reverse_ns", forward)
        asymmetry = round((forward - reverse) * 1e-9 * 10.24e6 * 65536)
        lines.append((REG_LINK_CTRL, 0x0401))
        lines.append((REG_LINK_ASYMMETRY, asymmetry & 0xFFFFFFFF))
    if case.keys.get("links", 1) > 1:
        asymmetry = round(case.link1_asymmetry_ns * 1e-9 * 10.24e6 * 65536)
        lines.append((REG_LINK_CTRL + LINK_STRIDE, 0x0401))
        lines.append((REG_LINK_ASYMMETRY + LINK_STRIDE, asymmetry & 0xFFFFFFFF))
    profiles = {}
    for channel in case.channels:
        lines.append((channel_register(channel.number, 0x0),
                      0x1 | (channel.minislot_shift << 4)))
        lines.append((channel_register(channel.number, 0x4), int(channel.latency * 256)))
        lines.append((channel_register(channel.number, 0x8), channel.calibration & 0xFFFF))
        for burst in channel.bursts:
            resolve_mode(channel, burst)
            if not burst.rewritten:
                profiles[burst.profile] = burst
    for coef_set, gain in sorted(case.coefficient_gains.items()):
        values = model_rrc.mf_coefficients(ROLLOFF_OF_SET[coef_set])
        lines += [(REG_COEFFICIENTS + 0x40 * coef_set + 4 * n, round(value * gain) & 0xFFFF)
                  for n, value in enumerate(values)]
    for profile, burst in sorted(profiles.items()):
        words = profile_words(case, burst)
        lines += [(profile_register(profile, offset), words[offset])
                  for offset in (PROF_MODE, PROF_PREAMBLE, PROF_WINDOW, PROF_GAINS, PROF_RANGING,
                                 PROF_START)]
    return lines


def profile_words(case, burst):
    """Register words of the profile a burst takes, by offset, with its ranging constants."""
    detector = burst.fields.get("detector", burst.detector)
    pre_offset = burst.fields.get("pre_offset", 0)
    detector_names = {code: name for name, code in model_regs.DETECTORS.items()}
    reference = qpsk_points(reset_preamble(pre_offset + PREAMBLE_SYMBOLS)[pre_offset:])
    constants = model_ranging.profile_constants(detector_names[detector],
                                                ROLLOFF_OF_SET[burst.coef_set], reference)
    gains, ranging = constants.words()[:2]
    start = constants.start_slope | (constants.start_offset & 0xFFFF) << 16
    modulation = MODULATION_BPSK if burst.fields.get("bpsk") else MODULATION_QPSK
    window = burst.fields.get("window", case.window)
    return {
        PROF_MODE: burst.k | (modulation << 4) | (detector << 8) | (burst.coef_set << 12),
        PROF_PREAMBLE: pre_offset | (PREAMBLE_SYMBOLS << 16),
        PROF_WINDOW: window[0] | (window[1] << 8),
        PROF_DETECT: (burst.fields.get("energy_thr", ENERGY_THR_RESET) | (PEAK_THR_RESET << 16)
                      | (COLLISION_THR_RESET << 24)),
        PROF_LOOP: burst.fields.get("loop", LOOP_RESET),
        PROF_GAINS: gains,
        PROF_RANGING: ranging,
        PROF_START: start,
    }


def rms_held(burst):
    """True where ELD or MELD track the burst's data, which the burst RMS bound alone then holds."""
    detector = {code: name for name, code in model_regs.DETECTORS.items()}[
        burst.fields.get("detector", burst.detector)]
    modulation = "bpsk" if burst.fields.get("bpsk") else "qpsk"
    return model_expect.rms_held(detector, modulation, PREAMBLE_SYMBOLS, burst.length)


def soft_e0(burst):
    """Noise-free error of the burst RMS bound for the burst, None where no row holds it."""
    detector = {code: name for name, code in model_regs.DETECTORS.items()}[
        burst.fields.get("detector", burst.detector)]
    modulation = "bpsk" if burst.fields.get("bpsk") else "qpsk"
    return model_expect.soft_e0(detector, modulation, PREAMBLE_SYMBOLS, burst.length)


def store_word(codes):
    """Preamble store word of 16 QPSK codes, symbol j in bits 2j + 1 and 2j."""
    return sum(int(code) << (2 * j) for j, code in enumerate(codes))


def rewrite_events(case, cycle, burst, offsets):
    """Timed writes that give a burst's profile the fields the burst is sent with."""
    words = profile_words(case, burst)
    for offset in offsets:
        case.events.append((cycle, "write", f"{profile_register(burst.profile, offset):04x}",
                            f"{words[offset]:08x}"))


def write_case(case, root):
    rng = np.random.default_rng(case.seed)
    folder = os.path.join(root, case.name)
    os.makedirs(folder, exist_ok=True)
    header = "# written by dv/tb/hand_cases.py\n"

    beats = {}
    for channel in case.channels:
        instants, rates, rate_starts = plan_channel(case, channel)
        place_limits(channel, instants, rate_starts)
        samples = waveform(channel, instants, rates, rng)
        sync_period = 2 ** case.sync_shift
        for instant, value, rate_start in zip(instants, samples, rate_starts):
            cycle = case.cycle_of(instant + channel.latency)
            while cycle in beats:
                cycle += 1
            sync = instant % sync_period == 0 or rate_start
            beats[cycle] = (channel.number, int(value.real), int(value.imag), int(sync))

    # No sync beat between the clk reset and the jump back onto the case timeline
    if case.hold_reset_syncs:
        reset_cycle = case.keys["reset_cycle"]
        end = stress_cases.sync_hold_end(reset_cycle, case.keys["reset_length"],
                                         len(registers(case)))
        for cycle, beat in beats.items():
            if reset_cycle <= cycle < end:
                beats[cycle] = beat[:3] + (0,)

    with open(os.path.join(folder, "case.txt"), "w") as out:
        out.write(header)
        out.write(f"channels {len(case.channels)}\nseed {case.seed}\nesn0_db 99\n")
        if case.channels:
            out.write(f"rolloff {ROLLOFF_OF_SET[case.channels[0].coef_set]}\n")
        for channel in case.channels:
            out.write(f"k_{channel.number} {channel.bursts[0].k}\n")
        out.write(f"ts_start {case.ts_start}\n")
        for key, value in case.keys.items():
            out.write(f"{key} {value}\n")
        held = [b for channel in case.channels for b in channel.bursts if rms_held(b)]
        if case.symbol_values and held:
            out.write(f"soft_e0 {max(soft_e0(b) for b in held)}\n")

    with open(os.path.join(folder, "regs.txt"), "w") as out:
        out.write(header)
        for address, data in registers(case):
            out.write(f"{address:04x} {data:08x}\n")

    with open(os.path.join(folder, "samples.txt"), "w") as out:
        out.write(header)
        for cycle in sorted(beats):
            channel, i, q, sync = beats[cycle]
            out.write(f"{cycle} {channel} {max(-32768, min(32767, i))} "
                      f"{max(-32768, min(32767, q))} {sync}\n")

    grants = []
    for channel in case.channels:
        for burst in channel.bursts:
            grants.append((burst.grant_cycle, channel.number, burst.tag, burst.minislot,
                           burst.length, burst.grant_class, burst.profile, burst.window))
    with open(os.path.join(folder, "grants.txt"), "w") as out:
        out.write(header)
        for grant in sorted(grants, key=lambda g: g[0]):
            out.write(" ".join(str(v) for v in grant) + "\n")

    with open(os.path.join(folder, "expect.txt"), "w") as out:
        out.write(header)
        for channel in case.channels:
            for burst in channel.bursts:
                if burst.dropped:
                    continue
                flags, mask, offset, tolerance, symbols = expected_report(channel, burst)
                line = (f"{channel.number} {burst.tag} {flags:04x} {mask:04x} {offset} "
                        f"{tolerance} {symbols}")
                if flags & FOUND and burst.k == 1 and burst.grant_class != CLASS_INITIAL:
                    due, last = report_by_cycle(case, channel, burst)
                    line += f" {due} {last}"
                out.write(line + "\n")

    if case.events:
        with open(os.path.join(folder, "events.txt"), "w") as out:
            out.write(header)
            out.write("# case cycle, event, values (expect: 0 locked, 1 holdover, 2 active link)\n")
            for event in case.events:
                out.write(" ".join(str(v) for v in event) + "\n")

    if case.strobes:
        last_beat = max(beats)
        with open(os.path.join(folder, "strobes.txt"), "w") as out:
            out.write(header)
            out.write("# sym|minislot, channel, first and last case cycle, k or M\n")
            for line in strobe_windows(case, last_beat):
                out.write(" ".join(str(v) for v in line) + "\n")

    # Hand-made bursts have no carrier offset. Power and MER are those of the
    # model's float receiver over the files just written, which leaves out
    # grants before a clk reset. Without noise the MER only measures each
    # receiver's own residual error, so it is written but not checked.
    loaded = check_case.load(folder)[0]

    # A grant offered after timed profile writes runs on a spare profile number
    # that holds its snapshot, because regs.txt gives only the values before them.
    # A scaled coefficient set is read back by its roll-off, and its gain squared
    # is applied to the power below.
    loaded.regs.coefficient_sets.update({s: ROLLOFF_OF_SET[s] for s in case.coefficient_gains})
    snapshots = {burst.tag: burst for channel in case.channels for burst in channel.bursts
                 if burst.rewritten}
    for number, slot in enumerate(s for s in loaded.slots if s.grant.tag in snapshots):
        burst = snapshots[slot.grant.tag]
        profile = copy.copy(loaded.regs.profiles[slot.grant.profile])
        profile.pre_offset = burst.fields.get("pre_offset", 0)
        detector = burst.fields.get("detector", burst.detector)
        profile.detector = {v: k for k, v in model_regs.DETECTORS.items()}[detector]
        loop = burst.fields.get("loop", LOOP_RESET)
        profile.kp_pre, profile.ki_pre = loop & 0xF, (loop >> 4) & 0xF
        profile.kp_data, profile.ki_data = (loop >> 8) & 0xF, (loop >> 12) & 0xF
        profile.energy_thr = burst.fields.get("energy_thr", ENERGY_THR_RESET)
        if "window" in burst.fields:
            profile.window_pre, profile.window_post = burst.fields["window"]
            slot.span = model_expect.window(slot.grant, profile, slot.x)
        loaded.regs.profiles[16 + number] = profile
        slot.grant.profile = 16 + number
    case.loaded = loaded
    measured = model_receiver.receive(loaded, fields=True)
    with open(os.path.join(folder, "fields.txt"), "w") as out:
        out.write(header)
        out.write("# channel tag cfo tol power tol mer tol, power and mer in 1/256 dB, "
                  "-1 unchecked\n")
        for channel in case.channels:
            for burst in channel.bursts:
                flags = expected_report(channel, burst)[0]
                if burst.cut is not None:
                    flags &= ~OUT_OF_WINDOW
                if (flags != FOUND or burst.dropped or len(burst.arrivals) != 1
                        or burst.tag not in measured):
                    continue
                power, mer = measured[burst.tag][2:4]
                power *= case.coefficient_gains.get(burst.coef_set, 1.0) ** 2
                out.write(f"{channel.number} {burst.tag} 0 {CFO_TOLERANCE} {round(power)} "
                          f"{POWER_TOLERANCE} {round(mer * 256)} -1\n")

    with open(os.path.join(folder, "symbols.txt"), "w") as out:
        out.write(header)
        for channel in case.channels:
            for burst in channel.bursts:
                flags = expected_report(channel, burst)[0]
                if not flags & FOUND or burst.dropped or not case.symbol_values:
                    continue
                outcomes, bounded = [model_reach.NORMAL] * burst.length, True
                if burst.reach:
                    outcomes, bounded = burst.reach[0], burst.reach[3] == model_reach.NORMAL
                bounded = bounded and soft_e0(burst) is not None
                tolerance = model_expect.RMS_ONLY_TOLERANCE if rms_held(burst) else SYMBOL_TOLERANCE
                for n, (symbol, outcome) in enumerate(zip(burst.symbols, outcomes)):
                    if outcome == model_reach.ZERO:
                        out.write(f"{channel.number} {burst.tag} {n} 0 0 0\n")
                    elif outcome == model_reach.NORMAL and bounded:
                        out.write(f"{channel.number} {burst.tag} {n} {round(symbol.real * 8192)} "
                                  f"{round(symbol.imag * 8192)} {tolerance}\n")


# =============================================================================
# Cases
# =============================================================================


def one_channel_k1():
    case = Case("one_k1_jump", ts_start=0x0123_4000)
    channel = Channel(0, k=1, profile=0, latency=3.5, calibration=100)
    channel.bursts.append(Burst(tag=0x11, length=64, arrivals=[(1.3, 1.0)]))
    case.channels.append(channel)
    return case


def one_channel_k6_link():
    case = Case("one_k6_link", ts_start=0x0040_0000)
    lock_cycle = LINK_LOCK_CYCLE
    case.keys.update(time_source="link", lock_cycle=lock_cycle, cable_ns=1000)
    channel = Channel(0, k=6, profile=5, latency=40.0, calibration=-300,
                      start_cycle=lock_cycle + 2000)
    channel.bursts.append(Burst(tag=0x61, length=48, arrivals=[(-0.8, 1.0)], lead_symbols=8))
    case.channels.append(channel)
    return case


def four_channels():
    case = Case("four_channels", ts_start=0x7FFF_0000)
    settings = [(0, 1, 0, 0, 0), (1, 2, 1, 1, 2), (2, 4, 3, 2, 4), (3, 6, 5, 0, 1)]
    delays = [0.4, -1.7, 2.2, 0.9]
    for (number, k, profile, coef_set, detector), delay in zip(settings, delays):
        channel = Channel(number, k=k, profile=profile, coef_set=coef_set, detector=detector,
                          latency=2.0 + number, calibration=40 * number)
        lead = 60 if k < 6 else 8
        channel.bursts.append(Burst(tag=0x100 + number, length=48, arrivals=[(delay, 1.0)],
                                    lead_symbols=lead))
        if k <= 2:
            channel.bursts.append(Burst(tag=0x200 + number, length=40,
                                        arrivals=[(-delay, 0.7)], lead_symbols=20))
        case.channels.append(channel)
    return case


def initial_ranging_empty():
    case = Case("ir_empty", ts_start=0x0200_0000)
    channel = Channel(0, k=2, profile=1, latency=3.0)
    channel.bursts.append(Burst(tag=0x21, length=40, arrivals=[], grant_class=CLASS_INITIAL,
                                window=48, mask=ALL_FLAGS & ~OUT_OF_WINDOW))
    case.channels.append(channel)
    return case


def initial_ranging_double():
    case = Case("ir_double", ts_start=0x0300_0000)
    channel = Channel(0, k=2, profile=1, latency=3.0)
    channel.bursts.append(Burst(tag=0x22, length=40, arrivals=[(21.25, 1.0), (-23.5, 0.85)],
                                grant_class=CLASS_INITIAL, window=48))
    case.channels.append(channel)
    return case


def reset_mid_traffic():
    case = Case("reset_mid", ts_start=0x0500_0000)
    channel = Channel(0, k=1, profile=0, latency=3.0)
    queued = [Burst(tag=1, length=64, arrivals=[], lead_symbols=300),
              Burst(tag=2, length=64, arrivals=[], lead_symbols=40)]
    for burst in queued:
        burst.dropped = True
    channel.bursts += queued
    case.channels.append(channel)
    plan_channel(case, channel)

    reset_cycle = queued[0].grant_cycle + 3000
    reset_length = 24
    after = reset_cycle + reset_length
    case.keys.update(reset_cycle=reset_cycle, reset_length=reset_length)
    case.hold_reset_syncs = True

    # Offered in the first cycle after the reset, before any sync beat
    unanchored = Burst(tag=3, length=64, arrivals=[], flags=UNANCHORED, grant_cycle=after)
    unanchored.t_start = queued[0].t_start
    unanchored.minislot = queued[0].minislot
    channel.bursts.append(unanchored)

    # Offered once the registers, the timestamp and the anchor are back
    channel.bursts.append(Burst(tag=4, length=64, arrivals=[(0.6, 1.0)],
                                grant_cycle=after + 8000, lead_symbols=100))
    return case


def rate_switch():
    """Rate and coefficient set changes at the minimum guard, both directions."""
    case = Case("rate_switch", ts_start=0x0600_0000)
    channel = Channel(0, k=1, profile=0, latency=3.0)
    channel.bursts.append(Burst(tag=0x31, length=64, arrivals=[(0.35, 1.0)]))
    channel.bursts.append(Burst(tag=0x32, length=64, arrivals=[(-0.4, 1.0)], guard_symbols=8,
                                mode=(2, 1, 1, 0)))
    channel.bursts.append(Burst(tag=0x33, length=64, arrivals=[(0.45, 1.0)], guard_symbols=16))
    case.channels.append(channel)
    return case


def rate_guard():
    """Rate changes at the minimum guard at the slow end, and after initial ranging.

    Channel 0 changes from k = 5 (set 0) to k = 6 (set 1) and back, 8 symbols
    after each burst's last granted symbol (DR-2). On the way back the second
    burst's latest end lies at the third grant's expected start, so the
    boundary cuts the third window two samples past that start. The third
    burst arrives 1.7 symbols late, after the cut, and is found with out of
    window. Channel 1 has an
    initial-ranging grant at k = 2 with a window of 32 symbols and a modem 10
    symbols late, then a data grant at k = 1 whose window starts 8 symbols
    after the latest end of the first burst (R2-2).
    """
    case = Case("rate_guard", ts_start=0x0700_0000)
    case.strobes = True
    channel = Channel(0, k=5, profile=4, latency=4.0, calibration=64)
    channel.bursts.append(Burst(tag=0xB1, length=48, arrivals=[(0.3, 1.0)], lead_symbols=8))
    channel.bursts.append(Burst(tag=0xB2, length=48, arrivals=[(-0.35, 1.0)], guard_symbols=8,
                                mode=(6, 5, 1, 0)))
    channel.bursts.append(Burst(tag=0xB3, length=48, arrivals=[(1.7, 1.0)], guard_symbols=8))
    case.channels.append(channel)

    window = 32
    channel = Channel(1, k=2, profile=1, latency=3.0)
    channel.bursts.append(Burst(tag=0xC1, length=48, arrivals=[(10.0, 1.0)],
                                grant_class=CLASS_INITIAL, window=window, lead_symbols=20))
    # window of W samples after the first burst, 2 ticks each at k = 2
    guard = (window * 2 + 8 * 2) // 2 + 8
    channel.bursts.append(Burst(tag=0xC2, length=48, arrivals=[(0.6, 1.0)], guard_symbols=guard,
                                mode=(1, 0, 0, 0)))
    case.channels.append(channel)
    return case


# Guard and window before the later grant, in k = 1 symbols, that leave 24 ticks from a k = 6
# burst's latest end to the next window
CAP_GUARD_SYMBOLS = 160
CAP_WINDOW = (20, 4)


def rate_cap():
    """Rate change whose midpoint rounds past the later window's start.

    Grant 0x41 runs at k = 6 and ends its latest possible burst on a
    multiple of 32 ticks. The window of grant 0x42 at k = 1 starts 24 ticks
    later, so the midpoint rounds up on the 32-tick grid to 8 ticks past the
    window start. The boundary is capped at the grid point at or before the
    window start, which is the first burst's latest end, so the window is not
    cut. The second burst arrives 6 samples into its window, before the
    rounded midpoint. The symbol strobes check the boundary's tick.
    """
    case = Case("rate_cap", ts_start=0x0710_0000)
    case.strobes = True
    channel = Channel(0, k=6, profile=9, latency=4.0)
    channel.bursts.append(Burst(tag=0x41, length=32, arrivals=[(0.2, 1.0)], lead_symbols=8))
    channel.bursts.append(Burst(tag=0x42, length=64, arrivals=[(-17.0, 1.0)],
                                guard_symbols=CAP_GUARD_SYMBOLS, mode=(1, 0, 0, 0),
                                fields={"window": CAP_WINDOW}))
    case.channels.append(channel)
    return case


def sync_shift_max():
    """SYNC_SHIFT written as 31, which the block takes as 30.

    The channelizer raises sync on multiples of 2^30 ticks, and the channel's
    only sync beat lies at 0x4000_0000, halfway between two multiples of
    2^31. Both grants must be placed from that beat.
    """
    case = Case("sync_shift_max", ts_start=0x4000_0000 - 60, sync_shift=30)
    case.sync_register = 31
    channel = Channel(0, k=1, profile=0, latency=3.5)
    channel.bursts.append(Burst(tag=0x71, length=64, arrivals=[(0.25, 1.0)]))
    channel.bursts.append(Burst(tag=0x72, length=64, arrivals=[(-0.4, 1.0)], guard_symbols=8))
    case.channels.append(channel)
    return case


# =============================================================================
# Symbols at a rate boundary
# =============================================================================

# Later-grant guard of 8 k = 3 symbols, counted in k = 2 symbols
REACH_GUARD_SYMBOLS = 16


def rate_reach():
    """Rate boundary on the latest end of a k = 3 grant, and the symbols that read past it.

    Every channel has grant A at k = 3 (64 symbols, window of 8 samples each
    side) and grant B at k = 2 and set 1 one guard of 8 k = 3 symbols later.
    B's window starts at A's latest end, so the boundary lies on sample
    x_A + 136 and B's window is not cut. A arrives 5 samples late on channel
    0, at its last window position on channel 1 (found with out of window),
    and on time on channel 2. Every B arrives on time, clear of the boundary.
    """
    case = Case("rate_reach", ts_start=0x0730_0000)
    case.strobes = True
    for number, (delay, flags) in enumerate(((2.5, None), (3.5, FOUND | OUT_OF_WINDOW), (0.0, None))):
        channel = Channel(number, k=3, profile=2, latency=3.0 + 0.5 * number)
        channel.bursts.append(Burst(tag=0xE00 + 16 * number, length=64, arrivals=[(delay, 1.0)],
                                    flags=flags))
        channel.bursts.append(Burst(tag=0xE01 + 16 * number, length=64, arrivals=[(0.0, 1.0)],
                                    guard_symbols=REACH_GUARD_SYMBOLS, mode=(2, 3, 1, 0),
                                    fields={"window": (8, 4)}))
        case.channels.append(channel)
    case.verify = lambda built: check_reach_boundaries(built, "floor")
    return case


def rate_reach_early():
    """Later burst on the first position of its window, which starts on the boundary.

    Channels 0 and 2 change from k = 1 to k = 6, channels 1 and 3 from k = 3
    to k = 2 (a 60-symbol earlier grant, so the later one starts on a
    minislot at the 8-symbol guard). Each later window starts on a grid point
    less than one grid step after the earlier grant's latest end, so the
    boundary lies on the cap at the window's start. B arrives on the first window position
    on channels 0 and 1, where its first preamble symbols read across the
    boundary, and on time on channels 2 and 3.
    """
    case = Case("rate_reach_early", ts_start=0x0740_0000)
    case.strobes = True
    shapes = (
        (1, 0, 64, (4, 4), 0.3, 6, 5, (7, 4)),
        (3, 2, 60, (4, 1), -0.3, 2, 3, (5, 4)),
    )
    for number in range(4):
        k, profile, length, window, delay, later_k, later_profile, later_window = shapes[number % 2]
        channel = Channel(number, k=k, profile=profile, latency=3.0 + 0.5 * number)
        channel.bursts.append(Burst(tag=0xE40 + 16 * number, length=length, arrivals=[(delay, 1.0)],
                                    fields={"window": window}))
        first = number < 2
        channel.bursts.append(Burst(tag=0xE41 + 16 * number, length=64,
                                    arrivals=[(-later_window[0] if first else 0.0, 1.0)],
                                    flags=FOUND | OUT_OF_WINDOW if first else None, guard_symbols=8,
                                    mode=(later_k, later_profile, 1, 0), fields={"window": later_window}))
        case.channels.append(channel)
    case.verify = lambda built: check_reach_boundaries(built, "cap")
    return case


def check_reach_boundaries(case, term):
    """Refuses a case whose boundaries moved off the term they were built on."""
    for channel in case.channels:
        earlier, later = channel.bursts[:2]
        (boundary, _), = case.boundaries[channel.number]
        m = max(earlier.k, later.k)
        latest = (earlier.t_start + window_ticks(case, earlier)[1]
                  + earlier.length * earlier.symbol_ticks)
        start = later.t_start - window_ticks(case, later)[0]
        floor, cap = model_rate.grid_ceil(latest, m), model_rate.grid_floor(start, m)
        if term == "floor" and boundary != floor or term == "cap" and (boundary != cap or floor == cap):
            raise ValueError(f"channel {channel.number}: boundary {boundary} not on the {term}")
        if later.cut is not None:
            raise ValueError(f"grant {later.tag:#x}: window cut")


# One millisecond of idle channel before the rate change, and the MAC's lead
IDLE_GRANT_CYCLE = 400_000
IDLE_LEAD_SYMBOLS = 200


def rate_idle():
    """Rate and coefficient set change after 1 ms without grants on the channel.

    Grant 0x61 runs at k = 1 with set 0. Grant 0x62 (k = 2, set 1) is
    accepted about 1 ms after the first burst's latest end and 800 ticks
    before its own window, so the midpoint between the two lies in the past.
    The boundary is then placed NOTICE after the acceptance, which the
    channelizer computes from the grant's cycle as the MAC would tell it.
    """
    case = Case("rate_idle", ts_start=0x0610_0000)
    channel = Channel(0, k=1, profile=0, latency=3.0, calibration=30)
    channel.bursts.append(Burst(tag=0x61, length=64, arrivals=[(0.3, 1.0)]))
    channel.bursts.append(Burst(tag=0x62, length=64, arrivals=[(-0.45, 1.0)], mode=(2, 1, 1, 0),
                                grant_cycle=IDLE_GRANT_CYCLE, start_cycle=IDLE_GRANT_CYCLE,
                                lead_symbols=IDLE_LEAD_SYMBOLS))
    case.channels.append(channel)
    return case


def wrap():
    """Windows on both sides of the 2^32 tick wrap."""
    case = Case("wrap", ts_start=0xFFFF_FE00)
    channel = Channel(0, k=2, profile=1, latency=2.5, calibration=-60)
    straddling = Burst(tag=0x41, length=48, arrivals=[(0.7, 1.0)])
    straddling.minislot = 2 ** 26
    straddling.t_start = 2 ** 32
    channel.bursts.append(straddling)
    channel.bursts.append(Burst(tag=0x42, length=48, arrivals=[(-1.2, 1.0)], lead_symbols=20))
    case.channels.append(channel)
    return case


def link_stress():
    """Lock under the servo's stated conditions, then a link drop into holdover."""
    case = Case("link_stress", ts_start=0x0A00_0000)
    lock_cycle = 512 * 6144
    case.keys.update(time_source="link", lock_cycle=lock_cycle, cable_ns=50000,
                     cable_reverse_ns=49800, jitter_ps=2000, ppm_milli=20000,
                     frame_error_percent=2, lock_tolerance_ps=2000, measure_exchanges=1024,
                     rms_limit_ps=500, link_down_cycle=lock_cycle + 1025 * 6144,
                     link_down_cycles=10 * 6144)
    return case


IRQ_LOCK, IRQ_UNLOCK, IRQ_HOLDOVER, IRQ_FAILOVER, IRQ_LINK_DOWN, IRQ_JUMP = 1, 2, 4, 8, 16, 32
STATUS_LOCKED, STATUS_HOLDOVER, STATUS_ACTIVE_LINK = 0, 1, 2


def ranging_series(channel, first_tag, from_cycle, count, spacing):
    """Periodic-ranging grants whose windows follow one another from a case cycle."""
    for n in range(count):
        channel.bursts.append(Burst(tag=first_tag + n, length=64,
                                    arrivals=[(0.3 * (n % 5) - 0.6, 1.0)],
                                    grant_class=CLASS_PERIODIC, lead_symbols=4,
                                    start_cycle=from_cycle + n * spacing))


def failover():
    """Failover, holdover entry and return of a link, with ranging bursts across each.

    Link 1 has 4 ns of asymmetry that is left out of its register, so its
    offset reads 2 ns from link 0's and the failover latches a bias. During
    the holdover the server's frequency moves by 3 ppm. After link 1 returns
    the drift must be removed by the loop and not kept as a bias (R2-4).
    """
    case = Case("failover", ts_start=0x0080_0000)
    lock = LINK_LOCK_CYCLE
    case.keys.update(time_source="link", links=2, lock_cycle=lock, cable_ns=1000,
                     cable1_ns=1200, cable1_reverse_ns=1196)
    case.symbol_values = False
    link1_view_ps = -(1200 - 1196 - case.link1_asymmetry_ns) / 2 * 1000
    case.irq_enable = IRQ_LOCK | IRQ_HOLDOVER | IRQ_FAILOVER | IRQ_LINK_DOWN
    case.strobes = True
    settle = DOWN_FRAMES + 2
    drop0 = lock + 20 * EXCHANGE_CYCLES
    drop1 = drop0 + 100 * EXCHANGE_CYCLES
    ppm_change = drop1 + 10 * EXCHANGE_CYCLES
    back1 = drop1 + 100 * EXCHANGE_CYCLES
    case.events += [
        (lock + 2000, "irq", 0x3F, IRQ_LOCK | IRQ_JUMP),
        (lock + 3000, "expect", STATUS_ACTIVE_LINK, 0),
        (drop0 - 4 * EXCHANGE_CYCLES, "watch", 80, 0, 0),
        (drop0, "link_down", 0),
        (drop0 + settle * EXCHANGE_CYCLES, "expect", STATUS_ACTIVE_LINK, 1),
        (drop0 + settle * EXCHANGE_CYCLES + 1, "expect", STATUS_HOLDOVER, 0),
        (drop0 + settle * EXCHANGE_CYCLES + 2, "irq", 0x3F, IRQ_FAILOVER | IRQ_LINK_DOWN),
        (drop0 + 80 * EXCHANGE_CYCLES, "reference", round(link1_view_ps)),
        (drop0 + 80 * EXCHANGE_CYCLES + 1, "watch", 16, 0, 500),
        (drop1, "link_down", 1),
        (drop1 + settle * EXCHANGE_CYCLES, "expect", STATUS_HOLDOVER, 1),
        (drop1 + settle * EXCHANGE_CYCLES + 2, "irq", 0x3D, IRQ_HOLDOVER | IRQ_LINK_DOWN),
        (ppm_change, "server_ppm", 3000),
        (back1 - 2 * EXCHANGE_CYCLES, "watch", 300, 0, 0),
        (back1, "link_up", 1),
        (back1 + 200 * EXCHANGE_CYCLES, "watch", 96, 0, 500),
        (back1 + 300 * EXCHANGE_CYCLES, "expect", STATUS_HOLDOVER, 0),
        (back1 + 300 * EXCHANGE_CYCLES + 1, "expect", STATUS_ACTIVE_LINK, 1),
        (back1 + 300 * EXCHANGE_CYCLES + 2, "expect", STATUS_LOCKED, 1),
    ]
    channel = Channel(0, k=2, profile=1, latency=3.0, calibration=20, start_cycle=lock + 4000)
    ranging_series(channel, 0x500, drop0 + 2 * EXCHANGE_CYCLES, 6, 12000)
    ranging_series(channel, 0x510, drop1 + 2 * EXCHANGE_CYCLES, 6, 12000)
    ranging_series(channel, 0x520, back1 + 300 * EXCHANGE_CYCLES - 30000, 2, 12000)
    case.channels.append(channel)
    return case


def jump_queued():
    """Software jump of +2,048 ticks with two grants queued across it.

    The queued grants name their minislots in the new time scale. Before the
    jump their windows lie 2,048 samples late but inside the horizon, so they
    wait in the queue and are converted again when the anchor moves.
    """
    case = Case("jump_queued", ts_start=0x0123_8000)
    case.strobes = True
    case.symbol_values = False
    jump_cycle = 20000
    jump_ticks = 2048
    case.events.append((jump_cycle, "jump", jump_ticks * 65536))
    case.irq_enable = IRQ_JUMP
    case.events.append((jump_cycle + 3000, "irq", IRQ_JUMP, IRQ_JUMP))
    channel = Channel(0, k=1, profile=0, latency=3.0, calibration=50)
    channel.bursts.append(Burst(tag=0x71, length=64, arrivals=[(0.5, 1.0)]))
    channel.bursts.append(Burst(tag=0x72, length=64, arrivals=[(-0.7, 1.0)], lead_symbols=8,
                                grant_cycle=jump_cycle - 3000, start_cycle=jump_cycle + 3000,
                                jump_ticks=jump_ticks))
    channel.bursts.append(Burst(tag=0x73, length=64, arrivals=[(1.1, 1.0)], lead_symbols=8,
                                grant_cycle=jump_cycle - 2900, start_cycle=jump_cycle + 9000,
                                jump_ticks=jump_ticks))
    channel.bursts.append(Burst(tag=0x74, length=64, arrivals=[(0.2, 1.0)], lead_symbols=8,
                                grant_cycle=jump_cycle + 2000, start_cycle=jump_cycle + 15000,
                                jump_ticks=jump_ticks))
    case.channels.append(channel)
    return case


def jump_open(name, jump_ticks):
    """Software jump while channel 0's window is open and channel 1's burst is demodulated.

    Both grants were placed before the jump, so their samples stay where they
    were and both are reported in full, as without the jump.
    """
    case = Case(name, ts_start=0x0123_4000)
    jump_cycle = 30000
    case.events.append((jump_cycle, "jump", jump_ticks * 65536))
    minislot_ticks = 64

    # Channel 0 is expected 96 ticks after the jump, so its window is open when
    # the jump lands. Channel 1's 128-symbol burst started 160 ticks before it.
    searched = Channel(0, k=1, profile=0, latency=3.5, calibration=40)
    searched.bursts.append(Burst(tag=0x81, length=64, arrivals=[(0.5, 1.0)]))
    demodulated = Channel(1, k=1, profile=0, latency=3.0, calibration=-60)
    demodulated.bursts.append(Burst(tag=0x82, length=128, arrivals=[(-0.6, 1.0)]))
    for channel, offset in ((searched, 896), (demodulated, 640)):
        burst = channel.bursts[0]
        burst.minislot = (case.ts_start + offset) // minislot_ticks
        burst.t_start = burst.minislot * minislot_ticks
        case.channels.append(channel)
    return case


def strobes():
    """Symbol strobes at k = 1 to 6 and minislot strobes at M = 0 to 3, and two
    rate changes (k = 5 to 6 and 2 to 1) at the minimum guard. No grant has a
    burst, so each is reported with no energy after its symbols."""
    case = Case("strobes", ts_start=0x0155_0000)
    case.strobes = True
    quiet = dict(arrivals=[], length=40, lead_symbols=8, mask=ALL_FLAGS & ~OUT_OF_WINDOW)
    for number in range(6):
        channel = Channel(number, k=number + 1, profile=number, latency=2.0 + number,
                          minislot_shift=number % 4)
        channel.bursts.append(Burst(tag=0x800 + number, **quiet))
        case.channels.append(channel)
    channel = Channel(6, k=5, profile=4, latency=4.0)
    channel.bursts.append(Burst(tag=0x806, **quiet))
    channel.bursts.append(Burst(tag=0x816, guard_symbols=8, mode=(6, 5, 0, 0), **quiet))
    case.channels.append(channel)
    channel = Channel(7, k=2, profile=1, latency=4.0, minislot_shift=1)
    channel.bursts.append(Burst(tag=0x807, **quiet))
    channel.bursts.append(Burst(tag=0x817, guard_symbols=8, mode=(1, 0, 0, 0), **quiet))
    case.channels.append(channel)
    return case


RESET_ACCESS_AFTER, RESET_ACCESS_DURING = 0, 1


def clk_reset():
    """clk resets alone with a window open, grants queued and APB reads.

    The first reset meets burst 0x92 while its window is open and grant 0x93
    queued. A grant and a sample beat are presented in the first cycle after
    it, and ID is read in the first pclk cycle after it. The second reset is short and an ID read
    started inside it must wait and be served. The third lasts over 16 pclk
    cycles, so the read started inside it ends with PSLVERR.
    """
    case = Case("clk_reset", ts_start=0x0510_0000)
    case.symbol_values = False
    channel = Channel(0, k=1, profile=0, latency=3.0, calibration=-40)
    case.channels.append(channel)
    channel.bursts.append(Burst(tag=0x91, length=64, arrivals=[(0.4, 1.0)]))
    cut = Burst(tag=0x92, length=64, arrivals=[(-0.3, 1.0)], lead_symbols=40)
    queued = Burst(tag=0x93, length=64, arrivals=[(0.2, 1.0)], lead_symbols=40)
    channel.bursts += [cut, queued]
    instants = plan_channel(case, channel)[0]

    # The preamble of 0x92 has arrived and its window is still open. The reset
    # ends so that a sample beat falls in the first cycle after it.
    reset_length = 24
    target = case.cycle_of(cut.t_start + 20 * cut.symbol_ticks) + reset_length
    reset_cycle = min(c for c in (case.cycle_of(t + channel.latency) for t in instants)
                      if c >= target) - reset_length
    after = reset_cycle + reset_length
    cut.dropped = queued.dropped = True
    case.keys.update(reset_cycle=reset_cycle, reset_length=reset_length)

    unanchored = Burst(tag=0x94, length=64, arrivals=[], flags=UNANCHORED, grant_cycle=after)
    unanchored.t_start = queued.t_start
    unanchored.minislot = queued.minislot
    channel.bursts.append(unanchored)
    channel.bursts.append(Burst(tag=0x95, length=64, arrivals=[(0.7, 1.0)],
                                grant_cycle=after + 8000, lead_symbols=100))
    plan_channel(case, channel)

    second = channel.bursts[-1].deadline
    second = case.cycle_of(second) + 4000
    case.events.append((second, "clk_reset", 24, RESET_ACCESS_DURING))
    third = second + 10000
    case.events.append((third, "clk_reset", 200, RESET_ACCESS_DURING))
    channel.bursts.append(Burst(tag=0x96, length=64, arrivals=[(-0.9, 1.0)],
                                grant_cycle=third + 8000, lead_symbols=100))
    return case


def pclk_reset():
    """pclk resets alone, cutting APB writes at every pclk edge while bursts
    are received, then cutting JUMP_CMD writes after the last burst."""
    case = Case("pclk_reset", ts_start=0x0520_0000)
    case.symbol_values = False
    case.strobes = True
    channel = Channel(0, k=1, profile=0, latency=3.0, calibration=30)
    case.channels.append(channel)
    for n in range(3):
        channel.bursts.append(Burst(tag=0xA1 + n, length=64, arrivals=[(0.5 - 0.4 * n, 1.0)],
                                    lead_symbols=20))
    plan_channel(case, channel)
    first = channel.bursts[0]
    case.events.append((case.cycle_of(first.t_start) - 500, "pclk_sweep", 16))
    last = max(burst.deadline for burst in channel.bursts)
    case.events.append((case.cycle_of(last) + 6000, "pclk_jump_sweep", 16, 64 * 65536))
    return case


def link_reset():
    """clk reset of a block locked over link 0, released with a receive strobe
    in its first cycle, then the link and the lock must come back."""
    case = Case("link_reset", ts_start=0x0540_0000)
    lock = LINK_LOCK_CYCLE
    reset_cycle = lock + 20 * EXCHANGE_CYCLES
    case.keys.update(time_source="link", lock_cycle=lock, cable_ns=1000, reset_cycle=reset_cycle,
                     reset_length=24)
    case.irq_enable = IRQ_LOCK
    relock = reset_cycle + LINK_LOCK_CYCLE
    case.events += [
        (reset_cycle + 10 * EXCHANGE_CYCLES, "link_check", 0),
        (relock, "expect", STATUS_LOCKED, 1),
        (relock + 1, "irq", IRQ_LOCK | IRQ_UNLOCK | IRQ_LINK_DOWN, IRQ_LOCK),
        (relock + 2, "link_check", 0),
    ]
    return case


def apb_clk_reset():
    """Scratch register writes that meet a 4-cycle clk reset, swept over the
    transfer one clk cycle at a time (DR-8)."""
    case = Case("apb_clk_reset", ts_start=0x0530_0000)
    case.events.append((3000, "clk_apb_sweep", 48))
    return case


ENERGY_THR = 40000
ENERGY_MARGIN = 1.5


def check_energy_threshold(case):
    """Refuses a case whose rewritten ENERGY_THR lies near either window energy."""
    below, above = window_energy(case, 0xD3), window_energy(case, 0xD4)
    print(f"{case.name}: window energy {below:.0f} and {above:.0f}, ENERGY_THR {ENERGY_THR}")
    if below * ENERGY_MARGIN > ENERGY_THR or above < ENERGY_THR * ENERGY_MARGIN:
        raise ValueError(f"{case.name}: ENERGY_THR too close to a window energy")


def window_energy(case, tag):
    """Window energy of a grant's best position, computed from doc/interface.rst.

    The channel's beats pass the matched filter by its formula with the
    coefficients as written, are narrowed to 8 bits by PDET_SHIFT with
    saturation, and are correlated with the grant's 32 reference symbols. The
    energy is the sum of I^2 + Q^2 over the 32 samples of the best position.
    """
    loaded = case.loaded
    slot = next(s for s in loaded.slots if s.grant.tag == tag)
    burst = next(b for c in case.channels for b in c.bursts if b.tag == tag)
    stream = np.array([complex(b[2], b[3]) for b in loaded.beats if b[1] == slot.grant.channel])
    gain = case.coefficient_gains.get(burst.coef_set, 1.0)
    coefficients = np.array([round(value * gain) for value in
                             model_rrc.mf_coefficients(ROLLOFF_OF_SET[burst.coef_set])])
    filtered = model_rrc.mf_apply_int(stream, coefficients)
    narrow = [np.clip(np.floor(part / 2 ** PDET_SHIFT), -128, 127)
              for part in (filtered.real, filtered.imag)]
    narrow = narrow[0] + 1j * narrow[1]
    offset = burst.fields.get("pre_offset", 0)
    reference = qpsk_points(reset_preamble(offset + PREAMBLE_SYMBOLS)[offset:]) * math.sqrt(2.0)
    positions = np.arange(slot.span[0] + 8, slot.span[1] + 8)
    power = [abs(np.sum(np.conj(reference) * narrow[p:p + 64:2])) ** 2 for p in positions]
    best = positions[int(np.argmax(power))]
    return float(np.sum(np.abs(narrow[best:best + 64:2]) ** 2))


def profile_snapshot(name="profile_snapshot", store=False):
    """Coefficient set change at the same rate, and profiles rewritten in use (DR-7).

    On channel 0, grant 0xD1 (coefficient set 0) is followed at the minimum
    guard by 0xD2 (set 1, written at half gain) at k = 1. Profile 2 is then
    rewritten while the initial-ranging window of 0xD3 is open, 40 samples
    before its peak is complete, and 0xD4 is offered after the writes. With
    store, the store symbols of the old preamble are rewritten with it. The
    new ENERGY_THR lies above the window energy of 0xD3 and below that of
    0xD4. On channel 1, profile 3 is rewritten while 0xE1 is demodulated:
    preamble, loop, constants and window at the window close, mode (BPSK to
    QPSK) in the middle of the data. 0xE4, accepted before the writes and
    reaching the head after them, keeps its window of 4 symbols with its burst
    3 symbols late, and 0xE2 follows with the new window of 2. Each burst is
    sent with the fields its grant must take.
    """
    case = Case(name, ts_start=0x0560_0000)

    # Set 1 at half gain, so a symbol of 0xD1 filtered with it lands half way to zero
    case.coefficient_gains = {1: 0.5}
    channel = Channel(0, k=1, profile=0, latency=3.0, calibration=70)
    channel.bursts.append(Burst(tag=0xD1, length=56, arrivals=[(0.4, 1.0)]))
    channel.bursts.append(Burst(tag=0xD2, length=64, arrivals=[(-0.6, 1.0)], guard_symbols=8,
                                mode=(1, 1, 1, 2)))
    open_grant = Burst(tag=0xD3, length=64, arrivals=[(10.0, 0.35)], grant_class=CLASS_INITIAL,
                       window=32, mode=(1, 2, 1, 0))
    channel.bursts.append(open_grant)
    case.channels.append(channel)
    plan_channel(case, channel)

    # Window positions from x - 32 samples, peak at x + 20 needing raw samples to x + 90
    write_cycle = case.cycle_of(open_grant.t_start + channel.calibration / 256.0 + 50
                                + channel.latency)
    after = Burst(tag=0xD4, length=64, arrivals=[(-1.2, 1.0)], mode=(1, 2, 1, 0),
                  grant_cycle=write_cycle + 600,
                  fields=dict(pre_offset=32, detector=4, loop=0xF463, energy_thr=ENERGY_THR),
                  rewritten=True)
    channel.bursts.append(after)
    plan_channel(case, channel)

    # Store symbols 0 to 31 become symbols 96 to 127. No later grant uses them.
    if store:
        later = reset_preamble(128)[96:]
        for word in range(2):
            case.events.append((write_cycle, "write", f"{REG_PREAMBLE_STORE + 4 * word:04x}",
                                f"{store_word(later[16 * word:16 * word + 16]):08x}"))
    rewrite_events(case, write_cycle, after,
                   (PROF_PREAMBLE, PROF_DETECT, PROF_RANGING, PROF_START, PROF_MODE, PROF_GAINS,
                    PROF_LOOP))

    channel = Channel(1, k=1, profile=3, latency=2.5, calibration=-50)
    demodulated = Burst(tag=0xE1, length=96, arrivals=[(-0.9, 1.0)], fields=dict(bpsk=True))
    new_fields = dict(pre_offset=64, detector=2, loop=0x8563)

    # 0xE4 is queued behind 0xE3 (profile 4), so it reaches the head after the
    # writes. It keeps the window it was accepted with and takes the rest anew.
    channel.bursts += [demodulated,
                       Burst(tag=0xE3, length=64, arrivals=[(0.3, 1.0)], mode=(1, 4, 0, 0)),
                       Burst(tag=0xE4, length=64, arrivals=[(3.0, 1.0)], fields=new_fields,
                             rewritten=True)]
    case.channels.append(channel)
    plan_channel(case, channel)

    # Window close at raw sample ceil(x) + 8 + 8 - 1 + 62, data samples for 2,500 cycles after
    first = math.ceil(demodulated.t_start + channel.calibration / 256.0)
    close_cycle = case.cycle_of(first + 77 + channel.latency)
    mode_cycle = close_cycle + 1200
    after = Burst(tag=0xE2, length=64, arrivals=[(0.7, 1.0)], grant_cycle=mode_cycle + 600,
                  fields=dict(new_fields, window=(2, 2)), rewritten=True)
    channel.bursts.append(after)
    plan_channel(case, channel)
    rewrite_events(case, close_cycle, after,
                   (PROF_PREAMBLE, PROF_RANGING, PROF_START, PROF_GAINS, PROF_LOOP, PROF_WINDOW))
    rewrite_events(case, mode_cycle, after, (PROF_MODE,))
    case.events.sort(key=lambda event: event[0])
    case.verify = check_energy_threshold
    return case


# =============================================================================
# Cases built with the reference model
# =============================================================================

# Fraction of a sample by which a burst starts before a sample position
MU_EDGE = 0.97


def model_built(name, seed=1, esn0_db=40.0):
    built = model_case.Case(name, seed=seed, esn0_db=esn0_db)
    built.generator = "dv/tb/hand_cases.py"
    return built


def mu_wrap():
    """Bursts whose start puts mu just below 1 at both ends of a data window.

    For a window [s, e) of preamble start positions, bursts start at
    s - 1 + 0.97, s + 0.97, e - 3 + 0.97 and e - 2 + 0.97 samples, so the
    integer peak is s, s + 1, e - 2 and e - 1 and the base index steps once
    more than the symbol count within the first symbols. Peaks at s and e - 1
    are window edges. Channel 0 runs at k = 1 and channel 1 at k = 3.
    """
    built = model_built("mu_wrap")
    built.profile(0, k=1)
    built.profile(2, k=3)
    slots = []
    for channel, profile in ((0, 0), (1, 2)):
        for n in range(4):
            slots.append((built.grant(channel, 0x900 + 16 * channel + n, 200 + 400 * n, 64,
                                      model_expect.CLASS_DATA, profile), n))
    built.place()
    for slot, n in slots:
        period = 1 << (built.regs.profiles[slot.grant.profile].k - 1)
        start, stop = slot.span
        position = (start - 1, start, stop - 3, stop - 2)[n] + MU_EDGE
        slot.arrivals = [model_case.Arrival((position - slot.x) * period, phase=0.4 * n)]
    return built.build()


def collision_ratio(built, slot):
    """Second peak over main peak of a slot, computed from doc/interface.rst.

    The channel's beats pass the matched filter by its formula, are narrowed
    to 8 bits by PDET_SHIFT with saturation, and are correlated with the 32
    reference symbols at every window position. The second peak is the best
    position at least 4 samples from the main one.
    """
    channel = slot.grant.channel
    stream = np.array([complex(b[2], b[3]) for b in built.beats if b[1] == channel])
    rolloff = built.slot_rolloff(slot)
    filtered = model_rrc.mf_apply_int(stream, model_rrc.mf_coefficients(rolloff))
    narrow = [np.clip(np.floor(part / 2 ** built.regs.pdet_shift), -128, 127)
              for part in (filtered.real, filtered.imag)]
    narrow = narrow[0] + 1j * narrow[1]
    profile = built.regs.profiles[slot.grant.profile]
    codes = built.regs.store()[profile.pre_offset:profile.pre_offset + PREAMBLE_SYMBOLS]
    reference = model_burst.qpsk(codes) * math.sqrt(2.0)
    positions = np.arange(slot.span[0] + 8, slot.span[1] + 8)
    power = np.array([abs(np.sum(np.conj(reference) * narrow[p:p + 64:2])) ** 2
                      for p in positions])
    main = int(np.argmax(power))
    apart = np.abs(np.arange(len(positions)) - main) >= 4
    return float(np.max(power[apart]) / power[main])


def contention():
    """Empty and doubly occupied contention slots (R2-5).

    Initial-ranging slots of 32 symbols at k = 2: empty, two bursts 20 symbols
    apart, two bursts 3 symbols apart (closer than one preamble), and a second
    burst 6 dB down, below the collision threshold. Channel 1 has two bursts
    3 symbols apart inside a data window of plus or minus 4 symbols. PDET_SHIFT
    is 7, so the correlator samples do not clip. The collision flag follows
    collision_ratio, which must lie clear of the threshold.
    """
    built = model_built("contention", esn0_db=30.0)
    built.regs.pdet_shift = 7
    initial = model_expect.CLASS_INITIAL
    built.profile(1, k=2, energy_thr=32)
    built.profile(3, k=2, energy_thr=32)
    symbol = 4.0
    built.grant(0, 0x301, 300, 64, initial, 1, ir_window=32)
    built.grant(0, 0x302, 700, 64, initial, 1, ir_window=32,
                arrivals=[model_case.Arrival(-12.3 * symbol), model_case.Arrival(7.7 * symbol, -1.0, phase=1.0)])
    built.grant(0, 0x303, 1100, 64, initial, 1, ir_window=32,
                arrivals=[model_case.Arrival(4.2 * symbol), model_case.Arrival(1.2 * symbol, -1.5, phase=-2.0)])
    built.grant(0, 0x304, 1500, 64, initial, 1, ir_window=32,
                arrivals=[model_case.Arrival(-3.6 * symbol), model_case.Arrival(8.4 * symbol, -6.0, phase=0.5)])
    built.grant(1, 0x311, 300, 64, model_expect.CLASS_DATA, 3,
                arrivals=[model_case.Arrival(1.6 * symbol), model_case.Arrival(-1.4 * symbol, -1.0, phase=2.5)])
    built.build()
    plain_reports = built.reports
    threshold = built.regs.profiles[1].collision_thr / 256
    collides = {}
    for slot in built.slots:
        if len(slot.arrivals) < 2:
            continue
        ratio = collision_ratio(built, slot)
        if abs(ratio - threshold) < 0.1:
            raise ValueError(f"grant {slot.grant.tag}: second peak ratio {ratio:.3f} too close to the threshold")
        collides[slot.grant.tag] = ratio > threshold

    # The offset bound holds for a single burst. With two bursts only the choice
    # of the stronger one is checked, to half the distance between the two.
    # Reports come in grant port order, so each is matched to its slot by tag
    slots = {slot.grant.tag: slot for slot in built.slots}

    def reports():
        out = plain_reports()
        for report in out:
            slot = slots[report.tag]
            if slot.grant.tag not in collides:
                continue
            report.flags &= ~model_expect.COLLISION
            if collides[slot.grant.tag]:
                report.flags |= model_expect.COLLISION
            apart = abs(slot.arrivals[0].offset - slot.arrivals[1].offset)
            report.tolerance = int(apart * 256 / 2)
        return out

    built.reports = reports
    return built


# =============================================================================
# Preamble and grant shapes of the carrier steps
# =============================================================================

# Grant start samples and the room left between bursts of one channel
SHAPE_FIRST_SAMPLE = 200
SHAPE_GAP_SAMPLES = 120
SHAPE_CFO = 2e-3


def carrier_shapes(name, pre_length, lengths, seed, misses=(), energy_thr=0x0100, cfo=SHAPE_CFO,
                   esn0_db=model_case.SYMBOL_ESN0_DB):
    """Bursts at k = 1 and Es/N0 30 dB on channels 0 and 1 (one per lane).

    lengths gives the grant lengths of each channel in order, and misses the
    (channel, grant number) pairs sent without a burst. Offsets lie within
    plus or minus 3 symbols with the peak off the sample grid, and each burst
    has its own carrier phase and a frequency offset drawn from plus or minus
    cfo cycle per symbol.
    """
    built = model_built(name, seed=seed, esn0_db=esn0_db)
    built.profile(0, k=1, pre_length=pre_length, energy_thr=energy_thr)
    rng = np.random.default_rng(seed)
    for channel in (0, 1):
        sample = SHAPE_FIRST_SAMPLE
        for n, length in enumerate(lengths[channel]):
            arrivals = []
            if (channel, n) not in misses:
                offset = rng.integers(-3, 3) * 2 + rng.uniform(0.25, 0.75)
                arrivals = [model_case.Arrival(offset, phase=rng.uniform(-3, 3),
                                               cfo=rng.uniform(-cfo, cfo))]
            built.grant(channel, 0xA00 + 0x40 * channel + n, sample, length,
                        model_expect.CLASS_DATA, 0, arrivals=arrivals)
            sample += 2 * length + SHAPE_GAP_SAMPLES
    return built.build()


def carrier_pre64(name="carrier_pre64", esn0_db=model_case.SYMBOL_ESN0_DB):
    """64-symbol preamble, so PROF_START and PROF_RANGING differ, with 32 data symbols."""
    return carrier_shapes(name, 64, {0: [96] * 3, 1: [96] * 3}, seed=11, esn0_db=esn0_db)


def carrier_pre256(name="carrier_pre256", esn0_db=model_case.SYMBOL_ESN0_DB):
    """The longest preamble, 256 symbols, with 32 data symbols and the largest carrier offsets."""
    return carrier_shapes(name, 256, {0: [288] * 2, 1: [288] * 2}, seed=18, cfo=2.5e-3,
                          esn0_db=esn0_db)


def carrier_pre34():
    """34-symbol preamble, the shortest whose start-pass sums differ from the ranging sums."""
    return carrier_shapes("carrier_pre34", 34, {0: [64] * 3, 1: [64] * 3}, seed=12)


def carrier_data1(name="carrier_data1", esn0_db=model_case.SYMBOL_ESN0_DB):
    """One data symbol after a 32-symbol preamble (length L + 1)."""
    return carrier_shapes(name, 32, {0: [33] * 4, 1: [33] * 4}, seed=13, esn0_db=esn0_db)


def carrier_pre_only():
    """Grants of the preamble alone (length L), which take no second step."""
    return carrier_shapes("carrier_pre_only", 32, {0: [32] * 4, 1: [32] * 4}, seed=14)


def carrier_short(name="carrier_short", esn0_db=model_case.SYMBOL_ESN0_DB):
    """Grants shorter than the 32-symbol preamble, with even and odd lengths."""
    return carrier_shapes(name, 32, {0: [24, 21, 24], 1: [21, 24, 21]}, seed=15, esn0_db=esn0_db)


def carrier_miss():
    """Grants without a burst followed by found bursts on the same channel.

    The grants without a burst are longer than the preamble, so their jobs
    take the second step as well. ENERGY_THR is 32 so that noise alone is not
    flagged no energy.
    """
    lengths = {0: [64, 64, 40, 48], 1: [64, 64, 64]}
    return carrier_shapes("carrier_miss", 32, lengths, seed=16, misses={(0, 0), (0, 2), (1, 1)},
                          energy_thr=32)


# PROF_START of carrier_start_unused, far from the value that a 32-symbol preamble needs
UNUSED_START_WORD = 0x7FFF_0001


def carrier_start_unused():
    """32- and 33-symbol preambles whose PROF_START holds UNUSED_START_WORD.

    The start offset of a preamble of 33 symbols or less is taken from
    PROF_RANGING, so every burst must be ranged and demodulated as with the
    matching PROF_START.
    """
    built = carrier_shapes("carrier_start_unused", 32, {0: [64] * 3, 1: [33] * 3}, seed=20)
    built.profile(1, k=1, pre_length=33)
    for slot in built.slots:
        if slot.grant.channel == 1:
            slot.grant.profile = 1
    built.build()
    writes = built.regs.writes
    start_words = {model_regs.PROFILE_BASE + model_regs.PROFILE_STRIDE * number
                   + model_regs.PROF_START for number in (0, 1)}

    def unused_start():
        return [(address, UNUSED_START_WORD if address in start_words else value)
                for address, value in writes()]

    built.regs.writes = unused_start
    return built


# Grant lengths of the aligned lane case, so that held preambles end at different times
LANE_LENGTHS = (33, 40, 48, 64)


def carrier_lanes():
    """All 32 channels with aligned windows, so that start passes and second carrier
    estimates of the 16 channels of a lane meet at the carrier start.

    Each channel has two grants, whose lengths cycle through LANE_LENGTHS with
    the channel number. Es/N0 is 40 dB, so that noise alone does not take a
    soft symbol past the bound in the 2,960 symbols checked.
    """
    built = model_built("carrier_lanes", seed=19, esn0_db=40.0)
    built.profile(0, k=1)
    rng = np.random.default_rng(19)
    for channel in range(32):
        sample = SHAPE_FIRST_SAMPLE
        for n in range(2):
            length = LANE_LENGTHS[(channel + n) % len(LANE_LENGTHS)]
            offset = rng.integers(-3, 3) * 2 + rng.uniform(0.25, 0.75)
            arrivals = [model_case.Arrival(offset, phase=rng.uniform(-3, 3),
                                           cfo=rng.uniform(-SHAPE_CFO, SHAPE_CFO))]
            built.grant(channel, 0xC00 + 0x10 * channel + n, sample, length,
                        model_expect.CLASS_DATA, 0, arrivals=arrivals)
            sample += 2 * max(LANE_LENGTHS) + SHAPE_GAP_SAMPLES
    return built.build()


def carrier_store_wrap():
    """Preambles that run past the end of the 1,024-symbol store and continue at symbol 0.

    Channel 0 takes PRE_OFFSET 1000 with PRE_LENGTH 64, so the correlator's
    reference and the held preamble both cross the end, and channel 1 takes
    PRE_OFFSET 1016 with PRE_LENGTH 32.
    """
    built = carrier_shapes("carrier_store_wrap", 64, {0: [96] * 3, 1: [64] * 3}, seed=22)
    built.profile(0, k=1, pre_offset=1000, pre_length=64)
    built.profile(1, k=1, pre_offset=1016, pre_length=32)
    for slot in built.slots:
        slot.grant.profile = slot.grant.channel
    return built.build()


# Shortest data grant of short_ranging, and its largest carrier offset in cycles per symbol
SHORT_RANGING_FIRST = 16
SHORT_RANGING_CFO = 0.008


def short_ranging():
    """Data grants of 16 to 31 symbols with the profile 0 reset values, at 40 dB.

    Each burst holds the grant's first symbols of the 32-symbol reset preamble
    and nothing after them. PEAK_THR is lowered to 96, because a 16-symbol burst
    correlates at 128, the reset threshold. Every length is sent 16 times,
    with the peak 0 to 15/16 sample past the grid in steps of 1/16, over
    channels 0 to 15 (both lanes). Each burst has its own carrier phase and a
    frequency offset within plus or minus SHORT_RANGING_CFO, which moves the
    correlator's refined start off the true start, so that the start offset and
    the ranging load have an error to correct. Only the flags
    and the offset within 0.05 symbol of the offset sent are compared, so
    symbols.txt and fields.txt list nothing.
    """
    built = model_built("short_ranging", seed=23, esn0_db=40.0)
    built.profile(0, k=1, peak_thr=96)
    rng = np.random.default_rng(23)
    sample = {}
    number = 0
    for step in range(16):
        for length in range(SHORT_RANGING_FIRST, PREAMBLE_SYMBOLS):
            channel = number % 16
            fraction = ((step + length) % 16) / 16
            offset = rng.integers(-3, 3) * 2 + fraction
            arrivals = [model_case.Arrival(offset, phase=rng.uniform(-3, 3),
                                           cfo=rng.uniform(-SHORT_RANGING_CFO, SHORT_RANGING_CFO))]
            first = sample.get(channel, SHAPE_FIRST_SAMPLE)
            built.grant(channel, 0xD00 + number, first, length, model_expect.CLASS_DATA, 0,
                        arrivals=arrivals)
            sample[channel] = first + 2 * length + SHAPE_GAP_SAMPLES
            number += 1
    return without_values(built.build())


def without_values(built):
    """Drop a model-built case's soft symbols and report fields, keeping its reports."""

    def header_only(folder, header):
        with open(os.path.join(folder, "fields.txt"), "w") as out:
            out.write(header + "\n")

    built.expected_symbols = lambda: iter(())
    built.write_fields = header_only
    return built


def pre_over256():
    """PRE_LENGTH 300, past the 256 of the specification.

    Such a grant is not invalid and is reported once with its granted symbols,
    but no bound applies to its values, so only the immediate flags are
    compared (all clear) and no soft symbol or report field is listed.
    """
    built = carrier_shapes("pre_over256", 300, {0: [320, 40], 1: [40, 320]}, seed=21)
    plain_reports = built.reports
    immediate = (model_expect.INVALID | model_expect.LATE | model_expect.EARLY
                 | model_expect.UNANCHORED)

    def reports():
        out = plain_reports()
        for report in out:
            report.mask = immediate
        return out

    built.reports = reports
    return without_values(built)


# Symbol of the cut burst from which its channel delivers no more samples, per preamble length
DEADLINE_CUT_SYMBOL = {32: 44, 64: 48}


def carrier_deadline():
    """Channels that stop delivering samples in the middle of a burst.

    Channel 0 (32-symbol preamble) stops in the data of its second burst, and
    channel 1 (64-symbol preamble) in the held preamble of its second burst,
    both after the window has closed. The second burst is reported found,
    truncated and deadline, and the third, which gets no sample at all, is
    reported truncated and deadline without found. Its no energy and out of
    window flags are not compared, because no window position was searched.
    Channels 2 and 3 share the lanes of channels 0 and 1 and keep receiving
    bursts until after both deadlines. Soft symbols and report fields are left
    to the other carrier cases, so symbols.txt and fields.txt list nothing.
    """
    built = model_built("carrier_deadline", seed=17, esn0_db=model_case.SYMBOL_ESN0_DB)
    built.profile(0, k=1, pre_length=32)
    built.profile(1, k=1, pre_length=64)
    rng = np.random.default_rng(17)
    cuts = {}
    for channel, profile, length, count in ((0, 0, 64, 3), (1, 1, 96, 3), (2, 0, 64, 6),
                                            (3, 1, 96, 5)):
        sample = SHAPE_FIRST_SAMPLE
        for n in range(count):
            arrivals = []
            if channel > 1 or n < 2:
                offset = rng.integers(-3, 3) * 2 + rng.uniform(0.25, 0.75)
                arrivals = [model_case.Arrival(offset, phase=rng.uniform(-3, 3),
                                               cfo=rng.uniform(-SHAPE_CFO, SHAPE_CFO))]
            slot = built.grant(channel, 0xB00 + 0x40 * channel + n, sample, length,
                               model_expect.CLASS_DATA, profile, arrivals=arrivals)
            if channel < 2 and n == 1:
                cuts[channel] = slot
            sample += 2 * length + SHAPE_GAP_SAMPLES
    built.build()

    # Drop every beat of channels 0 and 1 from the cut symbol of their second burst on
    last = {}
    for channel, slot in cuts.items():
        profile = built.regs.profiles[slot.grant.profile]
        start = slot.x + slot.arrivals[0].offset / (1 << (profile.k - 1))
        last[channel] = math.ceil(start + 2 * DEADLINE_CUT_SYMBOL[profile.pre_length])
    count = {}
    kept = []
    for beat in built.beats:
        index = count.get(beat[1], 0)
        count[beat[1]] = index + 1
        if beat[1] not in last or index < last[beat[1]]:
            kept.append(beat)
    built.beats = kept

    plain_reports = built.reports
    cut_tags = {slot.grant.tag for slot in cuts.values()}
    silent_tags = {slot.grant.tag for slot in built.slots
                   if slot.grant.channel in cuts and not slot.arrivals}

    def reports():
        out = plain_reports()
        for report in out:
            if report.tag in cut_tags:
                report.flags |= model_expect.TRUNCATED | model_expect.DEADLINE
            elif report.tag in silent_tags:
                report.flags = model_expect.TRUNCATED | model_expect.DEADLINE
                report.mask = model_expect.ALL_FLAGS & ~(model_expect.NO_ENERGY
                                                         | model_expect.OUT_OF_WINDOW)
        return out

    built.reports = reports
    return without_values(built)


MODEL_CASES = {
    "mu_wrap": mu_wrap,
    "contention": contention,
    "carrier_pre64": carrier_pre64,
    "carrier_pre256": carrier_pre256,
    "carrier_pre34": carrier_pre34,
    "carrier_data1": carrier_data1,
    "carrier_pre_only": carrier_pre_only,
    "carrier_short": carrier_short,
    "carrier_miss": carrier_miss,
    "carrier_deadline": carrier_deadline,
    "carrier_lanes": carrier_lanes,
    "carrier_start_unused": carrier_start_unused,
    "pre_over256": pre_over256,
    "carrier_store_wrap": carrier_store_wrap,
    "short_ranging": short_ranging,
}

# The same stimulus with the noise 30 dB down, for the per-symbol soft bound
POINT_ESN0_DB = 60.0
MODEL_CASES.update({
    "carrier_pre64_60db": lambda: carrier_pre64("carrier_pre64_60db", POINT_ESN0_DB),
    "carrier_pre256_60db": lambda: carrier_pre256("carrier_pre256_60db", POINT_ESN0_DB),
    "carrier_data1_60db": lambda: carrier_data1("carrier_data1_60db", POINT_ESN0_DB),
    "carrier_short_60db": lambda: carrier_short("carrier_short_60db", POINT_ESN0_DB),
})


CASES = {
    "one_k1_jump": one_channel_k1,
    "one_k6_link": one_channel_k6_link,
    "four_channels": four_channels,
    "ir_empty": initial_ranging_empty,
    "ir_double": initial_ranging_double,
    "reset_mid": reset_mid_traffic,
    "rate_switch": rate_switch,
    "wrap": wrap,
    "rate_guard": rate_guard,
    "rate_idle": rate_idle,
    "rate_cap": rate_cap,
    "rate_reach": rate_reach,
    "rate_reach_early": rate_reach_early,
    "sync_shift_max": sync_shift_max,
    "link_stress": link_stress,
    "failover": failover,
    "jump_queued": jump_queued,
    "jump_open": lambda: jump_open("jump_open", 4096),
    "jump_open_back": lambda: jump_open("jump_open_back", -4096),
    "strobes": strobes,
    "clk_reset": clk_reset,
    "pclk_reset": pclk_reset,
    "apb_clk_reset": apb_clk_reset,
    "link_reset": link_reset,
    "profile_snapshot": profile_snapshot,
    "store_snapshot": lambda: profile_snapshot("store_snapshot", store=True),
}


def main():
    parser = argparse.ArgumentParser()
    default_out = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..",
                                                "tests", "cases"))
    parser.add_argument("--out", default=default_out)
    parser.add_argument("names", nargs="*", default=sorted(list(CASES) + list(MODEL_CASES)))
    options = parser.parse_args()
    for name in options.names:
        if name in MODEL_CASES:
            built = MODEL_CASES[name]()
            built.write(os.path.join(options.out, name))
            make_case.write_model_soft(built, os.path.join(options.out, name))
        else:
            case = CASES[name]()
            write_case(case, options.out)
            if case.verify:
                case.verify(case)
        print(f"wrote {os.path.join(options.out, name)}")


if __name__ == "__main__":
    main()
