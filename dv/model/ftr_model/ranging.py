# =============================================================================
# ranging.py
# Preamble detection, carrier estimate and ranging estimator
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import farrow
from .regs import GAIN_OFF
from .rrc import SAMPLES_PER_SYMBOL, combined_pulse, pulse_curvature
from .ted import Detector, decide

# ----------------------------------------------------------------------------
# Correlator
# ----------------------------------------------------------------------------


@dataclass
class Detection:
    peak: np.ndarray  # integer position of symbol 0 in the filtered stream
    refine: np.ndarray  # parabolic fraction in samples, [-0.5, 0.5]
    corr: np.ndarray
    first: np.ndarray
    second: np.ndarray
    magnitude: np.ndarray  # |corr|^2 per window position


def correlate(y, reference, first, count):
    """Correlation of every second sample with the reference, per window position."""
    y = np.atleast_2d(y)
    half = len(reference) // 2
    positions = first + np.arange(count)
    c1 = np.zeros((y.shape[0], count), dtype=complex)
    c2 = np.zeros_like(c1)
    for n, a in enumerate(reference):
        term = np.conj(a) * y[:, positions + SAMPLES_PER_SYMBOL * n]
        if n < half:
            c1 += term
        else:
            c2 += term
    return c1 + c2, c1, c2


def detect(y, reference, first, count):
    """Peak position with parabolic refinement through three squared magnitudes."""
    corr, c1, c2 = correlate(y, reference, first, count)
    mag = np.abs(corr) ** 2
    rows = np.arange(mag.shape[0])
    best = np.argmax(mag, axis=1)
    left = mag[rows, np.maximum(best - 1, 0)]
    right = mag[rows, np.minimum(best + 1, count - 1)]
    centre = mag[rows, best]
    denominator = left - 2 * centre + right
    refine = np.where(denominator < 0, 0.5 * (left - right) / np.where(denominator < 0, denominator, -1), 0.0)
    refine = np.clip(refine, -0.5, 0.5)

    # A peak on the first or last searched position is not refined
    refine = np.where((best == 0) | (best == count - 1), 0.0, refine)
    return Detection(first + best, refine, corr[rows, best], c1[rows, best], c2[rows, best], mag)


# ----------------------------------------------------------------------------
# Carrier and gain from the preamble
# ----------------------------------------------------------------------------


@dataclass
class CarrierStart:
    phase: np.ndarray  # phase of symbol 0, rad
    freq: np.ndarray  # rad per symbol
    gain: np.ndarray  # amplitude of a unit symbol
    first: np.ndarray
    second: np.ndarray


# Longest half of the start pass, so at most 32 preamble symbols are summed
START_HALF_MAX = 16

# Lagrange points of the soft value, sent to the symbol port and summed by the start pass
SOFT_POINTS = 6

# Last preamble symbols left out of the ranging sums
RANGING_SKIP = 1


def carrier_start(y, start, reference, length=None):
    """Phase, frequency and gain from the preamble interpolated at the refined start.

    conj(c[n]) y(start + 2n) is summed over two halves of h symbols, with the
    six-point soft value, where h = min(L' // 2, 16) and L' the preamble length
    or the grant length if shorter.  A one-symbol preamble puts symbol 0 into
    both halves.
    """
    y = np.atleast_2d(y)
    usable = len(reference) if length is None else min(len(reference), length)
    half = max(min(usable // 2, START_HALF_MAX), 1)
    start = np.broadcast_to(np.asarray(start, dtype=float), (y.shape[0],))
    terms = np.zeros((y.shape[0], 2 * half), dtype=complex)
    for n in range(2 * half):
        symbol = min(n, usable - 1)
        point = farrow.interpolate(y, start + SAMPLES_PER_SYMBOL * symbol, SOFT_POINTS)
        terms[:, n] = np.conj(reference[symbol]) * point
    first = terms[:, :half].sum(axis=1)
    second = terms[:, half:].sum(axis=1)
    freq = np.angle(second * np.conj(first)) / half
    phase = np.angle(first) - freq * (half - 1) / 2
    gain = (np.abs(first) + np.abs(second)) / (2 * half)
    return CarrierStart(phase, freq, gain, first, second)


def start_offset(y, start, reference, car, rolloff, length=None, derivative=None):
    """Timing offset e0 of the output pass from t0, in samples, from the start pass.

    The late errors E0 of the start-pass symbols in the ranging set (n below
    both L - 1 and the pass length M), each half turned back by its own angle,
    give e0 = (C - E0) / S with the start-pass sums of the preamble's S and C,
    limited to one sample.  reference is the whole preamble of L symbols.  A
    grant shorter than the preamble takes S over the pass's own symbols from
    sent_weights and C = 0 instead.
    """
    y = np.atleast_2d(y)
    if len(reference) <= RANGING_SKIP:
        return np.zeros(y.shape[0])
    usable = len(reference) if length is None else min(len(reference), length)
    half = max(min(usable // 2, START_HALF_MAX), 1)
    passed = 1 if usable == 1 else 2 * half
    derivative = derivative or default_derivative()
    prepared = derivative.prepare(y)
    curvature = pulse_curvature(rolloff)
    start = np.broadcast_to(np.asarray(start, dtype=float), (y.shape[0],))
    late = np.zeros(y.shape[0])
    for n in range(min(len(reference) - RANGING_SKIP, passed)):
        turn = np.exp(-1j * np.angle(car.first if n < half else car.second)) / car.gain
        der = derivative.at(prepared, start + SAMPLES_PER_SYMBOL * n) * turn
        late += np.real(np.conj(reference[n]) * der) / (abs(reference[n]) ** 2 * curvature)
    if usable < len(reference):
        slope, offset = sent_weights(reference[:passed], rolloff).sum(), 0.0
    else:
        slope, offset = start_constants(reference, rolloff)
    return np.clip((offset - late) / slope, -1.0, 1.0)


# ----------------------------------------------------------------------------
# Demodulator loop
# ----------------------------------------------------------------------------


@dataclass
class LoopGains:
    """Loop gains as fractions, defaults from the profile reset (shifts 3, 7, 5, 9)."""

    kp_preamble: float = 2.0**-3
    ki_preamble: float = 2.0**-7
    kp_data: float = 2.0**-5
    ki_data: float = 2.0**-9

    @classmethod
    def from_shifts(cls, kp_pre, ki_pre, kp_data, ki_data, off=GAIN_OFF):
        gain = [0.0 if n == off else 2.0**-n for n in (kp_pre, ki_pre, kp_data, ki_data)]
        return cls(*gain)


# Five-tap derivative FIR in Q1.14, then a 6-point Lagrange to mu
DERIVATIVE_TAPS_Q14 = (10923, -1365)

# Nine-tap derivative FIR in Q1.15 with cubic interpolation (first plan)
PLANNED_TAPS_Q15 = (26214, -6554, 1248, -117)


def default_derivative():
    return farrow.Derivative(np.array(DERIVATIVE_TAPS_Q14) / 2**14, "lagrange6")


def planned_derivative():
    return farrow.Derivative(np.array(PLANNED_TAPS_Q15) / 2**15, "cubic")


@dataclass
class RangingConfig:
    """Ranging estimator options.

    hold: the timing loop holds its start position over the preamble and is
    loaded with the ranging estimate after it.  skip: last preamble symbols
    left out of the error sum.  plan: plain mean of per-symbol estimates over
    the nominal pulse slope, as first planned (for comparison).
    """

    derivative: farrow.Derivative = field(default_factory=default_derivative)
    hold: bool = True
    skip: int = 1
    plan: bool = False
    nominal: bool = False  # S = L - skip and C = 0 instead of the preamble's own


def fixed_ranging():
    """Held loop, last symbol left out, S = L - 1 and C = 0 in place of the preamble's own."""
    return RangingConfig(nominal=True)


def planned_ranging():
    """First plan: loop running, plain mean, nine-tap FIR with cubic interpolation."""
    return RangingConfig(planned_derivative(), hold=False, skip=0, plan=True)


_SLOPE_CACHE = {}


def detector_slope(kind, rolloff, derivative=None, symbols=768, step=0.02):
    """Mean error per sample of timing offset (S-curve slope at 0), noise free."""
    derivative = derivative or farrow.Derivative()
    taps = None if derivative.taps is None else tuple(np.round(derivative.taps, 6))
    key = (kind, rolloff, derivative.name, taps)
    if key in _SLOPE_CACHE:
        return _SLOPE_CACHE[key]

    # Long random QPSK sequence, evaluated early and late in one pass
    rng = np.random.default_rng(1)
    data = (rng.choice([-1.0, 1.0], symbols) + 1j * rng.choice([-1.0, 1.0], symbols)) / np.sqrt(2)
    span = np.arange(-40, 41)
    pulse_shifted = combined_pulse(span - 0.25, rolloff)
    # Centres sit a quarter sample off the grid, so no Farrow segment edge is crossed
    y = np.zeros(2 * symbols + 96, dtype=complex)
    for s, a in enumerate(data):
        y[48 + 2 * s + span] += a * pulse_shifted
    y = np.vstack([y, y])
    prepared = derivative.prepare(y)
    offsets = np.array([-step, step])
    det = Detector(kind, 2)
    errors = []
    for s in range(24, symbols - 24):
        t = 48.25 + 2 * s + offsets
        on = farrow.interpolate(y, t) * np.sqrt(2)
        mid = farrow.interpolate(y, t - 1) * np.sqrt(2)
        der = derivative.at(prepared, t) * np.sqrt(2)
        errors.append(det.error(on, mid, der, decide(on)))
    means = np.mean(errors[4:], axis=0)
    slope = (means[1] - means[0]) / (2 * step)
    _SLOPE_CACHE[key] = slope
    return slope


_CONSTANT_CACHE = {}


def preamble_constants(reference, rolloff, skip=0, step=1e-3):
    key = (tuple(np.round(reference, 9)), rolloff, skip, step)
    if key not in _CONSTANT_CACHE:
        _CONSTANT_CACHE[key] = _preamble_constants(reference, rolloff, skip, step)
    weights, offsets = _CONSTANT_CACHE[key]
    return weights.copy(), offsets.copy()


def _preamble_constants(reference, rolloff, skip, step):
    """Per-symbol slope weights and pattern offset of a known preamble.

    Symbol n's DA derivative error, over the pulse curvature, is
    c_n + w_n * (timing error) with
      c_n = sum_m Re{a_n* a_m} p'(2(n - m)) / p''(0)
      w_n = sum_m Re{a_n* a_m} p''(2(n - m)) / p''(0)
    over the preamble.  The c_n cancel in the full sum, but not once the last
    skip symbols are left out of it.  Skipped symbols get weight 0.
    """
    length = len(reference)
    lags = SAMPLES_PER_SYMBOL * (np.arange(length)[:, None] - np.arange(length)[None, :])
    t = lags.astype(float).ravel()
    p = combined_pulse(np.concatenate([t - step, t, t + step]), rolloff).reshape(3, length, length)
    first = (p[2] - p[0]) / (2 * step)
    second = (p[0] - 2 * p[1] + p[2]) / step**2
    curvature = second[0, 0]
    pairs = np.real(np.conj(reference)[:, None] * reference[None, :])
    weights = (pairs * second).sum(axis=1) / curvature
    offsets = (pairs * first).sum(axis=1) / curvature
    used = np.arange(length) < length - skip
    return np.where(used, weights, 0.0), np.where(used, offsets, 0.0)


# ----------------------------------------------------------------------------
# Profile constants
# ----------------------------------------------------------------------------

# Loop and ranging scales of the block, in 2^-4 units of its error word
DETECTOR_GAIN_SCALE = 2**15 * np.sqrt(2)
RANGE_GAIN_SCALE = 2**15 / (1.25 * np.sqrt(2))
RANGE_SLOPE_ONE = 64
RANGE_OFFSET_ONE = 1024


@dataclass
class ProfileConstants:
    detector_gain: int
    range_gain: int
    range_slope: int  # Q10.6
    range_offset: int  # 1/1024 sample, signed
    start_slope: int  # Q10.6
    start_offset: int  # 1/1024 sample, signed

    def words(self):
        """PROF_GAINS and PROF_RANGING as written."""
        gains = self.detector_gain | self.range_gain << 16
        ranging = self.range_slope | (self.range_offset & 0xFFFF) << 16
        return gains, ranging

    def start_word(self):
        """PROF_START as written."""
        return self.start_slope | (self.start_offset & 0xFFFF) << 16


def start_constants(reference, rolloff):
    """S and C summed over the start pass's ranging set, n below min(L - 1, 32)."""
    weights, offsets = preamble_constants(reference, rolloff, RANGING_SKIP)
    return weights[: 2 * START_HALF_MAX].sum(), offsets[: 2 * START_HALF_MAX].sum()


# Slope weight lags of a coefficient set, in 2^-14
LAG_SYMBOLS = 8
LAG_ONE = 2**14


def lag_words(rolloff, coefficients=None, step=1e-3):
    """LAG_1 to LAG_8, round(2^14 p''(2k) / p''(0)) of the combined pulse."""
    t = SAMPLES_PER_SYMBOL * np.arange(LAG_SYMBOLS + 1, dtype=float)
    p = combined_pulse(np.concatenate([t - step, t, t + step]), rolloff, coefficients).reshape(3, -1)
    second = (p[0] - 2 * p[1] + p[2]) / step**2
    return np.round(LAG_ONE * second[1:] / second[0]).astype(int)


def sent_weights(reference, rolloff):
    """Slope weights v[n] of the symbols sent, from the lags of up to 8 earlier symbols.

    v[n] = 1 + 2 sum over k = 1 to min(8, n) of LAG_k r(n, n - k) / 2^14, with
    r(n, m) = Re(conj(c[n]) c[m]).  Their sum over n < c is T(c) / 2^14, the
    slope of a square set of c symbols, whose pattern offset is 0.
    """
    lags = lag_words(rolloff)
    weights = np.full(len(reference), float(LAG_ONE))
    for k in range(1, min(LAG_SYMBOLS, len(reference) - 1) + 1):
        pairs = np.round(np.real(np.conj(reference[k:]) * reference[:-k]))
        weights[k:] += 2 * lags[k - 1] * pairs
    return weights / LAG_ONE


def profile_constants(detector, rolloff, reference):
    """Detector gain, ranging gain and the preamble's S and C sums of one profile."""
    slope = detector_slope(detector, rolloff, default_derivative())
    curvature = pulse_curvature(rolloff)
    weights, offsets = preamble_constants(reference, rolloff, RANGING_SKIP)
    start_slope, start_offset = start_constants(reference, rolloff)
    return ProfileConstants(
        int(round(DETECTOR_GAIN_SCALE / -slope)),
        int(round(RANGE_GAIN_SCALE / -curvature)),
        int(round(RANGE_SLOPE_ONE * weights.sum())),
        int(round(RANGE_OFFSET_ONE * offsets.sum())),
        int(round(RANGE_SLOPE_ONE * start_slope)),
        int(round(RANGE_OFFSET_ONE * start_offset)),
    )


INTEGRAL_LIMIT = 0.5

# Phase loop step per unit error before the gain shift, 2^15 x 2^-32 turn per 2^-13
PHASE_STEP = 2 * np.pi / 16
STEP_LIMIT = 1 - 2.0**-24

# Held preamble tracking in blocks of five symbols, block k correcting the picks from 5k + 10 on
TRACK_BLOCK = 5
TRACK_LAG_BLOCKS = 2

# Held preamble line correction, from the errors of symbols 0 to 23, landing at symbol 29
LINE_MIN_HELD = 34
LINE_HALF = 12
LINE_SYMBOL = 29

# Held preamble shift limits, stable for every pick spacing of a lane
HELD_PHASE_SHIFTS = (3, 4)
HELD_FREQ_SPAN = (1, 3)


def held_gains(kc_phase, kc_freq):
    """Phase and frequency gains of the held preamble from the profile's carrier shifts.

    KC_PHASE off turns both terms off.  Otherwise the phase shift is limited
    to 3 or 4 and the frequency shift to 2 x phase + 1 to 2 x phase + 3.
    """
    if kc_phase == GAIN_OFF:
        return 0.0, 0.0
    phase_shift = min(max(kc_phase, HELD_PHASE_SHIFTS[0]), HELD_PHASE_SHIFTS[1])
    low, high = (2 * phase_shift + span for span in HELD_FREQ_SPAN)
    return 2.0**-phase_shift, 2.0**-min(max(kc_freq, low), high)


def held_pick(theta, drift, errors, n, phase_gain, freq_gain):
    """Phase and frequency offsets at the pick of held symbol n, from those at symbol n - 1.

    The pick of symbol n - 1 adds the frequency, and then block k lands if n
    is 5k + 10.  n = F gives the offsets that the first symbol after the
    preamble starts from.
    """
    lag = TRACK_BLOCK * TRACK_LAG_BLOCKS
    theta = theta + drift
    if n >= lag and n % TRACK_BLOCK == 0:
        block = errors[:, n - lag : n - lag + TRACK_BLOCK].sum(axis=1)
        theta = theta + PHASE_STEP * block * phase_gain
        drift = drift + PHASE_STEP * block * freq_gain
    return theta, drift


def held_line(sums):
    """Phase error at symbol 29 and frequency error from the half sums of symbols 0 to 23.

    The sums hold sin of the phase error of each symbol, and the line runs
    through the two half means at symbols 5.5 and 17.5.
    """
    first, second = sums[:, 0], sums[:, 1]
    return (47 * second - 23 * first) / 288, (second - first) / 144


# Data modulations the loop tracks after the preamble
DATA_MODULATIONS = ("qpsk", "bpsk")


@dataclass
class DemodResult:
    estimate: np.ndarray  # ranging estimate of symbol 0 position (samples)
    timing: np.ndarray  # loop position per symbol, bursts x symbols
    symbols: np.ndarray  # derotated cubic on-time points (unit constellation)
    soft: np.ndarray  # derotated six-point soft values, the symbol output
    freq: np.ndarray = None  # carrier frequency the data symbols start from, rad per symbol


def demodulate(
    y,
    start,
    reference,
    n_symbols,
    rolloff,
    phase,
    freq,
    gain,
    detector="zcd",
    ranging=None,
    gains=None,
    first_order=False,
    phase_gains=None,
    second_step=True,
    preamble=None,
    modulation="qpsk",
):
    """Symbol loop with the design's one-symbol loop delay and the DA ML ranging estimate.

    phase_gains (kc_phase, kc_freq) as shifts turn on decision-directed phase
    tracking after the preamble, a shift of GAIN_OFF turning its term off.
    They also track the held preamble from symbol 2h on, the first symbol
    the start pass did not span, against its known symbols and with the
    limits of held_gains.  A preamble of LINE_MIN_HELD symbols or more first
    takes the line of held_line through the errors of its symbols 0 to 23,
    at full weight from symbol 29 on.  The errors are summed in blocks of TRACK_BLOCK
    symbols, and block k corrects the picks from symbol 5k + 10 on.  The
    symbols after the preamble start from the tracked phase and frequency
    after the last held symbol's pick, with the block that lands right
    after it, and later blocks are dropped.
    With second_step (one flag, or one per burst for its found flag) the
    carrier phase and frequency are taken again from the last held preamble
    symbols and derotate every symbol after them, in place of the tracked
    ones.  preamble is the whole preamble when reference holds only the
    grant's first N symbols of it.  The errors of all N symbols are then
    divided by their own slope, the sum of sent_weights, with no pattern
    offset, and the load is limited to one sample.
    BPSK data (modulation "bpsk") is decided and timed on the I axis alone and
    keeps the carrier frequency it starts from, with no phase tracking.
    """
    if modulation not in DATA_MODULATIONS:
        raise ValueError(f"no data tracking for {modulation}")
    bpsk = modulation == "bpsk"
    y = np.atleast_2d(y)
    bursts = y.shape[0]
    length = len(reference)
    ranging = ranging or RangingConfig()
    derivative = ranging.derivative
    gains = gains or LoopGains()
    curvature = pulse_curvature(rolloff)
    slope = detector_slope(detector, rolloff, derivative)
    prepared = derivative.prepare(y)
    ted = Detector(detector, bursts)
    whole = reference if preamble is None else preamble
    weights, offsets = preamble_constants(whole, rolloff, ranging.skip)
    if ranging.nominal:
        weights, offsets = (weights != 0).astype(float), np.zeros(len(whole))
    range_slope, range_offset = weights.sum(), offsets.sum()
    weights = weights[:length]

    # A grant shorter than the preamble ranges over every symbol sent, the last one included
    sent = length < len(whole) and not ranging.nominal
    if sent:
        weights = sent_weights(reference, rolloff)
        range_slope, range_offset = weights.sum(), 0.0
    used = np.full(length, True) if sent else weights != 0

    t = np.asarray(start, dtype=float).copy()
    integral = np.zeros(bursts)
    timing = np.zeros((bursts, n_symbols))
    out = np.zeros((bursts, n_symbols), dtype=complex)
    position = np.zeros((bursts, length))
    late = np.zeros((bursts, length))
    soft = np.zeros_like(out)
    estimate = None

    # Second carrier step, for a held preamble with symbols after it
    held = min(length, n_symbols)
    restart = ranging.hold and held >= 2 and n_symbols > held
    chosen = np.broadcast_to(np.asarray(second_step, dtype=bool), (bursts,))
    restart = restart and chosen.any()
    half = min(held // 2, START_HALF_MAX)
    first_summed = held - 2 * half
    halves = np.zeros((bursts, 2), dtype=complex)

    # Data-aided tracking of the held preamble
    track = phase_gains is not None and ranging.hold and held >= 2
    if phase_gains is not None:
        kc_phase, kc_freq = (0.0 if shift == GAIN_OFF else 2.0**-shift for shift in phase_gains)
        held_phase, held_freq = held_gains(*phase_gains)
        track = track and held_phase > 0
    held_error = np.zeros((bursts, held))
    line = track and held >= LINE_MIN_HELD
    line_sums = np.zeros((bursts, 2))

    theta = np.zeros(bursts)
    drift = np.zeros(bursts)
    for n in range(n_symbols):
        if track and 1 <= n <= held:
            theta, drift = held_pick(theta, drift, held_error, n, held_phase, held_freq)
        if line and n == LINE_SYMBOL:
            line_phase, line_freq = held_line(line_sums)
            theta = theta + line_phase
            drift = drift + line_freq

        rotation = np.exp(-1j * (phase + freq * n + theta)) / gain
        on = farrow.interpolate(y, t) * rotation
        mid = farrow.interpolate(y, t - 1) * rotation
        der = derivative.at(prepared, t) * rotation
        point = farrow.interpolate(y, t, SOFT_POINTS)
        timing[:, n] = t
        out[:, n] = on
        soft[:, n] = point * rotation
        if restart and first_summed <= n < held:
            halves[:, int(n >= first_summed + half)] += np.conj(reference[n]) * point

        # DA ML error on the preamble
        if n < length:
            known = reference[n]
            dec = decide(np.full(bursts, known))
            late[:, n] = np.real(np.conj(known) * der) / (abs(known) ** 2 * curvature)
            position[:, n] = t - SAMPLES_PER_SYMBOL * n
            kp, ki = (0.0, 0.0) if ranging.hold else (gains.kp_preamble, gains.ki_preamble)
            # The sign decision gives sqrt(2) sin of the phase error, as in the block
            if line and n < 2 * LINE_HALF:
                line_sums[:, int(n >= LINE_HALF)] += np.imag(on * np.conj(dec)) / np.sqrt(2)
            if track and 2 * half <= n < held:
                held_error[:, n] = np.imag(on * np.conj(dec))
        elif bpsk:
            dec = np.where(np.real(on) >= 0, 1.0, -1.0) + 0j
            kp, ki = gains.kp_data, gains.ki_data
            if phase_gains is not None:
                theta += drift
        else:
            dec = decide(on)
            kp, ki = gains.kp_data, gains.ki_data
            if phase_gains is not None:
                error = np.imag(on * np.conj(dec))
                drift += PHASE_STEP * error * kc_freq
                theta += drift + PHASE_STEP * error * kc_phase

        q_axis = n < length or not bpsk
        error = ted.error(on * np.sqrt(2), mid * np.sqrt(2), der * np.sqrt(2), dec, q_axis) / slope
        if not first_order:
            integral = np.clip(integral + ki * error, -INTEGRAL_LIMIT, INTEGRAL_LIMIT)
        correction = np.clip(kp * error + integral, -STEP_LIMIT, STEP_LIMIT)
        t = t + SAMPLES_PER_SYMBOL - correction

        # Ranging estimate at the end of the preamble
        if n == length - 1:
            if ranging.plan:
                estimate = (position - late).mean(axis=1)
            elif not used.any():
                estimate = position[:, 0]
            elif sent:
                load = -(late @ used) / range_slope if range_slope > 0 else np.zeros(bursts)
                estimate = position @ weights / weights.sum() + np.clip(load, -1.0, 1.0)
            else:
                estimate = position @ weights / weights.sum() + (range_offset - late @ used) / range_slope
            if ranging.hold:
                t = estimate + SAMPLES_PER_SYMBOL * length

        if restart and n == held - 1:
            at_held, second_freq = second_carrier_step(halves, half)
            loaded = chosen & (halves != 0).all(axis=1)
            phase = np.where(loaded, at_held - second_freq * held, phase)
            freq = np.where(loaded, second_freq, freq)

            # A loaded estimate replaces the tracked phase and frequency
            theta[loaded] = 0.0
            drift[loaded] = 0.0

    return DemodResult(estimate, timing, out, soft, np.broadcast_to(freq, (bursts,)))


def second_carrier_step(halves, half):
    """Phase at symbol F and frequency from the half sums of the last 2h held symbols.

    The first half's angle sits at its centre, (3h + 1) / 2 symbols before
    symbol F.  The gain stays the start pass's.
    """
    first, second = halves[:, 0], halves[:, 1]
    freq = np.angle(second * np.conj(first)) / half
    return np.angle(first) + freq * (3 * half + 1) / 2, freq


# ----------------------------------------------------------------------------
# Monte Carlo ranging and noise-free bias
# ----------------------------------------------------------------------------

GUARD_SAMPLES = 40
WINDOW_SAMPLES = 16


def ranging_errors(
    bursts,
    esn0_db,
    rolloff,
    preamble,
    detector="zcd",
    ranging=None,
    seed=1,
    data_symbols=32,
    chunk=500,
    gains=None,
):
    """Ranging error in symbols for bursts at random offsets and carrier phases."""
    from .burst import burst_waveform, qpsk
    from .rrc import MF_HALF, mf_apply_float, mf_coefficients

    rng = np.random.default_rng(seed)
    coefficients = mf_coefficients(rolloff)
    reference = qpsk(preamble)
    length = len(reference)
    n_symbols = length + data_symbols
    n_samples = GUARD_SAMPLES + WINDOW_SAMPLES + 2 * n_symbols + 2 * GUARD_SAMPLES
    errors = []
    for done in range(0, bursts, chunk):
        count = min(chunk, bursts - done)
        tau = GUARD_SAMPLES + rng.uniform(0, WINDOW_SAMPLES - 2 * MF_HALF + 8, count)
        symbols = np.concatenate(
            [np.tile(reference, (count, 1)), qpsk(rng.integers(0, 4, (count, data_symbols)))], axis=1
        )
        phase = rng.uniform(-np.pi, np.pi, count)
        x = burst_waveform(symbols, tau, n_samples, rolloff, esn0_db, phase=phase, rng=rng)
        y = mf_apply_float(x, coefficients)
        det = detect(y, reference, GUARD_SAMPLES + MF_HALF - 4, WINDOW_SAMPLES + 8)
        start = det.peak + det.refine
        car = carrier_start(y, start, reference)
        start = start + start_offset(y, start, reference, car, rolloff)
        result = demodulate(
            y,
            start,
            reference,
            n_symbols,
            rolloff,
            car.phase,
            car.freq,
            car.gain,
            detector=detector,
            ranging=ranging,
            gains=gains,
        )
        errors.append((result.estimate - (tau + MF_HALF)) / SAMPLES_PER_SYMBOL)
    return np.concatenate(errors)


def derivative_bias(rolloff, derivative, mus, preamble=None):
    """Noise-free preamble-average ML error in symbols at exact timing, per mu.

    The estimator is linear in the signal, so the mean over random data after
    the preamble equals the estimate with no data at all.  With preamble=None a
    single isolated symbol is used, which is the bias over random preambles.
    """
    from .burst import burst_waveform, qpsk
    from .rrc import MF_HALF, mf_apply_float, mf_coefficients

    reference = np.array([1.0 + 0j]) if preamble is None else qpsk(preamble)
    length = len(reference)
    mus = np.asarray(mus, dtype=float)
    start = GUARD_SAMPLES + mus
    n_samples = 2 * GUARD_SAMPLES + 2 * length + 2 * MF_HALF
    x = burst_waveform(np.tile(reference, (len(mus), 1)), start - MF_HALF, n_samples, rolloff, rms=0.5)
    y = mf_apply_float(x, mf_coefficients(rolloff)) / combined_pulse(np.zeros(1), rolloff)[0]
    prepared = derivative.prepare(y)
    curvature = pulse_curvature(rolloff)
    late = np.zeros((len(mus), length))
    for n in range(length):
        der = derivative.at(prepared, start + SAMPLES_PER_SYMBOL * n)
        late[:, n] = np.real(np.conj(reference[n]) * der) / (abs(reference[n]) ** 2 * curvature)
    return late.mean(axis=1) / SAMPLES_PER_SYMBOL
