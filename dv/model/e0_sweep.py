#!/usr/bin/env python3
# =============================================================================
# e0_sweep.py
# Noise-free burst RMS soft error against the e0 rows
# =============================================================================
"""Largest noise-free RMS soft error of a burst in the float receiver, checked against the e0 rows.

  e0_sweep.py [--detectors D,...] [--modulations M,...] [--sets S,...] [--preambles P,...]
              [--kp-data K,...] [--lengths N,...] [--short-lengths N,...] [--seeds S,...]
              [--levels RMS,...] [--bursts B] [--all] [--jobs J] [--build DIR]

Every point is a case of B bursts (32) on 32 channels at k = 1, with random
phase, carrier offsets within plus or minus 2.5 x 10^-3 cycle per symbol and
mu at n/16 of a sample. Profile 0 takes the point's detector, modulation,
coefficient set, PRE_LENGTH and KP_DATA, and every other PROF_LOOP field at
reset. --lengths gives the grants of PRE_LENGTH symbols or more, and
--short-lengths the grants swept at every PRE_LENGTH above them. A short
grant whose burst the correlator does not find, or finds too near PEAK_THR,
has no soft symbols and is listed as skipped.

The bursts have the RMS per axis of --levels at the sample port (4,096 by
default), and each level is swept and tabled on its own.

By default only the points that a row of e0 holds are swept, and --all adds
BPSK data past the row lengths. The tables give the worst burst RMS per
detector and per row, the largest single data-symbol distance, and the share
of correlator samples at the 8-bit rails per coefficient set. DIR/e0 keeps
them (sweep.txt) with every point (points.txt).

Only QPSK and BPSK data are swept, because the model maps and tracks no other
data modulation. Exits 1 when a point fails to give its figures or exceeds
its row's e0.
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

from ftr_model import burst, expect, ranging, receiver, regs  # noqa: E402
from ftr_model.case import Arrival, Case  # noqa: E402
from ftr_model.rrc import mf_apply_float, mf_coefficients  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]

# =============================================================================
# Sweep
# =============================================================================

DETECTORS = ("zcd", "mzcd", "eld", "meld", "mmd")
MODULATIONS = ranging.DATA_MODULATIONS
SETS = (0, 1, 2)
PREAMBLES = (32, 64, 128, 256)
KP_DATA = (4, 5)
LENGTHS = (64, 96, 120, 160, 200, 256, 288, 384, 512, 768, 1024)
SHORT_LENGTHS = (20, 24, 31, 48, 63, 100, 127, 200, 255)
SEEDS = (1, 11, 21)
LEVELS = (burst.DEFAULT_RMS,)

LARGEST_CFO = 2.5e-3
MU_STEPS = 16
CHANNELS = 32
GRANT_GAP = 120
FIRST_SAMPLE = 200
TAG_BASE = 0x100

# Rows of e0, each with the bursts it holds and its figure
ROWS = {
    1: ("QPSK data, ZCD, MZCD or MMD", expect.SOFT_E0),
    2: ("QPSK data, ELD or MELD", expect.SOFT_E0_WIDE),
    3: ("BPSK data, ZCD, MZCD, MMD or ELD", expect.SOFT_E0_BPSK),
    4: ("BPSK data, MELD", expect.SOFT_E0_BPSK_MELD),
    5: ("grant shorter than PRE_LENGTH", expect.SOFT_E0_WIDE),
}

# A row's length limit keeps the worst at most this share of its e0, and the point bound's likewise
MARGIN = 0.9
POINT_DETECTORS = ("zcd", "mzcd", "mmd")


def row_of(detector, modulation, pre_length, length):
    if length < pre_length:
        return 5
    if modulation == "qpsk":
        return 2 if detector in expect.WIDE_DETECTORS else 1
    return 4 if detector == "meld" else 3


def found(pre_length, length):
    """None where a noise-free burst is found clear of PEAK_THR, else the reason it has no symbols."""
    profile = regs.Profile(pre_length=pre_length)
    grant = expect.Grant(0, 0, 0, 0, length, expect.CLASS_DATA, 0)
    level = expect.detection_level(grant, profile)
    if abs(level - profile.peak_thr) < expect.DETECTION_MARGIN * profile.peak_thr:
        return "correlation too near PEAK_THR"
    if level < profile.peak_thr:
        return "not found"
    return None


def build(modulation, coef_set, pre_length, length, bursts, seed, level=burst.DEFAULT_RMS):
    # The case scales its noise to the default level, and there is none here, so the bursts alone take the level
    level_db = 20 * math.log10(level / burst.DEFAULT_RMS)
    case = Case("e0", seed=seed, esn0_db=math.inf)
    case.profile(0, k=1, pre_length=pre_length, coef_set=coef_set, modulation=modulation)
    rng = np.random.default_rng(seed + 1)
    for n in range(bursts):
        channel, row = n % CHANNELS, n // CHANNELS
        offset = rng.integers(-3, 3) * 2 + (n % MU_STEPS) / MU_STEPS
        arrival = Arrival(offset, level_db, phase=rng.uniform(-3, 3), cfo=rng.uniform(-LARGEST_CFO, LARGEST_CFO))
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


def burst_errors(case, instants=None):
    """RMS distance of every burst's soft symbols from their unit points, and the largest data-symbol distance."""
    soft = {}
    found_tags = receiver.receive(case, symbols=soft, instants=instants)
    profile = case.regs.profiles[0]
    rms, peak = [], 0.0
    for slot in case.slots:
        tag = slot.grant.tag
        if not found_tags[tag][0]:
            raise RuntimeError(f"burst {tag:#x} not found")
        codes = slot.arrivals[0].codes
        sent = burst.points(codes, profile.pre_length, profile.modulation)
        distance = np.abs(soft[tag][: len(codes)] - sent)
        rms.append(math.sqrt(np.mean(distance**2)))
        if len(codes) > profile.pre_length:
            peak = max(peak, float(distance[profile.pre_length:].max()))
    if not np.all(np.isfinite(rms)) or not math.isfinite(peak):
        raise RuntimeError("soft symbol not finite")
    return np.array(rms), peak


def rail_share(case, instants):
    """Mean and largest share per burst of the 64 I and Q correlator samples at its peak that sit at the rails.

    The peak is taken as the correlator's start instant rounded, which the
    detector and loop gains leave alone.
    """
    shares = []
    narrowed = {}
    for slot in case.slots:
        number = slot.grant.channel
        if number not in narrowed:
            filtered = mf_apply_float(receiver.channel_samples(case, number),
                                      mf_coefficients(case.slot_rolloff(slot)))[0]
            narrowed[number] = receiver.correlator_samples(filtered, case.regs.pdet_shift)
        first = int(round(instants[slot.grant.tag][0]))
        taps = narrowed[number][first : first + 2 * expect.CORRELATOR_SYMBOLS : 2]
        axes = np.concatenate([taps.real, taps.imag])
        shares.append(float(np.mean(np.abs(axes) >= 127)))
    return float(np.mean(shares)), float(max(shares))


def run_shape(task):
    """Every detector and KP_DATA on one case, as (point, worst, mean, peak, error, rails) rows."""
    modulation, coef_set, pre_length, length, detectors, kp_values, bursts, seed, level = task
    rows = []
    try:
        case = build(modulation, coef_set, pre_length, length, bursts, seed, level)
        read_once(case)
    except Exception as error:
        return [((d, modulation, length, coef_set, pre_length, kp, seed, level), None, None, None,
                 f"build: {error}", None) for d in detectors for kp in kp_values]
    profile = case.regs.profiles[0]
    rails = None
    for detector in detectors:
        for kp in kp_values:
            point = (detector, modulation, length, coef_set, pre_length, kp, seed, level)
            profile.detector, profile.kp_data = detector, kp
            try:
                instants = {} if rails is None else None
                rms, peak = burst_errors(case, instants)
                if rails is None:
                    rails = rail_share(case, instants)
                rows.append((point, float(rms.max()), float(rms.mean()), peak, None, rails))
            except Exception as error:
                rows.append((point, None, None, None, str(error), rails))
    return rows


def plan(args):
    """Shapes to run, longest grants first so that the processes finish together, and the skipped ones."""
    tasks, skipped = [], []
    shapes = [(n, p) for n in args.lengths for p in args.preambles if n >= p]
    shapes += [(n, p) for n in args.short_lengths for p in args.preambles if n < p]
    for length, pre_length in sorted(shapes, reverse=True):
        reason = found(pre_length, length)
        if reason:
            skipped.append(f"# skipped {length} symbols at PRE_LENGTH {pre_length}: {reason}")
            continue
        for modulation in args.modulations:
            detectors = [d for d in args.detectors
                         if args.all or expect.soft_e0(d, modulation, pre_length, length) is not None]
            if detectors:
                tasks += [(modulation, s, pre_length, length, detectors, args.kp_data, args.bursts, seed, level)
                          for level in args.levels for s in args.sets for seed in args.seeds]
    return tasks, skipped


# =============================================================================
# Tables
# =============================================================================


def figure(value, width=7):
    return f"{value:{width}.4f}" if value is not None else f"{'-':>{width}s}"


def level_label(level):
    return f"{level:6g}"


def detector_table(rows, args, level):
    seeds = " ".join(f"{'seed' + str(s):>7s}" for s in args.seeds)
    lines = [f"#  level detector modulation length points   worst {seeds}    peak  kp  pre set seed"]
    for detector in args.detectors:
        for modulation in args.modulations:
            for length in sorted(set(args.lengths) | set(args.short_lengths)):
                got = [r for r in rows if r[0][:3] == (detector, modulation, length)]
                if not got:
                    continue
                worst = max(got, key=lambda r: r[1])
                per_seed = [max((r[1] for r in got if r[0][6] == s), default=None) for s in args.seeds]
                peak = max(r[3] for r in got)
                _, _, _, coef_set, pre_length, kp, seed, _ = worst[0]
                lines.append(f"{level_label(level)} {detector:10s} {modulation:10s} {length:6d} {len(got):6d} "
                             f"{figure(worst[1])} {' '.join(figure(v) for v in per_seed)} "
                             f"{figure(peak if peak else None)} {kp:3d} {pre_length:4d} {coef_set:3d} {seed:4d}")
    return lines


def row_e0(row):
    detector, modulation, length, _, pre_length = row[0][:5]
    return expect.soft_e0(detector, modulation, pre_length, length)


def longest(lengths, worst, limit):
    """Longest length whose worst, and every shorter length's, is at most limit."""
    kept = None
    for length in lengths:
        if worst[length] > limit:
            break
        kept = length
    return kept if kept is not None else "none"


def row_table(rows, level):
    """Worst per row and length against the row's e0, and the longest lengths within it and the margin."""
    lines = ["#  level row length points   worst   spread     e0  ratio  detector modulation kp  pre set seed"]
    over, summary = [], []
    for number, (title, e0) in ROWS.items():
        got = [r for r in rows if row_of(r[0][0], r[0][1], r[0][4], r[0][2]) == number]
        if not got:
            continue
        lines.append(f"# row {number}: {title}, e0 {e0}")
        worst_at = {}
        for length in sorted({r[0][2] for r in got}):
            here = [r for r in got if r[0][2] == length]
            worst = max(here, key=lambda r: r[1])
            worst_at[length] = worst[1]
            seeds = sorted({r[0][6] for r in here})
            per_seed = [max(r[1] for r in here if r[0][6] == s) for s in seeds]
            spread = max(per_seed) / min(per_seed) - 1
            held = [r for r in here if row_e0(r) is not None]
            above = [r for r in held if r[1] > row_e0(r)]
            over += above
            detector, modulation, _, coef_set, pre_length, kp, seed, _ = worst[0]
            mark = "  over" if above else "" if held else "  no e0"
            lines.append(f"{level_label(level)} {number:3d} {length:6d} {len(here):6d} {figure(worst[1])} "
                         f"{spread:7.1%} {e0:6.3f} {worst[1] / e0:6.3f}  {detector:8s} {modulation:10s} {kp:2d} "
                         f"{pre_length:4d} {coef_set:3d} {seed:4d}{mark}")
        lengths = sorted(worst_at)
        summary.append(f"# row {number} at {level:g} RMS: longest length with the worst at most e0 there and below: "
                       f"{longest(lengths, worst_at, e0)}, at most {MARGIN} e0: "
                       f"{longest(lengths, worst_at, MARGIN * e0)}")
    return lines + summary, over


def point_table(rows, level):
    """Largest noise-free data-symbol distance of the detectors that the point bound holds.

    The point bound holds the data loop at its reset gains alone.
    """
    limit = MARGIN * expect.SOFT_POINT_BOUND
    reset = regs.Profile().kp_data
    lines = []
    for modulation in MODULATIONS:
        got = [r for r in rows if r[0][0] in POINT_DETECTORS and r[0][1] == modulation and r[0][2] > r[0][4]
               and r[0][5] == reset]
        if not got:
            continue
        lines += [f"# {modulation.upper()} data of {', '.join(d.upper() for d in POINT_DETECTORS)} at KP_DATA "
                  f"{reset}: largest single data-symbol distance",
                  "#  level modulation length points    peak  detector kp  pre set seed"]
        peak_at = {}
        for length in sorted({r[0][2] for r in got}):
            here = [r for r in got if r[0][2] == length]
            worst = max(here, key=lambda r: r[3])
            peak_at[length] = worst[3]
            detector, _, _, coef_set, pre_length, kp, seed, _ = worst[0]
            lines.append(f"{level_label(level)} {modulation:10s} {length:6d} {len(here):6d} {figure(worst[3])}  "
                         f"{detector:8s} {kp:2d} {pre_length:4d} {coef_set:3d} {seed:4d}")
        lines.append(f"# {modulation.upper()} at {level:g} RMS: longest length with the peak at most {limit:g} "
                     f"there and below: {longest(sorted(peak_at), peak_at, limit)}")
    return lines


def rail_table(rows, args, level):
    """Share of the correlator samples at the 8-bit rails per coefficient set, over the swept cases."""
    lines = ["# correlator samples at the rails, mean over bursts and largest burst",
             "#  level set cases    mean     max"]
    for coef_set in args.sets:
        cases = {r[0][1:5] + r[0][6:7]: r[5] for r in rows if r[0][3] == coef_set and r[5] is not None}
        if not cases:
            continue
        shares = list(cases.values())
        lines.append(f"{level_label(level)} {coef_set:3d} {len(shares):5d} {np.mean([s[0] for s in shares]):7.1%} "
                     f"{max(s[1] for s in shares):7.1%}")
    return lines


# =============================================================================
# Main
# =============================================================================


def point_text(point):
    return " ".join(map(str, point[:7])) + f" {point[7]:g}"


def numbers(text):
    return [int(v) for v in text.split(",") if v]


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
    parser.add_argument("--lengths", default=",".join(map(str, LENGTHS)),
                        help="grant lengths of PRE_LENGTH symbols or more")
    parser.add_argument("--short-lengths", default=",".join(map(str, SHORT_LENGTHS)),
                        help="grant lengths swept at every longer PRE_LENGTH")
    parser.add_argument("--seeds", default=",".join(map(str, SEEDS)))
    parser.add_argument("--levels", default=",".join(map(str, LEVELS)), help="burst RMS per axis")
    parser.add_argument("--bursts", type=int, default=32, help="bursts per point")
    parser.add_argument("--all", action="store_true", help="also sweep BPSK data past the row lengths")
    parser.add_argument("--jobs", type=int, default=2, choices=(1, 2))
    parser.add_argument("--build", type=Path, default=ROOT / "build")
    args = parser.parse_args()

    args.detectors = words(args.detectors, DETECTORS, "detector")
    args.modulations = words(args.modulations, MODULATIONS, "modulation")
    args.sets, args.preambles = numbers(args.sets), numbers(args.preambles)
    args.kp_data, args.seeds = numbers(args.kp_data), numbers(args.seeds)
    args.lengths, args.short_lengths = numbers(args.lengths), numbers(args.short_lengths)
    args.levels = [float(v) for v in args.levels.split(",") if v]
    if any(level <= 0 for level in args.levels):
        raise SystemExit("e0_sweep: levels must be positive")

    tasks, skipped = plan(args)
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

    failed = [r for r in rows if r[4] is not None]
    rows = [r for r in rows if r[4] is None]
    report = [f"# {args.bursts} noise-free bursts per point, seeds {','.join(map(str, args.seeds))}, carrier "
              f"offsets within {LARGEST_CFO:g} cycle per symbol, mu at n/{MU_STEPS}",
              f"# sets {','.join(map(str, args.sets))}, PRE_LENGTH {','.join(map(str, args.preambles))}, "
              f"KP_DATA {','.join(map(str, args.kp_data))}, other PROF_LOOP fields at reset, "
              f"{'every point' if args.all else 'points a row holds'}, bursts of "
              f"{','.join(f'{v:g}' for v in args.levels)} RMS per axis",
              f"# {len(rows) + len(failed)} points, {len(failed)} failed, {seconds:.0f} s with {args.jobs} jobs"]
    report += skipped
    report += ["# worst burst RMS over all and per seed, largest data-symbol distance, and the KP_DATA, "
               "PRE_LENGTH, set and seed of the worst"]
    over = []
    for level in args.levels:
        here = [r for r in rows if r[0][7] == level]
        report += detector_table(here, args, level)
        lines, above = row_table(here, level)
        report += lines + point_table(here, level) + rail_table(here, args, level)
        over += above
    report += [f"# over e0 {point_text(r[0])}: {r[1]:.4f}" for r in over]
    report += [f"# failed {point_text(r[0])}: {r[4]}" for r in failed]
    report.append(f"# {'FAIL' if over or failed else 'PASS'}: {len(over)} points over their row's e0, "
                  f"{len(failed)} failed")
    text = "\n".join(report) + "\n"
    print(text, end="")

    detail = ["# detector modulation length set pre_length kp_data seed level worst_rms mean_rms data_peak "
              "rail_mean rail_max"]
    for point, worst, mean, peak, error, rails in sorted(rows + failed, key=lambda r: r[0]):
        figures = "failed" if error else f"{worst:.5f} {mean:.5f} {peak:.5f} {rails[0]:.4f} {rails[1]:.4f}"
        detail.append(f"{point_text(point)} {figures}")
    folder = args.build.resolve() / "e0"
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "sweep.txt").write_text(text)
    (folder / "points.txt").write_text("\n".join(detail) + "\n")
    return 1 if over or failed else 0


if __name__ == "__main__":
    sys.exit(main())
