#!/usr/bin/env python3
# =============================================================================
# latency_sweep.py
# Report latency swept over arrival positions
# =============================================================================

import argparse
import math
import re
import sys
from dataclasses import dataclass
from pathlib import Path

import load_cases
from load_cases import ROOT
from ftr_model.case import Case

# =============================================================================
# Shapes
# =============================================================================

EDGE_SAMPLES = 2
EDGE_PHASES = (0.0, 0.125, 0.375, 0.625, 0.875)
MIDDLE_PHASES = (0.0, 0.375)
LAST_MARGIN = 0.5
TAG_POSITIONS = 256
SEED_BASE = 8000
SIM_SEED = 52
TIMEOUT_MARGIN_CYCLES = 200_000
GENERATOR = "dv/tb/latency_sweep.py"

# At k >= 3 a grant starts SLOW_LEAD_MINISLOTS later, so that it is taken
# before its window opens.
SLOW_LEAD_MINISLOTS = 32
SLOW_GAP_SYMBOLS = 16
SLOW_WINDOW = 4
SLOW_SHAPES = (  # k, PRE_LENGTH, length, between instants in the middle
    (3, 64, 36, True),
    (3, 64, 60, True),
    (3, 48, 40, True),
    (3, 32, 40, True),
    (3, 32, 64, True),
    (4, 64, 36, False),
    (5, 64, 36, False),
    (6, 64, 36, False),
    (4, 32, 40, False),
    (5, 32, 40, False),
    (6, 32, 40, False),
    (3, 64, 41, True),
    (3, 64, 48, True),
)


@dataclass
class Shape:
    name: str
    k: int
    pre_length: int
    length: int
    window: int
    channels: tuple
    between: bool = True

    def lane_load(self):
        return 1 if len(self.channels) == 1 else load_cases.LANE_CHANNELS_MAX


def shapes():
    table = []
    for length in load_cases.LATENCY_LENGTHS:
        for window in load_cases.LATENCY_WINDOWS:
            for where, channels in (("one", (0,)), ("lane", load_cases.LANE_CHANNELS)):
                table.append(Shape(f"sweep_{where}_{length}_w{window}", 1, 32, length, window,
                                   channels))
    for k, pre_length, length, between in SLOW_SHAPES:
        table.append(Shape(f"sweep_k{k}_p{pre_length}_{length}_w{SLOW_WINDOW}", k, pre_length,
                           length, SLOW_WINDOW, (0,), between))
    return table


def positions(window, between=True):
    """Arrival positions in samples from the window centre, the first at the centre.

    An arrival on a sample instant is counted from the sample 8 after it, one
    earlier than an arrival just past it, so every sample is tried on its
    instant. Between instants four phases are tried on the first and last two
    samples of the window and one on the others, or none without between.
    Phases of half a sample are left out, because an arrival there can lie
    exactly on a limit of out of window, where the flag is a tie.
    """
    edge = 2 * window
    last = edge - LAST_MARGIN
    chosen = [0.0]
    for sample in range(-edge, edge):
        on_edge = sample < -edge + EDGE_SAMPLES or sample >= edge - EDGE_SAMPLES
        phases = EDGE_PHASES if on_edge else MIDDLE_PHASES if between else (0.0,)
        chosen += [sample + phase for phase in phases if sample + phase < last]
    return chosen


# =============================================================================
# Cases
# =============================================================================


def build(shape, seed):
    case = Case(shape.name, seed=seed, generator=GENERATOR)
    case.profile(0, k=shape.k, pre_length=shape.pre_length, window_pre=shape.window,
                 window_post=shape.window)
    for channel in shape.channels:
        case.channel(channel)

    period = 1 << (shape.k - 1)
    symbol_ticks = 2 * period
    gap = load_cases.LATENCY_GAP_SYMBOLS if shape.k <= 2 else SLOW_GAP_SYMBOLS
    spacing = math.ceil((shape.length + gap + 2 * shape.window) * symbol_ticks
                        / load_cases.MINISLOT_TICKS)
    minislot = load_cases.first_minislot(case, shape.channels[0])
    if shape.k >= 3:
        minislot += SLOW_LEAD_MINISLOTS << (shape.k - 3)

    places = positions(shape.window, shape.between)
    if len(places) > TAG_POSITIONS:
        raise ValueError(f"{shape.name} has more positions than its tags can hold")
    for n, place in enumerate(places):
        for channel in shape.channels:
            load_cases.add_grant(case, channel, (channel << 8) | n, minislot, shape.length, 0,
                                 place * period, case.rng.uniform(-math.pi, math.pi))
        minislot += spacing
    case.lane_load = shape.lane_load()
    return case.build()


def write(out):
    lines = [f"# {GENERATOR}, every run judged by its table"]
    for number, shape in enumerate(shapes()):
        case = build(shape, SEED_BASE + number)
        folder = out / "cases" / shape.name
        case.write(folder)
        load_cases.write_expect(case, folder)
        ends = [load_cases.last_sample_cycle(case, slot) for slot in case.slots]
        timeout = max(ends) + TIMEOUT_MARGIN_CYCLES
        lines.append(f"{shape.name} known ftr_tb_top dv/tb/ftr_tb.f ftr_top {SIM_SEED} "
                     f"+case={folder.resolve()} +timeout_cycles={timeout} +verbose")
        print(f"wrote {folder} ({len(case.slots)} grants)")
    (out / "sweep.list").write_text("\n".join(lines) + "\n")


# =============================================================================
# Table
# =============================================================================

REPORT = re.compile(r"report: channel (\d+) tag (\d+) .* latency (-?\d+) allowed (-?\d+)$")
LATE = re.compile(r"scoreboard: channel \d+ tag \d+ report in case cycle \d+, due by \d+")
SUMMARY = re.compile(r"scoreboard: (\d+) reports,")


def expected_reports(folder):
    rows = [line for line in (folder / "expect.txt").read_text().splitlines()
            if line.strip() and not line.startswith("#")]
    if any(len(row.split()) != 9 for row in rows):
        raise ValueError(f"{folder}: a report without a latency bound")
    return len(rows)


def read_run(shape, out):
    """Latency and allowance of every report, or the reason the run can't be used."""
    log = out / "runs" / shape.name / "sim.log"
    if not log.exists():
        return None, "no log"
    text = log.read_text(errors="replace").splitlines()
    reports = []
    errors = late = 0
    summary = None
    for line in text:
        match = REPORT.match(line)
        if match:
            reports.append(tuple(int(value) for value in match.groups()))
        if line.startswith("ERROR:") or line.startswith("FATAL"):
            errors += 1
            late += bool(LATE.search(line))
        match = SUMMARY.match(line)
        if match:
            summary = int(match.group(1))
    count = expected_reports(out / "cases" / shape.name)
    if count != len(positions(shape.window, shape.between)) * len(shape.channels):
        return None, "case written with other positions"
    if errors != late:
        return None, f"{errors - late} errors other than late reports"
    if summary != count or len(reports) != count:
        return None, f"{len(reports)} reports of {count}"
    ending = f"PASS {shape.name}" if late == 0 else f"FAIL {shape.name} {late} errors"
    if ending not in text:
        return None, "no end line"
    return reports, ""


def table(out):
    broken = missed = 0
    print(f"{'shape':28} {'k':>2} {'pre':>4} {'ch':>3} {'pos':>4} {'worst':>6} {'at':>8} {'off':>6} "
          f"{'512':>4} {'spec':>5} {'late':>5} {'margin':>7}")
    for shape in shapes():
        reports, reason = read_run(shape, out)
        if reports is None:
            broken += 1
            print(f"{shape.name:28} run can't be used: {reason}")
            continue
        places = positions(shape.window, shape.between)
        place = [places[tag & 0xFF] for _, tag, _, _ in reports]
        latency = [report[2] for report in reports]
        worst = max(range(len(reports)), key=lambda n: (latency[n], -place[n]))
        between = max(latency[n] for n in range(len(reports)) if place[n] != math.floor(place[n]))
        late = sum(report[2] > report[3] for report in reports)
        margin = min(report[3] - report[2] for report in reports)
        missed += late > 0
        print(f"{shape.name:28} {shape.k:2d} {shape.pre_length:4d} {len(shape.channels):3d} "
              f"{len(places):4d} {latency[worst]:6d} {place[worst]:+8.3f} {between:6d} "
              f"{'yes' if latency[worst] <= load_cases.REPORT_LIMIT else 'no':>4} "
              f"{'yes' if not late else 'no':>5} {late:5d} {margin:7d}")
    print("worst: cycles from the burst's last sample to its report, at: its arrival in samples from "
          "the window centre")
    print("off: worst of the arrivals off the sample instants, spec: every report within the report "
          "latency table")
    print("late: reports past that table, margin: least cycles to spare")
    if broken:
        print(f"FAIL latency sweep: {broken} runs can't be used")
    elif missed:
        print(f"FAIL latency sweep: {missed} shapes miss the report latency table")
    return 1 if broken or missed else 0


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser(description="Report latency swept over arrival positions.")
    parser.add_argument("step", choices=("write", "table"))
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "sweep")
    options = parser.parse_args()
    if options.step == "write":
        write(options.out)
        return 0
    return table(options.out)


if __name__ == "__main__":
    sys.exit(main())
