#!/usr/bin/env python3
# =============================================================================
# soft_sweep.py
# Worst soft symbols of the RTL and float receiver
# =============================================================================
"""Soft-symbol error and preamble MER of the RTL and of the float receiver on the same bursts.

  soft_sweep.py [--detectors D,...] [--modulations M,...] [--esn0 DB,...] [--preambles P,...]
                [--coef-sets S,...] [--levels RMS,...] [--seed N] [--bursts B] [--build DIR]

Each detector and modulation gets a case of B bursts (256) on 32 channels at
k = 1, 110 to 120 symbols each, with profile 0 at its reset loop and carrier
gains, coefficient set 0, the reset preamble and the detector's own
DETECTOR_GAIN. Offsets lie within plus or minus 3 symbols, carrier offsets
within plus or minus 2 x 10^-3 cycle per symbol. The case runs on the top
level, which writes every soft symbol it receives, and each burst's largest
data-symbol distance from its point and its RMS distance over all symbols are
set beside the float receiver's own on the same samples (build/soft_sweep,
sweep.txt and bursts.txt). The report's mer of every burst is set beside the
model MER of fields.txt in mer.txt.

Each further Es/N0 (--esn0, 60 dB by default), preamble, coefficient set and
burst level gives its own cases on the same draws. The preamble is the reset
store ("reset") or the ranging test preamble written at store symbol 0
("written"). The level is the bursts' RMS per axis at the channelizer port
(--levels, 4,096 by default), and the noise follows it, so Es/N0 stays the one
named. Every testbench error of a case is counted by the field it concerns.

Exits 1 when a burst of the RTL misses its soft-symbol bound: at 60 dB, 0.1
on every symbol where ZCD, MZCD or MMD track the data and B(N) where ELD or
MELD do, and below 60 dB B(N), each with the grant's own e0. The
verdicts of the runs themselves are only printed, because they also cover the
report fields.
"""

import argparse
import math
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import numpy as np  # noqa: E402

import make_case  # noqa: E402
from ftr_model import burst, expect  # noqa: E402
from ftr_model.case import UNIT_POINT, Arrival, Case  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
DETECTORS = ("zcd", "mzcd", "eld", "meld", "mmd")
MODULATIONS = ("qpsk", "bpsk")
PREAMBLES = ("reset", "written")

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


def case_name(detector, modulation, esn0_db=ESN0_DB, preamble="reset", coef_set=0, level=burst.DEFAULT_RMS):
    name = f"soft_{detector}_{modulation}"
    if esn0_db != ESN0_DB:
        name += f"_{esn0_db:g}db"
    if preamble != "reset":
        name += f"_{preamble}"
    if coef_set:
        name += f"_set{coef_set}"
    if level != burst.DEFAULT_RMS:
        name += f"_{level:g}rms"
    return name


def build(detector, modulation, seed, bursts, esn0_db=ESN0_DB, preamble="reset", coef_set=0,
          level=burst.DEFAULT_RMS):
    # The case scales its noise to the default level, so it is given the Es/N0 of that level
    level_db = 20 * math.log10(level / burst.DEFAULT_RMS)
    name = case_name(detector, modulation, esn0_db, preamble, coef_set, level)
    case = Case(name, seed=seed, esn0_db=esn0_db - level_db)
    case.generator = "dv/model/soft_sweep.py"
    if preamble == "reset":
        case.regs.preamble = None
    case.profile(0, k=1, detector=detector, modulation=modulation, coef_set=coef_set)
    rng = case.rng
    for number in range(bursts):
        channel, slot = number % CHANNELS, number // CHANNELS
        length = int(rng.integers(LENGTHS[0], LENGTHS[1] + 1))
        arrival = Arrival(rng.uniform(-OFFSET_TICKS, OFFSET_TICKS), level_db, phase=rng.uniform(-math.pi, math.pi),
                          cfo=rng.uniform(-CFO, CFO))
        sample = FIRST_SAMPLE + SPACING_SAMPLES * slot
        case.grant(channel, TAG_BASE + number, sample, length, expect.CLASS_DATA, 0, arrivals=[arrival],
                   offer=max(GRANT_LEAD, sample - QUEUED * SPACING_SAMPLES))
    case.build()
    case.esn0_db = esn0_db
    return case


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


def verdict(data, row, esn0_db):
    """Misses of the RTL against the specification's rows at the reset gains."""
    detector, modulation = data
    e0 = expect.soft_e0(detector, modulation, PREAMBLE, row["count"])
    if e0 is None:
        return False
    if esn0_db < expect.SOFT_POINT_ESN0_DB or expect.rms_held(detector, modulation, PREAMBLE, row["count"]):
        return figures(row["rtl"])[2] > expect.soft_rms_bound(esn0_db, row["count"], e0)
    return row["rtl"].max() > expect.SOFT_POINT_BOUND


REPORT_LINE = re.compile(r"^report: channel (\d+) tag (\d+) .* mer (\d+)")


def mer_rows(folder, log):
    """Per burst of fields.txt: channel, tag, model MER, its tolerance and the RTL's mer, in 1/256 dB."""
    reported = {}
    if log.exists():
        for line in log.read_text(errors="replace").splitlines():
            match = REPORT_LINE.match(line)
            if match:
                reported[int(match[1]), int(match[2])] = int(match[3])
    rows = []
    for line in (folder / "fields.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            words = [int(v) for v in line.split()]
            channel, tag, mer, tolerance = words[0], words[1], words[6], words[7]
            rows.append((channel, tag, mer, tolerance, reported.get((channel, tag))))
    return rows


def mer_summary(rows):
    """Checked rows, their misses and the largest gap of the RTL from the model in dB."""
    checked = [r for r in rows if r[3] >= 0 and r[4] is not None]
    misses = sum(abs(r[4] - r[2]) > r[3] for r in checked)
    gap = max(((r[4] - r[2]) / 256 for r in checked), key=abs, default=0.0)
    missing = sum(r[4] is None for r in rows)
    return f"{len(checked):4d} {misses:4d} {gap:+6.2f} {missing:4d}"


def summary(label, data, esn0_db, rows):
    got = [r for r in rows if "rtl" in r and "float" in r]
    if not got:
        return f"{label:29s} no symbols"
    rtl = [figures(r["rtl"]) for r in got]
    model = [figures(r["float"]) for r in got]
    over = [n for n, f in enumerate(rtl) if f[0] > expect.SOFT_POINT_BOUND]
    both = [n for n in over if model[n][0] > expect.SOFT_POINT_BOUND]
    misses = sum(verdict(data, r, esn0_db) for r in got)
    return (f"{label:29s} {len(got):4d} {max(f[0] for f in rtl):7.4f} {max(f[0] for f in model):7.4f} "
            f"{len(over):4d} {sum(f[0] > expect.SOFT_POINT_BOUND for f in model):4d} {len(both):4d} "
            f"{max(f[2] for f in rtl):7.4f} {max(f[2] for f in model):7.4f} "
            f"{max(r['apart'] for r in got):5.0f} {misses:4d}")


ERROR_KINDS = (("offset", " offset "), ("cfo", " cfo "), ("power", " power "), ("flags", " flags "),
               ("model", " from the model's "), ("point", " from ("))


def run_errors(log):
    """Testbench errors of a run by the field they concern, soft RMS and mer left to their own columns."""
    counts = dict.fromkeys([kind for kind, _ in ERROR_KINDS] + ["other"], 0)
    lines = log.read_text(errors="replace").splitlines() if log.exists() else ["ERROR: no log"]
    for line in lines:
        if not line.startswith("ERROR") or " soft RMS " in line or " mer " in line:
            continue
        kind = next((kind for kind, text in ERROR_KINDS if text in line), "other")
        counts[kind] += 1
    return " ".join(f"{count:4d}" for count in counts.values())


def listed(text, kind=str):
    return [kind(word) for word in text.split(",")]


def main():
    parser = argparse.ArgumentParser(description="Soft symbols and preamble MER of the RTL and the float receiver.")
    parser.add_argument("--detectors", default=",".join(DETECTORS))
    parser.add_argument("--modulations", default=",".join(MODULATIONS))
    parser.add_argument("--esn0", default=f"{ESN0_DB:g}", help="Es/N0 values in dB")
    parser.add_argument("--preambles", default="reset", help="reset, written or both")
    parser.add_argument("--coef-sets", default="0", help="coefficient sets of profile 0")
    parser.add_argument("--levels", default=f"{burst.DEFAULT_RMS}", help="burst RMS per axis")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bursts", type=int, default=256)
    parser.add_argument("--build", type=Path, default=ROOT / "build")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    if any(p not in PREAMBLES for p in listed(args.preambles)):
        parser.error(f"preambles are {', '.join(PREAMBLES)}")

    build_dir = args.build.resolve() / "soft_sweep"
    runs = []
    settings = [(esn0_db, preamble, coef_set, level) for level in listed(args.levels, float)
                for esn0_db in listed(args.esn0, float) for preamble in listed(args.preambles)
                for coef_set in listed(args.coef_sets, int)]
    for esn0_db, preamble, coef_set, level in settings:
        for detector in listed(args.detectors):
            for modulation in listed(args.modulations):
                case = build(detector, modulation, args.seed, args.bursts, esn0_db, preamble, coef_set, level)
                folder = build_dir / "cases" / case.name
                case.write(folder)
                make_case.write_model_soft(case, folder)
                label = f"{detector} {modulation} {esn0_db:g} {preamble} {coef_set} {level:g}"
                runs.append((label, case.name, folder, (detector, modulation), esn0_db))

    lines = [f"{name} req ftr_tb_top dv/tb/ftr_tb.f ftr_top {SIM_SEED} +case={folder} +verbose "
             f"+timeout_cycles={TIMEOUT_CYCLES} +symbol_log={build_dir / 'tests' / name / 'rtl_symbols.txt'}"
             for _, name, folder, _, _ in runs]
    listing = build_dir / "sweep.list"
    listing.write_text("\n".join(lines) + "\n")
    subprocess.run([sys.executable, "dv/run_tests.py", "--list", str(listing), "--build", str(build_dir / "tests"),
                    "--jobs", str(args.jobs)], cwd=ROOT)

    report = [f"# {args.bursts} bursts per case, seed {args.seed}, distances on the unit constellation, RTL from "
              "the model in Q2.13, MER gap of the RTL from the model in dB over the checked rows",
              "# detector modulation esn0 preamble set level  bursts worst_rtl worst_float rtl>0.1 float>0.1 both "
              "rms_rtl rms_float rtl_to_float misses  mer_checked mer_misses mer_gap mer_unreported  "
              "errors: offset cfo power flags model point other"]
    detail = ["# case channel tag N rtl_worst rtl_symbol rtl_rms float_worst float_symbol float_rms"]
    mers = ["# case channel tag model_mer mer_tol rtl_mer, 1/256 dB, rtl_mer - for a burst not reported"]
    failed = False
    for label, name, folder, data, esn0_db in runs:
        test = build_dir / "tests" / name
        rows = bursts_of(folder, test / "rtl_symbols.txt")
        fields = mer_rows(folder, test / "sim.log")
        report.append(f"{summary(label, data, esn0_db, rows)}  {mer_summary(fields)}  "
                      f"{run_errors(test / 'sim.log')}")
        for r in rows:
            if "rtl" not in r or "float" not in r:
                failed = True
                continue
            failed = failed or verdict(data, r, esn0_db)
            rtl, model = figures(r["rtl"]), figures(r["float"])
            detail.append(f"{name} {r['channel']} {r['tag']:#06x} {r['count']} {rtl[0]:.4f} {rtl[1]} {rtl[2]:.4f} "
                          f"{model[0]:.4f} {model[1]} {model[2]:.4f}")
        for channel, tag, mer, tolerance, reported in fields:
            mers.append(f"{name} {channel} {tag:#06x} {mer} {tolerance} {'-' if reported is None else reported}")
    text = "\n".join(report) + "\n"
    print(text, end="")
    (build_dir / "sweep.txt").write_text(text)
    (build_dir / "bursts.txt").write_text("\n".join(detail) + "\n")
    (build_dir / "mer.txt").write_text("\n".join(mers) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
