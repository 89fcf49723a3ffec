# =============================================================================
# rate.py
# Rate boundaries of one channel, jumps included
# =============================================================================

import math

NOTICE_TICKS = 128
PLAN_LEAD_TICKS = 64
KEEP_TICKS = 1 << 30


def grid_ceil(instant, m):
    """First multiple of 2^(m-1) ticks at or after an instant."""
    step = 1 << (m - 1)
    return math.ceil(instant / step) * step


def grid_floor(instant, m):
    """Last multiple of 2^(m-1) ticks at or before an instant."""
    step = 1 << (m - 1)
    return math.floor(instant / step) * step


def nearest_samples(ticks, period):
    """Whole number of samples nearest to a tick distance, a tie rounded up."""
    return math.floor(ticks / period + 0.5)


def boundary(latest_end, window_start, accepted, m):
    """Boundary tick of grant B, all instants in the scale of its rate planning.

    latest_end is e_A, or None where no earlier grant took part or e_A has
    expired. window_start is s_B and accepted is t_acc.
    """
    notice = grid_ceil(accepted + NOTICE_TICKS, m)
    cap = grid_floor(window_start, m)
    if latest_end is None:
        return max(cap, notice)
    floor = grid_ceil(latest_end, m)
    middle = grid_ceil((latest_end + window_start) / 2, m)
    return max(floor, min(middle, cap), notice)


def expired(latest_end, accepted):
    """True where B's acceptance lies more than 2^30 ticks after e_A."""
    return accepted - latest_end > KEEP_TICKS


def jump_shift(jumps, after, before):
    """Sum of the jumps (case cycle, ticks) made in the case cycles [after, before)."""
    return sum(amount for cycle, amount in jumps if after <= cycle < before)


def install(tick, floor, planned_cycle, jumps, tick_at, period, m, reach):
    """Case timeline instant at which a planned boundary takes effect.

    Returns the instant and the case cycle of the jump that dropped the
    boundary, or None. tick is the
    boundary as planned, read in the scale of planned_cycle, floor the first
    grid multiple at or after e_A on the case timeline, period the sample
    length of the rate in effect before the boundary and reach B's horizon in
    ticks. tick_at(cycle) gives the case timeline at a cycle, which is the
    timestamp less the jumps made up to it.
    """
    step = 1 << (m - 1)
    instant = tick - jump_shift(jumps, -math.inf, planned_cycle + 1)
    for cycle, amount in sorted(jumps):
        if cycle <= planned_cycle:
            continue
        now = tick_at(cycle)
        if instant <= now:
            break

        # Back by whole samples of the rate in effect, never before the floor
        instant = max(instant - nearest_samples(amount, period) * period, floor)

        # Left behind, pushed past the horizon, or kept
        if instant <= now:
            instant += math.ceil((now + NOTICE_TICKS - instant) / step) * step
        elif instant - now > reach:
            return instant, cycle
    return instant, None
