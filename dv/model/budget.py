#!/usr/bin/env python3
# =============================================================================
# budget.py
# Float ranging budget and derivative bias table
# =============================================================================
"""Ranging budget of the float model (Es/N0 10 dB, L = 32, roll-off 0.25).

Prints the RMS ranging error over 2,000 bursts at random offsets and carrier
phases on the reset preamble, on random preambles and on the test preamble,
the modified Cramer-Rao bound, and the noise-free bias of each on-time
derivative structure over mu.  Exits 1 if the block estimator's RMS on the
reset or the random preambles is above 0.025 symbol.
"""

import argparse
import contextlib
import io
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from ftr_model import burst, farrow, ranging  # noqa: E402

TARGET = "make model-budget"
LIMIT_SYMBOL = 0.025
ESN0_DB = 10.0
ROLLOFF = 0.25
BURSTS = 2000
PREAMBLE_LENGTH = 32
BIAS_LIMIT = 0.003
MU_POINTS = 64
BLOCK_ESTIMATOR = "block"

# Random preambles, a new one every RANDOM_RUN bursts, and the longer runs that fix the figures
RANDOM_RUN = 20
RANDOM_SEED = 29
LONG_BURSTS = 20000

# ----------------------------------------------------------------------------
# Bounds
# ----------------------------------------------------------------------------


def mcrb_symbol(esn0_db, length, rolloff):
    """Modified CRB of DA timing for raised-cosine pulses, RMS in symbols."""
    xi = 1 / 12 + rolloff**2 * (1 / 4 - 2 / np.pi**2)
    return 1 / np.sqrt(8 * np.pi**2 * xi * length * 10 ** (esn0_db / 10))


def rms(values):
    return float(np.sqrt(np.mean(np.square(values))))


# ----------------------------------------------------------------------------
# Derivative structures
# ----------------------------------------------------------------------------


def structures():
    items = [
        ("cubic Farrow derivative", farrow.Derivative()),
        ("6-point Lagrange derivative", farrow.Derivative(points=6)),
        ("8-point Lagrange derivative", farrow.Derivative(points=8)),
    ]
    for half in (2, 3, 4, 5):
        taps = farrow.central_difference_taps(half)
        items.append((f"FIR{2 * half + 1} + cubic", farrow.Derivative(taps, "cubic")))
        items.append((f"FIR{2 * half + 1} + 6-point Lagrange", farrow.Derivative(taps, "lagrange6")))
    items.append(("FIR5 Q1.14 + 6-point Lagrange", ranging.default_derivative()))
    return items


def bias_table(preamble):
    mus = np.arange(MU_POINTS) / MU_POINTS
    print("# noise-free bias, max |error| over mu in [0,1), symbols (preamble / isolated symbol)")
    print(f"# {'structure':<32} {'span':>8} {'a=0.25':>15} {'a=0.50':>15} {'a=1.00':>15}")
    passing = []
    for name, derivative in structures():
        cells = []
        worst_025 = None
        for rolloff in (0.25, 0.5, 1.0):
            with_preamble = np.abs(ranging.derivative_bias(rolloff, derivative, mus, preamble)).max()
            isolated = np.abs(ranging.derivative_bias(rolloff, derivative, mus)).max()
            cells.append(f"{with_preamble:.4f}/{isolated:.4f}")
            if rolloff == ROLLOFF:
                worst_025 = max(with_preamble, isolated)
        first, last = derivative.span()
        span = f"{first}..{last}"
        print(f"bias {name:<32} {span:>8} {cells[0]:>15} {cells[1]:>15} {cells[2]:>15}")
        if worst_025 < BIAS_LIMIT:
            passing.append((last - first, name, worst_025))
    size, name, worst = min(passing)
    print(f"bias_smallest_structure_under_{BIAS_LIMIT} {name} ({size + 1} samples, {worst:.4f})")
    taps = ", ".join(str(t) for t in ranging.DERIVATIVE_TAPS_Q14)
    print(f"bias_fir5_taps_q14 h1..h2 = {taps} (d[k] = sum h_j (x[k+j] - x[k-j]) >> 14)")


# ----------------------------------------------------------------------------
# Ranging Monte Carlo
# ----------------------------------------------------------------------------


def errors(preamble, config, esn0_db=ESN0_DB, detector="zcd", bursts=BURSTS):
    if preamble is not None:
        return ranging.ranging_errors(bursts, esn0_db, ROLLOFF, preamble, detector, config)

    # Random preambles, each with its own S and C and its own noise
    rng = np.random.default_rng(RANDOM_SEED)
    runs = []
    for number in range(bursts // RANDOM_RUN):
        codes = rng.integers(0, 4, PREAMBLE_LENGTH)
        runs.append(ranging.ranging_errors(RANDOM_RUN, esn0_db, ROLLOFF, codes, detector, config,
                                           seed=RANDOM_SEED + number))
    return np.concatenate(runs)


def run(preamble, config, esn0_db=ESN0_DB, detector="zcd", bursts=BURSTS):
    return rms(errors(preamble, config, esn0_db, detector, bursts))


def random_weights(count):
    rng = np.random.default_rng(RANDOM_SEED)
    weights = []
    for _ in range(count):
        codes = rng.integers(0, 4, PREAMBLE_LENGTH)
        weights.append(ranging.preamble_constants(burst.qpsk(codes), ROLLOFF)[0].mean())
    return np.array(weights)


def main():
    began = time.time()
    bound = mcrb_symbol(ESN0_DB, PREAMBLE_LENGTH, ROLLOFF)
    preambles = [
        ("reset", burst.reset_preamble_store(PREAMBLE_LENGTH)),
        ("random", None),
        ("test", burst.default_preamble(PREAMBLE_LENGTH)),
    ]
    estimators = [
        ("planned", ranging.planned_ranging()),
        ("fixed", ranging.fixed_ranging()),
        ("block", ranging.RangingConfig()),
    ]

    print(f"# Es/N0 {ESN0_DB} dB, L = {PREAMBLE_LENGTH}, roll-off {ROLLOFF}, {BURSTS} bursts")
    print(f"# random: a new preamble every {RANDOM_RUN} bursts, seed {RANDOM_SEED}")
    print(f"ranging_mcrb_symbol {bound:.4f}")
    figures = {}
    for name, preamble in preambles:
        if preamble is None:
            weights = random_weights(BURSTS // RANDOM_RUN)
            print(f"preamble_{name}_timing_weight {weights.mean():.3f} (mean of 1/w {np.mean(1 / weights):.3f})")
            print(f"preamble_{name}_crb_symbol {bound * np.sqrt(np.mean(1 / weights)):.4f}")
        else:
            weights, _ = ranging.preamble_constants(burst.qpsk(preamble), ROLLOFF)
            print(f"# {name} preamble {''.join(str(c) for c in preamble)}")
            print(f"preamble_{name}_timing_weight {weights.mean():.3f}")
            print(f"preamble_{name}_crb_symbol {bound / np.sqrt(weights.mean()):.4f}")
        for estimator, config in estimators:
            figure = run(preamble, config)
            clean = run(preamble, config, None)
            figures[name, estimator] = figure
            print(f"ranging_{estimator}_{name} {figure:.4f} noise_free {clean:.4f}")

    # Longer runs of the block estimator, to a statistical uncertainty near 0.5%
    for name, preamble in preambles[:2]:
        figure = run(preamble, ranging.RangingConfig(), bursts=LONG_BURSTS)
        note = f" (above {LIMIT_SYMBOL})" if figure > LIMIT_SYMBOL else ""
        print(f"ranging_block_{name}_{LONG_BURSTS}_bursts {figure:.4f}{note}")

    # Tracking detectors must not move the estimate
    for detector in ("mzcd", "eld", "meld", "mmd"):
        figure = run(preambles[0][1], estimators[2][1], detector=detector)
        print(f"ranging_block_reset_{detector} {figure:.4f}")

    bias_table(burst.default_preamble(PREAMBLE_LENGTH))
    print(f"# {time.time() - began:.0f} s")

    # Headline is the block's own estimator on the reset and on random preambles
    status = 0
    for name in ("reset", "random", "test"):
        figure = figures[name, BLOCK_ESTIMATOR]
        print(f"ranging_rms_symbol_{name} {figure:.4f} ({TARGET})")
        if name != "test" and figure > LIMIT_SYMBOL:
            print(f"FAIL ranging_rms_symbol_{name} {figure:.4f} above {LIMIT_SYMBOL}")
            status = 1
    return status


def run_logged():
    parser = argparse.ArgumentParser(description="Float ranging budget.")
    parser.add_argument("--build", type=Path, default=Path(__file__).resolve().parents[2] / "build" / "model")
    args = parser.parse_args()

    # Print as it runs and keep a copy in the build folder
    log = io.StringIO()

    class Tee(io.TextIOBase):
        def write(self, text):
            sys.__stdout__.write(text)
            sys.__stdout__.flush()
            return log.write(text)

    with contextlib.redirect_stdout(Tee()):
        status = main()
    args.build.mkdir(parents=True, exist_ok=True)
    (args.build / "budget.txt").write_text(log.getvalue())
    return status


if __name__ == "__main__":
    sys.exit(run_logged())
