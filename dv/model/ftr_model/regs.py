# =============================================================================
# regs.py
# Register map and APB write lists
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from .burst import qpsk, reset_preamble_store
from .rrc import mf_coefficients

# ----------------------------------------------------------------------------
# Addresses
# ----------------------------------------------------------------------------

CTRL = 0x0010
JUMP_LO = 0x0014
JUMP_HI = 0x0018
JUMP_CMD = 0x001C
IRQ_STATUS = 0x0080
IRQ_ENABLE = 0x0084
BURST_CTRL = 0x0140
HORIZON = 0x0144
DEADLINE_MARGIN = 0x0148

LINK_BASE = 0x0200
LINK_STRIDE = 0x20
CHANNEL_BASE = 0x0400
CHANNEL_STRIDE = 0x10
PROFILE_BASE = 0x0800
PROFILE_STRIDE = 0x40
COEF_BASE = 0x0C00
COEF_STRIDE = 0x40
PREAMBLE_BASE = 0x1000

CHAN_CTRL, CHAN_LATENCY, CHAN_CALIBRATION = 0x0, 0x4, 0x8
PROF_MODE, PROF_PREAMBLE, PROF_WINDOW = 0x00, 0x04, 0x08
PROF_DETECT, PROF_LOOP, PROF_CARRIER = 0x0C, 0x10, 0x14
PROF_GAINS, PROF_RANGING, PROF_START = 0x18, 0x1C, 0x20

DETECTORS = {"zcd": 0, "mzcd": 1, "eld": 2, "meld": 3, "mmd": 4}
MODULATIONS = {"bpsk": 0, "qpsk": 1, "qam16": 2, "qam64": 3}
GAIN_OFF = 15

# Roll-offs of the coefficient sets after reset
COEF_RESET_ROLLOFFS = (0.25, 0.5, 1.0, 0.25)

# Reset values the model relies on
SYNC_SHIFT_RESET = 10
PDET_SHIFT_RESET = 6
HORIZON_RESET = 0x2000
DEADLINE_MARGIN_RESET = 0x100

# Profile constants after reset, for roll-off 0.25, ZCD and the reset store from symbol 0
PROF_GAINS_RESET = 0x551F4A5C
PROF_RANGING_RESET = 0xFDDE067A

# ----------------------------------------------------------------------------
# Configuration records
# ----------------------------------------------------------------------------


@dataclass
class Profile:
    k: int = 1
    modulation: str = "qpsk"
    detector: str = "zcd"
    coef_set: int = 0
    pre_offset: int = 0
    pre_length: int = 32
    window_pre: int = 4
    window_post: int = 4
    energy_thr: int = 0x0100
    peak_thr: int = 0x80
    collision_thr: int = 0x80
    kp_pre: int = 3
    ki_pre: int = 7
    kp_data: int = 5
    ki_data: int = 9
    kc_phase: int = 3
    kc_freq: int = 8

    def words(self):
        mode = (
            self.k
            | MODULATIONS[self.modulation] << 4
            | DETECTORS[self.detector] << 8
            | self.coef_set << 12
        )
        preamble = self.pre_offset | self.pre_length << 16
        window = self.window_pre | self.window_post << 8
        detect = self.energy_thr | self.peak_thr << 16 | self.collision_thr << 24
        loop = self.kp_pre | self.ki_pre << 4 | self.kp_data << 8 | self.ki_data << 12
        carrier = self.kc_phase | self.kc_freq << 4
        return [
            (PROF_MODE, mode),
            (PROF_PREAMBLE, preamble),
            (PROF_WINDOW, window),
            (PROF_DETECT, detect),
            (PROF_LOOP, loop),
            (PROF_CARRIER, carrier),
        ]


def profile_reset_words(number):
    """Every profile word as the block holds it after reset, in the order of Profile.words."""
    words = Profile(k=number % 6 + 1).words()
    return words + [(PROF_GAINS, PROF_GAINS_RESET), (PROF_RANGING, PROF_RANGING_RESET),
                    (PROF_START, PROF_RANGING_RESET)]


@dataclass
class Channel:
    enable: bool = True
    minislot_shift: int = 0
    latency: float = 4.0  # ticks, written in 16.8
    calibration: int = 0  # 1/256 tick

    def words(self):
        return [
            (CHAN_CTRL, int(self.enable) | self.minislot_shift << 4),
            (CHAN_LATENCY, int(round(self.latency * 256)) & 0xFFFFFF),
            (CHAN_CALIBRATION, self.calibration & 0xFFFF),
        ]


@dataclass
class RegisterImage:
    """Everything a case programs, written in a fixed order."""

    profiles: dict = field(default_factory=dict)
    channels: dict = field(default_factory=dict)
    coefficient_sets: dict = field(default_factory=dict)
    preamble: np.ndarray = None  # codes from store symbol 0
    sync_shift: int = SYNC_SHIFT_RESET
    pdet_shift: int = PDET_SHIFT_RESET
    horizon: int = HORIZON_RESET
    deadline_margin: int = DEADLINE_MARGIN_RESET
    servo_enable: bool = False
    jump: int = 0  # signed 32.16 ticks
    reset_profiles: set = field(default_factory=set)  # profiles never written, left at reset
    reset_coefficients: bool = False  # coefficient sets never written, left at reset

    def store(self):
        """Preamble store contents as seen by the block after the writes."""
        codes = reset_preamble_store()
        if self.preamble is not None:
            codes[: len(self.preamble)] = self.preamble
        return codes

    def writes(self):
        out = [(CTRL, int(self.servo_enable))]
        out.append((BURST_CTRL, self.sync_shift | self.pdet_shift << 8))
        out.append((HORIZON, self.horizon))
        out.append((DEADLINE_MARGIN, self.deadline_margin))

        for number, rolloff in sorted(self.coefficient_sets.items()):
            if self.reset_coefficients:
                if rolloff != COEF_RESET_ROLLOFFS[number]:
                    raise ValueError(f"coefficient set {number} is left at reset but set to roll-off {rolloff}")
                continue
            for index, value in enumerate(mf_coefficients(rolloff)):
                out.append((COEF_BASE + COEF_STRIDE * number + 4 * index, int(value) & 0xFFFF))

        if self.preamble is not None:
            codes = self.store()
            for word in range((len(self.preamble) + 15) // 16):
                value = 0
                for j, code in enumerate(codes[16 * word : 16 * word + 16]):
                    value |= int(code) << (2 * j)
                out.append((PREAMBLE_BASE + 4 * word, value))

        for number, profile in sorted(self.profiles.items()):
            words = profile.words() + self.constant_words(profile)
            if number in self.reset_profiles:
                if words != profile_reset_words(number):
                    raise ValueError(f"profile {number} is left at reset but differs from its reset words")
                continue
            for offset, value in words:
                out.append((PROFILE_BASE + PROFILE_STRIDE * number + offset, value))

        for number, channel in sorted(self.channels.items()):
            for offset, value in channel.words():
                out.append((CHANNEL_BASE + CHANNEL_STRIDE * number + offset, value))

        # Jump last, so the timestamp is set before the first sample
        if self.jump:
            amount = self.jump & ((1 << 48) - 1)
            out.append((JUMP_LO, amount & 0xFFFFFFFF))
            out.append((JUMP_HI, amount >> 32))
            out.append((JUMP_CMD, 1))
        return out

    def preamble_codes(self, profile, length=None):
        """Codes of a profile's preamble, or of its first length symbols, wrapping at the store's end."""
        count = profile.pre_length if length is None else length
        return np.take(self.store(), np.arange(profile.pre_offset, profile.pre_offset + count), mode="wrap")

    def constant_words(self, profile):
        """The model's detector gain, ranging gain and S and C sums for a profile's set and preamble."""
        from .ranging import profile_constants

        rolloff = self.coefficient_sets.get(profile.coef_set, COEF_RESET_ROLLOFFS[profile.coef_set])
        reference = qpsk(self.preamble_codes(profile))
        constants = profile_constants(profile.detector, rolloff, reference)
        gains, ranging = constants.words()
        return [(PROF_GAINS, gains), (PROF_RANGING, ranging), (PROF_START, constants.start_word())]

    def text(self, generator):
        lines = [f"# {generator}", "# addr data"]
        lines += [f"{address:04x} {value & 0xFFFFFFFF:08x}" for address, value in self.writes()]
        return "\n".join(lines) + "\n"
