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


def boundary(latest_end, window_start, accepted, m):
    """Boundary tick of grant B, all instants in the scale of its rate planning.

    latest_end is e_A, or None where no earlier grant took part or e_A has
    expired. window_start is s_B and accepted is t_acc.
    """
    notice = accepted + NOTICE_TICKS
    if latest_end is None:
        return grid_ceil(max(window_start, notice), m)
    middle = (latest_end + window_start) / 2
    return grid_ceil(max(latest_end, middle, notice), m)


def expired(latest_end, planned):
    """True where e_A lies more than 2^30 ticks behind the timestamp at planning."""
    return planned - latest_end > KEEP_TICKS


def jump_shift(jumps, after, before):
    """Sum of the jumps (case cycle, ticks) made in the case cycles [after, before)."""
    return sum(amount for cycle, amount in jumps if after <= cycle < before)


def install(tick, floor, planned_cycle, jumps, tick_at):
    """Case timeline instant at which a planned boundary takes effect.

    tick is the boundary as planned, read in the scale of planned_cycle, and
    floor the first grid multiple at or after e_A on the case timeline. The
    boundary keeps its tick value across a jump it has not reached, never
    moves before its floor, and takes effect at once when a jump leaves it
    behind the timestamp. tick_at(cycle) gives the case timeline at a cycle,
    which is the timestamp less the jumps made up to it.
    """
    shift = jump_shift(jumps, -math.inf, planned_cycle + 1)
    instant = max(tick - shift, floor)
    for cycle, amount in sorted(jumps):
        if cycle <= planned_cycle:
            continue
        now = tick_at(cycle)
        if instant <= now:
            break
        shift += amount
        instant = max(tick - shift, floor)
        if instant <= now:
            return now
    return instant
