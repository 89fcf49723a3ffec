#!/usr/bin/env python3
# =============================================================================
# fault_cases.py
# Writes the anchor, horizon, link and short reset cases
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ftr_model import case as model_case  # noqa: E402
import hand_cases  # noqa: E402
import make_case  # noqa: E402
import stress_cases  # noqa: E402
from hand_cases import Burst, Case, Channel, EXCHANGE_CYCLES, LINK_LOCK_CYCLE  # noqa: E402
from stress_cases import DATA, arrive  # noqa: E402

GENERATOR = "dv/tb/fault_cases.py"

REG_CTRL = 0x0010
CTRL_SERVO_ENABLE = 0x01
CTRL_PREFERRED_LINK = 0x10

REG_IRQ_STATUS = 0x0080
REG_SERVO_COUNTS = 0x0110

STATUS_LOCKED = 0
STATUS_HOLDOVER = 1
STATUS_ACTIVE_LINK = 2
STATUS_REGISTER_LINK = 3
STATUS_LINK_UP = 4

IRQ_LOCK, IRQ_HOLDOVER, IRQ_FAILOVER, IRQ_LINK_DOWN, IRQ_JUMP = 0x01, 0x04, 0x08, 0x10, 0x20
IRQ_ALL = 0x3F


# =============================================================================
# File edits
# =============================================================================


def set_register(folder, address, value):
    """Gives one line of regs.txt a new value."""
    path = os.path.join(folder, "regs.txt")
    lines = open(path).read().splitlines()
    found = False
    for n, line in enumerate(lines):
        words = line.split()
        if not line.startswith("#") and int(words[0], 16) == address:
            lines[n] = f"{address:04x} {value:08x}"
            found = True
    if not found:
        raise ValueError(f"no write of 0x{address:04x} in {path}")
    open(path, "w").write("\n".join(lines) + "\n")


def add_register(folder, address, value):
    """Appends a write to regs.txt, after the writes of the case writer."""
    with open(os.path.join(folder, "regs.txt"), "a") as out:
        out.write(f"{address:04x} {value:08x}\n")


def add_keys(folder, keys):
    with open(os.path.join(folder, "case.txt"), "a") as out:
        for key, value in keys.items():
            out.write(f"{key} {value}\n")


def misplace_syncs(folder, channel, count):
    """Raises sync on the last beats of a channel, none of them on the sync grid.

    Each moves the valid anchor and counts one slip. No beat on the grid
    follows them, so nothing moves it back.
    """
    path = os.path.join(folder, "samples.txt")
    lines = open(path).read().splitlines()
    beats = [n for n, line in enumerate(lines)
             if not line.startswith("#") and int(line.split()[1]) == channel]
    chosen = beats[-count:]
    for n in chosen:
        words = lines[n].split()
        if words[4] != "0":
            raise ValueError("a misplaced sync beat lies on the sync grid")
        lines[n] = " ".join(words[:4] + ["1"])
    open(path, "w").write("\n".join(lines) + "\n")


# =============================================================================
# Anchors without a jump
# =============================================================================

# Sync every 512 ticks, and a timestamp that the free-running count reaches
# well after reset and the register writes
ANCHOR_SYNC_SHIFT = 9
ANCHOR_TS_START = 1024
ANCHOR_SLIPS = 2


def anchor_free(name, servo):
    """One channel at k = 1, anchored by its first sync beat with no jump made.

    The timestamp free-runs from reset, with the servo off or on without a
    link. Grants follow the first sync beat and are found with their offsets.
    The last two beats carry sync off the grid and count two slips.
    """
    case = Case(name, ts_start=ANCHOR_TS_START, sync_shift=ANCHOR_SYNC_SHIFT)
    case.keys.update(time_source="free")
    channel = Channel(0, k=1, profile=0, latency=3.5, calibration=60)
    channel.bursts.append(Burst(tag=0x0A01, length=64, arrivals=[(0.7, 1.0)]))
    channel.bursts.append(Burst(tag=0x0A02, length=48, arrivals=[(-1.2, 1.0)], lead_symbols=200))
    case.channels.append(channel)
    case.fix = lambda folder: fix_anchor(folder, servo)
    return case


def fix_anchor(folder, servo):
    set_register(folder, REG_CTRL, CTRL_SERVO_ENABLE if servo else 0)
    misplace_syncs(folder, 0, ANCHOR_SLIPS)
    add_keys(folder, {"sync_slips_0": ANCHOR_SLIPS})


# =============================================================================
# Early rule at the head of the window queue
# =============================================================================

EARLY_HORIZON = 1000
EARLY_ESN0_DB = 40.0

# Channel latency in ticks and the distance inside HORIZON at rate planning
EARLY_CHANNELS = ((150.0, 100), (220.0, 130), (290.0, 160))


def early_head():
    """Grants offered 100 to 160 ticks inside HORIZON with latencies of 150 to 290 ticks.

    Each first window position lies more than HORIZON above the write index
    when the grant is offered, and well within it when the window opens, so
    each grant is searched and found.
    """
    built = model_case.Case("early_head", seed=281, esn0_db=EARLY_ESN0_DB)
    built.generator = GENERATOR
    built.regs.horizon = EARLY_HORIZON
    built.profile(0, k=1)
    rng = np.random.default_rng(281)
    pre = 2 * built.regs.profiles[0].window_pre
    for number, (latency, inside) in enumerate(EARLY_CHANNELS):
        built.channel(number, latency=latency, calibration=int(rng.integers(-200, 200)))
        first = built.first_instant(number)
        slot = built.grant(number, 0x0E01 + number, 1400, 64, DATA, 0)
        t_start = (slot.grant.minislot << 6) % model_case.WRAP
        slot.offer = round(t_start - pre - (EARLY_HORIZON - inside) - latency - first)
        arrive(slot, rng.uniform(-3, 3))
        built.grant(number, 0x0E11 + number, 2400, 64, DATA, 0, offer=1700)
        arrive(built.slots[-1], rng.uniform(-3, 3))
    built.build()

    for slot in built.slots[::2]:
        g = slot.grant
        latency = built.channel_config(g.channel).latency
        first = built.first_instant(g.channel)
        t_start = (g.minislot << 6) % model_case.WRAP
        inside = EARLY_HORIZON - (t_start - pre - (first + slot.offer + latency))
        beyond = slot.span[0] + 8 - (slot.offer + 1) - EARLY_HORIZON
        if slot.immediate or not 100 <= inside <= 160 or beyond < 30:
            raise ValueError(f"grant {g.tag:04x}: flags {slot.immediate:04x}, {inside} ticks "
                             f"inside HORIZON, {beyond} samples beyond it at the offer")
    return built


# =============================================================================
# Preferred link
# =============================================================================

PREFERRED_CABLE_NS = 1000
PREFERRED_CABLE1_NS = 1200
LINK1_LATE_FRAMES = 5
SETTLE_EXCHANGES = 40
PHASE_MAX_PS = 2000
PHASE_RMS_PS = 500
CHANGE_MAX_PS = 500


def link_case(name):
    case = Case(name, ts_start=0x0090_0000)
    case.keys.update(time_source="link", links=2, lock_cycle=LINK_LOCK_CYCLE,
                     cable_ns=PREFERRED_CABLE_NS, cable1_ns=PREFERRED_CABLE1_NS)
    case.symbol_values = False
    return case


def preferred_start():
    """PREFERRED_LINK = 1 written before either link is up, link 0 up five frames first.

    The servo acquires on link 0 alone, and must be on link 1 by the lock
    check, 160 exchange periods after both links are up, with the phase held.
    """
    case = link_case("preferred_start")
    lock = LINK_LOCK_CYCLE
    case.keys.update(link1_late=1)
    case.events += [
        (LINK1_LATE_FRAMES * EXCHANGE_CYCLES, "link_up", 1),
        (lock + 3000, "expect", STATUS_ACTIVE_LINK, 1),
        (lock + 3001, "expect", STATUS_LOCKED, 1),
        (lock + 3002, "expect", STATUS_REGISTER_LINK, 1),
        (lock + 4 * EXCHANGE_CYCLES, "watch", 60, PHASE_MAX_PS, PHASE_RMS_PS),
        (lock + 4 * EXCHANGE_CYCLES + 1, "watch_change", 60, CHANGE_MAX_PS),
        (lock + 70 * EXCHANGE_CYCLES, "expect", STATUS_ACTIVE_LINK, 1),
    ]
    channel = Channel(0, k=2, profile=1, latency=3.0, calibration=20, start_cycle=lock + 4000)
    channel.bursts.append(Burst(tag=0x0B01, length=48, arrivals=[(0.4, 1.0)], lead_symbols=8))
    case.channels.append(channel)
    case.fix = lambda folder: set_register(folder, REG_CTRL,
                                           CTRL_SERVO_ENABLE | CTRL_PREFERRED_LINK)
    return case


def preferred_return():
    """Failover from link 0 to link 1 and the return to link 0 once it is back.

    PREFERRED_LINK is 0. Link 0's frames stop 20 exchange periods after lock
    and resume 40 later. The servo must be back on link 0 within 60 periods
    with both links up, with no step in the phase across either change.
    """
    case = link_case("preferred_return")
    lock = LINK_LOCK_CYCLE
    down = lock + 20 * EXCHANGE_CYCLES
    up = down + 40 * EXCHANGE_CYCLES
    settle = hand_cases.DOWN_FRAMES + 2
    back = up + 60 * EXCHANGE_CYCLES
    case.events += [
        (lock + 3000, "expect", STATUS_ACTIVE_LINK, 0),
        (down - 4 * EXCHANGE_CYCLES, "watch", 130, PHASE_MAX_PS, 0),
        (down - 4 * EXCHANGE_CYCLES + 1, "watch_change", 130, CHANGE_MAX_PS),
        (down, "link_down", 0),
        (down + settle * EXCHANGE_CYCLES, "expect", STATUS_ACTIVE_LINK, 1),
        (up, "link_up", 0),
        (back, "expect", STATUS_ACTIVE_LINK, 0),
        (back + 1, "expect", STATUS_REGISTER_LINK, 0),
        (back + 2, "expect", STATUS_LOCKED, 1),
    ]
    channel = Channel(0, k=2, profile=1, latency=3.0, calibration=20, start_cycle=back + 4000)
    channel.bursts.append(Burst(tag=0x0B11, length=48, arrivals=[(-0.6, 1.0)], lead_symbols=8))
    case.channels.append(channel)
    return case


# =============================================================================
# Holdover exit on the other link
# =============================================================================

# FREQ_EXCHANGES 4 and LOCK_EXCHANGES 4
HOLDOVER_SERVO_COUNTS = 0x0404

# LOCK_THRESHOLD at reset (0x29F, 1.0 ns) and the allowance for the lag of the
# 1/16 average on which lock is judged
LOCK_THRESHOLD_PS = 1000
LOCK_LAG_PS = 500
EXIT_MAX_PS = 2000

# Exchange periods to the lock check, from there to the drop of the other
# link, to the drop of the preferred link and to the return of the other link
HOLDOVER_LOCK_PERIODS = 24
OTHER_DOWN_PERIODS = 2
PREFERRED_DOWN_PERIODS = 8
OTHER_BACK_PERIODS = 9

# Exchange periods from the return to the exit checks, to the 2 ns watch and
# to the end of the lock watch
EXIT_CHECK_PERIODS = 6
EXIT_WATCH_PERIODS = 12
RELOCK_PERIODS = 60

# Server frequency in 0.001 ppm and the cables of links 0 and 1 per preferred link
HOLDOVER_LINKS = {0: (1100, 600, 1400), 1: (700, 1300, 800)}

# Path asymmetry of link 1 in holdover_other_view, left out of its register
VIEW_ASYMMETRY_NS = 5


def holdover_other(name, preferred, asymmetry_ns=0):
    """Holdover exit on the other link, which must latch no bias.

    Both links serve one server. SERVO_COUNTS is 0x0404 and PREFERRED_LINK
    is the given link, on which the servo locks. The other link's frames stop
    until LINK_STATUS shows it down, then the preferred link's frames stop, so
    the servo enters holdover. Nine exchange periods after the preferred
    link's last frame the other link's frames return, and the servo leaves
    holdover on it with FAILOVER raised. The offset seen then must be removed
    through the loop, so ts_locked may be high only while the timestamp is
    within LOCK_THRESHOLD plus LOCK_LAG_PS of the other link's view, and from
    about ten periods after the exit it must stay within EXIT_MAX_PS of it.

    With asymmetry_ns, link 1 (the other link) has that much asymmetry left
    out of its register, so its view lies asymmetry_ns / 2 from the server's
    time and the exit meets an offset of that size.
    """
    other = 1 - preferred
    ppm_milli, cable_ns, cable1_ns = HOLDOVER_LINKS[preferred]
    case = link_case(name)
    lock = HOLDOVER_LOCK_PERIODS * EXCHANGE_CYCLES
    case.keys.update(lock_cycle=lock, ppm_milli=ppm_milli, cable_ns=cable_ns,
                     cable1_ns=cable1_ns)
    view_ps = 0
    if asymmetry_ns:
        if other != 1:
            raise ValueError(f"{name}: the asymmetry is placed on link 1, the other link")
        case.keys.update(cable1_reverse_ns=cable1_ns - asymmetry_ns)
        view_ps = -asymmetry_ns * 1000 // 2

    settle = hand_cases.DOWN_FRAMES + 2
    other_down = lock + OTHER_DOWN_PERIODS * EXCHANGE_CYCLES
    preferred_down = other_down + PREFERRED_DOWN_PERIODS * EXCHANGE_CYCLES
    back = preferred_down + OTHER_BACK_PERIODS * EXCHANGE_CYCLES
    exit_check = back + EXIT_CHECK_PERIODS * EXCHANGE_CYCLES
    watch_start = back + EXIT_WATCH_PERIODS * EXCHANGE_CYCLES
    end = back + RELOCK_PERIODS * EXCHANGE_CYCLES
    exit_mask = IRQ_HOLDOVER | IRQ_FAILOVER | IRQ_LINK_DOWN | IRQ_JUMP
    case.events += [
        # Lock on the preferred link
        (lock + 2000, "irq", IRQ_LOCK | IRQ_JUMP, IRQ_LOCK | IRQ_JUMP),
        (lock + 2001, "write", f"{REG_IRQ_STATUS:04x}", f"{IRQ_ALL:08x}"),
        (lock + 3000, "expect", STATUS_ACTIVE_LINK, preferred),
        (lock + 3001, "expect", STATUS_REGISTER_LINK, preferred),
        (lock + 3002, "expect", STATUS_LOCKED, 1),

        # Other link down
        (other_down, "link_down", other),
        (other_down + settle * EXCHANGE_CYCLES, "expect", STATUS_LINK_UP + other, 0),
        (other_down + settle * EXCHANGE_CYCLES + 1, "expect", STATUS_ACTIVE_LINK, preferred),
        (other_down + settle * EXCHANGE_CYCLES + 2, "expect", STATUS_HOLDOVER, 0),
        (other_down + settle * EXCHANGE_CYCLES + 3, "irq", exit_mask, IRQ_LINK_DOWN),

        # Holdover
        (preferred_down - EXCHANGE_CYCLES, "watch",
         (end - preferred_down) // EXCHANGE_CYCLES + 1, 0, 0),
        (preferred_down, "link_down", preferred),
        (preferred_down + settle * EXCHANGE_CYCLES, "expect", STATUS_LINK_UP + preferred, 0),
        (preferred_down + settle * EXCHANGE_CYCLES + 1, "expect", STATUS_HOLDOVER, 1),
        (preferred_down + settle * EXCHANGE_CYCLES + 2, "irq", exit_mask,
         IRQ_HOLDOVER | IRQ_LINK_DOWN),

        # Exit on the other link
        (back - 1, "reference", view_ps),
        (back, "link_up", other),
        (back + 1, "watch_locked", RELOCK_PERIODS - 1, LOCK_THRESHOLD_PS + LOCK_LAG_PS),
        (exit_check, "expect", STATUS_HOLDOVER, 0),
        (exit_check + 1, "expect", STATUS_ACTIVE_LINK, other),
        (exit_check + 2, "expect", STATUS_REGISTER_LINK, other),
        (exit_check + 3, "irq", exit_mask, IRQ_FAILOVER),
        (watch_start, "watch", RELOCK_PERIODS - EXIT_WATCH_PERIODS - 1, EXIT_MAX_PS, 0),
        (end, "expect", STATUS_LOCKED, 1),
        (end + 1, "expect", STATUS_ACTIVE_LINK, other),
    ]
    if any(b[0] <= a[0] for a, b in zip(case.events, case.events[1:])):
        raise ValueError(f"{name}: events out of order")

    def fix(folder):
        set_register(folder, REG_CTRL,
                     CTRL_SERVO_ENABLE | (CTRL_PREFERRED_LINK if preferred else 0))
        add_register(folder, REG_SERVO_COUNTS, HOLDOVER_SERVO_COUNTS)

    case.fix = fix
    return case


# =============================================================================
# One-cycle resets in traffic
# =============================================================================

SHORT_RESET_PCLK_DELAY = 150_000


def reset_one_cycle():
    """The clk reset of stress_reset cut to one cycle, then a one-cycle pclk reset in traffic."""
    length = stress_cases.RESET_LENGTH
    stress_cases.RESET_LENGTH = 1
    try:
        built = stress_cases.stress_reset()
    finally:
        stress_cases.RESET_LENGTH = length
    built.name = "reset_one_cycle"
    built.generator = GENERATOR
    reset_cycle = built.keys["reset_cycle"]
    built.events.append((reset_cycle + SHORT_RESET_PCLK_DELAY, "pclk_reset", 1))
    return built


# =============================================================================
# Main
# =============================================================================

HAND_CASES = {
    "anchor_free": lambda: anchor_free("anchor_free", servo=False),
    "anchor_free_servo": lambda: anchor_free("anchor_free_servo", servo=True),
    "preferred_start": preferred_start,
    "preferred_return": preferred_return,
    "holdover_other": lambda: holdover_other("holdover_other", preferred=0),
    "holdover_other_1": lambda: holdover_other("holdover_other_1", preferred=1),
    "holdover_other_view": lambda: holdover_other("holdover_other_view", preferred=0,
                                                  asymmetry_ns=VIEW_ASYMMETRY_NS),
}

MODEL_CASES = {
    "early_head": early_head,
    "reset_one_cycle": reset_one_cycle,
}


def write_hand(case, root):
    hand_cases.write_case(case, root)
    folder = os.path.join(root, case.name)
    for name in os.listdir(folder):
        path = os.path.join(folder, name)
        text = open(path).read().replace("# written by dv/tb/hand_cases.py",
                                         f"# written by {GENERATOR}")
        open(path, "w").write(text)
    if getattr(case, "fix", None):
        case.fix(folder)


def write_model(built, folder):
    if "reset_cycle" in built.keys:
        stress_cases.hold_reset_syncs(built)
    built.write(folder)
    make_case.write_model_soft(built, folder)
    stress_cases.write_events(built, folder)
    stress_cases.drop_reports(built, folder)


def main():
    parser = argparse.ArgumentParser(description="Write the anchor, horizon, link and reset cases.")
    default_out = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..",
                                                "tests", "cases"))
    parser.add_argument("--out", default=default_out)
    parser.add_argument("names", nargs="*", default=sorted(list(HAND_CASES) + list(MODEL_CASES)))
    options = parser.parse_args()
    for name in options.names:
        if name in HAND_CASES:
            write_hand(HAND_CASES[name](), options.out)
        else:
            write_model(MODEL_CASES[name](), os.path.join(options.out, name))
        print(f"wrote {os.path.join(options.out, name)}")


if __name__ == "__main__":
    main()
