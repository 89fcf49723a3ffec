# =============================================================================
# burst.py
# QPSK burst generator for the channelizer stream
# =============================================================================

import numpy as np

from .rrc import SAMPLES_PER_SYMBOL, tx_pulse

FULL_SCALE = 2**15
DEFAULT_RMS = 2**12
PULSE_SPAN_SYMBOLS = 16

# QPSK code {q_negative, i_negative} to unit-magnitude symbol
QPSK_POINTS = np.array([1 + 1j, -1 + 1j, 1 - 1j, -1 - 1j]) / np.sqrt(2)


def qpsk(codes):
    return QPSK_POINTS[np.asarray(codes, dtype=int) & 3]


def points(codes, pre_length, modulation="qpsk"):
    """Unit points of a burst: QPSK over the preamble, then the data modulation.

    BPSK data sends the I sign of its code alone, on the I axis.
    """
    out = qpsk(codes)
    if modulation == "bpsk":
        out[pre_length:] = 1.0 - 2.0 * (np.asarray(codes[pre_length:], dtype=int) & 1)
    return out


def qpsk_codes(symbols):
    symbols = np.asarray(symbols)
    return (np.imag(symbols) < 0).astype(int) * 2 + (np.real(symbols) < 0).astype(int)


# Ranging test preamble: timing weight 1.17, aperiodic sidelobes at most 5.8 of 32
RANGING_PREAMBLE = "32121230120331001033230100002320"


def random_preamble(length=32, seed=52):
    """Pseudo-random QPSK preamble codes from a fixed seed."""
    return np.random.default_rng(seed).integers(0, 4, length)


def default_preamble(length=32):
    return np.array([int(c) for c in RANGING_PREAMBLE[:length]])


def mls_bits(count):
    """Bits of 1 + D^6 + D^7 with the first seven set, b(n) = b(n-6) xor b(n-7)."""
    bits = [1] * 7
    while len(bits) < count:
        bits.append(bits[-6] ^ bits[-7])
    return np.array(bits[:count])


def reset_preamble_store(symbols=1024):
    """Preamble store contents after reset, as QPSK codes {q_negative, i_negative}."""
    bits = mls_bits(2 * symbols)
    return bits[0::2] | (bits[1::2] << 1)


def amplitude_for_rms(rms):
    """Symbol scale giving the stated RMS per component (unit-energy pulse, 2 sps)."""
    return rms * 2.0


def shape(symbols, tau, n_samples, rolloff, span=PULSE_SPAN_SYMBOLS):
    """RRC-shaped symbols with symbol 0 centred on sample tau, one row per burst."""
    symbols = np.atleast_2d(symbols)
    tau = np.broadcast_to(np.asarray(tau, dtype=float), (symbols.shape[0],))
    reach = span * SAMPLES_PER_SYMBOL
    out = np.zeros((symbols.shape[0], n_samples), dtype=complex)
    for row, (values, start) in enumerate(zip(symbols, tau)):
        whole = int(np.floor(start))
        taps = tx_pulse(np.arange(-reach, reach + 2) - (start - whole), rolloff)
        train = np.zeros(SAMPLES_PER_SYMBOL * len(values), dtype=complex)
        train[::SAMPLES_PER_SYMBOL] = values
        wave = np.convolve(train, taps)
        first = whole - reach
        lo, hi = max(first, 0), min(first + len(wave), n_samples)
        if hi > lo:
            out[row, lo:hi] = wave[lo - first : hi - first]
    return out


def burst_waveform(
    symbols,
    tau,
    n_samples,
    rolloff,
    esn0_db=None,
    rms=DEFAULT_RMS,
    cfo=0.0,
    phase=0.0,
    rng=None,
):
    """Float waveform of bursts: timing tau (samples), cfo (cycles per sample), phase (rad)."""
    amplitude = amplitude_for_rms(rms)
    x = amplitude * shape(symbols, tau, n_samples, rolloff)
    k = np.arange(n_samples)[None, :]
    x *= np.exp(1j * (2 * np.pi * np.atleast_1d(cfo)[:, None] * k + np.atleast_1d(phase)[:, None]))
    if esn0_db is not None:
        x += noise(x.shape, amplitude, esn0_db, rng)
    return x


def noise(shape_, amplitude, esn0_db, rng):
    """Complex AWGN for Es/N0 with a unit-energy pulse scaled by amplitude."""
    sigma = amplitude / np.sqrt(10 ** (esn0_db / 10) * 2)
    return sigma * (rng.standard_normal(shape_) + 1j * rng.standard_normal(shape_))


def quantize(x):
    """Round and saturate to signed 16-bit I and Q."""
    i = np.clip(np.round(np.real(x)), -FULL_SCALE, FULL_SCALE - 1).astype(int)
    q = np.clip(np.round(np.imag(x)), -FULL_SCALE, FULL_SCALE - 1).astype(int)
    return i, q
