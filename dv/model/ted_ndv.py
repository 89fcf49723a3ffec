#!/usr/bin/env python3
# =============================================================================
# ted_ndv.py
# Detector noise files and normalized delay variance
# =============================================================================
"""Normalized delay variance of the timing error detectors.

Setup ("Effective DSP Methods of PSK Feedback Timing Synchronization",
section 3, with QPSK): maximum-length data from 1 + D^6 + D^7 (bits b(2m) on I
and b(2m+1) on Q of symbol m, as in the preamble store), RRC transmit pulse
and the block's 17-tap matched filter at the same roll-off, AWGN at Es/N0,
2 samples per symbol, 4,096 symbols per file and a fixed seed per point.
Input RMS is 2^12 per component, so a QPSK point peaks at about (+-5793,
+-5793) after the matched filter.  The files hold the filtered samples,
sat16((sum c x + 2^13) >> 14), and symbol m is centred on file sample 2m.

The loop is first order at B_L T = 0.01 (gain K = 0.04 / 1.02), decision
directed on every symbol (no preamble), with the cubic Farrow, one symbol of
loop delay and the error divided by the detector's S-curve slope at the
file's roll-off.  It starts on file sample 0, samples before it read as zero,
and the symbol scale is estimated like the detector testbench does, from the
power of the even samples less the noise share.  NDV is the variance of
tau_n / 2 over symbols 512 to 4,095, where tau_n is the loop position of
symbol n minus 2n, in samples.

  ted_ndv.py gen                 write build/model/ted/ and float_ndv.txt
  ted_ndv.py compare <tau_dir>   read tau_<det>_r<rolloff*100>_e<esn0>.txt
"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from ftr_model import burst, ranging, rrc, ted  # noqa: E402

OUT = Path(__file__).resolve().parents[2] / "build" / "model" / "ted"
DETECTORS = ("zcd", "mzcd", "eld", "meld", "mmd")
ROLLOFFS = (0.25, 0.5, 1.0)
ESN0_DB = (0, 5, 10, 15, 20, 25, 30)
SYMBOLS = 4096
SKIP = 512
LEAD = 48
PAD = 16
LOOP_GAIN = 0.04 / 1.02
SEED = 0x7ED
TOLERANCE = 0.10

# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------


def point_name(rolloff, esn0):
    return f"r{round(rolloff * 100)}_e{esn0}"


def samples(rolloff, esn0, seed):
    """Filtered integer samples of one point, complex, from symbol 0's centre."""
    bits = burst.mls_bits(2 * SYMBOLS)
    codes = bits[0::2] | (bits[1::2] << 1)
    n_samples = 2 * SYMBOLS + 2 * LEAD
    rng = np.random.default_rng(seed)
    x = burst.burst_waveform(
        burst.qpsk(codes)[None, :], LEAD - rrc.MF_HALF, n_samples, rolloff, esn0, rng=rng
    )[0]
    i, q = burst.quantize(x)
    y = rrc.mf_apply_int(i + 1j * q, rrc.mf_coefficients(rolloff))
    return y[LEAD : LEAD + 2 * SYMBOLS]


def symbol_scale(y, esn0):
    """Symbol amplitude from the even samples' power less the noise share."""
    power = np.mean(np.abs(y[..., 0::2]) ** 2, axis=-1)
    return np.sqrt(power / (1 + 10 ** (-esn0 / 10)))


def float_tau(y, rolloff, kind, esn0):
    """Loop position minus 2n per symbol, in file samples."""
    y = np.atleast_2d(y)
    scale = symbol_scale(y, np.asarray(esn0, dtype=float))[:, None]
    padded = np.concatenate([np.zeros((y.shape[0], PAD)), y / scale, np.zeros((y.shape[0], PAD))], axis=1)
    slope = ranging.detector_slope(kind, rolloff)
    timing = ted.track(padded, float(PAD), SYMBOLS, kind, slope, LOOP_GAIN)
    return timing - 2 * np.arange(SYMBOLS) - PAD


# ----------------------------------------------------------------------------
# Modes
# ----------------------------------------------------------------------------


def generate():
    OUT.mkdir(parents=True, exist_ok=True)
    streams = {}
    for index, rolloff in enumerate(ROLLOFFS):
        for esn0 in ESN0_DB:
            y = samples(rolloff, esn0, SEED + 100 * index + esn0)
            streams[rolloff, esn0] = y
            lines = [f"{int(v.real)} {int(v.imag)}" for v in y]
            (OUT / f"samples_{point_name(rolloff, esn0)}.txt").write_text("\n".join(lines) + "\n")

    rows = ["# detector rolloff esn0_db ndv_symbol2"]
    for kind in DETECTORS:
        for rolloff in ROLLOFFS:
            block = np.array([streams[rolloff, e] for e in ESN0_DB])
            tau = float_tau(block, rolloff, kind, np.array(ESN0_DB))
            for esn0, value in zip(ESN0_DB, ted.normalized_delay_variance(tau, SKIP)):
                rows.append(f"{kind} {rolloff} {esn0} {value:.6e}")
    (OUT / "float_ndv.txt").write_text("\n".join(rows) + "\n")
    print("\n".join(rows))
    return 0


def read_float():
    table = {}
    for line in (OUT / "float_ndv.txt").read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        kind, rolloff, esn0, value = line.split()
        table[kind, float(rolloff), int(esn0)] = float(value)
    return table


def compare(tau_dir):
    table = read_float()
    misses = 0
    print(f"# {'det':<5} {'point':<9} {'rtl':>12} {'float':>12} {'ratio':>7}")
    for kind in DETECTORS:
        for rolloff in ROLLOFFS:
            for esn0 in ESN0_DB:
                path = Path(tau_dir) / f"tau_{kind}_{point_name(rolloff, esn0)}.txt"
                reference = table[kind, rolloff, esn0]
                if not path.exists():
                    print(f"{kind:<7} {point_name(rolloff, esn0):<9} {'missing':>12} {reference:12.4e} MISS")
                    misses += 1
                    continue
                tau = np.loadtxt(path, comments="#", ndmin=1)
                # Absolute positions are taken back to the symbol grid
                if tau.size > 1 and abs(np.median(np.diff(tau)) - 2) < 0.5:
                    tau = tau - 2 * np.arange(tau.size)
                value = ted.normalized_delay_variance(tau, SKIP) if tau.size > SKIP else np.inf
                ratio = value / reference
                miss = not abs(ratio - 1) <= TOLERANCE
                misses += miss
                mark = "MISS" if miss else ""
                name = point_name(rolloff, esn0)
                print(f"{kind:<7} {name:<9} {value:12.4e} {reference:12.4e} {ratio:7.3f} {mark}")
    total = len(DETECTORS) * len(ROLLOFFS) * len(ESN0_DB)
    print(f"ted_ndv_points {total - misses}/{total} within {TOLERANCE:.0%}")
    return 1 if misses else 0


def main(argv):
    if len(argv) == 2 and argv[1] == "gen":
        return generate()
    if len(argv) == 3 and argv[1] == "compare":
        return compare(argv[2])
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv))
