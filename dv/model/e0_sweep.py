#!/usr/bin/env python3
# =============================================================================
# e0_sweep.py
# Noise-free burst RMS soft error of the float receiver
# =============================================================================
"""Largest noise-free RMS soft error of a burst in the float receiver, per detector, modulation and length.

  e0_sweep.py [--detectors D,...] [--modulations M,...] [--sets S,...] [--preambles P,...]
              [--kp-data K,...] [--lengths N,...] [--bursts B] [--seed S] [--jobs J] [--build DIR]

Every point is a case of B bursts (32) on 32 channels at k = 1, with random
phase, carrier offsets within plus or minus 2.5 x 10^-3 cycle per symbol and
mu at n/16 of a sample. Profile 0 takes the point's detector, modulation,
coefficient set, PRE_LENGTH and KP_DATA, and every other PROF_LOOP field at
reset. Grant lengths below PRE_LENGTH are left out. The table takes the
largest burst RMS over sets, preambles and KP_DATA, and DIR/e0 keeps it
(sweep.txt) with every point (points.txt).

Only QPSK and BPSK data are swept, because the model maps and tracks no other
data modulation. Exits 1 when a point fails to give its figures.
"""

import argparse
import math
import multiprocessing
import os
import sys
import time
from pathlib import Path

# One BLAS thread per process, so that --jobs bounds the cores in use
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

sys.path.insert(0, str(Path(__file__).resolve().parent))

import numpy as np  # noqa: E402

from ftr_model import burst, expect, ranging, receiver  # noqa: E402
from ftr_model.case import Arrival, Case  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]

# =============================================================================
# Sweep
# =============================================================================

DETECTORS = ("zcd", "mzcd", "eld", "meld", "mmd")
MODULATIONS = ranging.DATA_MODULATIONS
SETS = (0, 1, 2)
PREAMBLES = (32, 64, 128, 256)
KP_DATA = (4, 5, 6, 7, 8, 10, 12, 15)
LENGTHS = (64, 96, 120, 160, 200, 256, 288, 384, 512, 1024)

LARGEST_CFO = 2.5e-3
MU_STEPS = 16
CHANNELS = 32
GRANT_GAP = 120
FIRST_SAMPLE = 200
TAG_BASE = 0x100

# KP_DATA at or above this field value counts as a narrow data loop
NARROW_KP = 7


def build(modulation, coef_set, pre_length, length, bursts, seed):
    case = Case("e0", seed=seed, esn0_db=math.inf)
    case.profile(0, k=1, pre_length=pre_length, coef_set=coef_set, modulation=modulation)
    rng = np.random.default_rng(seed + 1)
    for n in range(bursts):
        channel, row = n % CHANNELS, n // CHANNELS
        offset = rng.integers(-3, 3) * 2 + (n % MU_STEPS) / MU_STEPS
        arrival = Arrival(offset, phase=rng.uniform(-3, 3), cfo=rng.uniform(-LARGEST_CFO, LARGEST_CFO))
        case.grant(channel, TAG_BASE + n, FIRST_SAMPLE + row * (2 * length + GRANT_GAP), length,
                   expect.CLASS_DATA, 0, arrivals=[arrival])
    return case.build()


def read_once(case):
    """Hand the receiver each channel's samples from one pass over the beats.

    The receiver otherwise reads every channel from the beat list on each
    call, which costs more than the loop itself on short grants, and the
    beats are the same for every detector and gain of a case.
    """
    beats = np.array([(channel, i, q) for _, channel, i, q, _ in case.beats])
    streams = {}
    for number in np.unique(beats[:, 0]):
        rows = beats[beats[:, 0] == number]
        streams[int(number)] = rows[:, 1] + 1j * rows[:, 2]
    receiver.channel_samples = lambda _case, number: streams[number]


def burst_rms(case):
    """RMS distance of every burst's soft symbols from their unit points."""
    soft = {}
    found = receiver.receive(case, symbols=soft)
    profile = case.regs.profiles[0]
    out = []
    for slot in case.slots:
        tag = slot.grant.tag
        if not found[tag][0]:
            raise RuntimeError(f"burst {tag:#x} not found")
        codes = slot.arrivals[0].codes
        sent = burst.points(codes, profile.pre_length, profile.modulation)
        distance = np.abs(soft[tag][: len(codes)] - sent)
        out.append(math.sqrt(np.mean(distance**2)))
    if not np.all(np.isfinite(out)):
        raise RuntimeError("soft symbol not finite")
    return np.array(out)


def run_shape(task):
    """Every detector and KP_DATA on one case, as (point, worst, mean, error) rows."""
    modulation, coef_set, pre_length, length, detectors, kp_values, bursts, seed = task
    rows = []
    try:
        case = build(modulation, coef_set, pre_length, length, bursts, seed)
        read_once(case)
    except Exception as error:
        return [((d, modulation, length, coef_set, pre_length, kp), None, None, f"build: {error}")
                for d in detectors for kp in kp_values]
    profile = case.regs.profiles[0]
    for detector in detectors:
        for kp in kp_values:
            point = (detector, modulation, length, coef_set, pre_length, kp)
            profile.detector, profile.kp_data = detector, kp
            try:
                rms = burst_rms(case)
                rows.append((point, float(rms.max()), float(rms.mean()), None))
            except Exception as error:
                rows.append((point, None, None, str(error)))
    return rows


# =============================================================================
# Table
# =============================================================================


def table(rows, detectors, modulations, lengths):
    lines = ["# detector modulation length points    worst kp4to6 kp7plus  kp  pre set"]
    for detector in detectors:
        for modulation in modulations:
            for length in lengths:
                got = [r for r in rows if r[0][:3] == (detector, modulation, length) and r[1] is not None]
                if not got:
                    continue
                worst = max(got, key=lambda r: r[1])
                wide = [r[1] for r in got if r[0][5] < NARROW_KP]
                narrow = [r[1] for r in got if r[0][5] >= NARROW_KP]
                text = [f"{max(v):7.4f}" if v else f"{'-':>7s}" for v in (wide, narrow)]
                _, _, _, coef_set, pre_length, kp = worst[0]
                lines.append(f"{detector:10s} {modulation:10s} {length:6d} {len(got):6d}  {worst[1]:7.4f} "
                             f"{text[0]} {text[1]} {kp:3d} {pre_length:4d} {coef_set:3d}")
    return lines


def numbers(text):
    return [int(v) for v in text.split(",")]


def words(text, allowed, name):
    chosen = text.split(",")
    for word in chosen:
        if word not in allowed:
            raise SystemExit(f"e0_sweep: no {name} {word}, choose from {', '.join(allowed)}")
    return chosen


def main():
    parser = argparse.ArgumentParser(description="Noise-free burst RMS soft error of the float receiver.")
    parser.add_argument("--detectors", default=",".join(DETECTORS))
    parser.add_argument("--modulations", default=",".join(MODULATIONS))
    parser.add_argument("--sets", default=",".join(map(str, SETS)), help="coefficient sets")
    parser.add_argument("--preambles", default=",".join(map(str, PREAMBLES)), help="PRE_LENGTH values")
    parser.add_argument("--kp-data", default=",".join(map(str, KP_DATA)), help="KP_DATA field values")
    parser.add_argument("--lengths", default=",".join(map(str, LENGTHS)), help="grant lengths in symbols")
    parser.add_argument("--bursts", type=int, default=32, help="bursts per point")
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--jobs", type=int, default=2, choices=(1, 2))
    parser.add_argument("--build", type=Path, default=ROOT / "build")
    args = parser.parse_args()

    detectors = words(args.detectors, DETECTORS, "detector")
    modulations = words(args.modulations, MODULATIONS, "modulation")
    sets, preambles = numbers(args.sets), numbers(args.preambles)
    kp_values, lengths = numbers(args.kp_data), sorted(numbers(args.lengths))

    # Longest grants first, so that the two processes finish together
    tasks = [(m, s, p, n, detectors, kp_values, args.bursts, args.seed)
             for n in reversed(lengths) for p in preambles if n >= p for m in modulations for s in sets]
    started = time.monotonic()
    rows = []
    if args.jobs > 1:
        with multiprocessing.Pool(args.jobs) as pool:
            for part in pool.imap_unordered(run_shape, tasks):
                rows += part
    else:
        for task in tasks:
            rows += run_shape(task)
    seconds = time.monotonic() - started

    failed = [r for r in rows if r[3] is not None]
    report = [f"# {args.bursts} noise-free bursts per point, seed {args.seed}, carrier offsets within "
              f"{LARGEST_CFO:g} cycle per symbol, mu at n/{MU_STEPS}",
              f"# sets {args.sets}, PRE_LENGTH {args.preambles}, KP_DATA {args.kp_data}, other PROF_LOOP "
              "fields at reset",
              f"# {len(rows)} points, {len(failed)} failed, {seconds:.0f} s with {args.jobs} jobs",
              "# worst burst RMS over all, at KP_DATA below and from 7, and the KP_DATA, PRE_LENGTH and "
              "set of the worst"]
    report += table(rows, detectors, modulations, lengths)
    report += [f"# failed {' '.join(map(str, r[0]))}: {r[3]}" for r in failed]
    text = "\n".join(report) + "\n"
    print(text, end="")

    detail = ["# detector modulation length set pre_length kp_data worst_rms mean_rms"]
    for point, worst, mean, error in sorted(rows, key=lambda r: r[0]):
        figures = "failed" if error else f"{worst:.5f} {mean:.5f}"
        detail.append(" ".join(map(str, point)) + " " + figures)
    folder = args.build.resolve() / "e0"
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "sweep.txt").write_text(text)
    (folder / "points.txt").write_text("\n".join(detail) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
