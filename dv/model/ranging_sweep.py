#!/usr/bin/env python3
# =============================================================================
# ranging_sweep.py
# Ranging RMS of the RTL over several seeds of a case
# =============================================================================
"""Run one ranging case at several seeds through the top level and pool the RMS.

  ranging_sweep.py NAME [--seeds N] [--build DIR] [--jobs J]

Seed s writes the case NAME with make_case.py --seed s, seeds 1 to N, and runs
it with the simulator through dv/run_tests.py.  Each run is checked as
model_ranging is, and the RMS offset error of the RTL and of the float model
on the same samples are pooled over all seeds.  Exits 1 if a run fails to give
its figures, or if the pooled RTL figure is above 0.025 symbol or 1.25 times
the pooled float figure.
"""

import argparse
import re
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import numpy as np  # noqa: E402

import make_case  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
LIMIT_SYMBOL = 0.025
MODEL_RATIO = 1.25
SIM_SEED = 39
TIMEOUT_CYCLES = 3000000
TICKS_PER_SYMBOL = 2

OFFSET_LINE = re.compile(r"offset error over (\d+) reports: mean (-?[\d.]+), rms ([\d.]+) \(1/256 tick\)")


def write_cases(name, seeds, folder):
    rows = []
    for seed in seeds:
        out = folder / f"{name}_seed{seed}"
        case = make_case.make(name, seed)
        case.write(out)
        make_case.write_model_soft(case, out)
        rows.append((seed, out, float(case.keys["model_rms_symbol"])))
    return rows


def run_cases(name, rows, build, jobs):
    lines = []
    for seed, out, _ in rows:
        lines.append(f"model_{name}_seed{seed} req ftr_tb_top dv/tb/ftr_tb.f ftr_top {SIM_SEED} "
                     f"+case={out} +timeout_cycles={TIMEOUT_CYCLES}")
    listing = build / f"{name}.list"
    listing.write_text("\n".join(lines) + "\n")
    command = [sys.executable, "dv/run_tests.py", "--list", str(listing), "--build", str(build / "tests"),
               "--jobs", str(jobs)]
    return subprocess.run(command, cwd=ROOT).returncode


def rtl_figure(log):
    """Reports, RMS offset error in symbols and other errors of a run, or None without a summary.

    The RMS limit of a single seed is left out of the errors, because the pooled figure decides.
    """
    if not log.exists():
        return None
    text = log.read_text(errors="replace")
    match = OFFSET_LINE.search(text)
    if not match:
        return None
    errors = [line for line in text.splitlines()
              if re.match(r"\s*(%?Error|ERROR)", line) and "offset rms above the limit" not in line]
    return int(match.group(1)), float(match.group(3)) / (256 * TICKS_PER_SYMBOL), len(errors)


def main():
    parser = argparse.ArgumentParser(description="Ranging RMS of the RTL over several seeds.")
    parser.add_argument("name", choices=make_case.RANGING_CASES)
    parser.add_argument("--seeds", type=int, default=10)
    parser.add_argument("--build", type=Path, default=ROOT / "build")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    build = args.build.resolve() / "ranging_sweep" / args.name
    build.mkdir(parents=True, exist_ok=True)
    rows = write_cases(args.name, range(1, args.seeds + 1), build / "cases")
    status = run_cases(args.name, rows, build, args.jobs)

    # Per seed, then pooled over equal burst counts
    report = [f"# {args.name}, seeds 1 to {args.seeds}", "# seed reports rtl_rms float_rms ratio other_errors"]
    rtl, model, missing = [], [], False
    for seed, _, float_rms in rows:
        figure = rtl_figure(build / "tests" / f"model_{args.name}_seed{seed}" / "sim.log")
        if figure is None:
            report.append(f"{seed} no scoreboard figure")
            missing = True
            continue
        count, rms, errors = figure
        rtl.append(rms)
        model.append(float_rms)
        report.append(f"{seed} {count} {rms:.5f} {float_rms:.5f} {rms / float_rms:.3f} {errors}")
        missing = missing or errors > 0
    if rtl:
        pooled_rtl = float(np.sqrt(np.mean(np.square(rtl))))
        pooled_model = float(np.sqrt(np.mean(np.square(model))))
        report.append(f"pooled_rtl_rms_symbol {pooled_rtl:.5f} over {len(rtl)} seeds")
        report.append(f"pooled_float_rms_symbol {pooled_model:.5f}")
        report.append(f"pooled_ratio {pooled_rtl / pooled_model:.3f}")
        report.append(f"seed_rtl_rms_range {min(rtl):.5f} to {max(rtl):.5f}")
        if pooled_rtl > LIMIT_SYMBOL or pooled_rtl > MODEL_RATIO * pooled_model:
            report.append(f"FAIL pooled RTL RMS {pooled_rtl:.5f} above {LIMIT_SYMBOL} "
                          f"or {MODEL_RATIO} times the float model")
            missing = True
    text = "\n".join(report) + "\n"
    print(text, end="")
    (build / "sweep.txt").write_text(text)

    # A seed above the limit fails its run, so the runner's status is only printed
    if status:
        print(f"note: run_tests.py exited {status}, see {build / 'tests'}")
    return 1 if missing or not rtl else 0


if __name__ == "__main__":
    sys.exit(main())
