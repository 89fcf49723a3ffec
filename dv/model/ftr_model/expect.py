# =============================================================================
# expect.py
# Expected reports from grants and bursts
# =============================================================================

import math
from dataclasses import dataclass

FOUND = 1 << 0
NO_ENERGY = 1 << 1
OUT_OF_WINDOW = 1 << 2
COLLISION = 1 << 3
TRUNCATED = 1 << 4
LATE = 1 << 5
EARLY = 1 << 6
UNANCHORED = 1 << 7
INVALID = 1 << 8
DEADLINE = 1 << 9
BOUNDARY = 1 << 10
ALL_FLAGS = 0xFFFF

CLASS_DATA, CLASS_PERIODIC, CLASS_INITIAL, CLASS_RESERVED = 0, 1, 2, 3
OFFSET_MAX = (1 << 23) - 1
OFFSET_MIN = -(1 << 23)
BOUND_SYMBOL = 0.05  # offset bound at Es/N0 of 20 dB or more

# Soft-symbol bounds of the specification: per symbol at 60 dB or more, per burst below
SOFT_POINT_BOUND = 0.1
SOFT_POINT_ESN0_DB = 60.0
SOFT_FALSE_Z = 4.753  # standard normal quantile of 1e-6

# Noise-free RMS error e0 of a burst, per row of the specification's table. BPSK data
# have a row only up to a grant length, past which no burst RMS bound holds them.
SOFT_E0 = 0.03  # QPSK data, ZCD, MZCD or MMD
SOFT_E0_WIDE = 0.05  # QPSK data, ELD or MELD, or a grant shorter than its preamble
SOFT_E0_BPSK = 0.05  # BPSK data, ZCD, MZCD, MMD or ELD
SOFT_E0_BPSK_MELD = 0.1  # BPSK data, MELD
BPSK_E0_LENGTH = 256
BPSK_MELD_E0_LENGTH = 512

# Data tracked by these detectors are held to the burst RMS bound from 30 dB up, with no upper limit.
# A symbols.txt tolerance of RMS_ONLY_TOLERANCE leaves a symbol to that bound alone.
WIDE_DETECTORS = ("eld", "meld")
TRACKED_MODULATIONS = ("bpsk", "qpsk")
RMS_ONLY_TOLERANCE = -1

# Preamble symbols the correlator takes from PRE_OFFSET, and how near PEAK_THR a detection may come
CORRELATOR_SYMBOLS = 32
DETECTION_MARGIN = 0.25


@dataclass
class Grant:
    cycle: int
    channel: int
    tag: int
    minislot: int
    length: int
    grant_class: int
    profile: int
    ir_window: int = 0

    def line(self):
        return (
            f"{self.cycle} {self.channel} {self.tag} {self.minislot} {self.length} "
            f"{self.grant_class} {self.profile} {self.ir_window}"
        )


@dataclass
class Report:
    channel: int
    tag: int
    flags: int
    mask: int
    offset: int = 0
    tolerance: int = 0
    symbols: int = 0

    def line(self):
        return (
            f"{self.channel} {self.tag} {self.flags:04x} {self.mask:04x} "
            f"{self.offset} {self.tolerance} {self.symbols}"
        )


def offset_tolerance(k, symbols=BOUND_SYMBOL):
    """Offset bound in 1/256 tick for a rate k."""
    return int(symbols * (1 << k) * 256)


def saturate(offset):
    return max(OFFSET_MIN, min(OFFSET_MAX, offset))


def invalid(grant, profile, channels):
    return (
        grant.grant_class == CLASS_RESERVED
        or grant.length == 0
        or profile.pre_length == 0
        or grant.channel >= channels
    )


def window(grant, profile, x):
    """Search window [start, stop) in input samples, before any overlap rule.

    The block keeps it in filtered-sample positions, 8 higher.
    """
    if grant.grant_class == CLASS_INITIAL:
        pre = post = grant.ir_window
    else:
        pre, post = 2 * profile.window_pre, 2 * profile.window_post
    return math.ceil(x) - pre, math.ceil(x) + post


def detection_level(grant, profile):
    """Noise-free |corr|^2 x 256 / (32 x energy) of a burst at its peak, compared with PEAK_THR.

    A grant shorter than the correlator, or a preamble shorter than it with data after it, leaves
    only part of the 32 reference symbols matched, while the energy counts every symbol sent.
    """
    sent = min(grant.length, CORRELATOR_SYMBOLS)
    matched = min(grant.length, profile.pre_length, CORRELATOR_SYMBOLS)
    return 256 * matched**2 / (CORRELATOR_SYMBOLS * sent)


def report(grant, profile, channels, span=None, arrivals=(), k=1):
    """Expected report of one grant.

    span is the search window [start, stop) in samples after the overlap rule,
    and arrivals a list of (position in samples, amplitude, offset in ticks)
    of the bursts sent on this channel.
    """
    if invalid(grant, profile, channels):
        return Report(grant.channel % channels, grant.tag, INVALID, ALL_FLAGS)

    # A window without a position measures no energy
    start, stop = span
    if stop <= start:
        return Report(grant.channel, grant.tag, NO_ENERGY, ALL_FLAGS, symbols=grant.length)
    inside = [a for a in arrivals if start <= round(a[0]) < stop]
    if not inside:
        return Report(grant.channel, grant.tag, 0, ALL_FLAGS, symbols=grant.length)

    # A burst whose correlation is near PEAK_THR is refused, because noise would decide its flag
    level = detection_level(grant, profile)
    if abs(level - profile.peak_thr) < DETECTION_MARGIN * profile.peak_thr:
        raise ValueError(f"grant {grant.tag} correlates at {level:.0f}, too close to PEAK_THR")
    if level < profile.peak_thr:
        return Report(grant.channel, grant.tag, 0, ALL_FLAGS, symbols=grant.length)

    strongest = max(inside, key=lambda a: a[1])
    flags = FOUND
    others = [a for a in inside if a is not strongest and abs(a[0] - strongest[0]) >= 4]
    if any((a[1] / strongest[1]) ** 2 * 256 > profile.collision_thr for a in others):
        flags |= COLLISION

    offset = int(round(strongest[2] * 256))
    if saturate(offset) != offset or round(strongest[0]) in (start, stop - 1):
        flags |= OUT_OF_WINDOW
    return Report(
        grant.channel, grant.tag, flags, ALL_FLAGS, saturate(offset), offset_tolerance(k), grant.length
    )


def soft_e0(detector, modulation, pre_length, length):
    """Noise-free RMS soft-symbol error allowed for a grant, or None where no row holds it."""
    if length < pre_length:
        return SOFT_E0_WIDE
    if modulation == "qpsk":
        return SOFT_E0_WIDE if detector in WIDE_DETECTORS else SOFT_E0
    if modulation != "bpsk":
        return None
    if detector == "meld":
        return SOFT_E0_BPSK_MELD if length <= BPSK_MELD_E0_LENGTH else None
    return SOFT_E0_BPSK if length <= BPSK_E0_LENGTH else None


def rms_held(detector, modulation, pre_length, length):
    """True where ELD or MELD track a grant's data and a row gives its e0.

    Only B(N) then holds the grant at 60 dB or more.
    """
    return (detector in WIDE_DETECTORS and modulation in TRACKED_MODULATIONS and length > pre_length
            and soft_e0(detector, modulation, pre_length, length) is not None)


def soft_rms_bound(esn0_db, count, e0):
    """Largest RMS distance of a burst's count soft symbols from their points.

    The noise mean square over the burst is sigma^2 chi2(2N) / 2N, and its
    1e-6 quantile is taken in the Wilson-Hilferty form. The receiver's own
    error adds at most e0 to the RMS, whatever its correlation with the noise.
    """
    quantile = (1 - 1 / (9 * count) + SOFT_FALSE_Z / (3 * math.sqrt(count))) ** 3
    return e0 + math.sqrt(10 ** (-esn0_db / 10) * quantile)
