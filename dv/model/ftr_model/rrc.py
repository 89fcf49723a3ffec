# =============================================================================
# rrc.py
# Root-raised-cosine pulses and matched-filter coefficients
# =============================================================================

import numpy as np

SAMPLES_PER_SYMBOL = 2
MF_TAPS = 17
MF_HALF = MF_TAPS // 2
COEF_FRAC_BITS = 14
COEF_MAX = 2**15 - 1
COEF_MIN = -(2**15)


def rrc(t, rolloff):
    """Unit-energy RRC pulse at time t in symbols (continuous)."""
    t = np.asarray(t, dtype=float)
    a = rolloff
    out = np.empty_like(t)
    zero = np.abs(t) < 1e-9
    edge = np.abs(1.0 - (4.0 * a * t) ** 2) < 1e-7
    rest = ~(zero | edge)
    out[zero] = 1.0 - a + 4.0 * a / np.pi
    if a > 0:
        out[edge] = (a / np.sqrt(2.0)) * (
            (1 + 2 / np.pi) * np.sin(np.pi / (4 * a)) + (1 - 2 / np.pi) * np.cos(np.pi / (4 * a))
        )
    tr = t[rest]
    num = np.sin(np.pi * tr * (1 - a)) + 4 * a * tr * np.cos(np.pi * tr * (1 + a))
    out[rest] = num / (np.pi * tr * (1 - (4 * a * tr) ** 2))
    return out


def tx_pulse(t_samples, rolloff):
    """Transmit pulse at 2 samples per symbol with unit energy over the sample grid."""
    return rrc(np.asarray(t_samples, dtype=float) / SAMPLES_PER_SYMBOL, rolloff) / np.sqrt(
        SAMPLES_PER_SYMBOL
    )


def mf_float(rolloff):
    """Unquantized 17-tap MF, unit energy, so a unit symbol peaks near 1.0 at the output."""
    taps = rrc(np.arange(-MF_HALF, MF_HALF + 1) / SAMPLES_PER_SYMBOL, rolloff)
    return taps / np.sqrt(np.sum(taps**2))


def mf_coefficients(rolloff):
    """The 9 unique Q1.14 coefficients, centre tap first."""
    taps = np.round(mf_float(rolloff)[MF_HALF:] * 2**COEF_FRAC_BITS)
    return np.clip(taps, COEF_MIN, COEF_MAX).astype(int)


def mf_taps(coefficients):
    """All 17 taps from the 9 unique coefficients."""
    c = np.asarray(coefficients, dtype=int)
    return np.concatenate([c[:0:-1], c])


def mf_apply_int(x, coefficients):
    """Bit-level MF on one complex int stream: (sum c*x + 2^13) >> 14, saturated to 16 bits."""
    taps = mf_taps(coefficients)
    half = 1 << (COEF_FRAC_BITS - 1)
    out = []
    for part in (np.real(x), np.imag(x)):
        acc = np.convolve(part.astype(np.int64), taps.astype(np.int64))[: len(x)]
        out.append(np.clip((acc + half) >> COEF_FRAC_BITS, -(2**15), 2**15 - 1))
    return out[0] + 1j * out[1]


def mf_apply_float(x, coefficients):
    """Float MF with the quantized taps, aligned like the hardware (8-sample delay)."""
    taps = mf_taps(coefficients) / 2**COEF_FRAC_BITS
    x = np.atleast_2d(x)
    out = np.zeros(x.shape, dtype=complex)
    n = x.shape[-1]
    for j, c in enumerate(taps):
        out[..., j:] += c * x[..., : n - j]
    return out


def combined_pulse(t_samples, rolloff, coefficients=None):
    """Transmit RRC followed by the 17-tap MF, centred on 0 (MF delay removed)."""
    if coefficients is None:
        coefficients = mf_coefficients(rolloff)
    taps = mf_taps(coefficients) / 2**COEF_FRAC_BITS
    t = np.asarray(t_samples, dtype=float)
    out = np.zeros_like(t)
    for j, c in zip(range(-MF_HALF, MF_HALF + 1), taps):
        out += c * tx_pulse(t - j, rolloff)
    return out


def pulse_curvature(rolloff, coefficients=None, step=1e-3):
    """Second derivative over value of the combined pulse at its peak, per sample^2."""
    t = np.array([-step, 0.0, step])
    p = combined_pulse(t, rolloff, coefficients)
    return (p[0] - 2 * p[1] + p[2]) / step**2 / p[1]
