#!/usr/bin/env python3
# =============================================================================
# probe_cases.py
# Writes the top-level probe cases
# =============================================================================

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ftr_model import case as model_case  # noqa: E402
from ftr_model import expect  # noqa: E402
from ftr_model import rate as model_rate  # noqa: E402
import hand_cases  # noqa: E402
import make_case  # noqa: E402
import stress_cases  # noqa: E402
from stress_cases import DATA, INITIAL, RESERVED, arrive, stalled_case  # noqa: E402

GENERATOR = "dv/tb/probe_cases.py"
CYCLES_PER_TICK = 37.5

# Raw samples past a window's stop that its last position needs, and the tail
# of a burst past its last symbol (doc/interface.rst, Report latency)
CLOSE_SAMPLES = 69
TAIL_SAMPLES = 8
REPORT_LATENCY = 512

# T_close of a found data grant of at least PRE_LENGTH symbols, for any lane load
T_CLOSE_FIXED = 120 + 30 + 170
T_CLOSE_RATE = 1.15 * 16
T_CLOSE_LOOP = 22


def t_close(length, pre_length=32):
    held = min(pre_length, length)
    m = 2 * min(held // 2, 16)
    return math.ceil(T_CLOSE_FIXED + T_CLOSE_RATE * (m + held - 1)
                     + T_CLOSE_LOOP * (length - (held - 1)))


# =============================================================================
# Case folders
# =============================================================================


def write_flagged(folder, header, flagged):
    """flagged.txt: grants that may carry one of the flags given in place of their report."""
    lines = [header, "# channel tag flags, any of which the report may carry instead"]
    lines += [f"{channel} {tag} {flags:04x}" for (channel, tag), flags in sorted(flagged.items())]
    with open(os.path.join(folder, "flagged.txt"), "w") as out:
        out.write("\n".join(lines) + "\n")


def add_deadlines(folder, deadlines):
    """Appends the report deadline and last sample cycle to the listed lines of expect.txt."""
    path = os.path.join(folder, "expect.txt")
    with open(path) as lines:
        text = lines.readlines()
    out = []
    for line in text:
        words = line.split()
        if not line.startswith("#") and (int(words[0]), int(words[1])) in deadlines:
            report_by, last = deadlines[int(words[0]), int(words[1])]
            line = f"{line.rstrip()} {report_by} {last}\n"
        out.append(line)
    with open(path, "w") as lines:
        lines.writelines(out)


def report_deadline(built, slot):
    """Case cycle by which a found data grant at k = 1 or 2 must be reported, and its last sample."""
    g = slot.grant
    profile = built.regs.profiles[g.profile]
    period = 1 << (profile.k - 1)
    close = built.sample_cycle(g.channel, math.ceil(slot.span[1]) + CLOSE_SAMPLES)
    last_centre = slot.x + slot.arrivals[0].offset / period + 2 * (g.length - 1)
    last = built.sample_cycle(g.channel, math.ceil(last_centre) + TAIL_SAMPLES)
    return max(close + t_close(g.length, profile.pre_length), last + REPORT_LATENCY), last


def write_model_case(built, folder):
    built.generator = GENERATOR
    built.write(folder)
    make_case.write_model_soft(built, folder)
    stress_cases.write_events(built, folder)
    header = f"# {built.generator} {built.name}"
    if getattr(built, "flagged", None):
        write_flagged(folder, header, built.flagged)
    if getattr(built, "deadlines", None):
        add_deadlines(folder, built.deadlines)


# =============================================================================
# Sync beat in the cycle of a rate switch install
# =============================================================================

# Sync grid of 256 ticks, so the next sync beat after the slip comes after the later window's close
SLIP_SYNC_SHIFT = 8
SLIP_CHANNELS = 5
SLIP_LATENCY = 8.0
SLIP_LATENCY_STEP = 7 / 256
SLIP_LEAD_TICKS = 1100
SLIP_SPACING_TICKS = 512

# Earlier grant of 55 symbols at k = 1 and plus or minus 4 symbols, later grant at k = 2 with
# 16 symbols before its expected start, so the later window starts on the sync grid and the
# earlier grant's latest end lies 10 ticks before it
SLIP_FIRST_LENGTH = 55
SLIP_LATER_WINDOW = (16, 4)


def slipped_plan(plan):
    """plan_channel that leaves out the samples listed in a channel's slips and sends its repeats twice."""

    def planned(case, channel):
        instants, rates, starts = plan(case, channel)
        keep = ~np.isin(instants, getattr(channel, "slips", ()))
        instants, rates, starts = instants[keep], rates[keep], starts[keep]
        twice = np.flatnonzero(np.isin(instants, getattr(channel, "repeats", ())))
        return (np.insert(instants, twice, instants[twice]), np.insert(rates, twice, rates[twice]),
                np.insert(starts, twice, False))

    return planned


def slip_switch():
    """Channelizer slip of one sample at a switch from k = 1 to k = 2.

    Each channel's later grant has its window start s on the 256-tick sync grid
    and the earlier grant's latest end 10 ticks before it, so the boundary is the
    midpoint s - 4 and the switch is installed when ts_tick reaches s plus the
    channel latency, in the cycle of the sync beat of the sample at s. The
    channelizer drops the second new-rate sample, so that sync beat carries
    index n_R + 1 and only it shows the slip. It must move the anchor (one slip
    counted), and the later burst, whose window closes before the next sync
    beat, must be ranged from the moved anchor. The five channels step their
    latency by 7/256 tick, about one cycle, to meet the install cycle.
    """
    case = hand_cases.Case("slip_switch", ts_start=0x0720_0000, sync_shift=SLIP_SYNC_SHIFT)
    grid = 1 << SLIP_SYNC_SHIFT
    first = math.ceil((case.ts_start + SLIP_LEAD_TICKS) / grid) * grid
    for number in range(SLIP_CHANNELS):
        latency = SLIP_LATENCY + (number - SLIP_CHANNELS // 2) * SLIP_LATENCY_STEP
        channel = hand_cases.Channel(number, k=1, profile=0, latency=latency)
        start = first + number * SLIP_SPACING_TICKS
        earlier = hand_cases.Burst(tag=0x0500 + 0x10 * number, length=SLIP_FIRST_LENGTH,
                                   arrivals=[(-0.3 + 0.1 * number, 1.0)])
        later = hand_cases.Burst(tag=0x0501 + 0x10 * number, length=64,
                                 arrivals=[(0.6 - 0.1 * number, 1.0)], mode=(2, 1, 0, 0),
                                 fields={"window": SLIP_LATER_WINDOW})
        earlier.t_start = start - 8 - 2 * SLIP_FIRST_LENGTH - 10
        later.t_start = start + SLIP_LATER_WINDOW[0] * 4
        for burst in (earlier, later):
            burst.minislot = burst.t_start // 64
        channel.bursts += [earlier, later]
        channel.slips = (start - 4 + 2,)
        case.channels.append(channel)
        case.keys[f"sync_slips_{number}"] = 1
    return case


def check_slip_switch(case):
    for channel in case.channels:
        boundary, k = case.boundaries[channel.number][0]
        start = channel.bursts[1].t_start - SLIP_LATER_WINDOW[0] * 4
        if (boundary, k) != (start - 4, 2) or start % (1 << SLIP_SYNC_SHIFT):
            raise ValueError(f"channel {channel.number}: boundary {boundary} for window start {start}")


# =============================================================================
# Sync slip while a rate switch is pending
# =============================================================================

# Sync grid of 512 ticks, with one beat between the slip and the boundary and
# the next one after the later burst
PENDING_SYNC_SHIFT = 9
PENDING_LEAD_TICKS = 1600
PENDING_SPACING_TICKS = 1024

# Instants from the sync beat g that shows the slip: the earlier grant at k = 1,
# whose latest end lies at g - 120, the slipped sample, and the later grant at
# k = 2, whose window starts at g + 176, so the boundary is the midpoint g + 28
PENDING_FIRST_START = -256
PENDING_SLIP = -40
PENDING_LATER_START = 192
PENDING_BOUNDARY = 28


def slip_pending():
    """Channelizer slip of one old-rate sample while a switch from k = 1 to k = 2 is pending.

    Both grants of a channel are accepted at once, so the later one is
    planned with its boundary well ahead. After the earlier burst the
    channelizer drops one sample (channel 0) or sends one twice (channel 1),
    40 ticks before the sync beat on the 512-tick grid that shows it, and
    68 ticks before the boundary. That beat must move the anchor and count
    one slip. The first new-rate sample carries sync at its slipped index,
    which the moved anchor gives as n_R, so it counts none. The later burst,
    whose window and last sample come before the next sync beat, must be
    ranged from the moved anchor.
    """
    case = hand_cases.Case("slip_pending", ts_start=0x0740_0000, sync_shift=PENDING_SYNC_SHIFT)
    grid = 1 << PENDING_SYNC_SHIFT
    first = math.ceil((case.ts_start + PENDING_LEAD_TICKS) / grid) * grid
    for number in range(2):
        channel = hand_cases.Channel(number, k=1, profile=0)
        beat = first + number * PENDING_SPACING_TICKS
        earlier = hand_cases.Burst(tag=0x0601 + 0x10 * number, length=64,
                                   arrivals=[(-0.3 + 0.2 * number, 1.0)])
        later = hand_cases.Burst(tag=0x0602 + 0x10 * number, length=64,
                                 arrivals=[(0.4 - 0.3 * number, 1.0)], mode=(2, 1, 0, 0))
        earlier.t_start = beat + PENDING_FIRST_START
        later.t_start = beat + PENDING_LATER_START
        for burst in (earlier, later):
            burst.minislot = burst.t_start // 64
        channel.bursts += [earlier, later]
        if number == 0:
            channel.slips = (beat + PENDING_SLIP,)
        else:
            channel.repeats = (beat + PENDING_SLIP,)
        channel.sync_beat = beat
        case.channels.append(channel)
        case.keys[f"sync_slips_{number}"] = 1
    return case


def check_slip_pending(case):
    for channel in case.channels:
        boundary, k = case.boundaries[channel.number][0]
        if (boundary, k) != (channel.sync_beat + PENDING_BOUNDARY, 2):
            raise ValueError(f"channel {channel.number}: boundary {boundary} for sync beat "
                             f"{channel.sync_beat}")
        if channel.bursts[1].grant_cycle > case.cycle_of(channel.sync_beat + PENDING_SLIP):
            raise ValueError(f"channel {channel.number}: later grant offered after the slip")


# =============================================================================
# Jump between a grant's opening tick and its late window opening
# =============================================================================

# Initial-ranging predecessor whose window is still open at the later grant's opening tick
LATE_OPEN_JUMP = 64
LATE_OPEN_PREDECESSOR = (600, 200)
LATE_OPEN_FIRST = 908
# A's opening tick is read from its minislot in the new scale, near sample 750. A jump within one
# tick of it may leave A's latest end in either form, so the jump is kept well after it.
LATE_OPEN_JUMP_SAMPLE = 830
LATE_OPEN_CUT_WINDOW = 60


def jump_late_open():
    """Forward jump of 64 ticks after grant A's opening tick and before its window opens.

    Channel 0's A (set 0) follows an initial-ranging grant of 200 samples each
    side, whose window closes 159 samples after A's opening tick. The jump
    comes 80 samples after that tick, so A opens after it and is named in the
    new scale, and A's latest end has already moved with the anchors, 64
    samples past A's real end. B (set 1) is an initial-ranging grant of 60
    samples each side starting 40 samples after A's real end, so its boundary
    may cut its window. B's burst lies 20 samples late. A must be found, B found
    or flagged out of window or late, and C (set 1) found. B's first symbols
    may read across its boundary. Channel 1 has the same grants on set 0.
    """
    built, rng = stalled_case("jump_late_open", 91, {0: 1, 1: 1})
    built.profile(11, k=1, coef_set=1)
    first = built.first_instant(0)
    latency = built.channel_config(0).latency
    cycle = round((first + LATE_OPEN_JUMP_SAMPLE + latency - built.ts_start) * CYCLES_PER_TICK)
    renamed, flagged = [], {}
    for channel, profile in ((0, 11), (1, 0)):
        tag = 0x0C81 + 0x10 * channel
        sample, window = LATE_OPEN_PREDECESSOR
        predecessor = built.grant(channel, tag, sample, 48, INITIAL, 0, ir_window=window, offer=200)
        arrive(predecessor, rng.uniform(-60, 60))
        a = built.grant(channel, tag + 1, LATE_OPEN_FIRST, 64, DATA, 0, offer=210)
        arrive(a, rng.uniform(-4, 4))
        latest = LATE_OPEN_FIRST + 8 + 2 * 64
        b_sample = latest + 40 + LATE_OPEN_CUT_WINDOW
        b = built.grant(channel, tag + 2, b_sample, 48, INITIAL, profile,
                        ir_window=LATE_OPEN_CUT_WINDOW, offer=220)
        arrive(b, 20 + rng.uniform(-0.5, 0.5))
        c = built.grant(channel, tag + 3, b_sample + 300, 64, DATA, profile, offer=230)
        arrive(c, rng.uniform(-4, 4))
        renamed += [a, b, c]
        if channel == 0:
            flagged[channel, tag + 2] = expect.OUT_OF_WINDOW | expect.LATE
    stress_cases.directed_jump(built, renamed, LATE_OPEN_JUMP)
    built.jumps = [(cycle, LATE_OPEN_JUMP)]
    built.build()
    for slot in renamed:
        stress_cases.new_scale(slot, LATE_OPEN_JUMP)
    built.events = [(cycle, "jump", LATE_OPEN_JUMP * 65536)]
    built.flagged = flagged
    return built


# =============================================================================
# Grant just inside the horizon at rate planning
# =============================================================================

HOLD_HORIZON = 1024
HOLD_LATENCY = 30.0
HOLD_CALIBRATION = 127 * 256
HOLD_PLAN_INSIDE = 90
HOLD_LATER_SAMPLES = (100, 300)
HOLD_MARGIN = 64


class HorizonCase(stress_cases.StressCase):
    """Takes the listed grants as planned, because the model judges rate planning at the offer and
    not after the switch pending on the channel."""

    def immediate(self, slot, profile):
        if slot.grant.tag in getattr(self, "held", ()):
            return 0
        return super().immediate(slot, profile)


def horizon_hold():
    """Set change planned for a grant 90 ticks inside the horizon, beyond it when offered.

    HORIZON is 1,024 samples. Channel 0 has a latency of 30 ticks and a
    calibration of 127 ticks, so B (set 1), offered when its earliest window
    start lies 90 ticks inside the horizon, plans a boundary while its first
    window position lies more than HORIZON above the write index. Its window
    opens only after its switch is installed, when that position is well
    within reach, so B is searched. B has no burst, so it is reported not
    found with its 64 symbols. C and D (set 1), offered with B, are planned
    after the install. Every grant must be reported once, in order, and the
    found ones within the report latency of the specification. Channel 1
    carries grants of set 0 through the same time.
    """
    built = HorizonCase("horizon_hold", seed=93, esn0_db=stress_cases.ESN0_DB)
    built.generator = GENERATOR
    rng = np.random.default_rng(93)
    for number, fields in stress_cases.MIX_PROFILES.items():
        built.profile(number, **fields)
    built.profile(11, k=1, coef_set=1)
    built.regs.horizon = HOLD_HORIZON
    built.channel(0, latency=HOLD_LATENCY, calibration=HOLD_CALIBRATION)
    built.channel(1, latency=float(rng.uniform(2.0, 30.0)), calibration=int(rng.integers(-400, 400)))
    first = built.first_instant(0)

    a = built.grant(0, 0x0D01, 300, 64, DATA, 0, offer=200)
    arrive(a, rng.uniform(-4, 4))

    # B's minislot from a rough offer, then the offer that puts it HOLD_PLAN_INSIDE inside
    b = built.grant(0, 0x0D02, 500 + HOLD_HORIZON, 64, DATA, 11)
    t_b = (b.grant.minislot << 6) % model_case.WRAP
    offered = t_b - 8 - (HOLD_HORIZON - HOLD_PLAN_INSIDE)
    b.offer = round(offered - HOLD_LATENCY - first)
    later = []
    for n, gap in enumerate(HOLD_LATER_SAMPLES):
        slot = built.grant(0, 0x0D03 + n, 500 + HOLD_HORIZON + gap, 64, DATA, 11, offer=b.offer)
        arrive(slot, rng.uniform(-4, 4))
        later.append(slot)
    built.held = {s.grant.tag for s in later}
    for n in range(8):
        slot = built.grant(1, 0x0D11 + n, 300 + 300 * n, 64, DATA, 0, offer=150 + 300 * n)
        arrive(slot, rng.uniform(-4, 4))
    built.build()

    # Horizon at planning in ticks, first position against the write index at the offer and install
    if b.immediate or b.boundary is None:
        raise ValueError(f"B is reported at once (flags {b.immediate:04x}) or plans no boundary")
    plan_tick = first + b.offer + HOLD_LATENCY
    inside = HOLD_HORIZON - (t_b - 8 - plan_tick)
    position = b.span[0] + 8
    beyond = position - (b.offer + 1) - HOLD_HORIZON
    installed = b.boundary + HOLD_LATENCY + 4
    reach = position - (math.floor(b.boundary + 4 - first) + 1)
    if inside < HOLD_MARGIN + 20 or beyond < HOLD_MARGIN or reach > HOLD_HORIZON - HOLD_MARGIN:
        raise ValueError(f"B lies {inside} ticks inside the horizon at planning, {beyond} samples "
                         f"beyond it at its offer and {reach} samples ahead at the install")
    for slot in later:
        start = first + slot.span[0]
        ahead = start - installed
        if not 2 * HOLD_MARGIN < ahead < HOLD_HORIZON - HOLD_MARGIN - HOLD_LATENCY:
            raise ValueError(f"grant {slot.grant.tag} starts {ahead} ticks after the install")
    print(f"horizon_hold: B {inside:.0f} ticks inside at planning, first position {beyond:.0f} samples "
          f"beyond at its offer and {reach:.0f} ahead at the install, "
          f"{installed - plan_tick:.0f} ticks after planning")

    built.deadlines = {(s.grant.channel, s.grant.tag): report_deadline(built, s)
                       for s in built.slots if not s.immediate and s.arrivals}
    return built


# =============================================================================
# Grant reported at once between two grants
# =============================================================================

BETWEEN_STALL = 40_000


def stall_between():
    """Report port stalled for 40,000 cycles at A's window close, with an invalid grant X
    between A and B on channel 0.

    X is reported at once but only after A's report, and B's window waits for
    X's report, so B may be reported late. Every report must come, in order,
    A and C found, B found or late. Channel 1 carries grants of the same
    shape through the stall.
    """
    built, rng = stalled_case("stall_between", 94, {0: 1, 1: 1})
    flagged = {}
    for channel in (0, 1):
        tag = 0x0E41 + 0x10 * channel
        a = built.grant(channel, tag, 300, 64, DATA, 0, offer=200)
        arrive(a, rng.uniform(-4, 4))
        if channel == 0:
            built.forced_grant(channel, tag + 1, 450, 64, RESERVED, 0, expect.INVALID, offer=205)
        b = built.grant(channel, tag + 2, 600, 64, DATA, 0, offer=210)
        arrive(b, rng.uniform(-4, 4))
        for n in range(4):
            slot = built.grant(channel, tag + 3 + n, 900 + 300 * n + 1500 * (channel == 0), 64,
                               DATA, 0, offer=700 + 300 * n + 1500 * (channel == 0))
            arrive(slot, rng.uniform(-4, 4))
        if channel == 0:
            flagged[channel, tag + 2] = expect.LATE
    built.build()
    first = built.slots[0]
    close = built.sample_cycle(0, math.ceil(first.span[1]) + CLOSE_SAMPLES)
    built.events = [(close, "stall", 1, BETWEEN_STALL)]
    built.flagged = flagged
    return built


# =============================================================================
# Window opening band
# =============================================================================

# Windows of 14 symbols each side put the next one-minislot grant's first
# position one sample short of the late limit at its predecessor's close
BAND_WINDOW = 14
BAND_GRANTS = 8
BAND_FIRST_SAMPLE = 400
BAND_OFFSET = 0.25


def open_band():
    """Back-to-back one-minislot grants of 32 symbols at k = 1 (channels 0 to 3) and at
    k = 2 with MINISLOT_SHIFT 1 (channels 4 to 7).

    With windows of 14 symbols each side, the first position of each grant plus
    62 lies one sample above the write index plus 8 at its predecessor's close,
    and its window opens up to 64 ticks later. The bursts of a channel share
    one offset, so they follow one another on one symbol grid. Each grant after the first may
    be found or reported late, and a grant that is found must be ranged and
    demodulated right.
    """
    channels = {number: 1 if number < 4 else 2 for number in range(8)}
    built, rng = stalled_case("open_band", 95, channels)
    built.profile(12, k=1, window_pre=BAND_WINDOW, window_post=BAND_WINDOW)
    built.profile(13, k=2, window_pre=BAND_WINDOW, window_post=BAND_WINDOW)
    flagged = {}
    for channel, k in channels.items():
        if k == 2:
            config = built.channel_config(channel)
            built.channel(channel, latency=config.latency, calibration=config.calibration,
                          minislot_shift=1)
        profile = 12 if k == 1 else 13

        # One offset per channel keeps the bursts on one symbol grid, so they meet without
        # overlap or intersymbol interference
        offset = (channel % 3 - 1 + rng.uniform(-BAND_OFFSET, BAND_OFFSET)) * (1 << k)
        for n in range(BAND_GRANTS):
            tag = 0x0F01 + 0x10 * channel + n
            slot = built.grant(channel, tag, BAND_FIRST_SAMPLE + 64 * n, 32, DATA, profile,
                               offer=BAND_FIRST_SAMPLE - 200 + 4 * n)
            slot.arrivals = [model_case.Arrival(offset, phase=rng.uniform(-3, 3),
                                                cfo=rng.uniform(-1e-3, 1e-3))]
            if n:
                flagged[channel, tag] = expect.LATE
    built.build()
    for slot in built.slots:
        if slot.span[1] - slot.span[0] != 4 * BAND_WINDOW:
            raise ValueError(f"grant {slot.grant.tag}: window {slot.span}")
    built.flagged = flagged
    return built


MODEL_CASES = {
    "jump_late_open": jump_late_open,
    "horizon_hold": horizon_hold,
    "stall_between": stall_between,
    "open_band": open_band,
}

HAND_CASES = {
    "slip_switch": (slip_switch, check_slip_switch),
    "slip_pending": (slip_pending, check_slip_pending),
}


def main():
    parser = argparse.ArgumentParser(description="Write the top-level probe cases.")
    default_out = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..",
                                                "tests", "cases"))
    parser.add_argument("--out", default=default_out)
    parser.add_argument("names", nargs="*", default=sorted(list(MODEL_CASES) + list(HAND_CASES)))
    options = parser.parse_args()
    for name in options.names:
        folder = os.path.join(options.out, name)
        if name in HAND_CASES:
            build, verify = HAND_CASES[name]
            case = build()
            plan = hand_cases.plan_channel
            hand_cases.plan_channel = slipped_plan(plan)
            try:
                hand_cases.write_case(case, options.out)
            finally:
                hand_cases.plan_channel = plan
            verify(case)
            for entry in os.scandir(folder):
                with open(entry.path) as text:
                    lines = text.read()
                with open(entry.path, "w") as text:
                    text.write(lines.replace("# written by dv/tb/hand_cases.py",
                                             f"# written by {GENERATOR}"))
        else:
            write_model_case(MODEL_CASES[name](), folder)
        print(f"wrote {folder}")


if __name__ == "__main__":
    main()
