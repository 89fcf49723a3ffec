# =============================================================================
# ted.py
# Timing error detectors on normalized interpolants
# =============================================================================

import numpy as np

DETECTORS = ("zcd", "mzcd", "eld", "meld", "mmd", "mld")


def decide(y):
    """Hard QPSK decision as per-axis signs (+-1 +-1j)."""
    return np.where(np.real(y) >= 0, 1.0, -1.0) + 1j * np.where(np.imag(y) >= 0, 1.0, -1.0)


def _axes(z):
    return np.real(z), np.imag(z)


def mzcd_table(previous, current):
    """Weight and mean per axis from the two decisions (+-1)."""
    weight = (previous - current) / 2
    mean = (previous + current) / 2
    return weight, mean


class Detector:
    """Per-symbol error of one detector, in the detector's own units.

    Interpolants are normalized so that each axis of a symbol is +-1.
    ELD and MELD return the error of the previous symbol, because they need
    the mid-symbol point that follows it.
    """

    def __init__(self, kind, bursts):
        self.kind = kind
        zero = np.zeros(bursts, dtype=complex)
        self.prev_dec = zero.copy()
        self.prev2_dec = zero.copy()
        self.prev_on = zero.copy()
        self.prev_mid = zero.copy()
        self.count = 0

    def error(self, on, mid, derivative, dec, q_axis=True):
        """Error of this symbol, from the I axis alone where q_axis is False (BPSK data)."""
        kind = self.kind
        values = (on, mid, derivative, dec, self.prev_dec, self.prev2_dec, self.prev_on, self.prev_mid)
        if not q_axis:
            values = tuple(np.real(v) + 0j for v in values)
        on_, mid_, der_, dec_, prev_dec, prev2_dec, prev_on, prev_mid = values
        if kind == "zcd":
            e = np.real(np.conj(prev_dec - dec_) * mid_)
        elif kind == "mzcd":
            e = 0.0
            for y, p, c in zip(_axes(mid_), _axes(prev_dec), _axes(dec_)):
                weight, mean = mzcd_table(p, c)
                e = e + weight * (y - mean)
        elif kind == "eld":
            e = np.real(np.conj(prev_dec) * (mid_ - prev_mid))
        elif kind == "meld":
            e = 0.0
            for y, ym, p, c2, c in zip(
                _axes(mid_), _axes(prev_mid), _axes(prev_dec), _axes(prev2_dec), _axes(dec_)
            ):
                e = e + np.where(c2 == c, p * (y - ym), 0.0)
        elif kind == "mmd":
            e = np.real(np.conj(prev_dec) * on_ - np.conj(dec_) * prev_on)
        elif kind == "mld":
            e = np.real(np.conj(dec_) * der_)
        else:
            raise ValueError(kind)

        # No history on the first symbol
        if self.count == 0 and kind != "mld":
            e = np.zeros_like(np.real(on))

        self.prev2_dec = self.prev_dec
        self.prev_dec = dec
        self.prev_on = on
        self.prev_mid = mid
        self.count += 1
        return np.asarray(e, dtype=float)


# ----------------------------------------------------------------------------
# Decision-directed tracking loop on a filtered stream
# ----------------------------------------------------------------------------


def track(y, start, n_symbols, kind, slope, kp, ki=0.0):
    """Loop position t_n per symbol, with hard decisions on every symbol.

    y holds filtered samples scaled so that a unit symbol peaks at 1.  The
    error is divided by the detector's S-curve slope, so the loop reads in
    samples, and the next symbol uses the correction of this one.
    """
    from . import farrow

    y = np.atleast_2d(y)
    bursts = y.shape[0]
    det = Detector(kind, bursts)
    t = np.full(bursts, float(start)) if np.ndim(start) == 0 else np.asarray(start, dtype=float)
    integral = np.zeros(bursts)
    timing = np.zeros((bursts, n_symbols))
    for n in range(n_symbols):
        timing[:, n] = t
        on = farrow.interpolate(y, t) * np.sqrt(2)
        mid = farrow.interpolate(y, t - 1) * np.sqrt(2)
        error = det.error(on, mid, 0.0, decide(on)) / slope
        integral = np.clip(integral + ki * error, -0.5, 0.5)
        t = t + 2 - np.clip(kp * error + integral, -(1 - 2.0**-24), 1 - 2.0**-24)
    return timing


def normalized_delay_variance(tau, skip):
    """Variance of the timing estimate in symbols, tau in samples, after skip symbols."""
    return np.var(np.asarray(tau, dtype=float)[..., skip:] / 2, axis=-1)
