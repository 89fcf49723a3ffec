# =============================================================================
# test_reach.py
# Symbols zeroed at a rate boundary
# =============================================================================

import pytest

from ftr_model import reach
from ftr_model.reach import EITHER, NORMAL, ZERO


def test_read_span_of_ranged_and_other_symbols():
    # Symbols 0 to 30 of a 32-symbol preamble enter the ranging sums
    assert reach.raw_span(100.7, 0, 32) == (80, 105)
    assert reach.raw_span(100.0, 30, 32) == (80, 105)
    assert reach.raw_span(100.0, 31, 32) == (82, 103)
    assert reach.raw_span(99.99, 40, 32) == (81, 102)


def test_read_span_takes_the_profile_preamble_not_the_grant():
    # A 16-symbol grant of a 32-symbol preamble keeps the wide span on its last symbol
    assert reach.span_reach(15, 32) == reach.WIDE_SPAN
    assert reach.span_reach(15, 16) == reach.NARROW_SPAN


@pytest.mark.parametrize("pre_length, length, count", [
    (32, 64, 32), (64, 64, 32), (32, 20, 20), (32, 21, 20), (3, 64, 2), (1, 64, 1), (32, 1, 1),
])
def test_estimate_symbols(pre_length, length, count):
    assert reach.estimate_count(pre_length, length) == count


def test_upper_limit_band():
    # Data symbol, last raw sample n + 3 against U = 200
    assert reach.outcome(195.9, 40, 32, None, 200) == NORMAL
    assert reach.outcome(196.0, 40, 32, None, 200) == EITHER
    assert reach.outcome(197.9, 40, 32, None, 200) == EITHER
    assert reach.outcome(198.0, 40, 32, None, 200) == ZERO


def test_lower_limit_band():
    # Ranged preamble symbol, first raw sample n - 20 against L = 100
    assert reach.outcome(118.9, 0, 32, 100, None) == ZERO
    assert reach.outcome(119.0, 0, 32, 100, None) == EITHER
    assert reach.outcome(120.9, 0, 32, 100, None) == EITHER
    assert reach.outcome(121.0, 0, 32, 100, None) == NORMAL


def test_no_limit_without_a_boundary():
    assert reach.outcome(-1e6, 0, 32, None, None) == NORMAL
    assert reach.outcome(1e6, 40, 32, None, None) == NORMAL


def test_block_rule_on_its_own_instants():
    # Computed exactly when L <= n - c and n + d < U
    assert reach.emitted_zeros([120.0, 119.99], 32, 100, None) == [False, True]
    assert reach.emitted_zeros([196.99, 197.0], 1, None, 200) == [False, True]


def test_zero_at_the_upper_limit_carries_to_the_end():
    # A loop that stepped back would compute the last symbol, but the burst is zero from the first miss
    assert reach.emitted_zeros([190.0, 192.0, 198.0, 196.0], 1, None, 200) == [False, False, True, True]
    outcomes = reach.emitted_outcomes([190.0, 192.0, 196.5, 198.0, 196.0], 1, None, 200)
    assert outcomes == [NORMAL, NORMAL, EITHER, ZERO, ZERO]


def test_lower_limit_zeroes_only_failing_symbols():
    instants = [100.0 + 2 * i for i in range(16)]
    zeros = reach.emitted_zeros(instants, 32, 110, None)
    assert zeros == [i < 15 for i in range(16)]


def test_band_holds_the_block_rule_within_one_sample():
    # Every instant within one sample of the reference gives a result the outcome allows
    for reference in [180 + 0.1 * n for n in range(200)]:
        expected = reach.outcome(reference, 0, 1, 170, 200)
        for shift in (-0.99, -0.5, 0.0, 0.5, 0.99):
            zero = reach.emitted_zeros([reference + shift], 1, 170, 200)[0]
            assert expected == EITHER or (expected == ZERO) == zero, (reference, shift)


def test_burst_flags_from_estimate_symbols():
    # Emitted preamble symbols clear of L, but the estimate at t0 reads past it
    emitted = [130.0 + 2 * i for i in range(64)]
    symbols, boundary, window, estimates = reach.burst_outcome(127.5, emitted, 32, 64, 109, None)
    assert all(s == NORMAL for s in symbols)
    assert boundary == ZERO and window == ZERO and estimates == ZERO


def test_burst_flags_from_data_symbols():
    emitted = [100.0 + 2 * i for i in range(64)]
    symbols, boundary, window, estimates = reach.burst_outcome(100.0, emitted, 32, 64, 70, 228)
    assert symbols[-1] == ZERO and symbols[:60] == [NORMAL] * 60
    assert boundary == ZERO and window == NORMAL and estimates == NORMAL


def test_estimate_symbols_of_a_short_grant_reach_the_upper_limit():
    # A 20-symbol grant has 20 estimate symbols at t0 + 2i, the last against U
    emitted = [99.0 + 2 * i for i in range(20)]
    symbols, boundary, window, estimates = reach.burst_outcome(100.0, emitted, 32, 20, None, 142)
    assert symbols[-1] == EITHER and symbols[:-1] == [NORMAL] * 19
    assert estimates == ZERO and window == ZERO and boundary == ZERO
