#!/usr/bin/env python3
# =============================================================================
# soft_sweep.py
# Worst soft symbols of the RTL and float receiver
# =============================================================================
"""Soft-symbol error of the RTL and of the float receiver on the same 60 dB bursts.

  soft_sweep.py [--detectors D,...] [--modulations M,...] [--seed N] [--bursts B] [--build DIR]

Each detector and modulation gets a case of B bursts (256) on 32 channels at
k = 1, 110 to 120 symbols each, with profile 0 at its reset loop and carrier
gains, coefficient set 0, the reset preamble and the detector's own
DETECTOR_GAIN. Offsets lie within plus or minus 3 symbols, carrier offsets
within plus or minus 2 x 10^-3 cycle per symbol. The case runs on the top
level, which writes every soft symbol it receives, and each burst's largest
data-symbol distance from its point and its RMS distance over all symbols are
set beside the float receiver's own on the same samples (build/soft_sweep,
sweep.txt and bursts.txt).

Exits 1 when a burst of the RTL misses its bound at 60 dB: 0.1 on every
symbol where ZCD, MZCD or MMD track the data, B(N) with e0 = 0.05 where ELD
or MELD do. The verdicts of the runs themselves are only printed, because they
also cover the report fields.
"""

import argparse
import math
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import numpy as np  # noqa: E402

import make_case  # noqa: E402
from ftr_model import expect  # noqa: E402
from ftr_model.case import UNIT_POINT, Arrival, Case  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
DETECTORS = ("zcd", "mzcd", "eld", "meld", "mmd")
MODULATIONS = ("qpsk", "bpsk")

CHANNELS = 32
SPACING_SAMPLES = 300
FIRST_SAMPLE = 150
LENGTHS = (110, 120)
CFO = 2e-3
OFFSET_TICKS = 6.0
ESN0_DB = 60.0
PREAMBLE = 32
SIM_SEED = 57
TIMEOUT_CYCLES = 2000000
TAG_BASE = 0xC000

# Grants offered ahead of their slot, well inside the 16-deep queue
QUEUED = 8
GRANT_LEAD = 2


def build(detector, modulation, seed, bursts):
    case = Case(f"soft_{detector}_{modulation}", seed=seed, esn0_db=ESN0_DB)
    case.generator = "dv/model/soft_sweep.py"
    case.regs.preamble = None
    case.profile(0, k=1, detector=detector, modulation=modulation)
    rng = case.rng
    for number in range(bursts):
        channel, slot = number % CHANNELS, number // CHANNELS
        length = int(rng.integers(LENGTHS[0], LENGTHS[1] + 1))
        arrival = Arrival(rng.uniform(-OFFSET_TICKS, OFFSET_TICKS), phase=rng.uniform(-math.pi, math.pi),
                          cfo=rng.uniform(-CFO, CFO))
        sample = FIRST_SAMPLE + SPACING_SAMPLES * slot
        case.grant(channel, TAG_BASE + number, sample, length, expect.CLASS_DATA, 0, arrivals=[arrival],
                   offer=max(GRANT_LEAD, sample - QUEUED * SPACING_SAMPLES))
    return case.build()


def table(path, columns):
    """Rows of a case file as integer tuples, keyed by channel, tag and symbol."""
    out = {}
    for line in Path(path).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            words = [int(v) for v in line.split()[:columns]]
            out[tuple(words[:3])] = complex(words[3], words[4])
    return out


def bursts_of(folder, log):
    """Per burst: the distances of its symbols from their points, of the RTL and the float receiver."""
    scale = math.sqrt(2) * UNIT_POINT
    points = table(folder / "symbols.txt", 5)
    model = table(folder / "model_symbols.txt", 5)
    rtl = table(log, 5) if log.exists() else {}
    grouped = {}
    for key, point in points.items():
        grouped.setdefault(key[:2], []).append((key[2], point))
    rows = []
    for (channel, tag), items in sorted(grouped.items()):
        items.sort()
        row = dict(channel=channel, tag=tag, count=len(items))
        for name, values in (("rtl", rtl), ("float", model)):
            keys = [(channel, tag, n) for n, _ in items]
            if all(key in values for key in keys):
                row[name] = np.array([abs(values[key] - point) / scale for key, (_, point) in zip(keys, items)])
        if "rtl" in row and "float" in row:
            row["apart"] = max(abs(rtl[channel, tag, n] - model[channel, tag, n]) for n, _ in items)
        rows.append(row)
    return rows


def figures(distance):
    """Largest data-symbol distance, its symbol, and the RMS over the burst."""
    data = distance[PREAMBLE:]
    return float(data.max()), int(np.argmax(data)) + PREAMBLE, float(np.sqrt(np.mean(distance**2)))


def verdict(detector, row):
    """Misses of the RTL against the specification's rows at 60 dB and the reset gains."""
    if detector in expect.WIDE_DETECTORS:
        rms = figures(row["rtl"])[2]
        return rms > expect.soft_rms_bound(ESN0_DB, row["count"], expect.SOFT_E0_WIDE)
    return row["rtl"].max() > expect.SOFT_POINT_BOUND


def summary(label, detector, rows):
    got = [r for r in rows if "rtl" in r and "float" in r]
    if not got:
        return f"{label:11s} no symbols"
    rtl = [figures(r["rtl"]) for r in got]
    model = [figures(r["float"]) for r in got]
    over = [n for n, f in enumerate(rtl) if f[0] > expect.SOFT_POINT_BOUND]
    both = [n for n in over if model[n][0] > expect.SOFT_POINT_BOUND]
    misses = sum(verdict(detector, r) for r in got)
    return (f"{label:11s} {len(got):4d} {max(f[0] for f in rtl):7.4f} {max(f[0] for f in model):7.4f} "
            f"{len(over):4d} {sum(f[0] > expect.SOFT_POINT_BOUND for f in model):4d} {len(both):4d} "
            f"{max(f[2] for f in rtl):7.4f} {max(f[2] for f in model):7.4f} "
            f"{max(r['apart'] for r in got):5.0f} {misses:4d}")


def main():
    parser = argparse.ArgumentParser(description="Soft symbols of the RTL and the float receiver at 60 dB.")
    parser.add_argument("--detectors", default=",".join(DETECTORS))
    parser.add_argument("--modulations", default=",".join(MODULATIONS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bursts", type=int, default=256)
    parser.add_argument("--build", type=Path, default=ROOT / "build")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    build_dir = args.build.resolve() / "soft_sweep"
    runs = []
    for detector in args.detectors.split(","):
        for modulation in args.modulations.split(","):
            case = build(detector, modulation, args.seed, args.bursts)
            folder = build_dir / "cases" / case.name
            case.write(folder)
            make_case.write_model_soft(case, folder)
            runs.append((f"{detector} {modulation}", case.name, folder))

    lines = [f"{name} req ftr_tb_top dv/tb/ftr_tb.f ftr_top {SIM_SEED} +case={folder} "
             f"+timeout_cycles={TIMEOUT_CYCLES} +symbol_log={build_dir / 'tests' / name / 'rtl_symbols.txt'}"
             for _, name, folder in runs]
    listing = build_dir / "sweep.list"
    listing.write_text("\n".join(lines) + "\n")
    subprocess.run([sys.executable, "dv/run_tests.py", "--list", str(listing), "--build", str(build_dir / "tests"),
                    "--jobs", str(args.jobs)], cwd=ROOT)

    report = [f"# {args.bursts} bursts per case, seed {args.seed}, Es/N0 {ESN0_DB} dB, distances on the unit "
              "constellation, RTL from the model in Q2.13",
              "# case      bursts worst_rtl worst_float rtl>0.1 float>0.1 both rms_rtl rms_float "
              "rtl_to_float misses"]
    detail = ["# case channel tag N rtl_worst rtl_symbol rtl_rms float_worst float_symbol float_rms"]
    failed = False
    for label, name, folder in runs:
        rows = bursts_of(folder, build_dir / "tests" / name / "rtl_symbols.txt")
        detector = label.split()[0]
        report.append(summary(label, detector, rows))
        for r in rows:
            if "rtl" not in r or "float" not in r:
                failed = True
                continue
            failed = failed or verdict(detector, r)
            rtl, model = figures(r["rtl"]), figures(r["float"])
            detail.append(f"{name} {r['channel']} {r['tag']:#06x} {r['count']} {rtl[0]:.4f} {rtl[1]} {rtl[2]:.4f} "
                          f"{model[0]:.4f} {model[1]} {model[2]:.4f}")
    text = "\n".join(report) + "\n"
    print(text, end="")
    (build_dir / "sweep.txt").write_text(text)
    (build_dir / "bursts.txt").write_text("\n".join(detail) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
