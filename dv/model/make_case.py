#!/usr/bin/env python3
# =============================================================================
# make_case.py
# Top-level test case generator
# =============================================================================
"""Write a case folder for the top-level testbench.

  make_case.py NAME [--out DIR] [--seed N] [--esn0 DB]

Names: one_k1, one_k6, zero_offset, four_channels, ir_empty_double, ir_wide,
ir_edges_k6, short_grants, long_grant, backpressure, backpressure_60db, immediate, ranging,
ranging_reset, ranging_random, wrap, rolloffs, rolloffs_60db, rolloff_bias.  The ranging cases
(2,000 bursts at 10 dB on 32 channels) also store the float model's RMS error on their own
streams and the resulting limit.  The folder defaults to build/model/cases/NAME.
"""

import argparse
import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import numpy as np  # noqa: E402

from ftr_model import expect, ranging, receiver  # noqa: E402
from ftr_model.regs import GAIN_OFF  # noqa: E402
from ftr_model.case import UNIT_POINT, Arrival, Case  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
DATA, INITIAL = expect.CLASS_DATA, expect.CLASS_INITIAL

# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------


def one_k1(case):
    case.profile(0, k=1)
    case.grant(0, 0x101, 200, 64, DATA, 0, arrivals=[Arrival(2.6, phase=0.7)])
    case.grant(0, 0x102, 400, 64, DATA, 0, arrivals=[Arrival(-3.1, phase=-2.0, cfo=2e-3)])


def one_k6(case):
    case.profile(5, k=6)
    case.grant(0, 0x601, 200, 64, DATA, 5, arrivals=[Arrival(44.8, phase=1.1)])


def zero_offset(case):
    case.profile(0, k=1)
    case.profile(5, k=6)
    case.channel(0, latency=12.5, calibration=300)
    case.channel(1, latency=12.5, calibration=-200)
    case.grant(0, 0x111, 200, 64, DATA, 0, arrivals=[Arrival(0.0)])
    case.grant(1, 0x611, 200, 64, DATA, 5, arrivals=[Arrival(0.0)])


def four_channels(case):
    rates = {0: 1, 1: 2, 2: 3, 3: 1}
    detectors = {0: "zcd", 1: "mmd", 2: "eld", 3: "meld"}
    for channel, k in rates.items():
        case.profile(channel, k=k, detector=detectors[channel], coef_set=channel % 3)
    offsets = case.rng.uniform(-3, 3, (4, 2))
    for channel, k in rates.items():
        for n in range(2):
            symbols = offsets[channel, n]
            case.grant(
                channel,
                0x400 + 16 * channel + n,
                150 + 250 * n,
                64,
                DATA,
                channel,
                arrivals=[Arrival(symbols * (1 << k), phase=case.rng.uniform(-3, 3))],
            )


def ir_empty_double(case):
    # Noise alone must stay clear of no energy
    case.profile(1, k=2, energy_thr=32)
    case.grant(0, 0x201, 300, 64, INITIAL, 1, ir_window=128)
    case.grant(
        0,
        0x202,
        900,
        64,
        INITIAL,
        1,
        ir_window=128,
        arrivals=[Arrival(-40 * 4.0 + 1.3, 0.0), Arrival(25 * 4.0 + 0.7, -1.5, phase=2.0)],
    )


def ir_wide(case):
    # Widest initial-ranging window, the burst 147.7 samples after its first position
    case.profile(0, k=1)
    case.grant(0, 0x221, 2400, 64, INITIAL, 0, ir_window=1024, arrivals=[Arrival(-876.3, phase=0.4)])


def ir_edges_k6(case):
    # Widest initial-ranging windows at k = 6, a burst on the first position of one and on the
    # last position of the other, so the offsets lie at the ends of the 24-bit field
    case.profile(5, k=6)
    first = case.grant(0, 0x261, 1200, 48, INITIAL, 5, ir_window=1024)
    last = case.grant(1, 0x262, 1200, 48, INITIAL, 5, ir_window=1024)
    case.place()
    period = 1 << 5
    for slot, position in ((first, first.span[0]), (last, last.span[1] - 1)):
        slot.arrivals = [Arrival((position - slot.x) * period, phase=0.7)]


def short_grants(case):
    # Grants of one to three symbols, each followed by a full one on its channel
    case.profile(0, k=1)
    for channel, length in enumerate((1, 2, 3)):
        case.grant(channel, 0x231 + 16 * channel, 200, length, DATA, 0, arrivals=[Arrival(1.2, phase=0.3)])
        case.grant(channel, 0x232 + 16 * channel, 400, 64, DATA, 0, arrivals=[Arrival(-0.7, phase=1.0)])


def long_grant(case):
    # A burst longer than the ring, then a short one on the same channel
    case.esn0_db = expect.SOFT_POINT_ESN0_DB
    case.profile(0, k=1)
    case.grant(0, 0x241, 200, 1500, DATA, 0, arrivals=[Arrival(2.3, phase=-0.5)])
    case.grant(0, 0x242, 3300, 64, DATA, 0, arrivals=[Arrival(-1.1, phase=0.8)])


def backpressure(case):
    case.profile(0, k=1)
    case.profile(1, k=1, detector="mmd")
    for channel in range(4):
        for n in range(3):
            case.grant(
                channel,
                0x500 + 16 * channel + n,
                150 + 320 * n,
                128,
                DATA,
                channel % 2,
                arrivals=[Arrival(case.rng.uniform(-6, 6), phase=case.rng.uniform(-3, 3))],
            )


def immediate(case):
    case.profile(0, k=1)
    case.grant(0, 0x701, 200, 64, DATA, 0, arrivals=[Arrival(1.5)])
    case.grant(1, 0x702, 200, 64, expect.CLASS_RESERVED, 0)
    case.grant(2, 0x703, 200, 0, DATA, 0)
    case.grant(3, 0x704, 200, 64, DATA, 0)
    case.silent.add(3)
    case.grant(4, 0x705, 150, 64, DATA, 0, offer=600)
    case.grant(5, 0x706, 9000, 64, DATA, 0)
    case.grant(0, 0x707, 400, 64, DATA, 0, arrivals=[Arrival(-2.0)])


def ranging_case(case):
    # One profile per tracking detector on the test preamble, so ranging is shown not to depend on it
    for number, detector in enumerate(DETECTORS):
        case.profile(number, k=1, detector=detector, kp_pre=GAIN_OFF, ki_pre=GAIN_OFF)
    ranging_grants(case, lambda number: number % len(DETECTORS))


def ranging_reset(case):
    # Profile 0, its coefficient set and the preamble store as they are after reset
    case.regs.preamble = None
    case.regs.reset_coefficients = True
    case.regs.reset_profiles.add(0)
    case.profile(0)
    ranging_grants(case, lambda number: 0)


def ranging_random(case):
    # A random 32-symbol preamble per profile, with the constants computed for it
    case.regs.preamble = case.rng.integers(0, 4, RANDOM_PREAMBLES * 32)
    for number in range(RANDOM_PREAMBLES):
        case.profile(number, k=1, pre_offset=32 * number)
    ranging_grants(case, lambda number: (number + number // 32) % RANDOM_PREAMBLES)


def ranging_grants(case, profile_of):
    """2,000 grants of 64 symbols at 10 dB on 32 channels, offsets over plus or minus 3 symbols."""
    case.esn0_db = 10.0
    case.bound_symbol = RANGING_OUTLIER_SYMBOL
    case.keys["symbol_ticks"] = 2
    spacing = 200
    for number in range(RANGING_BURSTS):
        channel, slot = number % 32, number // 32
        start = 100 + spacing * slot
        case.grant(
            channel,
            0x8000 + number,
            start,
            64,
            DATA,
            profile_of(number),
            arrivals=[Arrival(case.rng.uniform(-6, 6), phase=case.rng.uniform(-3.2, 3.2))],
            offer=max(GRANT_LEAD, start - 8 * spacing),
        )


ROLLOFF_SETS = (0.25, 0.5, 1.0)
DETECTORS = ("zcd", "mzcd", "eld", "meld", "mmd")


def rolloff_profiles(case, k, **fields):
    """Profile 5s + d runs coefficient set s (roll-off ROLLOFF_SETS[s]) with detector d."""
    case.rolloff = ",".join(str(r) for r in ROLLOFF_SETS)
    for number in range(len(ROLLOFF_SETS) * len(DETECTORS)):
        set_, detector = divmod(number, len(DETECTORS))
        case.profile(number, k=k, coef_set=set_, detector=DETECTORS[detector], **fields)


def rolloffs(case):
    # Two bursts per profile, each roll-off on its own channels
    rolloff_profiles(case, 1)
    offsets = case.rng.uniform(-3, 3, (3, 10))
    for set_ in range(3):
        for n in range(10):
            channel = set_ + 3 * (n % 5)
            case.grant(
                channel,
                0x900 + 16 * set_ + n,
                150 + 250 * (n // 5),
                64,
                DATA,
                5 * set_ + n % 5,
                arrivals=[Arrival(2 * offsets[set_, n], phase=case.rng.uniform(-3, 3), cfo=1e-3)],
            )


# The stimulus of a 30 dB case with the noise 30 dB down, for the per-symbol soft bound
def rolloffs_60db(case):
    case.esn0_db = expect.SOFT_POINT_ESN0_DB
    rolloffs(case)


def backpressure_60db(case):
    case.esn0_db = expect.SOFT_POINT_ESN0_DB
    backpressure(case)


def rolloff_bias(case):
    # Noise-free bursts peaking n/16 sample past the grid, loop held over the preamble
    case.esn0_db = math.inf
    rolloff_profiles(case, BIAS_K, kp_pre=GAIN_OFF, ki_pre=GAIN_OFF)
    period = 1 << (BIAS_K - 1)
    for set_ in range(3):
        for n in range(BIAS_STEPS):
            channel = set_ + 3 * (n % 8)
            samples = 3 + n / BIAS_STEPS if n % 2 else -3 + n / BIAS_STEPS
            case.grant(
                channel,
                0xA00 + 16 * set_ + n,
                150 + 200 * (n // 8),
                64,
                DATA,
                5 * set_ + n % 5,
                arrivals=[Arrival(samples * period, phase=case.rng.uniform(-3, 3))],
            )


def wrap(case):
    case.profile(2, k=3)
    case.grant(0, 0x301, 250, 64, DATA, 2, arrivals=[Arrival(-5.5)])


CASES = {
    "one_k1": one_k1,
    "one_k6": one_k6,
    "zero_offset": zero_offset,
    "four_channels": four_channels,
    "ir_empty_double": ir_empty_double,
    "ir_wide": ir_wide,
    "ir_edges_k6": ir_edges_k6,
    "short_grants": short_grants,
    "long_grant": long_grant,
    "backpressure": backpressure,
    "immediate": immediate,
    "ranging": ranging_case,
    "ranging_reset": ranging_reset,
    "ranging_random": ranging_random,
    "wrap": wrap,
    "rolloffs": rolloffs,
    "rolloffs_60db": rolloffs_60db,
    "backpressure_60db": backpressure_60db,
    "rolloff_bias": rolloff_bias,
}

BIAS_K = 4
BIAS_STEPS = 16

RANGING_BURSTS = 2000
RANGING_CASES = ("ranging", "ranging_reset", "ranging_random")
RANDOM_PREAMBLES = 16
RANGING_OUTLIER_SYMBOL = 0.25
GRANT_LEAD = 2

# Case timeline start that puts the slot across the 2^32 tick wrap
WRAP_TS_START = (1 << 32) - 1280


def make(name, seed=1, esn0=30.0):
    case = Case(name, seed=seed, esn0_db=esn0)
    if name == "wrap":
        case.ts_start = WRAP_TS_START
    CASES[name](case)
    case.build()
    if name in RANGING_CASES:
        add_ranging_keys(case)
    return case


# Distance allowed between an RTL soft symbol and the float receiver's on the same samples, Q2.13
MODEL_SOFT_TOLERANCE = 246


def write_model_soft(case, folder):
    """Write model_symbols.txt, the float receiver's soft value of every symbol of symbols.txt.

    The last column marks the held preamble symbols, the first min(PRE_LENGTH, length).
    """
    listed = list(case.expected_symbols())
    soft = {}
    if listed:
        receiver.receive(case, symbols=soft)
    scale = np.sqrt(2) * UNIT_POINT
    lines = [f"# {case.generator} {case.name}", "# channel tag n i q tol held"]
    for grant, codes in listed:
        held = min(case.regs.profiles[grant.profile].pre_length, grant.length)
        for n, value in enumerate(soft[grant.tag][: len(codes)] * scale):
            lines.append(f"{grant.channel} {grant.tag} {n} {round(value.real)} {round(value.imag)} "
                         f"{MODEL_SOFT_TOLERANCE} {int(n < held)}")
    (Path(folder) / "model_symbols.txt").write_text("\n".join(lines) + "\n")


def add_ranging_keys(case):
    """Float ranging error on the same streams, for the 1.25 times rule."""
    seen = receiver.receive(case, ranging.RangingConfig())
    errors = []
    for report in case.reports():
        found, offset = seen[report.tag]
        if found and report.flags & expect.FOUND:
            errors.append((offset - report.offset) / 256 / 2)
    rms = float(np.sqrt(np.mean(np.square(errors))))
    case.keys["model_rms_symbol"] = f"{rms:.5f}"
    case.keys["rms_limit_symbol"] = f"{min(0.025, 1.25 * rms):.5f}"
    print(f"{case.name} case: float RMS {rms:.4f} symbol over {len(errors)} bursts")


def main():
    parser = argparse.ArgumentParser(description="Write a top-level test case.")
    parser.add_argument("name", choices=sorted(CASES))
    parser.add_argument("--out", type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--esn0", type=float, default=30.0)
    args = parser.parse_args()
    folder = args.out or ROOT / "build" / "model" / "cases" / args.name
    case = make(args.name, args.seed, args.esn0)
    case.write(folder)
    write_model_soft(case, folder)
    print(folder)
    return 0


if __name__ == "__main__":
    sys.exit(main())
