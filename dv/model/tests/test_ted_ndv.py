# =============================================================================
# test_ted_ndv.py
# Detector noise files and NDV comparison
# =============================================================================

import importlib.util
from pathlib import Path

import numpy as np

from ftr_model import burst

SCRIPT = Path(__file__).resolve().parents[1] / "ted_ndv.py"
spec = importlib.util.spec_from_file_location("ted_ndv", SCRIPT)
ted_ndv = importlib.util.module_from_spec(spec)
spec.loader.exec_module(ted_ndv)


def test_symbol_zero_on_sample_zero():
    y = ted_ndv.samples(0.25, 30, 1)
    assert len(y) == 2 * ted_ndv.SYMBOLS
    bits = burst.mls_bits(8)
    signs = np.sign(y[0:8:2].real), np.sign(y[0:8:2].imag)
    assert list(signs[0]) == [1 - 2 * b for b in bits[0:8:2]]
    assert list(signs[1]) == [1 - 2 * b for b in bits[1:8:2]]
    scale = ted_ndv.symbol_scale(y, 30.0)
    assert abs(scale / (2 * burst.DEFAULT_RMS) - 1) < 0.02


def test_compare_accepts_float_and_flags_miss(tmp_path, monkeypatch):
    out = tmp_path / "ted"
    out.mkdir()
    monkeypatch.setattr(ted_ndv, "OUT", out)
    monkeypatch.setattr(ted_ndv, "DETECTORS", ("zcd",))
    monkeypatch.setattr(ted_ndv, "ROLLOFFS", (0.5,))
    monkeypatch.setattr(ted_ndv, "ESN0_DB", (20,))
    assert ted_ndv.generate() == 0

    y = np.loadtxt(out / "samples_r50_e20.txt")
    tau = ted_ndv.float_tau((y[:, 0] + 1j * y[:, 1])[None, :], 0.5, "zcd", 20)[0]
    rtl = tmp_path / "rtl"
    rtl.mkdir()

    # Absolute positions are accepted as well as offsets
    np.savetxt(rtl / "tau_zcd_r50_e20.txt", tau + 2 * np.arange(tau.size), fmt="%.9f")
    assert ted_ndv.compare(rtl) == 0

    np.savetxt(rtl / "tau_zcd_r50_e20.txt", 1.2 * tau, fmt="%.9f")
    assert ted_ndv.compare(rtl) == 1
