# =============================================================================
# reach.py
# Symbols zeroed at a rate boundary
# =============================================================================

import math

from . import expect

# Raw samples read before and after n = floor(t)
WIDE_SPAN = (20, 5)
NARROW_SPAN = (18, 3)

# Largest number of start-pass symbols
START_SYMBOLS = 32

ZERO, NORMAL, EITHER = "zero", "normal", "either"


def span_reach(index, pre_length):
    """Raw samples read before and after floor(t) by symbol index of a profile's preamble."""
    return WIDE_SPAN if index + 1 < pre_length else NARROW_SPAN


def raw_span(instant, index, pre_length):
    """First and last raw sample that a symbol at a filtered-sample instant reads."""
    back, ahead = span_reach(index, pre_length)
    n = math.floor(instant)
    return n - back, n + ahead


def estimate_count(pre_length, length):
    """Symbols interpolated once at t0 + 2i for the start estimates."""
    held = min(pre_length, length)
    if held < 2:
        return 1
    return 2 * min(held // 2, START_SYMBOLS // 2)


def sides(instant, index, pre_length, lower, upper):
    """Outcome at the lower and at the upper limit, with the band of one sample each side."""
    back, ahead = span_reach(index, pre_length)
    if lower is None or instant >= lower + back + 1:
        low = NORMAL
    else:
        low = ZERO if instant < lower + back - 1 else EITHER
    if upper is None or instant < upper - ahead - 1:
        high = NORMAL
    else:
        high = ZERO if instant >= upper - ahead + 1 else EITHER
    return low, high


def outcome(instant, index, pre_length, lower, upper):
    """What a reference model expects of one symbol."""
    return combine(sides(instant, index, pre_length, lower, upper))


def emitted_outcomes(instants, pre_length, lower, upper):
    """Outcome of every emitted symbol, a zero at the upper limit carried to the burst's end."""
    out = []
    carried = NORMAL
    for index, instant in enumerate(instants):
        low, high = sides(instant, index, pre_length, lower, upper)
        carried = combine((carried, high))
        out.append(combine((low, carried)))
    return out


def emitted_zeros(instants, pre_length, lower, upper):
    """Symbols that the block zeroes when it judges the rule on these instants."""
    out = []
    stopped = False
    for index, instant in enumerate(instants):
        first, last = raw_span(instant, index, pre_length)
        stopped = stopped or (upper is not None and last >= upper)
        out.append(stopped or (lower is not None and first < lower))
    return out


def burst_outcome(start, instants, pre_length, length, lower, upper):
    """Expected symbols and flags of one burst.

    start is the first estimate instant t0 and instants those of the emitted
    symbols, all in filtered-sample indices. Returns the emitted outcomes, the
    boundary outcome (truncated and boundary set), the out-of-window outcome
    (a preamble or estimate symbol zeroed) and the estimate outcome, each
    ZERO where the flag must be set, NORMAL where it must be clear of this
    rule, and EITHER. A zeroed estimate symbol leaves the soft values of the
    burst's other symbols unbounded.
    """
    emitted = emitted_outcomes(instants, pre_length, lower, upper)
    count = estimate_count(pre_length, length)
    estimates = combine([outcome(start + 2 * i, i, pre_length, lower, upper) for i in range(count)])
    held = min(pre_length, length)
    return emitted, combine(emitted + [estimates]), combine(emitted[:held] + [estimates]), estimates


def combine(outcomes):
    if ZERO in outcomes:
        return ZERO
    return EITHER if EITHER in outcomes else NORMAL


def report_flags(flags, mask, boundary, window):
    """Flags and mask of a report after the rule, and whether its offset is left unbounded.

    A flag that may go either way leaves the mask.
    """
    marks = expect.TRUNCATED | expect.BOUNDARY
    if boundary == ZERO:
        flags |= marks
    elif boundary == EITHER:
        mask &= ~marks
    if window == ZERO:
        flags |= expect.OUT_OF_WINDOW
    elif window == EITHER:
        mask &= ~expect.OUT_OF_WINDOW
    return flags, mask, window != NORMAL


def limits(indices, stop):
    """Lower and upper limit of a burst whose window ends before sample stop.

    The burst's own boundary lies before its window's stop and the next one
    at or after it, because a boundary never precedes the earlier grant's
    latest end.
    """
    lower = max((n for n in indices if n < stop), default=None)
    upper = min((n for n in indices if n >= stop), default=None)
    return lower, upper
