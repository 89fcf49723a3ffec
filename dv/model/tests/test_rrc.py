# =============================================================================
# test_rrc.py
# Pulse shapes and matched-filter coefficients
# =============================================================================

import numpy as np
import pytest

from ftr_model import burst, rrc

# Reset values of coefficient sets 0 to 2
RESET_SETS = {
    0.25: [12379, 7205, -744, -1973, 615, 757, -435, -212, 246],
    0.5: [13169, 6704, -1229, -869, 492, -174, 35, 124, -117],
    1.0: [14751, 4917, -983, 421, -234, 149, -103, 76, -58],
}


@pytest.mark.parametrize("rolloff", sorted(RESET_SETS))
def test_coefficients_match_reset_sets(rolloff):
    assert list(rrc.mf_coefficients(rolloff)) == RESET_SETS[rolloff]


@pytest.mark.parametrize("rolloff", sorted(RESET_SETS))
def test_mf_unit_energy_and_symmetry(rolloff):
    taps = rrc.mf_taps(rrc.mf_coefficients(rolloff)) / 2**14
    assert len(taps) == 17
    assert np.allclose(taps, taps[::-1])
    assert abs(np.sum(taps**2) - 1) < 1e-3


@pytest.mark.parametrize("rolloff", sorted(RESET_SETS))
def test_tx_pulse_unit_energy(rolloff):
    t = np.arange(-400, 401, dtype=float)
    assert abs(np.sum(rrc.tx_pulse(t, rolloff) ** 2) - 1) < 2e-3


@pytest.mark.parametrize("rolloff", sorted(RESET_SETS))
def test_combined_pulse_peak_and_nyquist(rolloff):
    p = rrc.combined_pulse(np.array([0.0, 2.0, 4.0, -2.0]), rolloff)
    assert abs(p[0] - 1) < 1e-3
    assert np.all(np.abs(p[1:]) < 2e-3)


def test_curvature_at_025():
    assert abs(rrc.pulse_curvature(0.25) + 0.85) < 0.01


def test_rrc_edge_points_are_continuous():
    a = 0.25
    edge = 1 / (4 * a)
    values = rrc.rrc(np.array([edge - 1e-5, edge, edge + 1e-5]), a)
    assert np.ptp(values) < 1e-4


def test_integer_mf_matches_float():
    rng = np.random.default_rng(3)
    x = rng.integers(-4000, 4000, 200) + 1j * rng.integers(-4000, 4000, 200)
    c = rrc.mf_coefficients(0.25)
    exact = rrc.mf_apply_float(x, c)[0]
    assert np.max(np.abs(rrc.mf_apply_int(x, c) - exact)) <= np.sqrt(2) / 2


def test_integer_mf_saturates():
    x = np.full(40, 32767 + 32767j)
    y = rrc.mf_apply_int(x, rrc.mf_coefficients(1.0))
    assert y.real.max() == 32767 and y.imag.max() == 32767


def test_burst_rms_and_esn0():
    rng = np.random.default_rng(5)
    codes = rng.integers(0, 4, 4000)
    clean = burst.burst_waveform(burst.qpsk(codes)[None, :], 40.0, 8100, 0.25)[0, 100:7900]
    assert abs(np.sqrt(np.mean(clean.real**2)) / burst.DEFAULT_RMS - 1) < 0.03

    noisy = burst.burst_waveform(burst.qpsk(codes)[None, :], 40.0, 8100, 0.25, 10.0, rng=rng)[0, 100:7900]
    noise_power = np.mean(np.abs(noisy - clean) ** 2)
    es = np.mean(np.abs(clean) ** 2) * 2
    assert abs(10 * np.log10(es / noise_power) - 10) < 0.2


def test_reset_preamble_words():
    codes = burst.reset_preamble_store(32)
    words = []
    for w in range(2):
        value = 0
        for j in range(16):
            value |= int(codes[16 * w + j]) << (2 * j)
        words.append(value)
    assert words == [0x8A18207F, 0x5F2B9A27]


def test_qpsk_code_mapping():
    assert burst.qpsk([0])[0] == pytest.approx((1 + 1j) / np.sqrt(2))
    assert burst.qpsk([3])[0] == pytest.approx((-1 - 1j) / np.sqrt(2))
    assert list(burst.qpsk_codes(burst.qpsk([0, 1, 2, 3]))) == [0, 1, 2, 3]
