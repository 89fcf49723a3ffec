#!/usr/bin/env python3
# =============================================================================
# jump_cases.py
# Writes the jump total carry and borrow cases
# =============================================================================

import argparse
import math
import os
import sys
from dataclasses import dataclass

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)

from ftr_model import case as model_case  # noqa: E402
from ftr_model import expect  # noqa: E402
import load_cases  # noqa: E402
import make_case  # noqa: E402
import stress_cases  # noqa: E402

GENERATOR = "dv/tb/jump_cases.py"
ESN0_DB = 40.0
DATA = expect.CLASS_DATA
CYCLES_PER_TICK = model_case.CYCLES_PER_TICK
FRACTION = 1 << 16
TOTAL_BITS = 48
MINISLOT_TICKS = 64

# The sync grid is 1,024 ticks, so each channel presents a sync beat every 38,400 cycles
# and a group of jumps fits between two beats. Every group sums to a multiple of the grid,
# so no beat ever sees the anchors off the grid and no slip is counted.
SYNC_SHIFT = 10
SYNC_TICKS = 1 << SYNC_SHIFT

# Profiles: 0 at k = 1, 1 at the case's slower rate
FAST_PROFILE = 0
SLOW_PROFILE = 1
WINDOW_SYMBOLS = 4

# =============================================================================
# Margins in case cycles
# =============================================================================

# A jump lands within this many cycles of its event (three APB writes), and the
# testbench spends 1,500 cycles after it checking the timestamp.
JUMP_LAND_CYCLES = 500
JUMP_SPACING_CYCLES = 4000

# No jump lands this close to a sync beat
BEAT_CLEAR_CYCLES = 1500

# A window opens within 64 ticks of its opening time, and no jump lands within
# this margin of that band or of the grant's offer.
OPEN_BAND_CYCLES = 64 * CYCLES_PER_TICK
OPEN_CLEAR_CYCLES = 1000

# Grants are offered this long before their opening time, in the scale of their window
OFFER_LEAD_CYCLES = 1500

# The window of the grant before must close this long before the next opening time
CLOSE_CLEAR_CYCLES = 500

# The first grant of a channel is offered this long after its first sync beat, and its
# window keeps clear of the stream's first samples
FIRST_OFFER_CYCLES = 1000
FIRST_GRANT_SAMPLE = 120

# Burst lengths per rate in symbols, and guards after the latest end in samples
LENGTHS = {1: (100, 200), 2: (60, 120), 3: (40, 64), 4: (33, 48)}
GUARDS = {1: (20, 60), 2: (16, 40), 3: (10, 30), 4: (8, 20)}

# Longest stretch of a burst across the next jump, and how far past its landing it reaches
LENGTH_CAP = {1: 400, 2: 240, 3: 128, 4: 96}
STRADDLE_CLEAR_CYCLES = 1500
TAIL_SAMPLES = 8

# The cut burst opens its window this long before the first jump of its group and
# stops delivering samples this long after the last one lands.
CUT_OPEN_CYCLES = 4000
CUT_AFTER_CYCLES = 2500
CUT_TAIL_SYMBOLS = 30

# A fractional scale names a grant up to RESIDUE_LIMIT ticks off its burst, so
# bursts keep ARRIVAL_CLEAR samples inside their windows.
RESIDUE_LIMIT = 1.5
ARRIVAL_CLEAR = 4

# Whole beat periods of traffic after the last group
TAIL_GAPS = 1


# =============================================================================
# Jump amounts
# =============================================================================


def amount(ticks, fraction=0):
    """Signed 32.16 amount in 1/65536 tick, from whole ticks and a 16-bit fraction."""
    return ticks * FRACTION + fraction


def wrapped(total):
    """Running total as the 48-bit register holds it, read back as signed."""
    total &= (1 << TOTAL_BITS) - 1
    return total - (1 << TOTAL_BITS) if total >> (TOTAL_BITS - 1) else total


def hex_total(total):
    return f"{total & ((1 << TOTAL_BITS) - 1):012x}"


def crossings(total, raw):
    """Carries (+) and borrows (-) of a jump at bit 16 and bit 32, and a wrap of the total."""
    marks = []
    for bit in (16, 32):
        mask = (1 << bit) - 1
        low, step = total & mask, abs(raw) & mask
        if raw >= 0 and low + step > mask:
            marks.append(f"+{bit}")
        elif raw < 0 and low < step:
            marks.append(f"-{bit}")
    after = wrapped(total + raw)
    if (wrapped(total) < 0) != (after < 0) or after != total + raw:
        marks.append("wrap")
    return " ".join(marks) or "none"


@dataclass
class Spec:
    name: str
    seed: int
    ts_start: int
    slow_k: int
    groups: list  # jump amounts per group, in 1/65536 tick
    cut_groups: tuple  # groups that a burst cut by a stop in its samples straddles


# =============================================================================
# Case layout
# =============================================================================


class JumpCase(model_case.Case):
    """Model case that also keeps its jumps in 1/65536 tick."""

    def case_cycle(self, instant):
        return (instant - self.ts_start) * CYCLES_PER_TICK

    def instant(self, cycle):
        return self.ts_start + cycle / CYCLES_PER_TICK

    def total_before(self, cycle):
        """Jump total in 1/65536 tick of the jumps whose event comes before a case cycle."""
        return sum(raw for at, raw in self.raw_jumps if at < cycle)


def beat_clusters(built, channels, count):
    """Case cycles of the sync beats of every channel, one list per grid instant."""
    clusters = []
    for j in range(count):
        cycles = []
        for channel in channels:
            first = built.first_instant(channel)
            latency = built.channel_config(channel).latency
            instant = first + j * SYNC_TICKS
            cycles.append(math.ceil((instant + latency - built.ts_start) * CYCLES_PER_TICK))
        clusters.append(cycles)
    return clusters


def place_jumps(built, spec, channels):
    """Events of each group spread over the gap between two beat clusters."""
    clusters = beat_clusters(built, channels, len(spec.groups) + 3 + TAIL_GAPS)
    events = []
    for number, group in enumerate(spec.groups):
        start = max(clusters[number + 1]) + BEAT_CLEAR_CYCLES
        stop = min(clusters[number + 2]) - BEAT_CLEAR_CYCLES - JUMP_LAND_CYCLES
        step = (stop - start) / len(group)
        if step < JUMP_SPACING_CYCLES:
            raise ValueError(f"group {number} does not fit between two sync beats")
        for n, raw in enumerate(group):
            events.append((int(start + step * (n + 0.5)), raw, number))
    end_cycle = min(clusters[len(spec.groups) + 1 + TAIL_GAPS])
    return events, end_cycle


def minislot_at(built, channel, sample, period):
    """First minislot at or after a sample instant, before the channel has a grant."""
    return math.ceil((built.first_instant(channel) + sample * period) / MINISLOT_TICKS)


def add_grant(built, channel, tag, minislot, length, profile, offer):
    grant = expect.Grant(0, channel, tag, minislot % model_case.WRAP, length, DATA, profile)
    slot = model_case.Slot(grant, [], offer)
    built.slots.append(slot)
    return slot


def clear_of_jumps(events, low, high):
    """True where no jump event lies in the case cycles [low, high]."""
    return not any(low <= at <= high for at, _, _ in events)


def add_traffic(built, rng, channel, profile, tag_base, events, end_cycle):
    """Grants one after another on a channel, none opening or offered near a jump."""
    k = built.regs.profiles[profile].k
    period = 1 << (k - 1)
    pre = post = 2 * WINDOW_SYMBOLS
    first = built.first_instant(channel)
    config = built.channel_config(channel)
    anchored = built.case_cycle(first + config.latency) + FIRST_OFFER_CYCLES
    sample = FIRST_GRANT_SAMPLE
    last_close = -math.inf
    slots = []
    tag = tag_base
    while True:
        minislot = minislot_at(built, channel, sample, period)
        start = minislot * MINISLOT_TICKS
        x = (start + config.calibration / 256 - first) / period
        opening = built.case_cycle(start - pre * period - model_case.OPEN_LEAD_TICKS)
        offer = opening - OFFER_LEAD_CYCLES
        if opening > end_cycle:
            break
        low = offer - OPEN_CLEAR_CYCLES - JUMP_LAND_CYCLES
        high = opening + OPEN_BAND_CYCLES + OPEN_CLEAR_CYCLES
        waiting = offer < anchored or opening < last_close + CLOSE_CLEAR_CYCLES
        if waiting or not clear_of_jumps(events, low, high):
            sample += MINISLOT_TICKS // period
            continue

        offset = rng.uniform(-pre + ARRIVAL_CLEAR, post - ARRIVAL_CLEAR)
        length = int(rng.integers(*LENGTHS[k]))

        # A burst that would end just before the next jump is stretched across it
        later = [at for at, _, _ in events if at > opening]
        if later:
            until = built.instant(min(later) + JUMP_LAND_CYCLES + STRADDLE_CLEAR_CYCLES)
            reach = (until - config.latency - first) / period - x - offset - TAIL_SAMPLES
            needed = math.ceil(reach / 2) + 1
            if needed <= LENGTH_CAP[k]:
                length = max(length, needed)

        offer_sample = math.floor((built.instant(offer) - config.latency - first) / period)
        tag += 1
        slot = add_grant(built, channel, tag, minislot, length, profile, offer_sample)
        slot.offer_cycle, slot.opening_cycle = offer, opening
        slot.arrivals = [model_case.Arrival(offset * period, phase=rng.uniform(-3, 3),
                                            cfo=rng.uniform(-1e-3, 1e-3))]
        slots.append(slot)
        close = math.ceil(x) + post + load_cases.WINDOW_TAIL_SAMPLES
        last_close = built.case_cycle(first + close * period + config.latency)
        sample = math.ceil(x) + post + 2 * length + int(rng.integers(*GUARDS[k]))
    return slots


def add_cut_burst(built, rng, channel, tag, events, group):
    """One long grant at k = 1 across a group of jumps, whose samples stop after it.

    Returns the slot and the last sample index that the channel presents.
    """
    period = 1
    pre = post = 2 * WINDOW_SYMBOLS
    first = built.first_instant(channel)
    config = built.channel_config(channel)
    cycles = [at for at, _, number in events if number == group]
    opening = min(cycles) - CUT_OPEN_CYCLES
    start = built.instant(opening) + pre * period + model_case.OPEN_LEAD_TICKS
    minislot = math.floor(start / MINISLOT_TICKS)
    start = minislot * MINISLOT_TICKS
    opening = built.case_cycle(start - pre * period - model_case.OPEN_LEAD_TICKS)
    offer = opening - OFFER_LEAD_CYCLES
    if not clear_of_jumps(events, offer - OPEN_CLEAR_CYCLES - JUMP_LAND_CYCLES,
                          opening + OPEN_BAND_CYCLES + OPEN_CLEAR_CYCLES):
        raise ValueError(f"cut burst of channel {channel} opens near a jump")

    stop = built.instant(max(cycles) + JUMP_LAND_CYCLES + CUT_AFTER_CYCLES)
    x = (start + config.calibration / 256 - first) / period
    close = first + (math.ceil(x) + post + load_cases.WINDOW_TAIL_SAMPLES) * period
    stop = max(stop, close + 64)
    length = math.ceil((stop - start) / (2 * period)) + CUT_TAIL_SYMBOLS
    offer_sample = math.floor((built.instant(offer) - config.latency - first) / period)
    slot = add_grant(built, channel, tag, minislot, length, FAST_PROFILE, offer_sample)
    slot.offer_cycle, slot.opening_cycle = offer, opening
    offset = rng.uniform(-pre + ARRIVAL_CLEAR, post - ARRIVAL_CLEAR)
    slot.arrivals = [model_case.Arrival(offset * period, phase=rng.uniform(-3, 3))]
    return slot, math.ceil((stop - first) / period)


# =============================================================================
# Case builder
# =============================================================================


def build(spec):
    built = JumpCase(spec.name, seed=spec.seed, esn0_db=ESN0_DB, ts_start=spec.ts_start)
    built.generator = GENERATOR
    rng = np.random.default_rng(spec.seed)
    built.regs.sync_shift = SYNC_SHIFT
    built.profile(FAST_PROFILE, k=1)
    built.profile(SLOW_PROFILE, k=spec.slow_k)
    cut_channels = [2 + n for n in range(len(spec.cut_groups))]
    channels = [0, 1] + cut_channels
    for channel in channels:
        built.channel(channel, latency=float(rng.uniform(4.0, 30.0)),
                      calibration=int(rng.integers(-400, 400)))

    events, end_cycle = place_jumps(built, spec, channels)
    built.raw_jumps = [(at, raw) for at, raw, _ in events]
    built.jumps = [(at, raw / FRACTION) for at, raw, _ in events]

    slots = add_traffic(built, rng, 0, FAST_PROFILE, 0x1000, events, end_cycle)
    slots += add_traffic(built, rng, 1, SLOW_PROFILE, 0x2000, events, end_cycle)
    cuts = {}
    for channel, group in zip(cut_channels, spec.cut_groups):
        slot, last = add_cut_burst(built, rng, channel, 0x3000 + 0x100 * channel, events, group)
        cuts[slot.grant.tag] = (slot, last)
    built.cut_tags = set(cuts)

    # Each grant is named in the scale of its offer, which is also that of its window opening
    for slot in built.slots:
        slot.raw_scale = built.total_before(slot.offer_cycle)
        slot.scale = slot.raw_scale / FRACTION
    built.build()

    # Channels of the cut bursts present nothing past their last sample
    presented = {}
    kept = []
    for beat in built.beats:
        index = presented.get(beat[1], 0)
        presented[beat[1]] = index + 1
        limit = next((last for slot, last in cuts.values() if slot.grant.channel == beat[1]), None)
        if limit is None or index <= limit:
            kept.append(beat)
    built.beats = kept

    check_sync(built, events)
    name_grants(built)
    finish(built, cuts)
    built.events = [(at, "jump", raw) for at, raw, _ in events]
    built.summary = summarize(built, events, cuts)
    return built


def check_sync(built, events):
    """Every sync beat sees a jump total on the grid, and no jump lands near a beat."""
    for cycle, channel, _, _, sync in built.beats:
        if not sync:
            continue
        if not clear_of_jumps(events, cycle - BEAT_CLEAR_CYCLES - JUMP_LAND_CYCLES,
                              cycle + BEAT_CLEAR_CYCLES):
            raise ValueError(f"a jump lands near the sync beat of channel {channel} at {cycle}")
        if wrapped(built.total_before(cycle)) % (SYNC_TICKS * FRACTION):
            raise ValueError(f"sync beat of channel {channel} at {cycle} sees the total off grid")


def name_grants(built):
    """Minislots in the scale of each grant's window opening.

    The scale can hold a fraction, so the minislot nearest to the same
    instant is taken. The block then expects the burst `residue` ticks
    later than the model places it.
    """
    for slot in built.slots:
        shift = round(slot.raw_scale / (MINISLOT_TICKS * FRACTION))
        slot.residue = (shift * MINISLOT_TICKS * FRACTION - slot.raw_scale) / FRACTION
        if abs(slot.residue) > RESIDUE_LIMIT:
            raise ValueError(f"grant {slot.grant.tag} is named {slot.residue} ticks off")
        slot.grant.minislot = (slot.grant.minislot + shift) % model_case.WRAP


def finish(built, cuts):
    """Offsets less each residue, and the cut bursts truncated at their deadline."""
    plain_reports = built.reports
    plain_symbols = built.expected_symbols
    residues = {slot.grant.tag: slot.residue for slot in built.slots}

    def reports():
        out = plain_reports()
        for report in out:
            if report.flags & expect.FOUND:
                report.offset = expect.saturate(report.offset - round(residues[report.tag] * 256))
            if report.tag in cuts:
                report.flags |= expect.TRUNCATED | expect.DEADLINE
        return out

    def expected_symbols():
        for grant, codes in plain_symbols():
            if grant.tag not in cuts:
                yield grant, codes

    built.reports = reports
    built.expected_symbols = expected_symbols
    for report, slot in zip(built.reports(), built.port_order()):
        wanted = expect.FOUND
        if slot.grant.tag in cuts:
            wanted |= expect.TRUNCATED | expect.DEADLINE
        if report.flags != wanted:
            raise ValueError(f"grant {slot.grant.tag:#x} is expected with flags {report.flags:#x}")


# =============================================================================
# Report time
# =============================================================================


def report_by(built, slot):
    """Report-by and last-sample cycles from the report latency table, for any load.

    The window's close follows the block's expected index, which the residue
    moves against the model's.
    """
    g = slot.grant
    profile = built.regs.profiles[g.profile]
    period = 1 << (profile.k - 1)
    stop = math.ceil(slot.x + slot.residue / period) + 2 * profile.window_post
    close = built.sample_cycle(g.channel, stop + load_cases.WINDOW_TAIL_SAMPLES)
    allowance = load_cases.close_allowance(g.length, profile.pre_length,
                                           load_cases.LANE_CHANNELS_MAX, True)
    last = load_cases.last_sample_cycle(built, slot)
    after = load_cases.after_last_sample(profile.k, g.length, profile.pre_length)
    return max(close + allowance, last + after), last


def write_expect(built, folder):
    """expect.txt with report-by and last-sample cycles of every burst that is not cut."""
    header = f"# {built.generator} {built.name}"
    lines = [header, "# channel tag flags mask offset offset_tol symbols report_by last_sample"]
    for slot, report in zip(built.port_order(), built.reports()):
        line = report.line()
        if slot.grant.tag not in built.cut_tags:
            due, last = report_by(built, slot)
            line += f" {due} {last}"
        lines.append(line)
    with open(os.path.join(folder, "expect.txt"), "w") as out:
        out.write("\n".join(lines) + "\n")


# =============================================================================
# Summary
# =============================================================================


def summarize(built, events, cuts):
    """Running total after each jump and the bursts in flight across it, per channel."""
    lines = []
    total = 0
    for at, raw, group in events:
        marks = crossings(total, raw)
        total = wrapped(total + raw)
        landed = at + JUMP_LAND_CYCLES
        across = {}
        for slot in built.slots:
            g = slot.grant
            last = load_cases.last_sample_cycle(built, slot)
            if g.tag in cuts:
                last = max(b[0] for b in built.beats if b[1] == g.channel)
            if slot.opening_cycle < at and last > landed:
                close = load_cases.close_cycle(built, slot)
                across.setdefault(g.channel, []).append(f"{g.tag:#x}" + ("*" if close > at else ""))
        for channel in (0, 1):
            if channel not in across:
                raise ValueError(f"no burst of channel {channel} in flight across the jump at {at}")
        spans = ", ".join(f"ch{c} {' '.join(tags)}" for c, tags in sorted(across.items()))
        lines.append(f"group {group} cycle {at} jump {hex_total(raw)} total {hex_total(total)} "
                     f"({total / FRACTION:.5f}) [{marks}] across: {spans}")
    fractional = [f"{s.grant.tag:#x}" for s in built.slots if s.raw_scale % FRACTION]
    lines.append(f"grants named in a scale with a fraction: {' '.join(fractional) or 'none'}")
    return lines


# =============================================================================
# Cases
# =============================================================================

SPECS = {
    # Fraction carries and borrows at bit 16, and a total that goes below zero and back
    "jump_total_fraction": Spec(
        "jump_total_fraction", 121, 0x0123_4000 - 40, 3,
        [
            [amount(0, 0xC000), amount(0, 0x8000), amount(1022, 0xC000)],
            [amount(-1, 0xC000), amount(-1024, 0x4000)],
            [amount(-1, 0x8000), amount(0, 0x4000), amount(0, 0x4000)],
            [amount(-1024, 0x8000), amount(-1, 0x8000)],
        ],
        (2,)),

    # Carries into bit 32 from the fraction, from the ticks and from both
    "jump_total_carry": Spec(
        "jump_total_carry", 122, 0x2345_6400 - 40, 2,
        [
            [amount(0xFFFF, 0xC000), amount(0, 0x4000)],
            [amount(0x8000, 0x8000), amount(0x7FFF, 0x8000)],
            [amount(0xC000), amount(0x4000)],
            [amount(0xFFFF, 0xFFFF), amount(0, 0x0001)],
        ],
        (0,)),

    # Up across two multiples of 65,536 ticks, back down through zero and on below it
    "jump_total_walk": Spec(
        "jump_total_walk", 123, 0x3456_7800 - 40, 3,
        [
            [amount(0x1_0000, 0x8000), amount(0xFFFF, 0x8000)],
            [amount(-1, 0x4000), amount(-0x1_0000, 0xC000)],
            [amount(-0x1_0001, 0xC000), amount(0, 0x4000)],
            [amount(-1), amount(-0xFFFF)],
        ],
        (1, 2)),

    # Largest amounts: the total overflows its sign, wraps past 2^48 and the timestamp past 2^32
    "jump_total_wrap": Spec(
        "jump_total_wrap", 124, 0x8010_0000 - 40, 4,
        [
            [amount(0x7FFF_FFFF, 0xFFFF), amount(0, 0x0001)],
            [amount(0x7FFF_FC00), amount(0x400, 0x8000), amount(-1, 0x8000)],
            [amount(-0x8000_0000), amount(-0x8000_0000)],
        ],
        (0, 1)),
}


def main():
    parser = argparse.ArgumentParser(description="Write the jump total cases.")
    default_out = os.path.normpath(os.path.join(HERE, "..", "tests", "cases"))
    parser.add_argument("--out", default=default_out)
    parser.add_argument("names", nargs="*", default=sorted(SPECS))
    options = parser.parse_args()
    for name in options.names:
        built = build(SPECS[name])
        folder = os.path.join(options.out, name)
        built.write(folder)
        make_case.write_model_soft(built, folder)
        stress_cases.write_events(built, folder)
        write_expect(built, folder)
        for line in built.summary:
            print(f"{name}: {line}")
        print(f"wrote {folder}")


if __name__ == "__main__":
    main()
