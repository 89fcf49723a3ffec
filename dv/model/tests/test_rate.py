# =============================================================================
# test_rate.py
# Rate boundary rule and its jumps
# =============================================================================

from ftr_model import rate


def tick_at(cycle):
    return cycle / 37.5


def test_boundary_at_the_midpoint_on_the_grid():
    assert rate.boundary(1000, 1101, 0, 2) == 1052
    assert rate.boundary(1000, 1101, 0, 1) == 1051


def test_boundary_never_before_the_latest_end():
    assert rate.boundary(1000, 600, 0, 1) == 1000


def test_boundary_never_within_notice_of_acceptance():
    assert rate.boundary(1000, 1100, 990, 1) == 990 + rate.NOTICE_TICKS
    assert rate.boundary(None, 1100, 900, 3) == 1100
    assert rate.boundary(None, 1100, 1000, 3) == 1128


def test_kept_end_expires_after_two_to_the_thirty_ticks():
    assert not rate.expired(0, 1 << 30)
    assert rate.expired(0, (1 << 30) + 1)


def test_forward_jump_stops_on_the_floor():
    # Planned at tick 3000 from an end at 1000, then a jump of +4096 at tick 800
    assert rate.install(3000, 1000, 0, [(30000, 4096)], tick_at) == 1000


def test_backward_jump_keeps_the_tick_value():
    assert rate.install(1000, 1000, 0, [(30000, -512)], tick_at) == 1512


def test_jump_past_the_boundary_takes_effect_at_once():
    assert rate.install(3000, 500, 0, [(30000, 4096)], tick_at) == 800


def test_jump_after_the_boundary_leaves_it():
    assert rate.install(700, 500, 0, [(30000, 4096)], tick_at) == 700
