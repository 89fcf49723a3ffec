#!/usr/bin/env python3
# =============================================================================
# ranging_bias.py
# Noise-free ranging bias of the RTL per roll-off
# =============================================================================
"""Noise-free ranging bias over mu, from a top-level run of a model case.

  ranging_bias.py CASE_DIR SIM_LOG

Reads the reports that the run printed with +verbose and the case's expected
offsets, and prints per roll-off the mean and largest offset error in symbols
of the RTL and of the float receiver on the same samples.  Exits 1 when a
found burst has no report line in the log.
"""

import re
import sys
from collections import defaultdict
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import check_case  # noqa: E402
from ftr_model import receiver  # noqa: E402

REPORT = re.compile(r"report: channel (\d+) tag (\d+) flags.* offset (-?\d+) ")


def rtl_offsets(log):
    out = {}
    for line in Path(log).read_text(errors="replace").splitlines():
        match = REPORT.search(line)
        if match:
            out[int(match[1]), int(match[2])] = int(match[3])
    return out


def main(folder, log):
    case, expected = check_case.load(folder)
    seen = rtl_offsets(log)
    model = receiver.receive(case)
    errors = defaultdict(lambda: defaultdict(list))
    missing = 0
    for slot in case.slots:
        g = slot.grant
        report = expected[g.channel, g.tag]
        if slot.immediate or not int(report[2], 16) & 1:
            continue
        if (g.channel, g.tag) not in seen:
            print(f"no report line for channel {g.channel} tag {g.tag}")
            missing += 1
            continue
        profile = case.regs.profiles[g.profile]
        rolloff = case.regs.coefficient_sets[profile.coef_set]
        unit = 256 * (1 << profile.k)
        offset = int(report[4])
        errors[rolloff]["rtl"].append((seen[g.channel, g.tag] - offset) / unit)
        errors[rolloff]["model"].append((model[g.tag][1] - offset) / unit)
        errors[rolloff]["mu"].append((offset / 256 / (1 << (profile.k - 1))) % 1)

    print("# noise-free offset error in symbols over mu in [0, 1)")
    columns = ("roll-off", "bursts", "rtl mean", "rtl max", "model mean", "model max")
    print("# " + " ".join(f"{name:>10}" for name in columns))
    for rolloff in sorted(errors):
        rtl = np.array(errors[rolloff]["rtl"])
        flt = np.array(errors[rolloff]["model"])
        print(
            f"bias {rolloff:6.2f} {len(rtl):10d} {rtl.mean():10.4f} {np.abs(rtl).max():10.4f} "
            f"{flt.mean():10.4f} {np.abs(flt).max():10.4f}"
        )
    if missing or not errors:
        print(f"FAIL ranging_bias: {missing} reports missing, {len(errors)} roll-offs measured")
        return 1
    return 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        print(__doc__)
        sys.exit(2)
    sys.exit(main(sys.argv[1], sys.argv[2]))
