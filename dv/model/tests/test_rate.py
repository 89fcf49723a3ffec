# =============================================================================
# test_rate.py
# Rate boundary rule and its jumps
# =============================================================================

from ftr_model import rate

HORIZON = 2048


def tick_at(cycle):
    return cycle / 37.5


def install(tick, floor, jumps, period=1, m=1, reach=HORIZON):
    return rate.install(tick, floor, 0, jumps, tick_at, period, m, reach)


def test_boundary_at_the_midpoint_on_the_grid():
    assert rate.boundary(1000, 1101, 0, 2) == 1052
    assert rate.boundary(1000, 1101, 0, 1) == 1051


def test_boundary_never_before_the_latest_end():
    assert rate.boundary(1000, 600, 0, 1) == 1000
    assert rate.boundary(1000.5, 990, 0, 6) == 1024


def test_midpoint_capped_at_the_grid_point_before_the_window():
    # Midpoint 1010 rounds up to 1024 on a grid of 16, past the window start at 1020
    assert rate.boundary(1000, 1020, 0, 5) == 1008
    assert rate.boundary(1000, 1033, 0, 5) == 1024
    assert rate.boundary(1010, 1020, 0, 5) == 1024


def test_boundary_never_within_notice_of_acceptance():
    assert rate.boundary(1000, 1100, 990, 1) == 990 + rate.NOTICE_TICKS
    assert rate.boundary(None, 1100, 900, 3) == 1100
    assert rate.boundary(None, 1100, 1000, 3) == 1128


def test_no_earlier_grant_takes_the_grid_point_at_or_before_the_window():
    assert rate.boundary(None, 1101, 0, 3) == 1100
    assert rate.boundary(None, 1103.75, 0, 4) == 1096


def test_kept_end_expires_two_to_the_thirty_ticks_before_acceptance():
    assert not rate.expired(0, 1 << 30)
    assert rate.expired(0, (1 << 30) + 1)


def test_forward_jump_stops_on_the_floor():
    # Planned at tick 3000 from an end at 1000, then a jump of +4096 at tick 800
    assert install(3000, 1000, [(30000, 4096)]) == (1000, None)


def test_backward_jump_keeps_the_tick_value():
    assert install(1000, 1000, [(30000, -512)]) == (1512, None)


def test_jump_moves_by_whole_samples_of_the_rate_in_effect():
    # 1,001 ticks at 4 ticks a sample is 250.25 samples, so 250 samples
    assert install(3000, 0, [(30000, 1001)], period=4, m=3) == (2000, None)
    # 1,002 ticks is a tie of 250.5 samples, rounded up
    assert install(3000, 0, [(30000, 1002)], period=4, m=3) == (1996, None)


def test_boundary_left_behind_moves_to_notice_after_the_jump():
    # Pushed to 500 against a timestamp of 800, then moved on by 2 ticks at a time
    assert install(3000, 500, [(30000, 4096)], period=2, m=2) == (928, None)
    assert install(3000, 500, [(30000, 4096)], period=1, m=6) == (948, None)


def test_boundary_past_the_horizon_is_dropped():
    assert install(1000, 0, [(30000, -4000)], reach=2048) == (5000, 30000)
    assert install(1000, 0, [(30000, -1000)], reach=2048) == (2000, None)


def test_jump_after_the_boundary_leaves_it():
    assert install(700, 500, [(30000, 4096)]) == (700, None)
