# =============================================================================
# test_correlator.py
# Float receiver correlator on the narrowed samples
# =============================================================================

import math

import numpy as np
import pytest

from ftr_model import burst, expect, receiver, rrc
from ftr_model.case import Arrival, Case

LEVEL_RMS = 7000
OFFSETS = 1.3 + np.arange(8) / 8
TAG_BASE = 0x100


def strong_case(pdet_shift):
    """Noise-free bursts at 7,000 RMS per axis, one per channel, peaks n/8 sample apart."""
    case = Case("strong", esn0_db=math.inf)
    case.regs.pdet_shift = pdet_shift
    case.profile(0, k=1)
    level = 20 * math.log10(LEVEL_RMS / burst.DEFAULT_RMS)
    for channel, offset in enumerate(OFFSETS):
        case.grant(channel, TAG_BASE + channel, 200, 64, expect.CLASS_DATA, 0,
                   arrivals=[Arrival(offset, level_db=level, phase=0.4 + channel)])
    return case.build()


def parabola_peak(case, slot):
    """Refined peak from the integer matched filter, PDET_SHIFT and the parabola of the specification."""
    stream = receiver.channel_samples(case, slot.grant.channel)
    filtered = rrc.mf_apply_int(stream, rrc.mf_coefficients(case.slot_rolloff(slot)))
    shift = case.regs.pdet_shift
    axes = [np.clip(part.astype(np.int64) >> shift, -128, 127)
            for part in (filtered.real, filtered.imag)]
    narrowed = axes[0] + 1j * axes[1]
    profile = case.regs.profiles[slot.grant.profile]
    reference = burst.qpsk(case.regs.preamble_codes(profile, expect.CORRELATOR_SYMBOLS))
    positions = np.arange(slot.span[0], slot.span[1]) + rrc.MF_HALF
    magnitude = np.array([abs(np.sum(np.conj(reference) * narrowed[p : p + 64 : 2])) ** 2 for p in positions])
    best = int(np.argmax(magnitude))
    assert 0 < best < len(positions) - 1
    left, centre, right = magnitude[best - 1 : best + 2]
    d = 2 * centre - left - right
    assert d > 0
    saturated = np.mean(np.abs(axes[0][positions[best] : positions[best] + 64 : 2]) >= 127)
    return positions[best] + 0.5 * (right - left) / d, saturated


@pytest.mark.parametrize("pdet_shift", [6, 7])
def test_refinement_follows_the_narrowed_samples(pdet_shift):
    case = strong_case(pdet_shift)
    instants = {}
    seen = receiver.receive(case, instants=instants)
    for slot in case.slots:
        expected, saturated = parabola_peak(case, slot)
        assert seen[slot.grant.tag][0]
        assert instants[slot.grant.tag][0] == pytest.approx(expected, abs=1e-6), hex(slot.grant.tag)
        if pdet_shift == 6:
            assert saturated > 0
