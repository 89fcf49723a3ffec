#!/usr/bin/env python3
# =============================================================================
# check_case.py
# Float receiver over a case folder
# =============================================================================
"""Run the float receiver over a case folder and compare with its expect.txt.

  check_case.py CASE_DIR

Reads case.txt, regs.txt, samples.txt, grants.txt, expect.txt and the jumps
of events.txt, places each grant from the channel's sync beats as the anchor
rule does (a minislot named after a jump is taken in the jumped scale), and
prints the found flag, offset and preamble MER (dB) of every grant that
expects a burst, and the soft symbols of symbols.txt that the receiver puts
beyond their bound: per symbol at Es/N0 of 60 dB or more, and as the RMS of
each burst below 60 dB and of each burst whose symbols carry the tolerance -1
(data tracked by ELD or MELD) from 60 dB on.  Exits 1 when a found flag
differs or an offset misses its tolerance.
"""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from ftr_model import burst, expect, reach, receiver, regs, rrc  # noqa: E402
from ftr_model.case import CYCLES_PER_TICK, UNIT_POINT, WRAP, Case, Slot, wrap_signed  # noqa: E402

ROLLOFFS = (0.25, 0.5, 1.0)

# Marks a grant the receiver leaves alone
NOT_CHECKED = 1 << 15
OPEN_LEAD_TICKS = 256

# Raw samples past the window's stop that its last position needs: 8 - 1 + 62
WINDOW_CLOSE_SAMPLES = 69

# SYNC_SHIFT of 31 is taken as 30
SYNC_SHIFT_MAX = 30

# A sync beat's instant from its cycle, against the grid of 2^S
SYNC_SLACK_TICKS = 1.0

# ----------------------------------------------------------------------------
# Readers
# ----------------------------------------------------------------------------


def rows(path):
    for line in Path(path).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            yield line.split()


def keys(path):
    return {r[0]: r[1] for r in rows(path) if len(r) >= 2}


def register_image(path):
    """Profiles, channels, coefficient sets and preamble store after the writes."""
    image = regs.RegisterImage()
    image.profiles = {p: regs.Profile(k=p % 6 + 1) for p in range(16)}
    coefficients = {s: list(rrc.mf_coefficients(r)) for s, r in enumerate((0.25, 0.5, 1.0, 0.25))}
    channels = {}
    store = burst.reset_preamble_store()
    for address, data in ((int(a, 16), int(d, 16)) for a, d in rows(path)):
        if address == regs.BURST_CTRL:
            image.sync_shift = min(data & 0x1F, SYNC_SHIFT_MAX)
            image.pdet_shift = (data >> 8) & 7
        elif regs.PROFILE_BASE <= address < regs.COEF_BASE:
            profile = image.profiles[(address - regs.PROFILE_BASE) // regs.PROFILE_STRIDE]
            decode_profile(profile, address % regs.PROFILE_STRIDE, data)
        elif regs.CHANNEL_BASE <= address < regs.PROFILE_BASE:
            number = (address - regs.CHANNEL_BASE) // regs.CHANNEL_STRIDE
            channel = channels.setdefault(number, regs.Channel())
            offset = address % regs.CHANNEL_STRIDE
            if offset == regs.CHAN_CTRL:
                channel.minislot_shift = (data >> 4) & 7
            elif offset == regs.CHAN_LATENCY:
                channel.latency = (data & 0xFFFFFF) / 256
            elif offset == regs.CHAN_CALIBRATION:
                channel.calibration = (data & 0xFFFF) - ((data & 0x8000) << 1)
        elif regs.COEF_BASE <= address < regs.PREAMBLE_BASE:
            number = (address - regs.COEF_BASE) // regs.COEF_STRIDE
            index = (address % regs.COEF_STRIDE) // 4
            coefficients[number][index] = (data & 0xFFFF) - ((data & 0x8000) << 1)
        elif regs.PREAMBLE_BASE <= address < regs.PREAMBLE_BASE + 0x100:
            word = (address - regs.PREAMBLE_BASE) // 4
            for j in range(16):
                store[16 * word + j] = (data >> (2 * j)) & 3
    image.channels = channels
    image.preamble = store
    image.coefficient_sets = {s: closest_rolloff(c) for s, c in coefficients.items()}
    return image


def decode_profile(profile, offset, data):
    if offset == regs.PROF_MODE:
        profile.k = data & 7
        profile.modulation = {v: k for k, v in regs.MODULATIONS.items()}[(data >> 4) & 3]
        profile.detector = {v: k for k, v in regs.DETECTORS.items()}.get((data >> 8) & 7, "zcd")
        profile.coef_set = (data >> 12) & 3
    elif offset == regs.PROF_PREAMBLE:
        profile.pre_offset, profile.pre_length = data & 0x3FF, (data >> 16) & 0x1FF
    elif offset == regs.PROF_WINDOW:
        profile.window_pre, profile.window_post = data & 0xFF, (data >> 8) & 0xFF
    elif offset == regs.PROF_DETECT:
        profile.energy_thr, profile.peak_thr = data & 0xFFFF, (data >> 16) & 0xFF
        profile.collision_thr = (data >> 24) & 0xFF
    elif offset == regs.PROF_LOOP:
        profile.kp_pre, profile.ki_pre = data & 0xF, (data >> 4) & 0xF
        profile.kp_data, profile.ki_data = (data >> 8) & 0xF, (data >> 12) & 0xF
    elif offset == regs.PROF_CARRIER:
        profile.kc_phase, profile.kc_freq = data & 0xF, (data >> 4) & 0xF


def closest_rolloff(coefficients):
    errors = [np.abs(np.array(coefficients) - rrc.mf_coefficients(r)).sum() for r in ROLLOFFS]
    return ROLLOFFS[int(np.argmin(errors))]


# ----------------------------------------------------------------------------
# Placement and check
# ----------------------------------------------------------------------------


def anchors_of(case, beats):
    """Sync beats per channel as (rate k, sample index n, boundary B), in order.

    The rate comes from the spacing to the channel's next beat, so anchors of
    both sides of a rate switch are kept. The first sample after a switch lies
    on the rate boundary, which need not be a multiple of 2^S, so a beat far
    from that grid takes the nearest sample instant of its rate instead.
    """
    step = 1 << case.regs.sync_shift
    by_channel = {}
    for cycle, channel, _, _, sync in beats:
        by_channel.setdefault(channel, []).append((cycle, sync))
    out = {}
    for channel, items in by_channel.items():
        latency = case.channel_config(channel).latency
        for n, (cycle, sync) in enumerate(items):
            if not sync or n + 1 >= len(items):
                continue
            k = 1 + round(math.log2(max(items[n + 1][0] - cycle, 1) / CYCLES_PER_TICK))
            instant = case.ts_start + cycle / CYCLES_PER_TICK - latency
            boundary = round(instant / step) * step
            if abs(instant - boundary) > SYNC_SLACK_TICKS:
                period = 1 << (k - 1)
                boundary = round(instant / period) * period
            out.setdefault(channel, []).append((k, n, boundary))
    return out


def rate_switches(anchors):
    """First sample index of each run of anchors at a new rate, per channel."""
    out = {}
    for channel, items in anchors.items():
        out[channel] = [b[1] for a, b in zip(items, items[1:]) if a[0] != b[0]]
    return out


def jumps_of(folder):
    """Software jumps of events.txt as (case cycle, amount in ticks), in file order."""
    path = Path(folder) / "events.txt"
    if not path.exists():
        return []
    return [(int(r[0]), int(r[2]) / 65536) for r in rows(path) if r[1] == "jump"]


def timeline_start(start, jumps, ts_start, pre_ticks, accepted=None, not_before=None):
    """Expected start on the case timeline of a minislot named after any earlier jumps.

    A grant whose window is open when a jump lands keeps its place. Windows are
    taken as open from OPEN_LEAD_TICKS before their first position, and never
    before the grant's acceptance, so a grant accepted after a jump is read in
    the new scale. not_before is the earliest instant on the case timeline at
    which the window can open: the previous grant's window close, or its
    latest end where the grant waits for a rate switch, whichever is later.
    """
    shift = 0.0
    for cycle, amount in jumps:
        instant = ts_start + cycle / CYCLES_PER_TICK
        if accepted is not None and accepted > cycle:
            shift += amount
            continue
        opened = wrap_signed(start - shift - instant) <= pre_ticks + OPEN_LEAD_TICKS
        if not_before is not None and wrap_signed(not_before - instant) > 0:
            opened = False
        if wrap_signed(start - shift - amount - instant) >= 0 and not opened:
            shift += amount
    return start - shift


def pick_anchor(anchors, k, start):
    """Anchor of the run of rate k in effect at the expected start.

    Anchors come in runs of one rate. The run is the one that holds the start,
    else the next run of rate k, because a grant's expected index is taken
    with the anchor of its own boundary also where its start lies before it.
    Within the run the last anchor at or before the start is taken, else the
    run's first.
    """
    runs = []
    for anchor in anchors:
        if runs and runs[-1][0][0] == anchor[0]:
            runs[-1].append(anchor)
        else:
            runs.append([anchor])
    same = [(n, run) for n, run in enumerate(runs) if run[0][0] == k]
    holding = [run for n, run in same
               if wrap_signed(start - run[0][2]) >= 0
               and (n + 1 == len(runs) or wrap_signed(start - runs[n + 1][0][2]) < 0)]
    later = [run for _, run in same if wrap_signed(start - run[0][2]) < 0]
    run = (holding or later or [same[-1][1]])[0]
    before = [a for a in run if wrap_signed(start - a[2]) >= 0]
    return before[-1] if before else run[0]


def load(folder):
    folder = Path(folder)
    settings = keys(folder / "case.txt")
    case = Case(folder.name, channels=32, ts_start=int(settings.get("ts_start", 0)))
    case.regs = register_image(folder / "regs.txt")
    beats = [tuple(int(v) for v in r[:5]) for r in rows(folder / "samples.txt")]

    # Sample indices restart after a clk reset, and earlier grants are not checked
    reset_end = -1
    if "reset_cycle" in settings:
        reset_end = int(settings["reset_cycle"]) + int(settings.get("reset_length", 16))
    case.beats = [b for b in beats if b[0] >= reset_end]
    case.reset_beats = {}
    for b in beats:
        if b[0] < reset_end:
            case.reset_beats[b[1]] = case.reset_beats.get(b[1], 0) + 1
    expected = {(int(r[0]), int(r[1])): r for r in rows(folder / "expect.txt")}
    anchors = anchors_of(case, case.beats)
    jumps = jumps_of(folder)
    last_mode = {}
    closes = {}

    for r in rows(folder / "grants.txt"):
        cycle, channel, tag, minislot, length, grant_class, profile, window = (int(v) for v in r[:8])
        if (channel, tag) not in expected or cycle < reset_end:
            continue
        g = expect.Grant(cycle, channel, tag, minislot, length, grant_class, profile, window)
        report = expected[channel, tag]
        slot = Slot(g, [])
        slot.immediate = 0 if int(report[6]) else NOT_CHECKED
        prof = case.regs.profiles[profile]
        config = case.channel_config(channel)
        start = (minislot << (6 + config.minislot_shift)) % WRAP + config.calibration / 256
        pre = g.ir_window if grant_class == 2 else prof.window_pre
        named = start
        mode = (prof.k, prof.coef_set)
        previous = last_mode.get(channel)
        waits = previous[1] if previous is not None and previous[0] != mode else None
        limits = [t for t in (waits, closes.get(channel)) if t is not None]
        start = timeline_start(start, jumps, case.ts_start, pre << prof.k, accepted=cycle,
                               not_before=max(limits) if limits else None)
        if int(report[6]):
            post = window if grant_class == 2 else 2 * prof.window_post
            last_mode[channel] = (mode, start + (post + 2 * length) * (1 << (prof.k - 1)))
        slot.scale = named - start
        if not slot.immediate and any(a[0] == prof.k for a in anchors.get(channel, [])):
            _, n, boundary = pick_anchor(anchors[channel], prof.k, start)
            slot.x = n + wrap_signed(start - boundary) / (1 << (prof.k - 1))
            slot.span = expect.window(g, prof, slot.x)

            # The window closes when the last raw sample of its last position is presented
            last = slot.span[1] + WINDOW_CLOSE_SAMPLES
            closes[channel] = boundary + (last - n) * (1 << (prof.k - 1)) + config.latency
        elif not slot.immediate:
            slot.immediate = NOT_CHECKED
        case.slots.append(slot)

    # Windows cut at a rate switch seen in the sample stream
    switches = rate_switches(anchors)
    for slot in case.slots:
        if slot.immediate:
            continue
        start, stop = slot.span
        passed = [n for n in switches.get(slot.grant.channel, []) if n < stop]
        if passed and passed[-1] > start:
            slot.span, slot.cut = (passed[-1], stop), True

    # Windows cut at a rate boundary, on channels of one rate where a jump can move the boundary
    if jumps:
        case.jumps = [(cycle, amount) for cycle, amount in jumps]
        single = [c for c, items in anchors.items() if len({a[0] for a in items}) == 1]
        for channel in single:
            k, n, boundary = anchors[channel][0]
            case.origins[channel] = boundary - n * (1 << (k - 1))
        unwrapped = [s for s in case.slots if s.grant.channel in single]
        for slot in unwrapped:
            if not slot.immediate:
                flags = int(expected[slot.grant.channel, slot.grant.tag][2], 16)
                slot.immediate = expect.LATE if flags & expect.LATE else 0
        case.plan_rates(channels=set(single))

    place_limits(case, anchors, folder)
    return case, expected


def read_limits(folder):
    """Limits per (channel, tag) from limits.txt, which the model's case writer keeps."""
    path = Path(folder) / "limits.txt"
    if not path.exists():
        return None
    value = lambda word: None if word == "-" else int(word)  # noqa: E731
    return {(int(r[0]), int(r[1])): (value(r[2]), value(r[3])) for r in rows(path)}


def place_limits(case, anchors, folder):
    """Lower and upper limit of every burst.

    A case from the model's writer lists them, because a switch of the
    coefficient set alone and a switch dropped by a jump leave no mark in the
    sample stream. Otherwise they come from the rate switches of the stream.
    """
    listed = read_limits(folder)
    indices = rate_switches(anchors)
    for slot in case.slots:
        if slot.immediate:
            continue
        if listed is not None:
            # The list counts samples from the case's start, the block from the end of a clk reset
            shift = case.reset_beats.get(slot.grant.channel, 0)
            limits = listed.get((slot.grant.channel, slot.grant.tag), (None, None))
            slot.lower, slot.upper = (None if n is None else n - shift for n in limits)
        else:
            slot.lower, slot.upper = reach.limits(indices.get(slot.grant.channel, []), slot.span[1])


def soft_distances(folder, soft):
    """Distance of every symbol of symbols.txt from its point, per tag, on the unit constellation.

    Each entry is (n, distance, tolerance), the tolerance also on the unit constellation.
    """
    path = Path(folder) / "symbols.txt"
    if not path.exists():
        return {}
    scale = np.sqrt(2) * UNIT_POINT
    out = {}
    for _, tag, n, i, q, tolerance in ((int(v) for v in r[:6]) for r in rows(path)):
        if tag in soft:
            distance = abs(soft[tag][n] * scale - complex(i, q)) / scale
            out.setdefault(tag, []).append((n, distance, tolerance / scale))
    return out


def soft_symbol_misses(folder, soft):
    """Symbols of symbols.txt that the float receiver's soft values miss by more than their tolerance.

    A symbol whose tolerance is negative is left to its burst's RMS bound. Returns
    the misses as (tag, n, distance) and the number of symbols compared.
    """
    bursts = soft_distances(folder, soft)
    held = [(tag, n, d, limit) for tag, items in bursts.items() for n, d, limit in items if limit >= 0]
    return [(tag, n, d) for tag, n, d, limit in held if d > limit], len(held)


def soft_burst_misses(folder, soft):
    """Bursts whose RMS soft-symbol error exceeds the bound of their case's Es/N0, N and e0.

    Below 60 dB every listed symbol counts, from 60 dB on only those with a
    negative tolerance. Returns the misses and every burst held as (tag, N,
    RMS, bound).
    """
    distances = soft_distances(folder, soft)
    if point_bound_applies(folder):
        distances = {tag: [item for item in items if item[2] < 0] for tag, items in distances.items()}
        distances = {tag: items for tag, items in distances.items() if items}
    if not distances:
        return [], []
    settings = keys(Path(folder) / "case.txt")
    if "soft_e0" not in settings:
        raise ValueError(f"{folder}: bursts held to the RMS bound but no soft_e0 in case.txt")
    esn0_db, e0 = float(settings["esn0_db"]), float(settings["soft_e0"])
    bursts = []
    for tag, items in distances.items():
        rms = math.sqrt(sum(d * d for _, d, _ in items) / len(items))
        bursts.append((tag, len(items), rms, expect.soft_rms_bound(esn0_db, len(items), e0)))
    return [b for b in bursts if b[2] > b[3]], bursts


def point_bound_applies(folder):
    """True where the case's Es/N0 puts each soft symbol under the per-symbol bound."""
    return float(keys(Path(folder) / "case.txt").get("esn0_db", "inf")) >= expect.SOFT_POINT_ESN0_DB


def listed_symbols(folder):
    """Symbols of symbols.txt per tag, as index and whether the symbol is listed as zero."""
    path = Path(folder) / "symbols.txt"
    if not path.exists():
        return {}
    out = {}
    for _, tag, n, i, q in ((int(v) for v in r[:5]) for r in rows(path)):
        out.setdefault(tag, {})[n] = i == 0 and q == 0
    return out


def boundary_misses(slot, report, instants, listed, profile):
    """What the expected report and symbols of a burst claim against the rule at the rate limits."""
    flags, mask = int(report[2], 16), int(report[3], 16)
    first, timing = instants
    symbols, boundary, window, estimates = reach.burst_outcome(first, timing, profile.pre_length,
                                                               slot.grant.length, slot.lower, slot.upper)
    misses = []
    if mask & expect.BOUNDARY:
        if boundary == reach.ZERO and not flags & expect.BOUNDARY:
            misses.append("boundary clear, a symbol reads across a limit")
        if boundary == reach.NORMAL and flags & expect.BOUNDARY:
            misses.append("boundary set, no symbol reaches a limit")
    if mask & expect.TRUNCATED and boundary == reach.ZERO and not flags & expect.TRUNCATED:
        misses.append("truncated clear, a symbol reads across a limit")
    if mask & expect.OUT_OF_WINDOW and window == reach.ZERO and not flags & expect.OUT_OF_WINDOW:
        misses.append("out of window clear, a preamble or estimate symbol reads across a limit")
    for n, zero in sorted(listed.items()):
        if n >= len(symbols):
            continue
        if zero and symbols[n] == reach.NORMAL:
            misses.append(f"symbol {n} listed as zero, reads inside the limits")
        if not zero and symbols[n] == reach.ZERO:
            misses.append(f"symbol {n} listed as a point, reads across a limit")
        if not zero and estimates != reach.NORMAL:
            misses.append(f"symbol {n} listed as a point, unbounded after a zeroed estimate symbol")
    return misses


def check(folder):
    case, expected = load(folder)
    soft = {}
    instants = {}
    seen = receiver.receive(case, fields=True, symbols=soft, instants=instants)
    listed = listed_symbols(folder)
    misses = 0
    for slot in case.slots:
        g = slot.grant
        report = expected[g.channel, g.tag]
        flags, offset, tolerance = int(report[2], 16), int(report[4]), int(report[5])

        # A window cut at a rate boundary, or cut to nothing, must be expected so
        cut = slot.cut and not flags & expect.OUT_OF_WINDOW
        late = slot.immediate == expect.LATE and not flags & expect.LATE
        if cut or late:
            misses += 1
            print(f"{g.channel:3d} {g.tag:6d} {'late' if late else 'cut'} at the rate boundary, "
                  f"flags {flags:04x} MISS")
        if slot.immediate:
            continue

        # Symbols across the rate limits, the flags following them
        profile = case.regs.profiles[g.profile]
        for text in boundary_misses(slot, report, instants[g.tag], listed.get(g.tag, {}), profile):
            misses += 1
            print(f"{g.channel:3d} {g.tag:6d} {text} MISS")
        if not int(report[3], 16) & expect.FOUND:
            continue
        found, measured, _, mer = seen[g.tag]
        want = bool(flags & expect.FOUND)
        miss = found != want or (want and abs(measured - offset) > tolerance)
        misses += miss
        mark = "MISS" if miss else ""
        status = f"found {int(found)}/{int(want)} offset {measured:8d} {offset:8d} +-{tolerance} mer {mer:5.1f}"
        print(f"{g.channel:3d} {g.tag:6d} {status} {mark}")

    # Soft symbols are reported only, because the bounds are held against the block
    if point_bound_applies(folder):
        soft_misses, compared = soft_symbol_misses(folder, soft)
        for tag, n, distance in soft_misses:
            print(f"    {tag:6d} symbol {n:3d} soft distance {distance:.3f} over the bound")
        burst_misses, bursts = soft_burst_misses(folder, soft)
        for tag, count, rms, bound in burst_misses:
            print(f"    {tag:6d} soft RMS {rms:.4f} over {count} symbols, bound {bound:.4f}")
        soft_count = (f"soft symbols {len(soft_misses)} of {compared} over the bound, soft bursts "
                      f"{len(burst_misses)} of {len(bursts)} over the RMS bound")
    else:
        soft_misses, bursts = soft_burst_misses(folder, soft)
        for tag, count, rms, bound in soft_misses:
            print(f"    {tag:6d} soft RMS {rms:.4f} over {count} symbols, bound {bound:.4f}")
        worst = max((rms / bound for _, _, rms, bound in bursts), default=0.0)
        past, compared = soft_symbol_misses(folder, soft)
        soft_count = (f"soft bursts {len(soft_misses)} of {len(bursts)} over the RMS bound, largest ratio "
                      f"{worst:.3f}, {len(past)} of {compared} symbols past their 60 dB tolerance")
    print(f"check_case {Path(folder).name}: {misses} misses, {soft_count}")
    return 1 if misses else 0


if __name__ == "__main__":
    if len(sys.argv) != 2:
        print(__doc__)
        sys.exit(2)
    sys.exit(check(sys.argv[1]))
