#!/usr/bin/env python3
# =============================================================================
# demod_cases.py
# Writes the short grant and held preamble cases
# =============================================================================

import argparse
import math
import os
import sys

import numpy as np
from scipy import integrate

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from ftr_model import burst as model_burst  # noqa: E402
from ftr_model import case as model_case  # noqa: E402
from ftr_model import expect as model_expect  # noqa: E402
from ftr_model import regs as model_regs  # noqa: E402
from ftr_model import rrc as model_rrc  # noqa: E402

GENERATOR = "dv/tb/demod_cases.py"

# Profile reset values of doc/registers.rst, by offset within the profile. PROF_MODE holds QPSK
# and K = (p mod 6) + 1 at reset, added by profile_reset_value.
PROFILE_RESET = {
    model_regs.PROF_MODE: 0x00000010,
    model_regs.PROF_PREAMBLE: 0x00200000,
    model_regs.PROF_WINDOW: 0x00000404,
    model_regs.PROF_DETECT: 0x80800100,
    model_regs.PROF_LOOP: 0x00009573,
    model_regs.PROF_CARRIER: 0x00000083,
    model_regs.PROF_GAINS: 0x551F4A5C,
    model_regs.PROF_RANGING: 0xFDDE067A,
    model_regs.PROF_START: 0xFDDE067A,
}


def profile_reset_value(number, offset):
    return PROFILE_RESET[offset] | (number % 6 + 1 if offset == model_regs.PROF_MODE else 0)


# Coefficient set 0 at reset, centre tap first
SET0_RESET = (12379, 7205, -744, -1973, 615, 757, -435, -212, 246)
SET0_ROLLOFF = 0.25

# DETECTOR_GAIN of ZCD at roll-off 0.25 and set 0, its reset value
ZCD_DETECTOR_GAIN = 0x4A5C


# =============================================================================
# Ranging constants
# =============================================================================


def rrc_derivative(u, order, rolloff):
    """Derivative of the unit-energy RRC pulse at u symbols, from its spectrum."""
    flat = (1 - rolloff) / 2
    edge = (1 + rolloff) / 2

    def spectrum(f):
        return 1.0 if f <= flat else math.cos(math.pi / (2 * rolloff) * (f - flat))

    def term(f):
        w = 2 * math.pi * f
        if order == 0:
            return spectrum(f) * math.cos(w * u)
        if order == 1:
            return -w * spectrum(f) * math.sin(w * u)
        return -w * w * spectrum(f) * math.cos(w * u)

    total = 0.0
    for lo, hi in ((0.0, flat), (flat, edge)):
        total += integrate.quad(term, lo, hi, limit=200, epsabs=1e-13, epsrel=1e-12)[0]
    return 2 * total


def combined_derivative(t, order, rolloff=SET0_ROLLOFF, coefficients=SET0_RESET):
    """p(t) or a derivative, t in samples: transmit RRC at 2 samples per symbol, then the 17-tap filter."""
    total = 0.0
    for j in range(-8, 9):
        tap = coefficients[abs(j)] / 2**14
        total += tap * 0.5**order * rrc_derivative((t - j) / 2, order, rolloff) / math.sqrt(2)
    return total


class RangingConstants:
    """PROF_GAINS, PROF_RANGING and PROF_START of one preamble, by the formulas of doc/registers.rst."""

    def __init__(self, codes, detector_gain=ZCD_DETECTOR_GAIN):
        symbols = model_burst.qpsk(codes)
        length = len(symbols)
        second = {d: combined_derivative(2 * d, 2) for d in range(1 - length, length)}
        first = {d: combined_derivative(2 * d, 1) for d in range(1 - length, length)}
        peak = combined_derivative(0, 0)
        self.kappa = second[0] / peak
        start_count = min(length - 1, 32)
        self.s = self.c = self.s0 = self.c0 = 0.0
        for n in range(length - 1):
            for m in range(length):
                weight = float(np.real(np.conj(symbols[n]) * symbols[m]))
                slope = weight * second[n - m] / second[0]
                offset = weight * first[n - m] / second[0]
                self.s += slope
                self.c += offset
                if n < start_count:
                    self.s0 += slope
                    self.c0 += offset
        self.detector_gain = detector_gain
        self.range_gain = round(2**15 / (1.25 * math.sqrt(2) * -self.kappa))

    def words(self):
        ranging = round(64 * self.s) | (round(1024 * self.c) & 0xFFFF) << 16
        start = round(64 * self.s0) | (round(1024 * self.c0) & 0xFFFF) << 16
        return {
            model_regs.PROF_GAINS: self.detector_gain | self.range_gain << 16,
            model_regs.PROF_RANGING: ranging,
            model_regs.PROF_START: start,
        }


# =============================================================================
# Register file edits
# =============================================================================


def reset_profiles(folder, exact, near):
    """Drops the profile writes that hold reset values, and the coefficient writes of set 0.

    Every write to a profile of exact must hold its reset value. A profile of
    near keeps the writes that differ, and its ranging constants must hold
    their reset values.
    """
    path = os.path.join(folder, "regs.txt")
    out = []
    for line in open(path).read().splitlines():
        if line.startswith("#"):
            out.append(line)
            continue
        address, value = (int(word, 16) for word in line.split())
        number, offset = divmod(address - model_regs.PROFILE_BASE, model_regs.PROFILE_STRIDE)
        coefficient = model_regs.COEF_BASE <= address < model_regs.COEF_BASE + 4 * len(SET0_RESET)
        profile = model_regs.PROFILE_BASE <= address < model_regs.COEF_BASE and number in exact + near
        if coefficient:
            reset = SET0_RESET[(address - model_regs.COEF_BASE) // 4] & 0xFFFF
        elif profile:
            reset = profile_reset_value(number, offset)
        else:
            reset = None
        if reset == value:
            continue
        constants = (model_regs.PROF_GAINS, model_regs.PROF_RANGING, model_regs.PROF_START)
        constant = profile and offset in constants
        if coefficient or constant or profile and number in exact:
            raise ValueError(f"write 0x{value:08x} to 0x{address:04x} is not its reset value 0x{reset:08x}")
        out.append(line)
    open(path, "w").write("\n".join(out) + "\n")


def unchecked_mer(folder):
    """Leaves the preamble MER of every burst unchecked in fields.txt."""
    path = os.path.join(folder, "fields.txt")
    out = []
    for line in open(path).read().splitlines():
        words = line.split()
        if not line.startswith("#"):
            words[7] = "-1"
        out.append(" ".join(words))
    open(path, "w").write("\n".join(out) + "\n")


# =============================================================================
# Correlator outcome
# =============================================================================

DETECTION_CLEARANCE = 0.04


def detection_ratios(built):
    """|corr|^2 x 256 / (PEAK_THR x energy x 32) at the expected peak of every slot.

    The samples pass the matched filter of the reset set and are narrowed to
    8 bits by PDET_SHIFT with saturation, as doc/interface.rst gives them.
    Each burst must be found, so every ratio must lie clear above 1, and the
    best position of its window must lie within one sample of the burst.
    """
    out = {}
    for slot in built.slots:
        channel = slot.grant.channel
        stream = np.array([complex(b[2], b[3]) for b in built.beats if b[1] == channel])
        filtered = model_rrc.mf_apply_int(stream, SET0_RESET)
        shift = built.regs.pdet_shift
        narrow = [np.clip(np.floor(part / 2**shift), -128, 127) for part in (filtered.real, filtered.imag)]
        narrow = narrow[0] + 1j * narrow[1]
        profile = built.regs.profiles[slot.grant.profile]
        reference = model_burst.qpsk(built.regs.preamble_codes(profile, model_expect.CORRELATOR_SYMBOLS))
        positions = np.arange(slot.span[0] + 8, slot.span[1] + 8)
        power = np.array([abs(np.sum(np.conj(reference) * narrow[p:p + 64:2])) ** 2 for p in positions])
        energy = np.array([np.sum(np.abs(narrow[p:p + 64:2]) ** 2) for p in positions])
        best = int(np.argmax(power))
        arrival = slot.x + slot.arrivals[0].offset + 8
        if abs(positions[best] - arrival) >= 1:
            raise ValueError(f"grant {slot.grant.tag:04x}: best position {positions[best]}, "
                             f"burst at {arrival:.3f}")
        if energy[best] < profile.energy_thr:
            raise ValueError(f"grant {slot.grant.tag:04x}: window energy {energy[best]:.0f} below ENERGY_THR")
        ratio = power[best] * 256 / (profile.peak_thr * energy[best] * 32)
        if ratio < 1 + DETECTION_CLEARANCE:
            raise ValueError(f"grant {slot.grant.tag:04x}: correlation at {ratio:.3f} of PEAK_THR, "
                             "not clear above it")
        out[slot.grant.tag] = ratio
    return out


# =============================================================================
# Grants shorter than the preamble
# =============================================================================

SHORT_LENGTHS = (16, 18, 21, 24, 28, 31)

# Below 20 symbols the reset PEAK_THR lies within 12 percent of the correlation, so these grants
# take profile 1, which differs from profile 0 at reset only in PEAK_THR
SHORT_NEAR_THRESHOLD = 20
SHORT_PEAK_THR = 0x60
SHORT_BURSTS = 8
SHORT_ESN0_DB = 40.0
SHORT_GAP_SAMPLES = 160
SHORT_FIRST_SAMPLE = 200

# Whole samples of each burst's offset, within the window of plus or minus 8 samples
SHORT_WHOLE = (-3, 1, -1, 3, 0, -4, 2, -2)


def short_offset(channel, n):
    """Offset in ticks (samples at k = 1): fraction (2n + 1)/16 plus 3/256 per channel."""
    return SHORT_WHOLE[n] + (2 * n + 1) / 16 + 3 * channel / 256


def short_grant_offsets():
    """Profile 0 at its reset values, grants of 16 to 31 symbols at eight fractional offsets each.

    Channel c carries grants of SHORT_LENGTHS[c] symbols, each burst its
    grant's first symbols of the reset preamble, at Es/N0 40 dB with no
    carrier offset. The offsets are whole multiples of 1/256 tick, so the
    expected offset is exactly the true one. Grants of 16 and 18 symbols
    take profile 1 at k = 1 with PEAK_THR 0x60, so that they are found.
    """
    built = model_case.Case("short_grant_offsets", seed=417, esn0_db=SHORT_ESN0_DB)
    built.generator = GENERATOR
    built.regs.preamble = None
    built.profile(0)
    built.profile(1, k=1, peak_thr=SHORT_PEAK_THR)
    rng = np.random.default_rng(417)
    for channel, length in enumerate(SHORT_LENGTHS):
        built.channel(channel, latency=4.0, calibration=0)
        profile = 1 if length < SHORT_NEAR_THRESHOLD else 0
        sample = SHORT_FIRST_SAMPLE
        for n in range(SHORT_BURSTS):
            arrival = model_case.Arrival(short_offset(channel, n), phase=rng.uniform(-3, 3))
            built.grant(channel, 0x7000 + 0x100 * channel + n, sample, length, model_expect.CLASS_DATA,
                        profile, arrivals=[arrival])
            sample += 2 * length + SHORT_GAP_SAMPLES
    built.build()
    built.ratios = detection_ratios(built)
    return built


# =============================================================================
# Held preambles longer than 32 symbols
# =============================================================================

HELD_PRE_OFFSET = 401
HELD_PRE_LENGTH = 64
HELD_LENGTHS = {0: (64, 68, 72, 66), 1: (70, 64, 72, 68)}
HELD_FRACTION = 0.61
HELD_WHOLE = (-3, 1, -1, 2)
HELD_GAP_SAMPLES = 160
HELD_FIRST_SAMPLE = 200


def held_preamble(name, esn0_db, seed):
    """PRE_LENGTH 64 from store symbol 401, ZCD at the reset gains, grants of 64 to 72 symbols.

    The store keeps its reset contents and PROF_GAINS, PROF_RANGING and
    PROF_START are computed here from the ranging constant formulas. The first
    symbol of every burst is centred 0.61 sample after a sample instant, with
    no carrier offset and a carrier phase of its own.
    """
    built = model_case.Case(name, seed=seed, esn0_db=esn0_db)
    built.generator = GENERATOR
    built.regs.preamble = None
    built.profile(0, pre_offset=HELD_PRE_OFFSET, pre_length=HELD_PRE_LENGTH)
    codes = built.regs.preamble_codes(built.regs.profiles[0])
    constants = RangingConstants(codes)
    built.regs.constant_words = lambda profile: sorted(constants.words().items())
    built.constants = constants
    rng = np.random.default_rng(seed)
    for channel, lengths in HELD_LENGTHS.items():
        built.channel(channel, latency=4.0, calibration=0)
        sample = HELD_FIRST_SAMPLE
        for n, length in enumerate(lengths):
            arrival = model_case.Arrival(HELD_WHOLE[n] + HELD_FRACTION, phase=rng.uniform(-3, 3))
            built.grant(channel, 0x7800 + 0x100 * channel + n, sample, length, model_expect.CLASS_DATA, 0,
                        arrivals=[arrival])
            sample += 2 * length + HELD_GAP_SAMPLES
    built.build()
    for slot in built.slots:
        position = slot.x + slot.arrivals[0].offset
        if abs(position - math.floor(position) - HELD_FRACTION) > 1e-9:
            raise ValueError(f"grant {slot.grant.tag:04x}: first symbol at {position}")
    return built


# =============================================================================
# Main
# =============================================================================

CASES = {
    "short_grant_offsets": short_grant_offsets,
    "held_pre64": lambda: held_preamble("held_pre64", math.inf, 401),
    "held_pre64_58db": lambda: held_preamble("held_pre64_58db", 58.0, 402),
}


def write(built, folder):
    built.write(folder)
    if built.name.startswith("short_grant"):
        reset_profiles(folder, exact=[0], near=[1])
    unchecked_mer(folder)


def main():
    parser = argparse.ArgumentParser(description="Write the short grant and held preamble cases.")
    default_out = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..",
                                                "tests", "cases"))
    parser.add_argument("--out", default=default_out)
    parser.add_argument("names", nargs="*", default=sorted(CASES))
    options = parser.parse_args()
    for name in options.names:
        write(CASES[name](), os.path.join(options.out, name))
        print(f"wrote {os.path.join(options.out, name)}")


if __name__ == "__main__":
    main()
