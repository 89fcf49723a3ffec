# =============================================================================
# test_ranging.py
# Preamble detection, derivative bias and ranging estimate
# =============================================================================

import numpy as np
import pytest

from ftr_model import burst, expect, farrow, ranging, rrc, ted
from ftr_model.regs import GAIN_OFF
from ftr_model.rrc import SAMPLES_PER_SYMBOL

ROLLOFF = 0.25


def filtered_burst(tau, data_symbols=0, phase=0.3, n_samples=240):
    reference = burst.qpsk(burst.default_preamble())
    rng = np.random.default_rng(9)
    symbols = np.concatenate([reference, burst.qpsk(rng.integers(0, 4, data_symbols))])
    x = burst.burst_waveform(symbols[None, :], tau, n_samples, ROLLOFF, phase=np.array([phase]))
    return rrc.mf_apply_float(x, rrc.mf_coefficients(ROLLOFF)), reference, len(symbols)


@pytest.mark.parametrize("tau", [40.0, 40.5, 41.25, 47.8])
def test_noise_free_offset_is_found(tau):
    y, reference, count = filtered_burst(tau)
    det = ranging.detect(y, reference, 40, 24)
    start = det.peak + det.refine
    car = ranging.carrier_start(y, start, reference)
    result = ranging.demodulate(y, start, reference, count, ROLLOFF, car.phase, car.freq, car.gain)
    error = (result.estimate[0] - (tau + rrc.MF_HALF)) / 2
    assert abs(error) < 0.005


def test_correlator_peak_and_carrier():
    y, reference, _ = filtered_burst(44.0, phase=1.0)
    det = ranging.detect(y, reference, 40, 24)
    assert det.peak[0] == 52
    assert abs(det.refine[0]) < 0.05
    car = ranging.carrier_start(y, det.peak + det.refine, reference)
    assert abs(car.phase[0] - 1.0) < 0.01
    assert abs(car.freq[0]) < 1e-3
    assert abs(car.gain[0] / burst.amplitude_for_rms(burst.DEFAULT_RMS) - 1) < 0.01


def test_peak_at_a_window_edge_is_not_refined():
    y, reference, _ = filtered_burst(44.3)
    inside = ranging.detect(y, reference, 40, 14)
    assert inside.peak[0] == 52 and inside.refine[0] > 0.1
    for first, count in ((40, 13), (52, 10)):
        edge = ranging.detect(y, reference, first, count)
        assert edge.peak[0] == 52 and edge.refine[0] == 0.0


def test_carrier_start_frequency_and_phase_of_symbol_zero():
    cycles = 2.0**-8  # per symbol
    reference = burst.qpsk(burst.default_preamble())
    x = burst.burst_waveform(
        reference[None, :], 44.4, 240, ROLLOFF, cfo=cycles / 2, phase=np.array([-2.5])
    )
    y = rrc.mf_apply_float(x, rrc.mf_coefficients(ROLLOFF))
    car = ranging.carrier_start(y, 44.4 + rrc.MF_HALF, reference)
    assert abs(car.freq[0] - 2 * np.pi * cycles) < 2 * np.pi * 2.0**-14

    # Symbol 0 sits at sample 44.4 of the carrier
    expected = -2.5 + 2 * np.pi * cycles / 2 * 44.4
    assert abs(np.angle(np.exp(1j * (car.phase[0] - expected)))) < 0.01


# ----------------------------------------------------------------------------
# Soft symbols over mu
# ----------------------------------------------------------------------------

SOFT_BOUND = 0.1
SWEEP_ROLLOFFS = (0.25, 0.5, 1.0)
SWEEP_STEPS = 16
RESET_CARRIER_GAINS = (3, 8)


def soft_errors(rolloff, esn0_db=None, repeats=1, seed=3):
    """Distance of each soft symbol from its point, bursts peaking mu = n/16 past the grid."""
    rng = np.random.default_rng(seed)
    count = SWEEP_STEPS * repeats
    reference = burst.qpsk(burst.default_preamble())
    data = burst.qpsk(rng.integers(0, 4, (count, 64)))
    symbols = np.concatenate([np.tile(reference, (count, 1)), data], axis=1)
    tau = 40 + np.tile(np.arange(SWEEP_STEPS) / SWEEP_STEPS, repeats)
    phase = rng.uniform(-np.pi, np.pi, count)
    cfo = np.full(count, 5e-4)
    x = burst.burst_waveform(symbols, tau, 300, rolloff, esn0_db, phase=phase, cfo=cfo, rng=rng)
    y = rrc.mf_apply_float(x, rrc.mf_coefficients(rolloff))
    det = ranging.detect(y, reference, 40, 24)
    start = det.peak + det.refine
    car = ranging.carrier_start(y, start, reference)
    start = start + ranging.start_offset(y, start, reference, car, rolloff)
    result = ranging.demodulate(
        y,
        start,
        reference,
        symbols.shape[1],
        rolloff,
        car.phase,
        car.freq,
        car.gain,
        ranging=ranging.RangingConfig(),
        phase_gains=RESET_CARRIER_GAINS,
    )
    return np.abs(result.soft - symbols)


@pytest.mark.parametrize("rolloff", SWEEP_ROLLOFFS)
def test_data_soft_symbols_noise_free(rolloff):
    errors = soft_errors(rolloff)[:, 32:]
    assert errors.max() < SOFT_BOUND


@pytest.mark.parametrize("rolloff", SWEEP_ROLLOFFS)
def test_preamble_soft_symbols_noise_free(rolloff):
    errors = soft_errors(rolloff)[:, :32]
    assert errors.max() < SOFT_BOUND


def held_burst(rolloff=ROLLOFF, tau=40.3, cycles=5e-4):
    """Noise-free burst of the test preamble and 64 data symbols, with its start pass done."""
    rng = np.random.default_rng(5)
    reference = burst.qpsk(burst.default_preamble())
    symbols = np.concatenate([reference, burst.qpsk(rng.integers(0, 4, 64))])[None, :]
    x = burst.burst_waveform(symbols, tau, 300, rolloff, phase=np.array([0.8]), cfo=np.array([cycles]))
    y = rrc.mf_apply_float(x, rrc.mf_coefficients(rolloff))
    det = ranging.detect(y, reference, 40, 24)
    start = det.peak + det.refine
    car = ranging.carrier_start(y, start, reference)
    start = start + ranging.start_offset(y, start, reference, car, rolloff)
    return y, start, reference, symbols, car


def test_second_step_replaces_the_start_frequency_after_the_preamble():
    y, start, reference, symbols, car = held_burst()
    wrong = car.freq + 0.01

    def soft(second_step):
        result = ranging.demodulate(
            y, start, reference, symbols.shape[1], ROLLOFF, car.phase, wrong, car.gain, second_step=second_step
        )
        return np.abs(result.soft - symbols)[0], result.estimate

    with_step, estimate = soft(True)
    without_step, estimate_without = soft(False)
    assert with_step[32:].max() < SOFT_BOUND
    assert without_step[32:].max() > 3 * SOFT_BOUND
    assert np.array_equal(with_step[:32], without_step[:32])
    assert np.array_equal(estimate, estimate_without)


@pytest.mark.parametrize("rolloff", SWEEP_ROLLOFFS)
def test_second_step_frequency_error_over_mu(rolloff):
    cycles = 5e-4
    errors = []
    for tau in 40 + np.arange(SWEEP_STEPS) / SWEEP_STEPS:
        y, start, reference, symbols, car = held_burst(rolloff, tau, cycles)
        result = ranging.demodulate(y, start, reference, symbols.shape[1], rolloff, car.phase, car.freq, car.gain)
        true = 2 * np.pi * cycles * SAMPLES_PER_SYMBOL
        errors.append((abs(car.freq[0] - true), abs(result.freq[0] - true)))
    # 2.5e-4 rad per symbol turns a 64-symbol data run by less than 0.016 rad
    start_pass, second = np.max(errors, axis=0)
    assert second < 2.5e-4
    assert second < start_pass


def test_second_step_sums_the_last_held_symbols_of_a_long_preamble():
    rng = np.random.default_rng(6)
    reference = burst.qpsk(burst.reset_preamble_store(40))
    symbols = np.concatenate([reference, burst.qpsk(rng.integers(0, 4, 32))])[None, :]
    x = burst.burst_waveform(symbols, 41.3, 300, ROLLOFF, phase=np.array([-1.2]), cfo=np.array([5e-4]))
    y = rrc.mf_apply_float(x, rrc.mf_coefficients(ROLLOFF))
    det = ranging.detect(y, reference[:32], 40, 24)
    start = det.peak + det.refine
    car = ranging.carrier_start(y, start, reference)
    start = start + ranging.start_offset(y, start, reference, car, ROLLOFF)
    wrong = car.freq + 0.01
    result = ranging.demodulate(y, start, reference, symbols.shape[1], ROLLOFF, car.phase, wrong, car.gain)
    assert np.abs(result.soft - symbols)[0, 40:].max() < SOFT_BOUND

    # The halves are symbols 8 to 23 and 24 to 39
    halves = np.zeros((1, 2), dtype=complex)
    for n in range(8, 40):
        point = farrow.interpolate(y, start + SAMPLES_PER_SYMBOL * n, ranging.SOFT_POINTS)
        halves[:, int(n >= 24)] += np.conj(reference[n]) * point
    _, freq = ranging.second_carrier_step(halves, 16)
    assert result.freq[0] == pytest.approx(freq[0])


def test_second_step_only_for_found_bursts():
    y, start, reference, symbols, car = held_burst()
    y, start = np.vstack([y, y]), np.concatenate([start, start])
    phase, freq, gain = (np.concatenate([v, v]) for v in (car.phase, car.freq + 0.01, car.gain))
    result = ranging.demodulate(
        y, start, reference, symbols.shape[1], ROLLOFF, phase, freq, gain, second_step=np.array([True, False])
    )
    assert result.freq[1] == freq[1]
    assert result.freq[0] != freq[0]
    assert np.array_equal(result.soft[0, :32], result.soft[1, :32])


def test_second_step_skipped_for_a_grant_of_preamble_only():
    y, start, reference, symbols, car = held_burst()
    results = [
        ranging.demodulate(y, start, reference, 32, ROLLOFF, car.phase, car.freq, car.gain, second_step=step)
        for step in (True, False)
    ]
    assert np.array_equal(results[0].soft, results[1].soft)


# ----------------------------------------------------------------------------
# Tracking of the held preamble
# ----------------------------------------------------------------------------

# Residual frequency error of a start pass over a long preamble, rad per symbol
HELD_RESIDUAL = 2.4e-3


def long_held_burst(length=256, data_symbols=32):
    """Noise-free burst of a long reset-store preamble, with its start pass done."""
    rng = np.random.default_rng(7)
    reference = burst.qpsk(burst.reset_preamble_store(length))
    symbols = np.concatenate([reference, burst.qpsk(rng.integers(0, 4, data_symbols))])[None, :]
    n_samples = 2 * symbols.shape[1] + 120
    x = burst.burst_waveform(symbols, 40.6, n_samples, ROLLOFF, phase=np.array([2.1]), cfo=np.array([1e-3]))
    y = rrc.mf_apply_float(x, rrc.mf_coefficients(ROLLOFF))
    det = ranging.detect(y, reference[:32], 40, 24)
    start = det.peak + det.refine
    car = ranging.carrier_start(y, start, reference)
    start = start + ranging.start_offset(y, start, reference, car, ROLLOFF)
    return y, start, reference, symbols, car


def long_held_soft(phase_gains, second_step=True):
    y, start, reference, symbols, car = long_held_burst()
    result = ranging.demodulate(
        y,
        start,
        reference,
        symbols.shape[1],
        ROLLOFF,
        car.phase,
        car.freq + HELD_RESIDUAL,
        car.gain,
        phase_gains=phase_gains,
        second_step=second_step,
    )
    return np.abs(result.soft - symbols)[0], result.soft[0]


def test_held_preamble_tracks_a_frequency_error():
    # Symbols up to the first block's landing still carry the start pass's extrapolation
    tracked, _ = long_held_soft(RESET_CARRIER_GAINS)
    extrapolated, _ = long_held_soft(None)
    assert tracked[64:].max() < SOFT_BOUND
    assert extrapolated[:256].max() > 3 * SOFT_BOUND


@pytest.mark.parametrize("shifts", [(3, 7), (3, 9), (4, 9), (4, 11)])
def test_held_tracking_settles_at_the_limits_of_the_held_gains(shifts):
    tracked, _ = long_held_soft(shifts)
    assert tracked[64:].max() < SOFT_BOUND


def test_first_block_lands_two_blocks_after_symbol_2h():
    # The line takes no gain, so only the blocks tell the two phase shifts apart
    _, tracked = long_held_soft(RESET_CARRIER_GAINS)
    _, other = long_held_soft((4, 9))
    first = ranging.TRACK_BLOCK * (32 // ranging.TRACK_BLOCK + ranging.TRACK_LAG_BLOCKS)
    assert first == 40
    assert np.array_equal(tracked[:first], other[:first])
    assert tracked[first] != other[first]


def test_line_corrects_the_held_preamble_from_symbol_29():
    tracked, soft = long_held_soft(RESET_CARRIER_GAINS)
    _, extrapolated = long_held_soft(None)
    assert np.array_equal(soft[: ranging.LINE_SYMBOL], extrapolated[: ranging.LINE_SYMBOL])
    assert soft[ranging.LINE_SYMBOL] != extrapolated[ranging.LINE_SYMBOL]
    assert tracked[ranging.LINE_SYMBOL :].max() < SOFT_BOUND


def test_line_through_the_half_sums():
    # Errors on a line give its value at symbol 29 and its slope
    phase, slope = 0.02, -1.5e-3
    n = np.arange(2 * ranging.LINE_HALF)
    errors = phase + slope * n
    sums = np.array([[errors[: ranging.LINE_HALF].sum(), errors[ranging.LINE_HALF :].sum()]])
    line_phase, line_freq = ranging.held_line(sums)
    assert line_phase[0] == pytest.approx(phase + slope * ranging.LINE_SYMBOL)
    assert line_freq[0] == pytest.approx(slope)


@pytest.mark.parametrize("length, line", [(33, False), (34, True)])
def test_line_only_for_a_preamble_of_34_symbols_or_more(length, line):
    y, start, reference, symbols, car = long_held_burst(length)
    tracked, extrapolated = (
        ranging.demodulate(
            y,
            start,
            reference,
            symbols.shape[1],
            ROLLOFF,
            car.phase,
            car.freq + HELD_RESIDUAL,
            car.gain,
            phase_gains=gains,
            second_step=False,
        ).soft[0]
        for gains in (RESET_CARRIER_GAINS, None)
    )
    assert np.array_equal(tracked[: ranging.LINE_SYMBOL], extrapolated[: ranging.LINE_SYMBOL])
    assert np.array_equal(tracked[:length], extrapolated[:length]) != line


@pytest.mark.parametrize("held, landed", [(44, False), (45, True), (60, True)])
def test_block_reaches_the_data_only_if_it_lands_by_the_first_data_symbol(held, landed):
    # Block 7 (symbols 35 to 39) lands after the pick of symbol 44 and before symbol 45
    errors = np.zeros((1, held))
    errors[0, 37] = 1.0
    theta, drift = np.zeros(1), np.zeros(1)
    for n in range(1, held + 1):
        theta, drift = ranging.held_pick(theta, drift, errors, n, 2.0**-3, 2.0**-8)
        if n < 45:
            assert theta[0] == 0.0
    assert (theta[0] > 0.0) == landed
    assert (drift[0] > 0.0) == landed


def test_no_held_tracking_with_the_phase_term_off():
    _, tracked = long_held_soft((GAIN_OFF, 8))
    _, extrapolated = long_held_soft(None)
    assert np.array_equal(tracked[:256], extrapolated[:256])


@pytest.mark.parametrize(
    "shifts, expected",
    [((3, 8), (3, 8)), ((0, 8), (3, 8)), ((1, 2), (3, 7)), ((6, 12), (4, 11)), ((4, 15), (4, 11)), ((3, 4), (3, 7))],
)
def test_held_gains_are_limited(shifts, expected):
    assert ranging.held_gains(*shifts) == tuple(2.0**-shift for shift in expected)
    assert ranging.held_gains(GAIN_OFF, shifts[1]) == (0.0, 0.0)


def test_preamble_spanned_by_the_start_pass_is_not_tracked():
    y, start, reference, symbols, car = held_burst()
    tracked, extrapolated = (
        ranging.demodulate(
            y, start, reference, symbols.shape[1], ROLLOFF, car.phase, car.freq, car.gain, phase_gains=gains
        )
        for gains in (RESET_CARRIER_GAINS, None)
    )
    assert np.array_equal(tracked.soft[:, :32], extrapolated.soft[:, :32])
    assert np.array_equal(tracked.estimate, extrapolated.estimate)


def test_tracked_phase_carries_into_the_data_without_a_second_estimate():
    tracked, _ = long_held_soft(RESET_CARRIER_GAINS, second_step=False)
    assert tracked[256:].max() < SOFT_BOUND


def test_held_tracking_leaves_the_second_estimate_alone():
    y, start, reference, symbols, car = long_held_burst()
    freq = car.freq + HELD_RESIDUAL
    tracked, extrapolated = (
        ranging.demodulate(
            y, start, reference, symbols.shape[1], ROLLOFF, car.phase, freq, car.gain, phase_gains=gains
        )
        for gains in (RESET_CARRIER_GAINS, None)
    )
    assert tracked.freq[0] == extrapolated.freq[0]


@pytest.mark.parametrize("tau", [40.0, 40.5, 41.25, 47.8])
def test_start_offset_of_a_64_symbol_preamble(tau):
    reference = burst.qpsk(burst.reset_preamble_store(64))
    x = burst.burst_waveform(reference[None, :], tau, 300, ROLLOFF, phase=np.array([0.4]))
    y = rrc.mf_apply_float(x, rrc.mf_coefficients(ROLLOFF))
    det = ranging.detect(y, reference[:32], 40, 24)
    start = det.peak + det.refine
    car = ranging.carrier_start(y, start, reference)
    offset = ranging.start_offset(y, start, reference, car, ROLLOFF)
    assert abs(start[0] + offset[0] - tau - rrc.MF_HALF) < 0.01

    # Divided by the sums over all L - 1 symbols the offset comes out short by about 31 / 63
    slope, _ = ranging.start_constants(reference, ROLLOFF)
    weights, _ = ranging.preamble_constants(reference, ROLLOFF, ranging.RANGING_SKIP)
    assert 0.4 < slope / weights.sum() < 0.6


def short_grant_errors(preamble, length, rolloff=ROLLOFF):
    """Noise-free ranging error in symbols of bursts of a preamble's first symbols, over 16 mu."""
    reference = burst.qpsk(preamble)
    tau = 40 + np.arange(SWEEP_STEPS) / SWEEP_STEPS
    x = burst.burst_waveform(np.tile(reference[:length], (SWEEP_STEPS, 1)), tau, 300, rolloff)
    y = rrc.mf_apply_float(x, rrc.mf_coefficients(rolloff))
    det = ranging.detect(y, reference[:32], 40, 24)
    start = det.peak + det.refine
    car = ranging.carrier_start(y, start, reference, length)
    start = start + ranging.start_offset(y, start, reference, car, rolloff, length)
    result = ranging.demodulate(
        y, start, reference[:length], length, rolloff, car.phase, car.freq, car.gain, preamble=reference
    )
    return (result.estimate - tau - rrc.MF_HALF) / SAMPLES_PER_SYMBOL


# Largest noise-free error over mu with the reset preamble, grants of N symbols
SHORT_GRANT_LIMITS = {8: 0.010, 12: 0.007, 16: 0.008, 21: 0.010, 31: 0.002, 32: 0.002}


@pytest.mark.parametrize("length", sorted(SHORT_GRANT_LIMITS))
def test_grant_shorter_than_the_preamble_ranges_within_bound(length):
    # The burst holds only the grant's symbols, which are ranged over their own slope
    reset = np.abs(short_grant_errors(burst.reset_preamble_store(32), length)).max()
    test = np.abs(short_grant_errors(burst.default_preamble(), length)).max()
    assert reset < SHORT_GRANT_LIMITS[length]
    assert max(reset, test) < expect.BOUND_SYMBOL


def test_five_symbol_grant_error_comes_from_the_start_carrier():
    # Halves of two symbols put the start pass's frequency off by the intersymbol terms
    reference = burst.qpsk(burst.reset_preamble_store(32))
    tau = 40 + np.arange(SWEEP_STEPS) / SWEEP_STEPS
    x = burst.burst_waveform(np.tile(reference[:5], (SWEEP_STEPS, 1)), tau, 300, ROLLOFF)
    y = rrc.mf_apply_float(x, rrc.mf_coefficients(ROLLOFF))
    det = ranging.detect(y, reference, 40, 24)
    start = det.peak + det.refine
    car = ranging.carrier_start(y, start, reference, 5)
    start = start + ranging.start_offset(y, start, reference, car, ROLLOFF, 5)
    errors = {}
    for name, phase, freq in (("start", car.phase, car.freq), ("true", 0.0 * car.phase, 0.0 * car.freq)):
        result = ranging.demodulate(y, start, reference[:5], 5, ROLLOFF, phase, freq, car.gain, preamble=reference)
        errors[name] = np.abs(result.estimate - tau - rrc.MF_HALF).max() / SAMPLES_PER_SYMBOL
    assert np.abs(car.freq).max() > 0.08
    assert 0.08 < errors["start"] < 0.09
    assert errors["true"] < 0.003


@pytest.mark.parametrize("length", [4, 8, 16, 31])
def test_grant_shorter_than_the_preamble_ignores_the_symbols_not_sent(length):
    # From the same refined start, changing the preamble past the grant moves neither pass
    preamble = burst.qpsk(burst.reset_preamble_store(32))
    changed = preamble.copy()
    changed[length:] = changed[length:] * 1j
    tau = 40 + np.arange(SWEEP_STEPS) / SWEEP_STEPS
    x = burst.burst_waveform(np.tile(preamble[:length], (SWEEP_STEPS, 1)), tau, 300, ROLLOFF)
    y = rrc.mf_apply_float(x, rrc.mf_coefficients(ROLLOFF))
    det = ranging.detect(y, preamble, 40, 24)
    start = det.peak + det.refine
    car = ranging.carrier_start(y, start, preamble, length)
    estimates = []
    for whole in (preamble, changed):
        begin = start + ranging.start_offset(y, start, whole, car, ROLLOFF, length)
        result = ranging.demodulate(
            y, begin, whole[:length], length, ROLLOFF, car.phase, car.freq, car.gain, preamble=whole
        )
        estimates.append(result.estimate)
    assert np.array_equal(estimates[0], estimates[1])


@pytest.mark.parametrize(
    "rolloff, lags",
    [
        (0.25, (-10140, 2830, -1374, 760, -391, 171, -52, -8)),
        (0.5, (-10281, 2681, -575, -141, 158, -18, -23, -1)),
        (1.0, (-7773, -342, -82, -30, 50, 13, 3, 0)),
    ],
)
def test_lag_words_of_the_coefficient_sets(rolloff, lags):
    assert tuple(ranging.lag_words(rolloff)) == lags


@pytest.mark.parametrize("count", [1, 2, 9, 20, 31])
def test_sent_weights_sum_to_the_slope_of_the_symbols_sent(count):
    # T(c) = 2^14 c + 2 sum over k of LAG_k sum over n = k to c - 1 of r(n, n - k), lags past 8 dropped
    reference = burst.qpsk(burst.reset_preamble_store(count))
    lags = ranging.lag_words(ROLLOFF)
    total = 2**14 * count
    for k in range(1, min(8, count - 1) + 1):
        total += 2 * lags[k - 1] * sum(
            round(np.real(np.conj(reference[n]) * reference[n - k])) for n in range(k, count)
        )
    assert ranging.sent_weights(reference, ROLLOFF).sum() * 2**14 == pytest.approx(total, abs=1e-6)


def test_start_offset_of_a_short_grant():
    # 21 symbols sent, so the start pass sums h = 10 per half and divides by T(20) with C0 = 0
    reference = burst.qpsk(burst.reset_preamble_store(32))
    tau = 40 + np.arange(SWEEP_STEPS) / SWEEP_STEPS
    x = burst.burst_waveform(np.tile(reference[:21], (SWEEP_STEPS, 1)), tau, 300, ROLLOFF, phase=0.2)
    y = rrc.mf_apply_float(x, rrc.mf_coefficients(ROLLOFF))
    det = ranging.detect(y, reference, 40, 24)
    start = det.peak + det.refine
    car = ranging.carrier_start(y, start, reference, 21)
    offset = ranging.start_offset(y, start, reference, car, ROLLOFF, 21)
    before = np.abs(start - tau - rrc.MF_HALF)
    after = np.abs(start + offset - tau - rrc.MF_HALF)
    assert after.max() < 0.05 and after.max() < before.max() / 2


def test_data_soft_symbols_at_30db():
    # Each burst's RMS over all of its symbols, the specification's bound below 60 dB
    errors = soft_errors(1.0, esn0_db=30.0, repeats=4)
    rms = np.sqrt(np.mean(errors**2, axis=1))
    assert rms.max() < expect.soft_rms_bound(30.0, errors.shape[1], expect.SOFT_E0)


def test_data_soft_symbols_at_60db():
    errors = soft_errors(1.0, esn0_db=60.0, repeats=4)[:, 32:]
    assert errors.max() < SOFT_BOUND


def test_cubic_farrow_slope_bias_at_mu_zero():
    bias = ranging.derivative_bias(ROLLOFF, farrow.Derivative(), np.array([0.0]))
    assert abs(abs(bias[0]) - 0.048) < 0.002


def test_proposed_derivative_bias_under_limit():
    mus = np.arange(32) / 32
    bias = ranging.derivative_bias(ROLLOFF, ranging.default_derivative(), mus)
    assert np.max(np.abs(bias)) < 0.003


def test_derivative_span_fits_prefetch():
    assert ranging.default_derivative().span() == (-4, 5)


def test_lagrange_weights_interpolate_cubics():
    x = np.arange(-1, 3, dtype=float)
    for mu in (0.0, 0.3, 0.9):
        poly = x**3 - 2 * x + 1
        value = np.sum(farrow.lagrange_weights(mu) * poly)
        slope = np.sum(farrow.lagrange_slope_weights(mu) * poly)
        assert value == pytest.approx(mu**3 - 2 * mu + 1)
        assert slope == pytest.approx(3 * mu**2 - 2)


def test_preamble_weights_cancel_offsets():
    reference = burst.qpsk(burst.default_preamble())
    weights, offsets = ranging.preamble_constants(reference, ROLLOFF)
    assert abs(offsets.sum()) < 1e-6
    assert 1.1 < weights.mean() < 1.25


def test_mzcd_is_half_zcd():
    zcd = ranging.detector_slope("zcd", ROLLOFF)
    assert ranging.detector_slope("mzcd", ROLLOFF) == pytest.approx(zcd / 2)


def test_detectors_lock_noise_free():
    y, reference, _ = filtered_burst(40.3, data_symbols=200, n_samples=560)
    scale = burst.amplitude_for_rms(burst.DEFAULT_RMS)
    for kind in ("zcd", "mzcd", "eld", "meld", "mmd"):
        slope = ranging.detector_slope(kind, ROLLOFF)
        # Start a quarter sample late and check the loop pulls in
        timing = ted.track(y / scale * np.exp(-0.3j), 48.55, 100, kind, slope, 2.0**-3)
        assert abs(timing[0, -1] - 2 * 99 - 48.3) < 0.05, kind
