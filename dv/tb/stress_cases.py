#!/usr/bin/env python3
# =============================================================================
# stress_cases.py
# Writes the random mixed-traffic top-level cases
# =============================================================================

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from ftr_model import burst as model_burst  # noqa: E402
from ftr_model import case as model_case  # noqa: E402
from ftr_model import expect  # noqa: E402
from ftr_model import regs as model_regs  # noqa: E402
from ftr_model import rrc as model_rrc  # noqa: E402
import make_case  # noqa: E402

GENERATOR = "dv/tb/stress_cases.py"
CHANNELS = 32
CYCLES_PER_TICK = 37.5
ESN0_DB = 40.0

DATA, PERIODIC, INITIAL, RESERVED = (expect.CLASS_DATA, expect.CLASS_PERIODIC, expect.CLASS_INITIAL,
                                     expect.CLASS_RESERVED)
IMMEDIATE = expect.LATE | expect.EARLY | expect.UNANCHORED | expect.INVALID

# Profiles whose mode or preamble the block must refuse, written over model defaults
PROFILE_RATE_ZERO = 13
PROFILE_RATE_SEVEN = 14
PROFILE_NO_PREAMBLE = 15

# Correlator thresholds at reset, and how far from a threshold a window must stay
PEAK_THR = 0x80
COLLISION_THR = 0x80
THRESHOLD_MARGIN = 2.0
COLLISION_MARGIN = 0.1

# Scratch register of the pclk reset events, the calibration of the last channel
SCRATCH_CHANNEL = 31


# =============================================================================
# Case builder
# =============================================================================


class StressCase(model_case.Case):
    """Model case builder with grants that the model does not refuse itself.

    A slot with forced flags is reported at once with those flags. Its
    profile may hold a rate outside 1 to 6, so it is left out of the rate of
    its channel, and a channel with no other grant has rate 0.
    """

    def rate(self, number):
        rates = {self.regs.profiles[s.grant.profile].k for s in self.slots
                 if s.grant.channel == number and not getattr(s, "forced", 0)}
        if not rates and number in self.silent:
            return 0
        if len(rates) != 1:
            raise ValueError(f"channel {number} needs exactly one rate, has {sorted(rates)}")
        return rates.pop()

    def immediate(self, slot, profile):
        forced = getattr(slot, "forced", 0)
        return forced if forced else super().immediate(slot, profile)

    def forced_grant(self, channel, tag, sample, length, grant_class, profile, flags,
                     ir_window=0, offer=None, rate_channel=None):
        """A grant reported at once. Its minislot comes from rate_channel's sample grid."""
        home = channel if rate_channel is None else rate_channel
        grant = expect.Grant(0, channel, tag, 0, length, grant_class, profile, ir_window)
        slot = model_case.Slot(grant, [], model_case.GRANT_LEAD_SAMPLES if offer is None else offer)
        slot.forced = flags
        self.slots.append(slot)
        grant.minislot = self.minislot_at(home, sample)
        if home != channel:
            self.silent.add(channel)
        return slot


def reset_mode(profile):
    """Rate and coefficient set of a profile at its register reset values."""
    return profile % 6 + 1, 0


def profile_writes(built, extra):
    """Appends raw profile writes after the model's own, so they take effect."""
    writes = built.regs.writes

    def patched():
        return writes() + extra

    built.regs.writes = patched


def invalid_profiles(built):
    """Profiles 13 to 15 hold K = 0, K = 7 and PRE_LENGTH 0 at the ports."""
    for number in (PROFILE_RATE_ZERO, PROFILE_RATE_SEVEN, PROFILE_NO_PREAMBLE):
        built.profile(number, k=1)
    base = model_regs.PROFILE_BASE
    stride = model_regs.PROFILE_STRIDE
    qpsk = model_regs.MODULATIONS["qpsk"] << 4
    profile_writes(built, [
        (base + stride * PROFILE_RATE_ZERO + model_regs.PROF_MODE, qpsk | 0),
        (base + stride * PROFILE_RATE_SEVEN + model_regs.PROF_MODE, qpsk | 7),
        (base + stride * PROFILE_NO_PREAMBLE + model_regs.PROF_PREAMBLE, 0),
    ])


# =============================================================================
# Correlator scan
# =============================================================================


def window_scan(built, slot):
    """Correlation level and energy at every position of a slot's window.

    The channel's beats pass the matched filter by its formula and are narrowed
    by PDET_SHIFT with saturation, as doc/interface.rst gives them. The level
    is |corr|^2 x 256 / (32 x energy), with corr against unit-magnitude
    reference symbols, so a position is above threshold where level exceeds
    PEAK_THR.
    """
    channel = slot.grant.channel
    rolloff = built.slot_rolloff(slot)
    cache = built.__dict__.setdefault("filtered", {})
    if (channel, rolloff) not in cache:
        stream = np.array([complex(b[2], b[3]) for b in built.beats if b[1] == channel])
        cache[channel, rolloff] = model_rrc.mf_apply_int(stream, model_rrc.mf_coefficients(rolloff))
    filtered = cache[channel, rolloff]
    shift = built.regs.pdet_shift
    narrow = [np.clip(np.floor(part / 2**shift), -128, 127) for part in (filtered.real,
                                                                        filtered.imag)]
    narrow = narrow[0] + 1j * narrow[1]
    profile = built.regs.profiles[slot.grant.profile]
    reference = model_burst.qpsk(built.regs.preamble_codes(profile, expect.CORRELATOR_SYMBOLS))
    levels, energies = [], []
    for position in range(slot.span[0] + 8, slot.span[1] + 8):
        taps = narrow[position:position + 64:2]
        energy = float(np.sum(np.abs(taps) ** 2))
        power = abs(np.sum(np.conj(reference) * taps)) ** 2
        energies.append(energy)
        levels.append(power * 256 / (32 * energy) if energy > 0 else 0.0)
    return np.array(levels), np.array(energies)


def empty_flags(built, slot):
    """Flags of a window without a burst, refused where noise could decide them."""
    profile = built.regs.profiles[slot.grant.profile]
    levels, energies = window_scan(built, slot)
    if energies.max() < profile.energy_thr / THRESHOLD_MARGIN:
        return expect.NO_ENERGY
    if energies.min() < profile.energy_thr * THRESHOLD_MARGIN:
        raise ValueError(f"grant {slot.grant.tag}: window energy near ENERGY_THR")
    if levels.max() > profile.peak_thr / THRESHOLD_MARGIN:
        raise ValueError(f"grant {slot.grant.tag}: noise correlates near PEAK_THR")
    return 0


def collision_ratio(built, slot):
    """Second peak over main peak, the second at least 4 positions away."""
    levels, energies = window_scan(built, slot)
    power = levels * energies
    main = int(np.argmax(power))
    apart = np.abs(np.arange(len(power)) - main) >= 4
    return float(np.max(power[apart]) / power[main])


DROPPED = "dropped"


def finish_reports(built, overrides):
    """Wraps the model's reports with the expectations computed here.

    overrides maps a tag to (flags, mask), to a function of the model's
    report that changes it in place, or to DROPPED for a grant that a clk
    reset removes without a report. Dropped reports stay in the list, which
    the model pairs with its slots, and are left out of expect.txt.
    """
    plain = built.reports
    built.dropped = {tag for tag, change in overrides.items() if change is DROPPED}

    def reports():
        out = plain()
        for report in out:
            change = overrides.get(report.tag)
            if callable(change):
                change(report)
            elif change is not None and change is not DROPPED:
                report.flags, report.mask = change
        return out

    built.reports = reports

    # Soft symbols and fields are listed only for reports that the model fully predicts
    plain_symbols = built.expected_symbols
    skipped = {tag for tag, change in overrides.items() if callable(change) or change is DROPPED}

    def expected_symbols():
        for grant, codes in plain_symbols():
            if grant.tag not in skipped:
                yield grant, codes

    built.expected_symbols = expected_symbols


# =============================================================================
# Random traffic
# =============================================================================

# Profiles of the mixed case: number, rate and fields
MIX_PROFILES = {
    0: dict(k=1),
    1: dict(k=1, detector="mmd", coef_set=1, pre_length=64, window_pre=6, window_post=3),
    2: dict(k=1, detector="eld", coef_set=2, pre_length=256),
    3: dict(k=1, detector="mzcd", energy_thr=20000),
    4: dict(k=2, energy_thr=0),
    5: dict(k=2, detector="meld", coef_set=1, pre_length=48, window_pre=2, window_post=8),
    6: dict(k=3, coef_set=2),
    7: dict(k=4, detector="mmd"),
    8: dict(k=5, detector="eld", coef_set=1),
    9: dict(k=6, window_pre=3, window_post=3),
    10: dict(k=1, energy_thr=0),
}

# Profiles of each rate that a channel draws from
MIX_RATE_PROFILES = {1: (0, 1, 2, 3, 10), 2: (4, 5), 3: (6,), 4: (7,), 5: (8,), 6: (9,)}


def expected_index(built, slot):
    """Expected sample index x of a grant, as the model places it."""
    g = slot.grant
    period = 1 << (built.regs.profiles[g.profile].k - 1)
    config = built.channel_config(g.channel)
    start = (g.minislot << (6 + config.minislot_shift)) % model_case.WRAP
    expected = start + config.calibration / 256
    return model_case.wrap_signed(expected - built.first_instant(g.channel)) / period


class Traffic:
    """Random grants on one channel, placed one after another."""

    def __init__(self, built, rng, channel, k, first_sample, stop_sample, tag_base,
                 guard=(16, 80)):
        self.built = built
        self.guard = guard
        self.rng = rng
        self.channel = channel
        self.k = k
        self.sample = first_sample
        self.stop = stop_sample
        self.tag = tag_base
        self.plans = []

    def next_tag(self):
        self.tag += 1
        return self.tag

    def add(self, length, grant_class, profile, ir_window=0, arrivals=1, lead=None):
        fields = MIX_PROFILES[profile]
        if grant_class == INITIAL:
            pre = post = 2 * ir_window
        else:
            pre, post = 2 * fields.get("window_pre", 4), 2 * fields.get("window_post", 4)
        start = self.sample + pre
        offer = max(2, start - pre - (lead if lead is not None else
                                      int(self.rng.integers(120, 600))))
        slot = self.built.grant(self.channel, self.next_tag(), start, length, grant_class,
                                profile, ir_window=ir_window, offer=offer)
        self.plans.append((slot, arrivals))

        # The minislot grid can move the expected start by up to a minislot, so the guard
        # is counted from the expected start itself
        guard = int(self.rng.integers(*self.guard))
        self.sample = math.ceil(expected_index(self.built, slot)) + post + 2 * length + guard

        # A late grant is offered after its window, and the grants behind it after that
        if lead is not None and lead < 0:
            self.sample = max(self.sample, offer + 300)
        return slot


# Longest grant per rate, which keeps the slow channels within the case
LENGTH_CAP = {1: 300, 2: 300, 3: 100, 4: 64, 5: 40, 6: 36}


def mix_grant(traffic, rng, profiles):
    """One grant of a random class, length and profile."""
    profile = int(rng.choice(profiles))
    cap = LENGTH_CAP[traffic.k]
    fields = MIX_PROFILES[profile]
    pre_length = fields.get("pre_length", 32)
    roll = rng.uniform()
    if profile in (3, 4, 10) and roll < 0.5:
        return traffic.add(min(int(rng.integers(32, 80)), cap), DATA, profile, arrivals=0)
    if pre_length == 256:
        return traffic.add(int(rng.integers(256, 300)), DATA, profile)
    if roll < 0.15:
        return traffic.add(int(rng.integers(20, 32)), DATA, profile)
    if roll < 0.25:
        return traffic.add(int(rng.integers(4, 12)), PERIODIC, profile)
    if roll < 0.5 and fields["k"] <= 2:
        window = int(rng.integers(40, 300))
        two = rng.uniform() < 0.4
        return traffic.add(48, INITIAL, profile, ir_window=window, arrivals=2 if two else 1)
    grant_class = PERIODIC if rng.uniform() < 0.3 else DATA
    return traffic.add(min(int(rng.integers(33, 130)), cap), grant_class, profile)


def place_arrivals(built, rng, plans):
    """Bursts inside each window, clear of its edges and of the neighbouring bursts."""
    for slot, count in plans:
        if count == 0:
            continue
        period = 1 << (built.regs.profiles[slot.grant.profile].k - 1)
        start, stop = slot.span
        if count == 1:
            positions = [rng.uniform(start + 1.5, stop - 2.5)]
            levels = [0.0]
        else:
            # Two bursts of an initial-ranging slot, apart by more than a grant
            reach = stop - start - 4
            apart = 2 * slot.grant.length + 24
            if reach < apart + 8:
                positions = [rng.uniform(start + 1.5, stop - 2.5)]
                levels = [0.0]
            else:
                first = rng.uniform(start + 1.5, stop - 2.5 - apart)
                second = rng.uniform(first + apart, stop - 2.5)
                positions = [first, second] if rng.uniform() < 0.5 else [second, first]
                levels = [0.0, -float(rng.choice([1.0, 12.0]))]
        slot.arrivals = [model_case.Arrival((p - slot.x) * period, level_db=level,
                                            phase=rng.uniform(-3, 3),
                                            cfo=rng.uniform(-1e-3, 1e-3))
                         for p, level in zip(positions, levels)]


def resolve_windows(built, plans):
    """Expected flags of empty and doubly occupied windows, from the correlator scan."""
    overrides = {}
    for slot, count in plans:
        if slot.immediate:
            continue
        if not slot.arrivals:
            flags = empty_flags(built, slot)
            overrides[slot.grant.tag] = (flags, expect.ALL_FLAGS & ~expect.OUT_OF_WINDOW)
        elif len(slot.arrivals) > 1:
            ratio = collision_ratio(built, slot)
            threshold = COLLISION_THR / 256
            if abs(ratio - threshold) < COLLISION_MARGIN:
                raise ValueError(f"grant {slot.grant.tag}: second peak {ratio:.2f} near threshold")
            collides = ratio > threshold

            def set_collision(report, collides=collides):
                report.flags &= ~expect.COLLISION
                if collides:
                    report.flags |= expect.COLLISION

            overrides[slot.grant.tag] = set_collision
    return overrides


def immediate_grants(built, rng, traffic, silent):
    """Invalid, late, early and unanchored grants in among the traffic."""
    horizon = built.regs.horizon
    plans = []
    for n, (channel, k_traffic) in enumerate(traffic.items()):
        t = k_traffic
        sample = t.sample
        kind = n % 5
        if kind == 0:
            plans.append(built.forced_grant(channel, t.next_tag(), sample, 64, RESERVED,
                                            MIX_RATE_PROFILES[t.k][0], expect.INVALID))
            plans.append(built.forced_grant(channel, t.next_tag(), sample, 0, DATA,
                                            MIX_RATE_PROFILES[t.k][0], expect.INVALID))
        elif kind == 1:
            for window in (0, 1025, 2047):
                plans.append(built.forced_grant(channel, t.next_tag(), sample, 48, INITIAL,
                                                MIX_RATE_PROFILES[t.k][0], expect.INVALID,
                                                ir_window=window))
        elif kind == 2:
            for profile in (PROFILE_RATE_ZERO, PROFILE_RATE_SEVEN, PROFILE_NO_PREAMBLE):
                plans.append(built.forced_grant(channel, t.next_tag(), sample, 48, DATA, profile,
                                                expect.INVALID))
        elif kind == 3:
            # Offered well after its window has passed
            slot = t.add(64, DATA, MIX_RATE_PROFILES[t.k][0], arrivals=0, lead=-400)
            plans.append(slot)
        else:
            # Window start far beyond the horizon, so waiting in the queue cannot undo it
            plans.append(built.grant(channel, t.next_tag(), sample + horizon + 4000, 64, DATA,
                                     MIX_RATE_PROFILES[t.k][0], offer=sample - 200))
    for channel in silent:
        for n in range(3):
            built.grant(channel, 0x7000 + 16 * channel + n, 200 + 300 * n, 64, DATA, 0)
    return plans


def mix_case(name, seed, channels, silent=(), out_of_range=(), events=None, scale=1.0):
    """Random grants of every class on channels of rates 1 to 6.

    channels maps a channel to its rate. Every channel gets grants of random
    class, length and profile until its samples reach the stop sample of its
    rate, with an immediate grant of each kind spread over the channels.
    """
    built = StressCase(name, seed=seed, esn0_db=ESN0_DB)
    built.generator = GENERATOR
    rng = np.random.default_rng(seed)
    for number, fields in MIX_PROFILES.items():
        built.profile(number, **fields)
    invalid_profiles(built)
    built.regs.preamble = model_burst.default_preamble(32)
    built.silent.update(silent)
    for channel in channels:
        built.channel(channel, latency=float(rng.uniform(2.0, 30.0)),
                      calibration=int(rng.integers(-400, 400)))

    # Stop samples keep every rate within about the same number of cycles
    stop_of_rate = {1: 9000, 2: 4200, 3: 1900, 4: 900, 5: 380, 6: 200}
    traffic = {}
    for channel, k in channels.items():
        traffic[channel] = Traffic(built, rng, channel, k, 100 + int(rng.integers(0, 60)),
                                   int(stop_of_rate[k] * scale), 0x1000 * (channel + 1))
    plans = []
    for channel, t in traffic.items():
        while t.sample < t.stop * 0.5:
            mix_grant(t, rng, MIX_RATE_PROFILES[t.k])
    immediate_grants(built, rng, traffic, silent)
    for channel, t in traffic.items():
        while t.sample < t.stop:
            mix_grant(t, rng, MIX_RATE_PROFILES[t.k])
        plans += t.plans
    # Queued on the channel number modulo CHANNELS, which need not carry traffic
    for channel in out_of_range:
        home = channel % CHANNELS if channel % CHANNELS in channels else min(channels)
        rate = channels[home]
        built.forced_grant(channel, 0x7F00 + channel, 300, 40, DATA, MIX_RATE_PROFILES[rate][0],
                           expect.INVALID, offer=250, rate_channel=home)

    built.place()
    place_arrivals(built, rng, plans)
    built.build()
    overrides = resolve_windows(built, plans)
    finish_reports(built, overrides)
    if events:
        built.events = events(built)
    return built


# =============================================================================
# Cases
# =============================================================================


def pclk_events(built):
    """pclk resets cutting scratch writes and jump commands in mid-traffic."""
    return [(120_000, "pclk_sweep", 12), (240_000, "pclk_jump_sweep", 8, 0)]


MIX_RATES = {0: 1, 1: 1, 2: 2, 3: 2, 4: 3, 5: 1, 6: 4, 7: 5, 8: 1, 9: 6}


def stress_mix():
    return mix_case("stress_mix", 61, MIX_RATES, silent=(12,), events=pclk_events)


def stress_channel_range():
    """Grants of channels 40 and 255 on a 32-channel build, queued on channels 8 and 31."""
    return mix_case("stress_channel_range", 63, {8: 1, 9: 2}, out_of_range=(40, 255), scale=0.15)


# =============================================================================
# Long stalls of the output ports
# =============================================================================

# The symbol port stalls long enough to overrun the rings at k = 1, and the
# report port stalls inside it. Grants are offered up to GRANT_LEAD samples
# ahead, so every queue fills and s_grant_tready is low for most of the case.
OVERRUN_STALL_CYCLE = 60_000
OVERRUN_SYMBOL_STALL = 130_000
OVERRUN_REPORT_DELAY = 20_000
OVERRUN_REPORT_STALL = 60_000
OVERRUN_RECOVERY = 120_000
OVERRUN_END_CYCLE = 420_000
OVERRUN_LEAD = {1: 4500, 3: 1500}


def sample_estimate(built, channel, k, cycle):
    """Last sample of a channel at rate k presented by a case cycle, before the beats exist."""
    period = 1 << (k - 1)
    instant = built.time_at_cycle(cycle) - built.channel_config(channel).latency
    return int((instant - built.first_instant(channel)) // period)


def stalled_case(name, seed, channels):
    built = StressCase(name, seed=seed, esn0_db=ESN0_DB)
    built.generator = GENERATOR
    rng = np.random.default_rng(seed)
    for number, fields in MIX_PROFILES.items():
        built.profile(number, **fields)
    built.regs.preamble = model_burst.default_preamble(32)
    for channel in channels:
        built.channel(channel, latency=float(rng.uniform(2.0, 30.0)),
                      calibration=int(rng.integers(-400, 400)))
    return built, rng


def stress_overrun():
    """Symbol port stalled for 130,000 cycles and report port for 60,000 inside it.

    Grants whose bursts meet the stall or its recovery may be truncated, so
    only their tags, order, immediate flags, deadline and symbol counts are
    compared.
    Every later grant must be reported exactly.
    """
    channels = {0: 1, 1: 1, 2: 1, 3: 1, 4: 3}
    built, rng = stalled_case("stress_overrun", 64, channels)
    plans = []
    for channel, k in channels.items():
        profiles = (0, 1) if k == 1 else (6,)
        stop = sample_estimate(built, channel, k, OVERRUN_END_CYCLE)
        traffic = Traffic(built, rng, channel, k, 100, stop, 0x1000 * (channel + 1),
                          guard=(40, 200))
        while traffic.sample < traffic.stop:
            traffic.add(int(rng.integers(64, 101)), DATA, int(rng.choice(profiles)),
                        lead=OVERRUN_LEAD[k])
        plans += traffic.plans

    built.place()
    place_arrivals(built, rng, plans)
    built.build()

    stall_end = OVERRUN_STALL_CYCLE + OVERRUN_SYMBOL_STALL
    overrides = {}
    for slot, _ in plans:
        g = slot.grant
        first = built.sample_cycle(g.channel, slot.span[0])
        last = built.sample_cycle(g.channel, slot.span[1] + 2 * g.length)
        if last > OVERRUN_STALL_CYCLE - 10_000 and first < stall_end + OVERRUN_RECOVERY:
            overrides[g.tag] = mask_overrun
    finish_reports(built, overrides)
    built.events = [
        (OVERRUN_STALL_CYCLE, "stall", 0, OVERRUN_SYMBOL_STALL),
        (OVERRUN_STALL_CYCLE + OVERRUN_REPORT_DELAY, "stall", 1, OVERRUN_REPORT_STALL),
    ]
    return built


def mask_overrun(report):
    # Every channel keeps delivering samples, so an overrun must not set deadline.
    report.mask = IMMEDIATE | expect.DEADLINE


# =============================================================================
# Register reads through a sustained ring overrun
# =============================================================================

# Every channel gets one long burst while the symbol port is stalled, and the
# stall lasts until the ring has been written over past the end of every
# burst. When it ends, the lanes read nothing but lost ring words for a long
# time, and the register reads run through it.
STATS_CHANNELS = 32
STATS_LENGTH = 512
STATS_FIRST_SAMPLE = 300
STATS_LEAD = 150
STATS_STALL_CYCLE = 4_000
STATS_STALL = 142_000
STATS_POLL_CYCLE = 140_000
STATS_POLL_END = 200_000
STATS_WAIT_LIMIT = 200_000

# Samples of one channel's ring
RING_SAMPLES = 2304


def stats_overrun():
    """All 32 channels at k = 1 lose a whole 512-symbol burst each to a ring overrun.

    Every burst must be reported truncated without deadline and with all its
    symbols, and APB reads of the statistics, ID, status and timestamp run
    from just before the stall ends until long after it.
    """
    channels = {channel: 1 for channel in range(STATS_CHANNELS)}
    built, rng = stalled_case("stats_overrun", 81, channels)
    plans = []
    for channel in channels:
        traffic = Traffic(built, rng, channel, 1, STATS_FIRST_SAMPLE, STATS_FIRST_SAMPLE + 1,
                          0x100 * (channel + 1))
        traffic.add(STATS_LENGTH, DATA, 0, lead=STATS_LEAD)
        plans += traffic.plans

        # An invalid grant offered near the end of the stall keeps the samples coming
        last = sample_estimate(built, channel, 1, STATS_STALL_CYCLE + STATS_STALL - 4_000)
        built.forced_grant(channel, traffic.next_tag(), last, 0, DATA, 0, expect.INVALID,
                           offer=last)

    built.place()
    place_arrivals(built, rng, plans)
    built.build()

    stall_end = STATS_STALL_CYCLE + STATS_STALL
    for slot, _ in plans:
        g = slot.grant
        first = built.sample_cycle(g.channel, math.floor(slot.span[0]))
        rewritten = built.sample_cycle(g.channel, math.ceil(slot.span[1]) + 2 * g.length
                                       + RING_SAMPLES)
        if first < STATS_STALL_CYCLE or rewritten > stall_end - 2_000:
            raise ValueError(f"grant {g.tag} is not wholly lost inside the stall")

    finish_reports(built, {slot.grant.tag: mask_lost for slot, _ in plans})
    built.keys["apb_wait_limit"] = STATS_WAIT_LIMIT
    built.events = [
        (STATS_STALL_CYCLE, "stall", 0, STATS_STALL),
        (STATS_POLL_CYCLE, "apb_poll", STATS_POLL_END, 0, STATS_CHANNELS),
    ]
    return built


def mask_lost(report):
    report.flags = expect.TRUNCATED
    report.mask = IMMEDIATE | expect.DEADLINE | expect.TRUNCATED


# =============================================================================
# clk reset with both output ports stalled
# =============================================================================

# Both ports stall at RESET_HOLD_CYCLE with bursts queued and windows open, and
# the clk reset comes inside the stall, so the queued grants are dropped with
# their reports and symbols still inside the block.
RESET_HOLD_CYCLE = 120_000
RESET_HOLD = 40_000
RESET_DELAY = 15_000
RESET_LENGTH = 24
RESET_QUIET = 12_000
RESET_RESUME = 80_000
RESET_END_CYCLE = 330_000

# The testbench writes every register again after a clk reset and then jumps
# the timestamp back onto the case timeline. A sync beat before that jump
# would anchor the channel in the restarted scale, and the jump would carry
# the anchor off the sync grid and count a slip, so the channelizer keeps
# sync low from the reset until the jump has been answered, plus a margin.
# Each transfer is given twice the answer time of 7 pclk plus 15 clk cycles,
# and the first also the bridge recovery of 24 pclk plus 24 clk cycles.
PCLK_CYCLES = 4
TRANSFER_CYCLES = 2 * (7 * PCLK_CYCLES + 15)
RECOVERY_CYCLES = 24 * PCLK_CYCLES + 24
JUMP_TRANSFERS = 4
SYNC_HOLD_MARGIN = 1000


def sync_hold_end(reset_cycle, reset_length, writes):
    """Case cycle from which the channelizer raises sync again after a clk reset."""
    transfers = writes + JUMP_TRANSFERS
    return (reset_cycle + reset_length + RECOVERY_CYCLES + transfers * TRANSFER_CYCLES
            + SYNC_HOLD_MARGIN)


def hold_syncs(beats, reset_cycle, end):
    """Beats with sync cleared from the clk reset until the given case cycle."""
    return [(c, ch, i, q, 0 if reset_cycle <= c < end else s) for c, ch, i, q, s in beats]


def hold_reset_syncs(built):
    reset_cycle = built.keys["reset_cycle"]
    writes = sum(1 for line in built.regs.text("").splitlines()
                 if line and not line.startswith("#"))
    end = sync_hold_end(reset_cycle, built.keys["reset_length"], writes)
    built.beats = hold_syncs(built.beats, reset_cycle, end)


def stress_reset():
    """clk reset while grants of four channels are queued or in their windows and both
    output ports are stalled. A grant in the first cycle after the reset is reported
    unanchored, and grants offered once the registers and the timestamp are back
    are reported exactly."""
    channels = {0: 1, 1: 1, 2: 2, 3: 3}
    built, rng = stalled_case("stress_reset", 65, channels)
    reset_cycle = RESET_HOLD_CYCLE + RESET_DELAY
    plans, dropped, prompt = [], set(), None
    for channel, k in channels.items():
        profiles = MIX_RATE_PROFILES[k]
        traffic = Traffic(built, rng, channel, k, 100, 0, 0x1000 * (channel + 1))
        quiet = sample_estimate(built, channel, k, RESET_HOLD_CYCLE - RESET_QUIET)
        while True:
            length = int(rng.integers(33, 100))
            if traffic.sample + 2 * length + 40 > quiet:
                break
            traffic.add(length, DATA, int(rng.choice(profiles)))

        # Queued or in their windows when the ports stall, offered before it
        hold = sample_estimate(built, channel, k, RESET_HOLD_CYCLE - 2000)
        traffic.sample = sample_estimate(built, channel, k, RESET_HOLD_CYCLE + 3000)
        for _ in range(3):
            slot = traffic.add(int(rng.integers(33, 100)), DATA, int(rng.choice(profiles)),
                               lead=0)
            slot.offer = min(slot.offer, hold)
            dropped.add(slot.grant.tag)

        # The prompt grant is the channel's first after the reset and sets its rate
        if channel == 0:
            prompt = built.forced_grant(0, 0x0F00, traffic.sample + 400, 64, DATA, 0,
                                        expect.UNANCHORED)
            prompt.planned = False
            prompt.restart = True
            prompt.reset_mode = reset_mode(0)
        resumed = len(traffic.plans)

        resume = sample_estimate(built, channel, k, reset_cycle + RESET_RESUME)
        traffic.sample = max(traffic.sample, resume) + 200
        traffic.stop = sample_estimate(built, channel, k, RESET_END_CYCLE)
        while traffic.sample < traffic.stop:
            slot = traffic.add(int(rng.integers(33, 100)), DATA, int(rng.choice(profiles)),
                               lead=150)
            slot.offer = max(slot.offer, resume)
        if channel != 0:
            traffic.plans[resumed][0].restart = True
        plans += traffic.plans

    built.place()
    place_arrivals(built, rng, plans)
    built.build()

    # The reset ends clear of a sync beat of channel 0, so the prompt grant
    # reaches the head of its queue before the channel is anchored again.
    syncs = [b[0] for b in built.beats if b[1] == 0 and b[4]]
    while any(0 <= c - (reset_cycle + RESET_LENGTH) < 600 for c in syncs):
        reset_cycle += 100
    prompt.grant.cycle = reset_cycle + RESET_LENGTH
    built.keys.update(reset_cycle=reset_cycle, reset_length=RESET_LENGTH)
    finish_reports(built, {tag: DROPPED for tag in dropped})
    built.events = [(RESET_HOLD_CYCLE, "stall", 0, RESET_HOLD),
                    (RESET_HOLD_CYCLE, "stall", 1, RESET_HOLD)]
    return built


# =============================================================================
# Commanded jumps across the timestamp wrap
# =============================================================================

# The case timeline crosses 2^32 ticks at about case cycle 225,000. The jumps
# are multiples of the minislot and of the sync period, so minislots move by
# whole numbers and no sync beat slips.
JUMP_TS_START = (1 << 32) - 6000
JUMPS = ((140_000, 4096), (300_000, -512))
JUMP_END_CYCLE = 420_000
JUMP_TAIL_CYCLES = 1000
OPEN_BEFORE_TICKS = 256
JUMP_MARGIN_TICKS = 150
MINISLOT_TICKS = 64


def stress_jump():
    """Random traffic on four channels across two commanded jumps and the 2^32 wrap.

    A grant whose window opens after a jump gives its minislot in the new time
    scale, and one whose window opened before it keeps its sample positions,
    so every burst arrives at the sample where its expected position lies. No
    window start lies within the specification's opening time of a jump, nor
    within the amount of the backward jump before it.
    Grants placed after the backward jump are offered after it, because in the
    old time scale their windows would already have passed.
    """
    channels = {0: 1, 1: 1, 2: 2, 3: 3}
    built, rng = stalled_case("stress_jump", 66, channels)
    built.ts_start = JUMP_TS_START
    plans = []
    for channel, k in channels.items():
        stop = sample_estimate(built, channel, k, JUMP_END_CYCLE)
        traffic = Traffic(built, rng, channel, k, 100, stop, 0x1000 * (channel + 1))
        while traffic.sample < traffic.stop:
            mix_grant(traffic, rng, MIX_RATE_PROFILES[k])
        plans += traffic.plans

    # Grants whose window opens near a jump are taken out
    jump_ticks = [built.time_at_cycle(cycle) for cycle, _ in JUMPS]
    shift, kept = {}, []
    for slot, count in plans:
        g = slot.grant
        period = 1 << (built.regs.profiles[g.profile].k - 1)
        start = built.first_instant(g.channel) + (math.ceil(expected_index(built, slot))
                                                   - window_pre(built, slot)) * period
        moved, clear = 0, True
        for (cycle, amount), tick in zip(JUMPS, jump_ticks):
            if start - OPEN_BEFORE_TICKS - JUMP_MARGIN_TICKS > tick + JUMP_TAIL_CYCLES / CYCLES_PER_TICK:
                moved += amount
                if amount < 0:
                    offer = sample_estimate(built, g.channel, built.regs.profiles[g.profile].k,
                                            cycle + 3000)
                    slot.offer = max(slot.offer, offer)
            elif start + JUMP_MARGIN_TICKS > tick:
                clear = False

            # After a backward jump the new scale names these instants again, so a minislot
            # there would be ambiguous
            elif amount < 0 and start - amount + JUMP_MARGIN_TICKS > tick:
                clear = False
        if clear:
            shift[g.tag] = moved
            slot.scale = moved
            kept.append((slot, count))
        else:
            built.slots.remove(slot)

    built.jumps = list(JUMPS)
    built.place()
    place_arrivals(built, rng, kept)
    built.build()
    overrides = resolve_windows(built, kept)
    finish_reports(built, overrides)
    for slot, _ in kept:
        slot.grant.minislot = (slot.grant.minislot + shift[slot.grant.tag] // MINISLOT_TICKS) \
            % model_case.WRAP
    built.events = [(cycle, "jump", amount * 65536) for cycle, amount in JUMPS]
    return built


# Stalls shorter than a ring's worth of samples at k = 1
SHORT_STALL = 20_000
REPORT_STALL = 40_000


def stalled_grants(name, seed):
    """Five 64-symbol grants on each of channels 0 and 1 at k = 1, 400 samples apart."""
    built, rng = stalled_case(name, seed, {0: 1, 1: 1})
    for channel in (0, 1):
        for n in range(5):
            slot = built.grant(channel, 0x0C01 + 0x10 * channel + n, 300 + 400 * n, 64, DATA, 0,
                               offer=200 + 400 * n)
            arrive(slot, rng.uniform(-5, 5), phase=rng.uniform(-3, 3))
    built.build()
    return built


def window_cycle(built, number):
    return built.sample_cycle(0, built.slots[number].span[0])


def stall_short():
    """Symbol port stalled for 20,000 cycles from the first window, and the report port
    for as long from the third.

    20,000 cycles are 533 samples at k = 1, far fewer than the ring holds, so no
    sample is lost and every grant must be reported found without truncation,
    with its soft symbols, only later.
    """
    built = stalled_grants("stall_short", 69)
    built.events = [(window_cycle(built, 0), "stall", 0, SHORT_STALL),
                    (window_cycle(built, 2), "stall", 1, SHORT_STALL)]
    return built


def stall_report():
    """Report port alone stalled for 40,000 cycles (1,067 samples at k = 1) from the
    third window. No sample is lost, so every grant must be reported found without
    truncation, with its soft symbols, only later."""
    built = stalled_grants("stall_report", 70)
    built.events = [(window_cycle(built, 2), "stall", 1, REPORT_STALL)]
    return built


RESET_FULL_QUEUED = 19
RESET_FULL_OTHER = 4
RESET_FULL_CLEAR = 500
RESET_FULL_RESUME = 130_000

# A coefficient set change needs the specification's notice of 128 ticks before its window
RESET_FULL_LEAD = 250


def stress_reset_full():
    """clk reset while channel 0's grant queue is full and the grant port is blocked.

    Channel 0 is offered 19 grants at once, so 16 are queued and the 17th
    holds s_grant_tready low, and channel 1's four grants wait behind it. The
    reset drops the 16 queued grants. The waiting grants are taken as the
    reset ends, before either channel has a sync beat, and are reported
    unanchored. Grants before and long after the reset are reported exactly.
    """
    channels = {0: 1, 1: 2}
    built, rng = stalled_case("stress_reset_full", 72, channels)
    reset_cycle = RESET_HOLD_CYCLE
    plans, overrides = [], {}
    for channel, k in channels.items():
        traffic = Traffic(built, rng, channel, k, 100, 0, 0x1000 * (channel + 1))
        quiet = sample_estimate(built, channel, k, reset_cycle - RESET_QUIET)
        while True:
            length = int(rng.integers(33, 100))
            if traffic.sample + 2 * length + 40 > quiet:
                break
            traffic.add(length, DATA, int(rng.choice(MIX_RATE_PROFILES[k])))
        plans += traffic.plans

        # Offered together before the reset, with windows after it, channel 1 behind channel 0
        offer = sample_estimate(built, channel, k, reset_cycle - 6000 + 3000 * channel)
        first = sample_estimate(built, channel, k, reset_cycle + 20_000)
        count = RESET_FULL_QUEUED if channel == 0 else RESET_FULL_OTHER
        for n in range(count):
            tag = traffic.next_tag()
            if channel == 0 and n < 16:
                slot = built.grant(channel, tag, first + 180 * n, 64, DATA, 0, offer=offer)
                overrides[tag] = DROPPED
            else:
                # Taken with the registers at reset, where profile p runs at K = p mod 6 + 1,
                # so the profile number gives the channel's own rate. The timestamp restarts
                # from zero, so they are early at rate planning and take no part in it, but
                # the first of them gives the channel its rate and coefficient set 0.
                waiting = built.forced_grant(channel, tag, first + 180 * n, 64, DATA, k - 1,
                                             expect.UNANCHORED, offer=offer)
                waiting.planned = False
                waiting.restart = n == (16 if channel == 0 else 0)
                waiting.reset_mode = reset_mode(k - 1)
        traffic.plans = []
        # The model keeps the dropped windows, so later windows must not overlap them
        traffic.sample = sample_estimate(built, channel, k, reset_cycle + RESET_FULL_RESUME) + 200
        traffic.stop = sample_estimate(built, channel, k, reset_cycle + RESET_FULL_RESUME + 70_000)

        while traffic.sample < traffic.stop:
            traffic.add(int(rng.integers(33, 100)), DATA, int(rng.choice(MIX_RATE_PROFILES[k])),
                        lead=RESET_FULL_LEAD)
        plans += traffic.plans

    built.place()
    place_arrivals(built, rng, plans)
    built.build()

    # The waiting grants reach the head of their queues before any sync beat
    syncs = [b[0] for b in built.beats if b[4]]
    while any(0 <= c - (reset_cycle + RESET_LENGTH) < RESET_FULL_CLEAR for c in syncs):
        reset_cycle += 10
    built.keys.update(reset_cycle=reset_cycle, reset_length=RESET_LENGTH)
    overrides.update(resolve_windows(built, plans))
    finish_reports(built, overrides)
    return built


def reset_coef_boundary():
    """Coefficient set change after a grant reported unanchored in the first cycle
    after a clk reset.

    The unanchored grant 0x0E02 takes profile 0 at its reset values (K = 1,
    coefficient set 0). Once the registers are written again, channel 0's next
    grants use profile 11 (set 1) and channel 1's use profile 0, so only
    channel 0 changes its coefficient set after the unanchored grant. The
    unanchored grant is early at rate planning and gives the channel its
    first rate and set, so 0x0E03 has a boundary no later than its window
    start, and its first symbols read across it.
    """
    built, rng = directed_jump_case("reset_coef_boundary", 73)
    reset_cycle = 40_000
    prompt = None
    for channel, profile in ((0, 11), (1, 0)):
        tag = 0x0E01 + 0x10 * channel
        arrive(built.grant(channel, tag, 300, 64, DATA, 0, offer=250), rng.uniform(-5, 5))
        if channel == 0:
            prompt = built.forced_grant(0, tag + 1, 3000, 64, DATA, 0, expect.UNANCHORED)
            prompt.planned = False
            prompt.restart = True
            prompt.reset_mode = reset_mode(0)
        resume = sample_estimate(built, channel, 1, reset_cycle + RESET_RESUME)
        for n in range(2):
            slot = built.grant(channel, tag + 2 + n, resume + 300 + 300 * n, 64, DATA, profile,
                               offer=resume + 150 + 300 * n)
            slot.restart = channel == 1 and n == 0
            arrive(slot, rng.uniform(-5, 5))
    built.build()
    syncs = [b[0] for b in built.beats if b[1] == 0 and b[4]]
    while any(0 <= c - (reset_cycle + RESET_LENGTH) < RESET_FULL_CLEAR for c in syncs):
        reset_cycle += 10
    prompt.grant.cycle = reset_cycle + RESET_LENGTH
    built.keys.update(reset_cycle=reset_cycle, reset_length=RESET_LENGTH)
    return built


# Cycle of the unanchored grant, well after the case's first jump sets the timestamp
OVERLAP_OFFER_CYCLE = 5_000
OVERLAP_SYNC_CLEAR = 2_000


def unanchored_coef_overlap():
    """Unanchored grant placed later than the grants offered after it.

    SYNC_SHIFT is 10, so channel 0's first sync beat comes about 39,000
    cycles into the case. The grant 0x0E22 is offered long before it, with
    the timestamp already set, so it is planned normally and reported
    unanchored. Its minislot lies after the channel's next two grants, which
    are offered once the channel is anchored and use profile 12
    (coefficient set 2). Their rate boundary therefore follows a grant that
    ends after their windows start. The boundary to set 2 never lies before
    that end, so both are reported late. A third grant of each channel lies
    after the unanchored grant's latest end, and channel 0's must be
    demodulated with set 2. Channel 1 has the same grants on profile 0.
    """
    built, rng = directed_jump_case("unanchored_coef_overlap", 74)
    built.profile(12, k=1, coef_set=2)
    built.regs.sync_shift = 10
    for channel, profile in ((0, 12), (1, 0)):
        tag = 0x0E21 + 0x10 * channel
        for n in range(2):
            slot = built.grant(channel, tag + 2 + n, 1350 + 300 * n, 64, DATA, profile,
                               offer=1200 + 300 * n)
            arrive(slot, rng.uniform(-5, 5))
    for channel, profile in ((0, 12), (1, 0)):
        slot = built.grant(channel, 0x0E25 + 0x10 * channel, 2400, 64, DATA, profile, offer=2000)
        arrive(slot, rng.uniform(-5, 5))
    prompt = built.forced_grant(0, 0x0E22, 2050, 64, DATA, 0, expect.UNANCHORED)
    built.slots.remove(prompt)
    built.slots.insert(0, prompt)
    built.build()

    # Channel 0's samples start at its first sync beat, so the grant is offered by cycle
    syncs = [b[0] for b in built.beats if b[1] == 0 and b[4]]
    if min(syncs) < OVERLAP_OFFER_CYCLE + OVERLAP_SYNC_CLEAR:
        raise ValueError("channel 0 is anchored before its unanchored grant is decided")
    prompt.grant.cycle = OVERLAP_OFFER_CYCLE
    return built


# =============================================================================
# Widest initial-ranging windows
# =============================================================================

IR_MAX_WINDOW = 1024


def ir_max_window():
    """Initial-ranging windows of 1,024 symbols on four channels at k = 1 at once.

    Bursts lie two samples inside the first and three inside the last window
    position, or in the middle, so the burst nearest the window start is read
    from the ring about 2,100 samples after it arrived. Channel 3's first window is
    empty with ENERGY_THR 20,000 and is reported no energy.
    """
    built, rng = stalled_case("ir_max_window", 71, {0: 1, 1: 1, 2: 1, 3: 1})
    places = {0: ("start", "end"), 1: ("end", "middle"), 2: ("middle", "start"), 3: (None, "end")}
    overrides = {}
    slots = []
    for channel, where in places.items():
        sample = 2200
        for n, place in enumerate(where):
            profile = 3 if place is None else 0
            slot = built.grant(channel, 0x0D01 + 0x10 * channel + n, sample, 48, INITIAL, profile,
                               ir_window=IR_MAX_WINDOW, offer=sample - 2100)
            slots.append((slot, place))
            sample += 4 * IR_MAX_WINDOW + 2 * 48 + 200
    built.place()
    for slot, place in slots:
        start, stop = slot.span
        if place is None:
            continue
        position = {"start": start + 2.2, "end": stop - 3.3,
                    "middle": rng.uniform(start + 100, stop - 100)}[place]
        slot.arrivals = [model_case.Arrival(position - slot.x, phase=rng.uniform(-3, 3),
                                            cfo=rng.uniform(-1e-3, 1e-3))]
    built.build()
    for slot, place in slots:
        if place is None:
            overrides[slot.grant.tag] = (empty_flags(built, slot),
                                         expect.ALL_FLAGS & ~expect.OUT_OF_WINDOW)
    finish_reports(built, overrides)
    return built


# Directed cases reduced from stress_jump
DIRECTED_JUMP_CYCLE = 24_000
DIRECTED_JUMP_TICKS = 4096


def directed_jump_case(name, seed):
    built, rng = stalled_case(name, seed, {0: 1, 1: 1})
    built.profile(11, k=1, coef_set=1)
    return built, rng


def arrive(slot, offset_samples, phase=0.5):
    slot.arrivals = [model_case.Arrival(offset_samples, phase=phase)]


def new_scale(slot, ticks=DIRECTED_JUMP_TICKS):
    slot.grant.minislot = (slot.grant.minislot + ticks // MINISLOT_TICKS) % model_case.WRAP


def directed_jump(built, renamed, ticks=DIRECTED_JUMP_TICKS):
    """Tells the model of the case's jump and of the grants named in the new scale."""
    built.jumps = [(DIRECTED_JUMP_CYCLE, ticks)]
    for slot in renamed:
        slot.scale = ticks


def jump_in_burst():
    """Forward jump of 4,096 ticks in the middle of a 400-symbol burst on channel 0.

    Its window closed before the jump, so the burst keeps its sample positions
    and all its samples arrive. Channel 1 has a short burst that ends before
    the jump. Both are found, and a grant of each channel placed in the new
    time scale after the jump is found as well.
    """
    built, rng = directed_jump_case("jump_in_burst", 67)
    first = [built.grant(0, 0x0A01, 300, 400, DATA, 0, offer=250),
             built.grant(1, 0x0A11, 300, 64, DATA, 0, offer=250)]
    later = [built.grant(0, 0x0A02, 1700, 64, DATA, 0, offer=1500),
             built.grant(1, 0x0A12, 1700, 64, DATA, 0, offer=1500)]
    for slot in first + later:
        arrive(slot, rng.uniform(-5, 5))
    directed_jump(built, later)
    built.build()
    for slot in later:
        new_scale(slot)
    built.events = [(DIRECTED_JUMP_CYCLE, "jump", DIRECTED_JUMP_TICKS * 65536)]
    return built


def jump_coef_boundary():
    """Coefficient set change planned before a jump and crossed after it.

    Channel 0 has grant 0x0B01 (coefficient set 0) and grant 0x0B02
    (set 1), both accepted before a forward jump of 4,096 ticks that comes
    after the first burst and before the second window opens, and 0x0B03
    (set 1) offered after the jump. Channel 1 has the same grants with
    set 0 throughout. Both channels must report every grant found.
    """
    built, rng = directed_jump_case("jump_coef_boundary", 68)
    queued, later = [], []
    for channel, profile in ((0, 11), (1, 0)):
        tag = 0x0B01 + 0x10 * channel
        slot = built.grant(channel, tag, 300, 64, DATA, 0, offer=250)
        arrive(slot, rng.uniform(-5, 5))
        slot = built.grant(channel, tag + 1, 1600, 64, DATA, profile, offer=260)
        arrive(slot, rng.uniform(-5, 5))
        queued.append(slot)
        slot = built.grant(channel, tag + 2, 2200, 64, DATA, profile, offer=2000)
        arrive(slot, rng.uniform(-5, 5))
        later.append(slot)
    directed_jump(built, queued + later)
    built.build()
    for slot in queued + later:
        new_scale(slot)
    built.events = [(DIRECTED_JUMP_CYCLE, "jump", DIRECTED_JUMP_TICKS * 65536)]
    return built


# Jumps larger than the gap between two grants of different coefficient sets
COEF_JUMP_GAP = 100
COEF_JUMP_BACK_TICKS = -512
COEF_JUMP_BURST = 200
COEF_JUMP_WINDOW = 300


def coef_jump_pair(built, channel, tag, profile, lead_offset, later_class=DATA):
    """A 200-symbol burst of set 0 across the jump, then a grant of the profile given.

    The later grant's earliest window start lies COEF_JUMP_GAP ticks after the
    first grant's latest possible end. Both are accepted before the jump.
    """
    first = built.grant(channel, tag, 350, COEF_JUMP_BURST, DATA, 0, offer=250)
    arrive(first, lead_offset)
    latest_end = 350 + 8 + 2 * COEF_JUMP_BURST
    if later_class == INITIAL:
        sample = latest_end + COEF_JUMP_GAP + COEF_JUMP_WINDOW
        second = built.grant(channel, tag + 1, sample, 48, INITIAL, profile,
                             ir_window=COEF_JUMP_WINDOW, offer=260)
    else:
        second = built.grant(channel, tag + 1, latest_end + COEF_JUMP_GAP + 8, 64, DATA, profile,
                             offer=260)
    third = built.grant(channel, tag + 2, 1900, 64, DATA, profile, offer=1000)
    return first, second, third


def jump_coef_forward():
    """Forward jump of 4,096 ticks in a burst of set 0, followed by a grant of set 1.

    The second grant is named in the new scale, so before the jump it reads
    4,096 ticks later and its boundary is planned near that. The jump keeps
    the boundary's tick value, which would put it 2,000 ticks inside the
    first burst, and the boundary stops at its floor, the first burst's
    latest possible end. The first burst lies 3 symbols early, so none of its
    symbols needs a filtered sample past that end. Channel 1 has the same
    grants with set 0 throughout.
    """
    built, rng = directed_jump_case("jump_coef_forward", 75)
    renamed = []
    for channel, profile in ((0, 11), (1, 0)):
        first, second, third = coef_jump_pair(built, channel, 0x0B41 + 0x10 * channel, profile, -6)
        arrive(second, rng.uniform(-5, 5))
        arrive(third, rng.uniform(-5, 5))
        renamed += [second, third]
    directed_jump(built, renamed)
    built.build()
    for slot in renamed:
        new_scale(slot)
    built.events = [(DIRECTED_JUMP_CYCLE, "jump", DIRECTED_JUMP_TICKS * 65536)]
    return built


def jump_coef_back():
    """Backward jump of 512 ticks in a burst of set 0, followed by a grant of set 1.

    Named in the new scale, the second grant reads 512 ticks earlier before
    the jump, inside the first burst, so its boundary is planned on its
    floor, the first burst's latest possible end. The jump keeps that tick
    value, which moves the boundary 512 ticks later on the samples. On
    channel 0 the second grant has an initial-ranging window of 300 symbols,
    which the boundary cuts 412 samples in, and its burst lies 200 samples
    after the expected position, so it is found with out of window. On
    channel 1 the second grant's data window lies wholly before the boundary,
    so it is reported late. A third grant of set 1 is found on both channels.
    """
    built, rng = directed_jump_case("jump_coef_back", 76)
    renamed = []
    for channel, later_class in ((0, INITIAL), (1, DATA)):
        first, second, third = coef_jump_pair(built, channel, 0x0B61 + 0x10 * channel, 11,
                                              rng.uniform(-5, 5), later_class)
        if later_class == INITIAL:
            arrive(second, 200)
        arrive(third, rng.uniform(-5, 5))
        renamed += [second, third]
    directed_jump(built, renamed, COEF_JUMP_BACK_TICKS)
    built.build()
    for slot in renamed:
        new_scale(slot, COEF_JUMP_BACK_TICKS)
    built.events = [(DIRECTED_JUMP_CYCLE, "jump", COEF_JUMP_BACK_TICKS * 65536)]
    return built


# A forward jump that leaves a pending boundary behind, a backward one that pushes it past the horizon
BEHIND_WINDOW = 120
DROP_JUMP_TICKS = -12032
DROP_LATER_GRANTS = 18


def jump_rate_behind():
    """Forward jump of 4,096 ticks that leaves a pending set change behind the timestamp.

    The second grant of channel 0 changes to set 1 and is named in the new
    scale, so its boundary is planned 4,096 ticks late. The jump moves the
    boundary back onto its floor, the first burst's latest end, which lies
    behind the timestamp, so the boundary moves on to NOTICE past the jump.
    That cuts the second grant's initial-ranging window of 120 samples each
    side, and its burst, 60 samples late, is found with out of window.
    Channel 1 has the same grants on set 0 and its window is not cut.
    """
    built, rng = directed_jump_case("jump_rate_behind", 77)
    renamed = []
    for channel, profile in ((0, 11), (1, 0)):
        tag = 0x0B81 + 0x10 * channel
        first = built.grant(channel, tag, 300, 64, DATA, 0, offer=250)
        arrive(first, rng.uniform(-5, 5))
        second = built.grant(channel, tag + 1, 780, 48, INITIAL, profile, ir_window=BEHIND_WINDOW,
                             offer=260)
        arrive(second, 60)
        third = built.grant(channel, tag + 2, 1100, 64, DATA, profile, offer=1000)
        arrive(third, rng.uniform(-5, 5))
        renamed += [second, third]
    directed_jump(built, renamed)
    built.build()
    for slot in renamed:
        new_scale(slot)
    built.events = [(DIRECTED_JUMP_CYCLE, "jump", DIRECTED_JUMP_TICKS * 65536)]
    return built


def jump_rate_drop():
    """Backward jump of 12,032 ticks that pushes a pending set change past the horizon.

    Channel 0's second grant changes to set 1 with its boundary ahead of the
    jump. The jump keeps the boundary's tick value, 12,032 samples later, past
    HORIZON (8,192 samples), so the switch is dropped and the grant is
    reported early. The channel stays on set 0, and the 18 later grants of set
    1, offered after the jump and named in the new scale, get a boundary
    against set 0 and are found. Channel 1 has later grants of set 0 beside
    them, so the grant port must keep accepting.
    """
    built, rng = directed_jump_case("jump_rate_drop", 78)
    renamed = []
    for channel, profile in ((0, 11), (1, 0)):
        tag = 0x0BA1 + 0x20 * channel
        first = built.grant(channel, tag, 300, 64, DATA, 0, offer=250)
        arrive(first, rng.uniform(-5, 5))
        if channel == 0:
            built.grant(channel, tag + 1, 1100, 64, DATA, profile, offer=260)
        for n in range(DROP_LATER_GRANTS):
            later = built.grant(channel, tag + 2 + n, 1500 + 200 * n, 64, DATA, profile,
                                offer=1000 + 200 * n)
            arrive(later, rng.uniform(-5, 5))
            renamed.append(later)
    directed_jump(built, renamed, DROP_JUMP_TICKS)
    built.build()
    for slot in renamed:
        new_scale(slot, DROP_JUMP_TICKS)
    built.events = [(DIRECTED_JUMP_CYCLE, "jump", DROP_JUMP_TICKS * 65536)]
    return built


def window_pre(built, slot):
    g = slot.grant
    if g.grant_class == INITIAL:
        return 2 * g.ir_window
    return 2 * built.regs.profiles[g.profile].window_pre


CASES = {
    "stress_mix": stress_mix,
    "stress_channel_range": stress_channel_range,
    "stress_overrun": stress_overrun,
    "stats_overrun": stats_overrun,
    "stress_reset": stress_reset,
    "stress_jump": stress_jump,
    "jump_in_burst": jump_in_burst,
    "jump_coef_boundary": jump_coef_boundary,
    "jump_coef_forward": jump_coef_forward,
    "jump_coef_back": jump_coef_back,
    "jump_rate_behind": jump_rate_behind,
    "jump_rate_drop": jump_rate_drop,
    "stall_short": stall_short,
    "stall_report": stall_report,
    "ir_max_window": ir_max_window,
    "stress_reset_full": stress_reset_full,
    "reset_coef_boundary": reset_coef_boundary,
    "unanchored_coef_overlap": unanchored_coef_overlap,
}


def write_events(built, folder):
    events = getattr(built, "events", None)
    if not events:
        return
    lines = [f"# {built.generator} {built.name}", "# case cycle, event, values"]
    lines += [" ".join(str(v) for v in event) for event in events]
    with open(os.path.join(folder, "events.txt"), "w") as out:
        out.write("\n".join(lines) + "\n")


def drop_reports(built, folder):
    dropped = getattr(built, "dropped", set())
    if not dropped:
        return
    path = os.path.join(folder, "expect.txt")
    with open(path) as lines:
        kept = [line for line in lines
                if line.startswith("#") or int(line.split()[1]) not in dropped]
    with open(path, "w") as out:
        out.writelines(kept)


def main():
    parser = argparse.ArgumentParser(description="Write the random mixed-traffic cases.")
    default_out = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..",
                                                "tests", "cases"))
    parser.add_argument("--out", default=default_out)
    parser.add_argument("names", nargs="*", default=sorted(CASES))
    options = parser.parse_args()
    for name in options.names:
        built = CASES[name]()
        if "reset_cycle" in built.keys:
            hold_reset_syncs(built)
        folder = os.path.join(options.out, name)
        built.write(folder)
        make_case.write_model_soft(built, folder)
        write_events(built, folder)
        drop_reports(built, folder)
        print(f"wrote {folder}")


if __name__ == "__main__":
    main()
