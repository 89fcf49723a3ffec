# =============================================================================
# receiver.py
# Float receive chain over a case's sample stream
# =============================================================================

from collections import defaultdict

import numpy as np

from . import burst, expect, ranging, reach
from .rrc import MF_HALF, mf_apply_float, mf_coefficients

SEGMENT_LEAD = 16


def channel_samples(case, number):
    values = [complex(i, q) for _, channel, i, q, _ in case.beats if channel == number]
    return np.array(values)


# Matched-filter output as the block holds it, shifted by PDET_SHIFT and saturated to 8 bits
def correlator_samples(filtered, shift):
    def narrowed(part):
        held = np.clip(np.floor(part + 0.5), -(2**15), 2**15 - 1)
        return np.clip(np.floor(held / 2**shift), -128, 127)

    return narrowed(np.real(filtered)) + 1j * narrowed(np.imag(filtered))


def receive(case, config=None, fields=False, symbols=None, instants=None):
    """Found flag and offset in 1/256 tick per grant tag, from the float model.

    Slots with the same profile, roll-off, window width and length run as one
    batch on segments cut from their channels' filtered streams.  With fields
    the preamble power (mean I^2 + Q^2 of the on-time points over 2^16) and
    MER (dB) follow the offset.  A dict passed as symbols receives the soft
    symbols of every grant, on the unit constellation, with the symbols read
    across the slot's rate limits set to zero.  A dict passed as instants
    receives each grant's first estimate instant and the instants of its
    symbols, in filtered-sample indices.  The correlator takes the samples
    narrowed by the case's PDET_SHIFT, as the block's does, and the
    demodulator the float ones.
    """
    filtered = {}
    groups = defaultdict(list)
    for slot in case.slots:
        if slot.immediate:
            continue
        g = slot.grant
        rolloff = case.slot_rolloff(slot)
        if (g.channel, rolloff) not in filtered:
            x = channel_samples(case, g.channel)
            filtered[g.channel, rolloff] = mf_apply_float(x, mf_coefficients(rolloff))[0]
        width = slot.span[1] - slot.span[0]
        groups[g.profile, rolloff, width, g.length].append(slot)

    results = {}
    for (number, rolloff, width, length), slots in groups.items():
        profile = case.regs.profiles[number]
        period = 1 << (profile.k - 1)
        reference = burst.qpsk(case.regs.preamble_codes(profile, expect.CORRELATOR_SYMBOLS))
        preamble = burst.qpsk(case.regs.preamble_codes(profile))
        size = SEGMENT_LEAD + width + 2 * length + 64
        segments = np.zeros((len(slots), size), dtype=complex)
        for row, slot in enumerate(slots):
            y = filtered[slot.grant.channel, rolloff]
            first = slot.span[0] + MF_HALF - SEGMENT_LEAD
            piece = y[max(first, 0) : first + size]
            segments[row, : len(piece)] = piece
        narrowed = correlator_samples(segments, case.regs.pdet_shift)
        det = ranging.detect(narrowed, reference, SEGMENT_LEAD, width)

        # Normalized correlation against PEAK_THR, energy over the 32 symbol samples
        rows = np.arange(len(slots))
        best = det.peak - SEGMENT_LEAD
        taps = det.peak[:, None] + 2 * np.arange(32)[None, :]
        energy = np.sum(np.abs(narrowed[rows[:, None], taps]) ** 2, axis=1)
        found = det.magnitude[rows, best] * 256 > profile.peak_thr * 32 * energy

        start = det.peak + det.refine
        count = min(length, (size - int(det.peak.max()) - 8) // 2)
        carrier = ranging.carrier_start(segments, start, preamble, count)
        gain = np.where(carrier.gain > 0, carrier.gain, 1.0)
        carrier.gain = gain
        start = start + ranging.start_offset(segments, start, preamble, carrier, rolloff, count)

        # A grant shorter than the preamble demodulates only its own symbols
        used = preamble[: min(len(preamble), count)]
        # A found burst holds its loop over a preamble of two symbols or more, whatever KP_PRE says
        shifts = (profile.kp_pre, profile.ki_pre, profile.kp_data, profile.ki_data)
        gains = ranging.LoopGains.from_shifts(*shifts)
        held = ranging.RangingConfig(hold=profile.pre_length >= 2)
        result = ranging.demodulate(
            segments,
            start,
            used,
            count,
            rolloff,
            carrier.phase,
            carrier.freq,
            gain,
            profile.detector,
            config or held,
            gains,
            phase_gains=(profile.kc_phase, profile.kc_freq),
            second_step=found,
            preamble=preamble,
            modulation=profile.modulation,
        )
        points = result.symbols[:, : len(used)]
        power = np.mean(np.abs(points * gain[:, None]) ** 2, axis=1) / 2**16
        error = np.sum(np.abs(points - used[None, :]) ** 2, axis=1)
        mer = 10 * np.log10(len(used) / np.maximum(error, 1e-12))
        for row, slot in enumerate(slots):
            origin = slot.span[0] + MF_HALF - SEGMENT_LEAD
            arrival = result.estimate[row] + origin - MF_HALF

            # A burst not found is demodulated from its expected index
            if found[row]:
                first = det.peak[row] + det.refine[row] + origin
                timing = result.timing[row] + origin
            else:
                first = slot.x + MF_HALF
                timing = first + 2.0 * np.arange(count)
            zeros = reach.emitted_zeros(timing, profile.pre_length, slot.lower, slot.upper)
            result.soft[row, np.array(zeros, dtype=bool)] = 0
            if instants is not None:
                instants[slot.grant.tag] = (float(first), timing)
            offset = int(round((arrival - slot.x) * period * 256)) if found[row] else 0
            results[slot.grant.tag] = (bool(found[row]), offset)
            if fields:
                results[slot.grant.tag] += (float(power[row]), float(mer[row]))
            if symbols is not None:
                symbols[slot.grant.tag] = result.soft[row]
    return results
