#!/usr/bin/env python3
# =============================================================================
# gen_ted_case.py
# Detector-loop test case from the float model
# =============================================================================
"""Writes one case folder for the detector-loop testbench.

Each burst sits on its own even channel of lane 0, and the ring holds the
matched filter output by raw sample index, so a symbol sent at tau peaks at
ring index tau + 8. The detection record has the correlator's integer form.
The start offset is (C - E) / S over the start pass's ranging set
n < min(L - 1, 32). S and C over that set are written to the job as
START_SLOPE and START_OFFSET, which the block uses from L = 34 on. The
expected estimate is the float model's, run from t0 plus that offset with
the loop held over the preamble. The testbench writes S = L - 1 and C = 0 as
RANGE_SLOPE and RANGE_OFFSET, so the model's estimate is rebuilt with those
values. A grant shorter than the preamble (--grant-list) holds only its own
symbols, and its start pass and load divide by the slope of those symbols,
which is M and N with the lags that the testbench leaves at 0.
"""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from ftr_model import burst, farrow, ranging, rrc  # noqa: E402
from ftr_model.expect import SOFT_POINT_ESN0_DB, soft_e0  # noqa: E402

MF_DELAY = 8
PDET_SYMBOLS = 32
REFINE_ONE = 8192
DETECTORS = {"zcd": 0, "mzcd": 1, "eld": 2, "meld": 3, "mmd": 4}
GAIN_SHIFTS = {"kp_pre": 15, "ki_pre": 15, "kp_data": 4, "ki_data": 9}
CARRIER_SHIFTS = (3, 8)
# Distance allowed between the block's soft symbol and the float model's, Q2.13
MODEL_SOFT_TOLERANCE = 246
UNIT_ONE = 8192


def pdet_record(filtered, codes, pdet_shift, around):
    """Integer correlator record near the expected peak."""
    def narrow(part):
        return np.clip(np.floor(part / 2**pdet_shift), -128, 127)

    s8 = narrow(np.real(filtered)) + 1j * narrow(np.imag(filtered))
    ref = (1 - 2 * (codes & 1)) + 1j * (1 - 2 * ((codes >> 1) & 1))
    best = None
    mags = {}
    for p in range(around - 6, around + 7):
        c1 = sum(np.conj(ref[n]) * s8[p + 2 * n] for n in range(PDET_SYMBOLS // 2))
        c2 = sum(np.conj(ref[n]) * s8[p + 2 * n] for n in range(PDET_SYMBOLS // 2, PDET_SYMBOLS))
        mags[p] = (c1 + c2, c1, c2, abs(c1 + c2) ** 2)
        if best is None or mags[p][3] > mags[best][3]:
            best = p
    left, centre, right = mags[best - 1][3], mags[best][3], mags[best + 1][3]
    denominator = left - 2 * centre + right
    refine = 0.5 * (left - right) / denominator if denominator < 0 else 0.0
    refine_q = int(np.clip(np.round(refine * REFINE_ONE), -REFINE_ONE // 2, REFINE_ONE // 2 - 1))
    corr, c1, c2, _ = mags[best]
    return best, refine_q, corr, c1, c2


def start_pass(filtered, start, reference, half):
    """Phase of symbol 0, frequency (rad per symbol) and gain of a unit symbol."""
    terms = np.array([
        np.conj(reference[n]) * farrow.interpolate(
            filtered[None, :].astype(complex), np.array([start + 2.0 * n]), points=6)[0]
        for n in range(2 * half)])
    first = terms[:half].sum()
    second = terms[half:].sum()
    freq = np.angle(second * np.conj(first)) / half
    phase = np.angle(first) - freq * (half - 1) / 2
    gain = (abs(first) + abs(second)) / (2 * half)
    return (np.array([phase]), np.array([freq]), np.array([gain]),
            np.angle(first), np.angle(second))


def start_constants(reference, rolloff, count):
    """START_SLOPE and START_OFFSET as written: S and C over symbols n < count."""
    weights, offsets = ranging.preamble_constants(reference, rolloff, skip=1)
    slope = int(round(ranging.RANGE_SLOPE_ONE * weights[:count].sum()))
    offset = int(round(ranging.RANGE_OFFSET_ONE * offsets[:count].sum()))
    return slope, offset


def start_offset(filtered, start, reference, half, angles, gain, rolloff, count, constants):
    """Start offset (C - E) / S from the late errors of the start pass."""
    derivative = ranging.RangingConfig().derivative
    prepared = derivative.prepare(filtered[None, :].astype(complex))
    curvature = ranging.pulse_curvature(rolloff)
    late = 0.0
    for n in range(count):
        rotation = np.exp(-1j * angles[0 if n < half else 1]) / gain
        der = derivative.at(prepared, np.array([start + 2.0 * n]))[0] * rotation
        late += np.real(np.conj(reference[n]) * der) / (abs(reference[n]) ** 2 * curvature)
    slope = constants[0] / ranging.RANGE_SLOPE_ONE
    offset = constants[1] / ranging.RANGE_OFFSET_ONE
    return float(np.clip((offset - late) / slope, -1.0, 1.0))


def second_estimate(filtered, start, reference, half, held):
    """Phase of symbol held, and the frequency, from the last 2h held symbols."""
    first_symbol = held - 2 * half
    terms = np.array([
        np.conj(reference[n]) * farrow.interpolate(
            filtered[None, :].astype(complex), np.array([start + 2.0 * n]), points=6)[0]
        for n in range(first_symbol, held)])
    first = terms[:half].sum()
    second = terms[half:].sum()
    freq = np.angle(second * np.conj(first)) / half
    return np.angle(first) + freq * (3 * half + 1) / 2, freq


def soft_check(filtered, start, reference, codes, rolloff, detector, gain, truth, bound=0.1,
               shifts=GAIN_SHIFTS):
    """Float model's data soft symbols against their points, and what limits them.

    The data take the second estimate's phase and frequency and the start
    pass's gain, as the block does, with the case's loop gains and the reset
    carrier gains. truth is (instant of symbol 0, phase of symbol 0, carrier
    offset per sample, unit amplitude). Returns the largest distance with the
    true timing and carrier, with the loop's timing and the true carrier, and
    as the block does, the largest timing error of the loop in samples, and the
    symbols over bound.
    """
    held = len(reference)
    y = filtered[None, :].astype(complex)
    phase, freq = second_estimate(filtered, start, reference, PDET_SYMBOLS // 2, held)
    gains = ranging.LoopGains.from_shifts(*(shifts[k] for k in GAIN_SHIFTS))
    result = ranging.demodulate(
        y, np.array([start]), reference, len(codes), rolloff,
        np.array([phase - freq * held]), np.array([freq]), gain, detector=detector, gains=gains,
        phase_gains=CARRIER_SHIFTS)
    points = burst.qpsk(codes)
    points = points / np.abs(points)
    instant, phase_0, cfo, amplitude = truth
    data = np.arange(held, len(codes))
    true_time = instant + 2.0 * data
    loop_time = result.timing[0][data]

    def soft_at(times):
        values = np.array([farrow.interpolate(y, np.array([t]), points=6)[0] for t in times])
        return values * np.exp(-1j * (phase_0 + 2 * np.pi * cfo * (times - instant))) / amplitude

    true_error = np.abs(soft_at(true_time) - points[data])
    loop_error = np.abs(soft_at(loop_time) - points[data])
    distance = np.abs(result.soft[0][data] - points[data])
    misses = [(n, d) for n, d in zip(data, distance) if d > bound]
    return (true_error.max(), loop_error.max(), distance.max(),
            np.abs(loop_time - true_time).max(), misses)


def model_soft(filtered, start, reference, length, rolloff, detector, carrier, phase_gains,
               shifts=GAIN_SHIFTS):
    """Float soft symbols of one burst as the testbench runs it.

    The loop gains are the job's, the ranging sums S = L - 1 and C = 0 as the
    testbench writes them, and the data take the second carrier estimate.
    """
    phase, freq, gain = carrier
    gains = ranging.LoopGains.from_shifts(*(shifts[k] for k in GAIN_SHIFTS))
    result = ranging.demodulate(
        filtered[None, :].astype(complex), np.array([start]), reference, length, rolloff,
        phase, freq, gain, detector=detector, ranging=ranging.RangingConfig(nominal=True),
        gains=gains, phase_gains=phase_gains, second_step=True, preamble=reference)
    return result.soft[0]


def start_and_carrier(filtered, peak, refine_q, reference, rolloff):
    """Loop start of the float model after its start pass, and the pass's carrier."""
    preamble = len(reference)
    start_count = min(preamble - 1, PDET_SYMBOLS)
    constants = start_constants(reference, rolloff, start_count)
    # Up to 33 symbols the block takes RANGE_SLOPE and RANGE_OFFSET, which the
    # testbench writes as S = L - 1 and C = 0.
    offset_constants = constants
    if preamble <= PDET_SYMBOLS + 1:
        offset_constants = ((preamble - 1) * ranging.RANGE_SLOPE_ONE, 0)

    start = peak + refine_q / REFINE_ONE
    phase, freq, gain, first_angle, second_angle = start_pass(
        filtered, start, reference, PDET_SYMBOLS // 2)
    start += start_offset(filtered, start, reference, PDET_SYMBOLS // 2,
                          (first_angle, second_angle), gain[0], rolloff,
                          start_count, offset_constants)
    return start, (phase, freq, gain), constants


def short_start_and_carrier(filtered, peak, refine_q, reference, rolloff, length):
    """Loop start and carrier of a grant of length N < L, whose start pass spans its own M symbols.

    The block forms S0 from the lags of the profile's coefficient set, which the
    testbench leaves at 0, so S0 is M and C0 is 0.
    """
    start = peak + refine_q / REFINE_ONE
    car = ranging.carrier_start(filtered[None, :].astype(complex), start, reference, length)
    half = max(min(length // 2, PDET_SYMBOLS // 2), 1)
    passed = 1 if length == 1 else 2 * half
    count = min(len(reference) - 1, passed)
    start += start_offset(filtered, start, reference, half,
                          (np.angle(car.first[0]), np.angle(car.second[0])), car.gain[0], rolloff,
                          count, (passed * ranging.RANGE_SLOPE_ONE, 0))
    return start, (car.phase, car.freq, car.gain)


def model_symbols_of_case(folder, rolloff, carrier_gains):
    """model_symbols_P_F.txt for a case folder, from its own jobs, samples and preamble."""
    def rows(name):
        with open(os.path.join(folder, name)) as lines:
            return [line.split() for line in lines if line.strip() and not line.startswith("#")]

    codes_pre = np.array([int(row[0]) for row in rows("preamble.txt")])
    samples = {}
    for channel, index, i, q in rows("samples.txt"):
        samples.setdefault(int(channel), {})[int(index)] = int(i) + 1j * int(q)
    names = {number: name for name, number in DETECTORS.items()}
    origin = (f"# written by dv/unit/ted/gen_ted_case.py --from-case {folder} --rolloff {rolloff} "
              f"--carrier-gains {' '.join('%d,%d' % gains for gains in carrier_gains)}\n")
    outputs = {gains: open(os.path.join(folder, "model_symbols_%d_%d.txt" % gains), "w")
               for gains in carrier_gains}
    for out in outputs.values():
        out.write(origin)
        out.write("# channel n i q tolerance held (float soft symbols, Q2.13)\n")
    for job in rows("jobs.txt"):
        channel, length, preamble, detector = (int(v) for v in job[0:1] + job[2:5])
        shifts = dict(zip(GAIN_SHIFTS, (int(v) for v in job[5:9])))
        peak, refine_q = int(job[10]), int(job[11])
        indexed = samples[channel]
        filtered = np.array([indexed[k] for k in range(len(indexed))])
        reference = burst.qpsk(codes_pre[:preamble])
        start, carrier, _ = start_and_carrier(filtered, peak, refine_q, reference, rolloff)
        for gains, out in outputs.items():
            soft = model_soft(filtered, start, reference, length, rolloff, names[detector],
                              carrier, gains, shifts)
            for n, value in enumerate(soft * UNIT_ONE):
                out.write(f"{channel} {n} {round(value.real)} {round(value.imag)} "
                          f"{MODEL_SOFT_TOLERANCE} {int(n < preamble)}\n")
    for out in outputs.values():
        out.close()


def unit_amplitude(rolloff, coefficients):
    """Filtered peak of one unit symbol on the sample grid, in sample units."""
    single = burst.amplitude_for_rms(burst.DEFAULT_RMS) * burst.shape(
        np.array([[1.0]]), 40.0, 100, rolloff)[0]
    taps = rrc.mf_taps(coefficients) / 2.0**14
    return float(np.max(np.abs(np.convolve(single.real, taps))))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=None)
    parser.add_argument("--from-case", default=None,
                        help="write only the float soft symbols of --carrier-gains for the jobs "
                             "and samples of this case folder")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--esn0", type=float, default=30.0)
    parser.add_argument("--noise-free", action="store_true")
    parser.add_argument("--rolloff", type=float, default=0.25)
    parser.add_argument("--data", type=int, default=64)
    parser.add_argument("--preamble", type=int, default=PDET_SYMBOLS,
                        help="preamble length, symbols past 32 drawn from a fixed seed")
    parser.add_argument("--store-offset", type=int, default=None,
                        help="take the preamble from the reset preamble store from this symbol")
    parser.add_argument("--data-list", default=None,
                        help="comma-separated data lengths, one per burst in turn, in place of --data")
    parser.add_argument("--grant-list", default=None,
                        help="comma-separated grant lengths below the preamble's, one per burst in "
                             "turn, in place of --data")
    parser.add_argument("--detectors", default="zcd,mzcd,eld,meld,mmd")
    parser.add_argument("--pdet-shift", type=int, default=7)
    parser.add_argument("--cfo", type=float, default=2e-4,
                        help="largest carrier offset, cycles per sample")
    parser.add_argument("--kp-data", type=int, default=GAIN_SHIFTS["kp_data"],
                        help="KP_DATA of every job, 5 is the reset gain")
    parser.add_argument("--soft-check", action="store_true",
                        help="print the float model's data soft symbols against their points")
    parser.add_argument("--fractions", default=None,
                        help="comma-separated peak fractions, one burst each")
    parser.add_argument("--carrier-gains", nargs="*", default=[],
                        help="KC_PHASE,KC_FREQ pairs, one model_symbols_P_F.txt of float soft "
                             "symbols each")
    options = parser.parse_args()
    carrier_gains = [tuple(int(v) for v in pair.split(",")) for pair in options.carrier_gains]
    if options.from_case:
        model_symbols_of_case(options.from_case, options.rolloff, carrier_gains)
        return
    if not options.out:
        parser.error("--out is needed unless --from-case is given")
    shifts = dict(GAIN_SHIFTS, kp_data=options.kp_data)

    rng = np.random.default_rng(options.seed)
    codes_pre = burst.default_preamble(PDET_SYMBOLS)
    if options.store_offset is not None:
        codes_pre = burst.reset_preamble_store()[options.store_offset:
                                                 options.store_offset + options.preamble]
    elif options.preamble > PDET_SYMBOLS:
        codes_pre = np.concatenate(
            [codes_pre, burst.random_preamble(options.preamble - PDET_SYMBOLS)])
    reference = burst.qpsk(codes_pre)
    coefficients = rrc.mf_coefficients(options.rolloff)
    detectors = options.detectors.split(",")
    fractions = None
    if options.fractions:
        fractions = [float(f) for f in options.fractions.split(",")]
        detectors = [detectors[k % len(detectors)] for k in range(len(fractions))]
    data_lengths = [options.data]
    if options.data_list:
        data_lengths = [int(d) for d in options.data_list.split(",")]
    grant_lengths = None
    if options.grant_list:
        grant_lengths = [int(n) for n in options.grant_list.split(",")]
        if max(grant_lengths) >= options.preamble or min(grant_lengths) < 1:
            parser.error("--grant-list lengths must lie from 1 to the preamble length less 1")
    span = 2 * (options.preamble + max(data_lengths)) + 120

    os.makedirs(options.out, exist_ok=True)
    origin = f"--seed {options.seed} --esn0 {options.esn0} --rolloff {options.rolloff}"
    for option in ("data", "preamble", "store_offset", "data_list", "grant_list", "detectors",
                   "pdet_shift",
                   "fractions", "noise_free", "cfo", "kp_data", "carrier_gains"):
        value = getattr(options, option)
        if value is True:
            origin += f" --{option.replace('_', '-')}"
        elif isinstance(value, list):
            origin += f" --{option.replace('_', '-')} {' '.join(value)}" if value else ""
        elif value != parser.get_default(option):
            origin += f" --{option.replace('_', '-')} {value}"
    origin = f"# written by dv/unit/ted/gen_ted_case.py {origin}\n"
    jobs = open(os.path.join(options.out, "jobs.txt"), "w")
    samples = open(os.path.join(options.out, "samples.txt"), "w")
    expect = open(os.path.join(options.out, "expect.txt"), "w")
    symbols_out = open(os.path.join(options.out, "symbols.txt"), "w")
    start_out = open(os.path.join(options.out, "start.txt"), "w")
    soft_out = {gains: open(os.path.join(options.out, "model_symbols_%d_%d.txt" % gains), "w")
                for gains in carrier_gains}
    for out in (jobs, samples, expect, symbols_out, start_out, *soft_out.values()):
        out.write(origin)
    for out in soft_out.values():
        out.write("# channel n i q tolerance held (float soft symbols, Q2.13)\n")

    # Es/N0 and the noise-free error of the burst RMS bound, which applies below 60 dB and,
    # with +rms_bound, on every case
    esn0_db = "inf" if options.noise_free else options.esn0
    with open(os.path.join(options.out, "case.txt"), "w") as out:
        out.write(origin)
        out.write(f"esn0_db {esn0_db}\n")
        if options.store_offset is not None or (not options.noise_free
                                                and options.esn0 < SOFT_POINT_ESN0_DB):
            e0 = max(soft_e0(name, "qpsk", options.preamble, options.preamble + data)
                     for name in detectors for data in data_lengths)
            out.write(f"soft_e0 {e0}\n")
    jobs.write("# channel tag length pre_length detector kp_pre ki_pre kp_data ki_data found "
               "peak refine corr_i corr_q first_i first_q second_i second_q pdet_shift "
               "start_slope start_offset\n")
    expect.write("# channel block_estimate model_estimate true_peak (ring index, samples) power\n")
    symbols_out.write("# channel n code (data symbols sent)\n")
    start_out.write("# channel phase_of_symbol_0 (rad) unit_amplitude (filtered sample units) "
                    "phase_of_first_data_symbol (rad) frequency (rad per symbol)\n")
    amplitude = unit_amplitude(options.rolloff, coefficients)

    with open(os.path.join(options.out, "preamble.txt"), "w") as out:
        out.write(origin)
        out.write("# preamble codes {q_negative, i_negative}\n")
        for code in codes_pre:
            out.write(f"{int(code)}\n")

    for index, name in enumerate(detectors):
        channel = 2 * index
        length = options.preamble + data_lengths[index % len(data_lengths)]
        if grant_lengths is not None:
            length = grant_lengths[index % len(grant_lengths)]
        tau = 60.0 + rng.uniform(0, 2)
        if fractions is not None:
            tau = 60.0 + fractions[index]
        codes = np.concatenate([codes_pre, rng.integers(0, 4, max(length - options.preamble, 0))])
        codes = codes[:length]
        cfo = rng.uniform(-options.cfo, options.cfo)
        phase_0 = rng.uniform(-np.pi, np.pi)
        raw = burst.burst_waveform(
            burst.qpsk(codes)[None, :], tau, span, options.rolloff,
            esn0_db=None if options.noise_free else options.esn0,
            cfo=cfo, phase=phase_0, rng=rng)
        i, q = burst.quantize(raw[0])
        filtered = rrc.mf_apply_int(i + 1j * q, coefficients)
        true_peak = tau + MF_DELAY

        peak, refine_q, corr, c1, c2 = pdet_record(
            filtered, codes_pre, options.pdet_shift, int(round(true_peak)))

        # Float model from the same start, after a start pass
        start, (phase, freq, gain), constants = start_and_carrier(
            filtered, peak, refine_q, reference, options.rolloff)
        counted = PDET_SYMBOLS
        if length < options.preamble:
            # The slope of the symbols sent is N with the testbench's zero lags
            start, (phase, freq, gain) = short_start_and_carrier(
                filtered, peak, refine_q, reference, options.rolloff, length)
            result = ranging.demodulate(
                filtered[None, :].astype(complex),
                np.array([start]), reference[:length], length, options.rolloff,
                phase, freq, gain, detector=name, phase_gains=CARRIER_SHIFTS,
                preamble=reference)
            sent = ranging.sent_weights(reference[:length], options.rolloff).sum()
            late_sum = (start - result.estimate[0]) * sent
            block_estimate = start + float(np.clip(-late_sum / length, -1.0, 1.0))
            counted = length
        else:
            result = ranging.demodulate(
                filtered[None, :].astype(complex),
                np.array([start]), reference, length, options.rolloff,
                phase, freq, gain, detector=name, phase_gains=CARRIER_SHIFTS)
            weights, offsets = ranging.preamble_constants(reference, options.rolloff, skip=1)
            late_sum = (start - result.estimate[0]) * weights.sum() + offsets.sum()
            block_estimate = start - late_sum / (options.preamble - 1)

        # Preamble power of the on-time points, held at t0 + 2n, over 2^16
        held = start + 2.0 * np.arange(counted)
        on_time = farrow.interpolate(np.repeat(filtered[None, :], counted, axis=0).astype(complex), held)
        power = np.mean(np.abs(on_time) ** 2) / 2**16

        jobs.write(f"{channel} {0x100 + index} {length} {options.preamble} {DETECTORS[name]} "
                   f"{shifts['kp_pre']} {shifts['ki_pre']} {shifts['kp_data']} "
                   f"{shifts['ki_data']} 1 {peak} {refine_q} "
                   f"{int(corr.real)} {int(corr.imag)} {int(c1.real)} {int(c1.imag)} "
                   f"{int(c2.real)} {int(c2.imag)} {options.pdet_shift} "
                   f"{constants[0]} {constants[1]}\n")
        expect.write(f"{channel} {block_estimate:.6f} {result.estimate[0]:.6f} {true_peak:.6f} "
                     f"{power:.2f}\n")
        true_phase = np.angle(np.exp(1j * (phase_0 + 2 * np.pi * cfo * tau)))
        data_phase = np.angle(np.exp(1j * (phase_0 + 2 * np.pi * cfo * (tau + 2 * options.preamble))))
        start_out.write(f"{channel} {true_phase:.6f} {amplitude:.3f} {data_phase:.6f} "
                        f"{4 * np.pi * cfo:.7f}\n")
        for n, code in enumerate(codes):
            symbols_out.write(f"{channel} {n} {int(code)}\n")
        for gains, out in soft_out.items():
            soft = model_soft(filtered, start, reference, length, options.rolloff, name,
                              (phase, freq, gain), gains, shifts)
            for n, value in enumerate(soft * UNIT_ONE):
                out.write(f"{channel} {n} {round(value.real)} {round(value.imag)} "
                          f"{MODEL_SOFT_TOLERANCE} {int(n < options.preamble)}\n")
        for k in range(span):
            samples.write(f"{channel} {k} {int(filtered[k].real)} {int(filtered[k].imag)}\n")
        print(f"{name}: channel {channel} true {true_peak:.4f} start "
              f"{start:.4f} model {result.estimate[0]:.4f} block {block_estimate:.4f}")
        if options.soft_check:
            truth = (true_peak, phase_0 + 2 * np.pi * cfo * tau, cfo, amplitude)
            at_true, at_loop, block, wander, misses = soft_check(
                filtered, start, reference, codes, options.rolloff, name, gain, truth,
                shifts=shifts)
            print(f"{name}: channel {channel} data soft worst {at_true:.4f} at the true instants, "
                  f"{at_loop:.4f} at the loop's, {block:.4f} as the block; loop timing error "
                  f"up to {wander:.4f} sample")
            for n, distance in misses:
                print(f"{name}: channel {channel} float soft symbol {n} is {distance:.4f} "
                      f"from its point")

if __name__ == "__main__":
    main()
