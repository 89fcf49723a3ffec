# =============================================================================
# test_ranging.py
# Preamble detection, derivative bias and ranging estimate
# =============================================================================

import numpy as np
import pytest

from ftr_model import burst, farrow, ranging, rrc, ted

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
    phase, freq, gain = ranging.carrier(det, len(reference))
    result = ranging.demodulate(y, det.peak + det.refine, reference, count, ROLLOFF, phase, freq, gain)
    error = (result.estimate[0] - (tau + rrc.MF_HALF)) / 2
    assert abs(error) < 0.005


def test_correlator_peak_and_carrier():
    y, reference, _ = filtered_burst(44.0, phase=1.0)
    det = ranging.detect(y, reference, 40, 24)
    assert det.peak[0] == 52
    assert abs(det.refine[0]) < 0.05
    phase, freq, gain = ranging.carrier(det, len(reference))
    assert abs(phase[0] - 1.0) < 0.01
    assert abs(freq[0]) < 1e-3
    assert abs(gain[0] / burst.amplitude_for_rms(burst.DEFAULT_RMS) - 1) < 0.01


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
