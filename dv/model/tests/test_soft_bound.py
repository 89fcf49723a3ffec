# =============================================================================
# test_soft_bound.py
# Noise-free soft error and the burst RMS bound
# =============================================================================

import math

import numpy as np
import pytest

from ftr_model import burst, expect, receiver
from ftr_model.case import Arrival, Case

DETECTORS = ("zcd", "mzcd", "eld", "meld", "mmd")
# Grant shapes as (PRE_LENGTH, grant length)
SHAPES = [(32, 96), (256, 288), (32, 24)]
BURSTS = 32
LARGEST_CFO = 2.5e-3
# The widest data loop the e0 figures hold for, one step above the reset KP_DATA of 5
KP_DATA = 4


def sweep_case(esn0_db, coef_set, detector, pre_length, length, bursts=BURSTS, modulation="qpsk",
               kp_data=KP_DATA):
    """Bursts peaking n/16 sample past the grid, random phase and carrier offset."""
    case = Case("sweep", seed=5, esn0_db=esn0_db)
    case.profile(0, k=1, pre_length=pre_length, coef_set=coef_set, detector=detector, kp_data=kp_data,
                 modulation=modulation)
    rng = np.random.default_rng(6)
    for n in range(bursts):
        channel, row = n % 32, n // 32
        offset = rng.integers(-3, 3) * 2 + (n % 16) / 16
        arrival = Arrival(offset, phase=rng.uniform(-3, 3), cfo=rng.uniform(-LARGEST_CFO, LARGEST_CFO))
        case.grant(channel, 0x100 + n, 200 + row * (2 * length + 120), length, expect.CLASS_DATA, 0,
                   arrivals=[arrival])
    return case.build()


def soft_errors(case):
    """Distance of every soft symbol from the point sent, per tag."""
    soft = {}
    receiver.receive(case, symbols=soft)
    out = {}
    for slot in case.slots:
        profile = case.regs.profiles[slot.grant.profile]
        codes = slot.arrivals[0].codes
        sent = burst.points(codes, profile.pre_length, profile.modulation)
        out[slot.grant.tag] = np.abs(soft[slot.grant.tag][: len(codes)] - sent)
    return out


def burst_rms(case):
    return {tag: math.sqrt(np.mean(errors**2)) for tag, errors in soft_errors(case).items()}


@pytest.mark.parametrize("coef_set", [0, 1, 2])
@pytest.mark.parametrize("detector", DETECTORS)
@pytest.mark.parametrize("pre_length, length", SHAPES)
def test_noise_free_burst_error_within_e0(coef_set, detector, pre_length, length):
    rms = burst_rms(sweep_case(math.inf, coef_set, detector, pre_length, length))
    assert max(rms.values()) < expect.soft_e0(detector, "qpsk", pre_length, length)


# The worst shapes of the noise-free sweep, at roll-off 0.25
@pytest.mark.parametrize("detector, pre_length, length", [("zcd", 32, 96), ("meld", 32, 96), ("zcd", 256, 288),
                                                          ("zcd", 32, 24)])
def test_burst_rms_within_bound_at_30db(detector, pre_length, length):
    rms = burst_rms(sweep_case(30.0, 0, detector, pre_length, length, bursts=64))
    bound = expect.soft_rms_bound(30.0, length, expect.soft_e0(detector, "qpsk", pre_length, length))
    assert max(rms.values()) < bound


# BPSK rows, at the widest data loop they hold
@pytest.mark.parametrize("detector, pre_length, length", [("zcd", 32, 120), ("zcd", 32, 256), ("eld", 32, 256),
                                                          ("meld", 32, 120), ("meld", 32, 288)])
def test_noise_free_bpsk_burst_error_within_e0(detector, pre_length, length):
    rms = burst_rms(sweep_case(math.inf, 0, detector, pre_length, length, modulation="bpsk"))
    assert max(rms.values()) < expect.soft_e0(detector, "bpsk", pre_length, length)


def test_bpsk_rows_end_at_their_lengths():
    assert expect.soft_e0("zcd", "bpsk", 32, expect.BPSK_E0_LENGTH) == expect.SOFT_E0_BPSK
    assert expect.soft_e0("mmd", "bpsk", 32, expect.BPSK_E0_LENGTH + 1) is None
    assert expect.soft_e0("meld", "bpsk", 32, expect.BPSK_MELD_E0_LENGTH) == expect.SOFT_E0_BPSK_MELD
    assert expect.soft_e0("meld", "bpsk", 32, expect.BPSK_MELD_E0_LENGTH + 1) is None
    assert expect.soft_e0("eld", "bpsk", 256, 255) == expect.SOFT_E0_WIDE
    assert expect.rms_held("eld", "bpsk", 32, expect.BPSK_E0_LENGTH)
    assert not expect.rms_held("eld", "bpsk", 32, expect.BPSK_E0_LENGTH + 1)


def one_grant_case(esn0_db, grants):
    """One burst per (detector, modulation, length) on its own profile and channel."""
    case = Case("rows", seed=5, esn0_db=esn0_db)
    for number, (detector, modulation, length) in enumerate(grants):
        case.profile(number, k=1, detector=detector, modulation=modulation)
        case.grant(number, 0x100 + number, 200, length, expect.CLASS_DATA, number, arrivals=[Arrival(0.3)])
    return case.build()


def test_case_e0_leaves_out_grants_without_a_row():
    long_bpsk = expect.BPSK_MELD_E0_LENGTH + 32
    assert one_grant_case(40.0, [("zcd", "bpsk", long_bpsk)]).soft_e0() is None
    assert one_grant_case(40.0, [("zcd", "bpsk", long_bpsk), ("zcd", "qpsk", 64)]).soft_e0() == expect.SOFT_E0
    assert one_grant_case(60.0, [("meld", "bpsk", long_bpsk), ("zcd", "qpsk", 64)]).soft_e0() is None
    assert one_grant_case(60.0, [("meld", "bpsk", 120)]).soft_e0() == expect.SOFT_E0_BPSK_MELD


@pytest.mark.parametrize("esn0_db", [40.0, 60.0])
def test_symbols_of_grants_without_a_row_are_not_listed(esn0_db, tmp_path):
    long_bpsk = expect.BPSK_E0_LENGTH + 32
    case = one_grant_case(esn0_db, [("zcd", "bpsk", long_bpsk), ("zcd", "qpsk", 64)])
    case.write(tmp_path)
    rows = [line.split() for line in (tmp_path / "symbols.txt").read_text().splitlines()
            if not line.startswith("#")]
    assert {int(row[1]) for row in rows} == {0x101}
    assert len(rows) == 64


# BPSK data sit on the I axis, and the point bound holds them at the reset gains
@pytest.mark.parametrize("detector", ("zcd", "mzcd", "mmd"))
def test_bpsk_data_within_the_point_bound_noise_free(detector):
    case = sweep_case(math.inf, 0, detector, 32, 96, modulation="bpsk", kp_data=5)
    for slot in case.slots:
        assert not np.any(burst.points(slot.arrivals[0].codes, 32, "bpsk")[32:].imag)
    worst = max(errors[32:].max() for errors in soft_errors(case).values())
    assert worst < expect.SOFT_POINT_BOUND


def test_bound_figures():
    assert expect.soft_rms_bound(30.0, 64, expect.SOFT_E0) == pytest.approx(0.0714, abs=1e-4)
    assert expect.soft_rms_bound(30.0, 21, expect.SOFT_E0_WIDE) == pytest.approx(0.0991, abs=1e-4)
    assert expect.soft_rms_bound(30.0, 288, expect.SOFT_E0) == pytest.approx(0.0661, abs=1e-4)


@pytest.mark.parametrize("count", [8, 21, 33, 64, 288, 1024])
def test_quantile_form_at_or_above_the_chi_square_quantile(count):
    from scipy.stats import chi2

    exact = chi2.isf(1e-6, 2 * count) / (2 * count)
    quantile = expect.soft_rms_bound(0.0, count, 0.0) ** 2
    assert exact <= quantile < 1.015 * exact
