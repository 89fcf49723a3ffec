# =============================================================================
# test_case.py
# Case generator, expected reports and register image
# =============================================================================

import importlib.util
from pathlib import Path

import numpy as np
import pytest

from ftr_model import burst, expect, ranging, receiver, regs
from ftr_model.case import Arrival, Case
from ftr_model.regs import Profile

SCRIPT = Path(__file__).resolve().parents[1] / "make_case.py"
spec = importlib.util.spec_from_file_location("make_case", SCRIPT)
make_case = importlib.util.module_from_spec(spec)
spec.loader.exec_module(make_case)


SMALL_CASES = sorted(set(make_case.CASES) - set(make_case.RANGING_CASES))


@pytest.mark.parametrize("name", SMALL_CASES)
def test_float_receiver_meets_expected_reports(name):
    case = make_case.make(name)
    seen = receiver.receive(case)
    for report in case.reports():
        if report.tag not in seen:
            assert report.symbols == 0 and not report.flags & expect.FOUND
            continue
        found, offset = seen[report.tag]
        assert found == bool(report.flags & expect.FOUND), hex(report.tag)
        if found:
            assert abs(offset - report.offset) <= report.tolerance, hex(report.tag)


@pytest.mark.parametrize("name", SMALL_CASES)
def test_stream_rules(name):
    case = make_case.make(name)
    cycles = [beat[0] for beat in case.beats]
    assert cycles == sorted(cycles) and len(set(cycles)) == len(cycles)
    assert min(cycles) >= 0
    first = {}
    for beat in case.beats:
        first.setdefault(beat[1], beat)
    for slot in case.slots:
        if slot.grant.channel in case.silent:
            continue
        assert first[slot.grant.channel][4] == 1, "first beat of a channel carries sync"
        assert slot.grant.cycle > first[slot.grant.channel][0]


@pytest.mark.parametrize("name", ["ranging", "ranging_random"])
def test_ranging_case_meets_budget(name):
    case = make_case.make(name)
    assert len(case.slots) == 2000
    assert all(r.flags == expect.FOUND for r in case.reports())
    assert float(case.keys["model_rms_symbol"]) <= 0.025

    # Grants ahead of the bursts stay well inside the 16-entry queue
    for slot in case.slots:
        g = slot.grant
        cycles = case.beat_cycles[g.channel]
        ahead = [
            s
            for s in case.slots
            if s.grant.channel == g.channel
            and s.grant.cycle <= g.cycle
            and cycles[min(int(s.span[1]) + 2 * s.grant.length, len(cycles) - 1)] > g.cycle
        ]
        assert len(ahead) <= 12


def test_reset_ranging_case_leaves_the_profile_and_store_at_reset():
    case = Case("ranging_reset")
    make_case.ranging_reset(case)
    assert {slot.grant.profile for slot in case.slots} == {0}
    addresses = [address for address, _ in case.regs.writes()]
    assert not [a for a in addresses if regs.PROFILE_BASE <= a < regs.PREAMBLE_BASE + 0x100]
    assert list(case.regs.preamble_codes(case.regs.profiles[0])) == list(burst.reset_preamble_store(32))


def test_profile_left_at_reset_must_hold_its_reset_values():
    image = regs.RegisterImage(profiles={0: Profile(detector="mmd")}, reset_profiles={0})
    with pytest.raises(ValueError):
        image.writes()
    image = regs.RegisterImage(coefficient_sets={0: 0.5}, reset_coefficients=True)
    with pytest.raises(ValueError):
        image.writes()


def test_random_ranging_case_gives_each_profile_its_own_preamble():
    case = Case("ranging_random")
    make_case.ranging_random(case)
    profiles = case.regs.profiles
    preambles = {tuple(case.regs.preamble_codes(profile)) for profile in profiles.values()}
    assert len(profiles) == len(preambles) == 16
    counts = np.bincount([slot.grant.profile for slot in case.slots])
    assert list(counts) == [125] * 16

    # Each profile carries the constants of its own preamble
    written = dict(case.regs.writes())
    for number, profile in profiles.items():
        reference = burst.qpsk(case.regs.preamble_codes(profile))
        constants = ranging.profile_constants("zcd", 0.25, reference)
        base = regs.PROFILE_BASE + regs.PROFILE_STRIDE * number
        assert written[base + regs.PROF_RANGING] == constants.words()[1]
        assert written[base + regs.PROF_PREAMBLE] == 32 * number | 32 << 16


def test_case_files(tmp_path):
    case = make_case.make("one_k1")
    case.write(tmp_path)
    for name in ("case.txt", "regs.txt", "samples.txt", "grants.txt", "expect.txt", "symbols.txt"):
        text = (tmp_path / name).read_text()
        assert text.startswith("# dv/model/make_case.py one_k1")
    rows = [line.split() for line in (tmp_path / "expect.txt").read_text().splitlines() if line[0] != "#"]
    assert [int(r[1]) for r in rows] == [0x101, 0x102]
    assert all(r[2] == "0001" and r[3] == "ffff" and r[6] == "64" for r in rows)
    symbols = [line for line in (tmp_path / "symbols.txt").read_text().splitlines() if line[0] != "#"]
    assert len(symbols) == 128


def test_immediate_flags():
    case = make_case.make("immediate")
    flags = {r.tag: r.flags for r in case.reports()}
    assert flags == {
        0x701: expect.FOUND,
        0x702: expect.INVALID,
        0x703: expect.INVALID,
        0x704: expect.UNANCHORED,
        0x705: expect.LATE,
        0x706: expect.EARLY,
        0x707: expect.FOUND,
    }


def test_window_start_behind_the_timestamp_but_searchable_is_not_late():
    # At k = 6 a window start 10 samples behind the write index is about 320 ticks behind the
    # timestamp, inside the 62 samples that the late limit at rate planning allows.
    case = Case("planning", seed=1, esn0_db=30.0)
    case.profile(0, k=6)
    slot = case.grant(0, 0x901, 400, 64, expect.CLASS_DATA, 0)
    case.place()
    slot.offer = slot.span[0] + 10
    assert case.immediate(slot, case.regs.profiles[0]) == 0


def test_window_start_far_behind_the_timestamp_is_late():
    case = Case("planning", seed=1, esn0_db=30.0)
    case.profile(0, k=6)
    slot = case.grant(0, 0x902, 400, 64, expect.CLASS_DATA, 0)
    case.place()
    slot.offer = slot.span[0] + 200
    assert case.immediate(slot, case.regs.profiles[0]) == expect.LATE


def opening_case(horizon, offer):
    case = Case("opening", seed=1, esn0_db=30.0)
    case.profile(0, k=1)
    case.regs.horizon = horizon
    case.channel(0, latency=100.0, calibration=127 * 256)
    slot = case.grant(0, 0x903, 1000, 64, expect.CLASS_DATA, 0, offer=offer)
    case.place()
    return slot


def test_first_position_beyond_the_horizon_at_the_offer_is_not_early():
    # 732 samples ahead at the offer, but the window opens 256 ticks before its start, when the
    # first position lies 256 + calibration + latency + 8 samples ahead
    slot = opening_case(600, 450)
    assert slot.immediate == 0 and not slot.head_early


def test_first_position_beyond_the_horizon_at_the_window_opening_is_early():
    slot = opening_case(300, 740)
    assert slot.immediate == expect.EARLY and slot.head_early


def test_window_inside_its_predecessors_window_is_late():
    # B's window lies inside A's initial-ranging window and opens at A's close
    case = Case("overlap", seed=1, esn0_db=30.0)
    case.profile(0, k=1)
    case.profile(1, k=1, coef_set=1)
    first = case.grant(0, 0x911, 2400, 64, expect.CLASS_INITIAL, 0, ir_window=1024,
                       arrivals=[Arrival(-300.4, phase=0.2)])
    inside = case.grant(0, 0x912, 3000, 64, expect.CLASS_DATA, 1)
    after = case.grant(0, 0x913, 5000, 64, expect.CLASS_DATA, 0, arrivals=[Arrival(-1.3)])
    case.build()
    assert inside.span[0] == first.span[1]
    assert inside.head_late and not inside.head_early
    reports = {r.tag: r for r in case.reports()}
    assert reports[0x911].flags == expect.FOUND
    assert reports[0x912].flags == expect.LATE and reports[0x912].symbols == 0
    assert reports[0x913].flags == expect.FOUND

    # Late only at the head, so the grant keeps its boundary
    assert inside.boundary is not None and after.boundary is not None


def test_window_wholly_before_its_predecessors_end_is_late():
    case = Case("overlap", seed=1, esn0_db=30.0)
    case.profile(0, k=1)
    case.grant(0, 0x921, 1000, 64, expect.CLASS_DATA, 0)
    case.grant(0, 0x922, 900, 64, expect.CLASS_DATA, 0)
    case.place()
    assert [slot.immediate for slot in case.slots] == [0, expect.LATE]


def test_data_window_without_a_position_has_no_energy():
    case = Case("no_position", seed=1, esn0_db=30.0)
    case.profile(0, k=1, window_pre=0, window_post=0)
    slot = case.grant(0, 0x931, 400, 64, expect.CLASS_DATA, 0, arrivals=[Arrival(0.0)])
    case.build()
    assert slot.span[0] == slot.span[1] and slot.immediate == 0
    (report,) = case.reports()
    assert report.flags == expect.NO_ENERGY and report.symbols == 64


def test_invalid_and_empty_reports():
    profile = Profile()
    bad = expect.Grant(0, 0, 7, 0, 64, expect.CLASS_RESERVED, 0)
    assert expect.report(bad, profile, 32).flags == expect.INVALID
    assert expect.report(bad, profile, 32).symbols == 0
    empty = expect.Grant(0, 0, 8, 0, 64, expect.CLASS_DATA, 0)
    report = expect.report(empty, profile, 32, (100, 116), [])
    assert report.flags == 0 and report.symbols == 64


@pytest.mark.parametrize("length, pre_length, found", [(8, 32, False), (24, 32, True), (64, 16, False), (64, 28, True)])
def test_short_correlation_against_peak_threshold(length, pre_length, found):
    profile = Profile(pre_length=pre_length)
    g = expect.Grant(0, 0, 9, 0, length, expect.CLASS_DATA, 0)
    report = expect.report(g, profile, 32, (100, 116), [(108.3, 1.0, 0.3)])
    assert report.flags == (expect.FOUND if found else 0)
    assert report.symbols == length


@pytest.mark.parametrize("length, pre_length", [(16, 32), (64, 23)])
def test_correlation_near_peak_threshold_is_refused(length, pre_length):
    g = expect.Grant(0, 0, 9, 0, length, expect.CLASS_DATA, 0)
    with pytest.raises(ValueError):
        expect.report(g, Profile(pre_length=pre_length), 32, (100, 116), [(108.3, 1.0, 0.3)])


def test_edge_and_saturation():
    profile = Profile()
    g = expect.Grant(0, 0, 9, 0, 64, expect.CLASS_INITIAL, 0, 1024)
    edge = expect.report(g, profile, 32, (100, 116), [(100.2, 1.0, -8.0)], k=1)
    assert edge.flags == expect.FOUND | expect.OUT_OF_WINDOW
    far = expect.report(g, profile, 32, (0, 5000), [(2500.0, 1.0, 40000.0)], k=6)
    assert far.flags & expect.OUT_OF_WINDOW and far.offset == (1 << 23) - 1


def test_preamble_wraps_at_the_store_end():
    image = regs.RegisterImage()
    store = image.store()
    codes = image.preamble_codes(Profile(pre_offset=1000, pre_length=64))
    assert len(codes) == 64
    assert np.array_equal(codes[:24], store[1000:])
    assert np.array_equal(codes[24:], store[:40])

    # A case sends the wrapped preamble, and its float receiver finds it
    case = Case("store_wrap")
    case.profile(0, k=1, pre_offset=1000, pre_length=64)
    case.grant(0, 1, 200, 96, expect.CLASS_DATA, 0, arrivals=[Arrival(0.7)])
    case.build()
    store = case.regs.store()
    sent = case.slots[0].arrivals[0].codes[:64]
    assert np.array_equal(sent, np.concatenate([store[1000:], store[:40]]))
    found, offset = receiver.receive(case)[1]
    assert found and abs(offset - case.reports()[0].offset) <= case.reports()[0].tolerance


def test_profile_reset_words():
    words = dict(Profile().words())
    assert words[regs.PROF_PREAMBLE] == 0x00200000
    assert words[regs.PROF_WINDOW] == 0x00000404
    assert words[regs.PROF_DETECT] == 0x80800100
    assert words[regs.PROF_LOOP] == 0x00009573
    assert words[regs.PROF_CARRIER] == 0x00000083

    # Constants of the reset profile with the reset preamble store
    constants = dict(regs.RegisterImage().constant_words(Profile()))
    assert constants[regs.PROF_GAINS] == 0x551F4A5C
    assert constants[regs.PROF_RANGING] == 0xFDDE067A
    assert constants[regs.PROF_START] == 0xFDDE067A


@pytest.mark.parametrize(
    "detector, coef_set, gains, ranging",
    [("mmd", 1, 0x4D20715C, 0xFE4F069C), ("meld", 2, 0x38288A61, 0xFF7C06EB)],
)
def test_profile_constant_words(detector, coef_set, gains, ranging):
    image = regs.RegisterImage(coefficient_sets={0: 0.25, 1: 0.5, 2: 1.0, 3: 0.25})
    words = dict(image.constant_words(Profile(detector=detector, coef_set=coef_set)))
    assert words == {regs.PROF_GAINS: gains, regs.PROF_RANGING: ranging, regs.PROF_START: ranging}


@pytest.mark.parametrize("length", [2, 32, 33])
def test_start_constants_equal_ranging_constants_up_to_33_symbols(length):
    words = dict(regs.RegisterImage().constant_words(Profile(pre_length=length)))
    assert words[regs.PROF_START] == words[regs.PROF_RANGING]


@pytest.mark.parametrize("length", [34, 64, 256])
def test_start_constants_sum_the_first_32_symbols(length):
    profile = Profile(pre_length=length)
    words = dict(regs.RegisterImage().constant_words(profile))
    reference = burst.qpsk(burst.reset_preamble_store()[:length])
    weights, offsets = ranging.preamble_constants(reference, 0.25, ranging.RANGING_SKIP)
    slope = words[regs.PROF_START] & 0xFFFF
    offset = (words[regs.PROF_START] >> 16) - ((words[regs.PROF_START] >> 15) & 0x10000)
    assert slope == round(64 * weights[:32].sum())
    assert offset == round(1024 * offsets[:32].sum())
    assert words[regs.PROF_START] != words[regs.PROF_RANGING]


def test_register_image_order_and_jump():
    image = regs.RegisterImage(jump=-(5 << 16))
    image.profiles[3] = Profile(k=4, detector="mmd", coef_set=2)
    image.coefficient_sets = {1: 0.5}
    writes = image.writes()
    assert writes[0] == (regs.CTRL, 0)
    assert (0x0C40, 13169) in writes
    assert (0x08C0, 4 | 1 << 4 | 4 << 8 | 2 << 12) in writes
    assert (0x08E0, dict(image.constant_words(image.profiles[3]))[regs.PROF_START]) in writes
    assert writes[-3:] == [(regs.JUMP_LO, 0xFFFB0000), (regs.JUMP_HI, 0xFFFF), (regs.JUMP_CMD, 1)]


def test_preamble_store_writes():
    image = regs.RegisterImage(preamble=np.array([3, 2, 1, 0] * 8))
    writes = dict(image.writes())
    assert writes[regs.PREAMBLE_BASE] == int("00011011" * 4, 2)
    assert writes[regs.PREAMBLE_BASE + 4] == int("00011011" * 4, 2)
    assert regs.PREAMBLE_BASE + 8 not in writes


CASES_DIR = Path(__file__).resolve().parents[2] / "tests" / "cases"
spec_check = importlib.util.spec_from_file_location("check_case", SCRIPT.parent / "check_case.py")
check_case = importlib.util.module_from_spec(spec_check)
spec_check.loader.exec_module(check_case)


def has_timed_writes(folder):
    events = CASES_DIR / folder / "events.txt"
    return events.exists() and any(line.split()[1:2] == ["write"] for line in events.read_text().splitlines())


# The float receiver takes its registers from regs.txt only, so a case that rewrites registers
# during the run is left out here. Its expectations are built per grant by dv/tb/hand_cases.py.
@pytest.mark.parametrize("folder", [p.name for p in sorted(CASES_DIR.iterdir())
                                    if (p / "case.txt").exists() and not has_timed_writes(p.name)])
def test_committed_case_agrees_with_float_receiver(folder):
    assert check_case.check(CASES_DIR / folder) == 0


def test_cases_left_out_of_the_float_receiver():
    left_out = sorted(p.name for p in CASES_DIR.iterdir() if (p / "case.txt").exists() and has_timed_writes(p.name))
    assert left_out == ["holdover_other", "holdover_other_1", "holdover_other_view", "profile_snapshot",
                        "store_snapshot"]


@pytest.mark.parametrize("folder", sorted(p.name for p in CASES_DIR.glob("model_*")))
def test_model_case_soft_symbols_within_bound(folder):
    case, _ = check_case.load(CASES_DIR / folder)
    soft = {}
    receiver.receive(case, symbols=soft)
    if check_case.point_bound_applies(CASES_DIR / folder):
        misses, compared = check_case.soft_symbol_misses(CASES_DIR / folder, soft)
        assert not misses, f"{len(misses)} of {compared}"
    misses, bursts = check_case.soft_burst_misses(CASES_DIR / folder, soft)
    assert not misses, f"{len(misses)} of {len(bursts)} bursts"


def test_sixty_db_cases_repeat_their_stimulus():
    # Only the noise level differs from the 30 dB case, and the symbol tolerances that follow from it
    def lines(path):
        text = [line for line in path.read_text().splitlines() if not line.startswith("#")]
        return [" ".join(line.split()[:5]) for line in text] if path.name == "symbols.txt" else text

    for folder in CASES_DIR.glob("*_60db"):
        base = CASES_DIR / folder.name[: -len("_60db")]
        for name in ("grants.txt", "expect.txt", "symbols.txt", "regs.txt"):
            assert lines(folder / name) == lines(base / name)
        assert check_case.keys(folder / "case.txt")["esn0_db"] == "60.0"
        assert check_case.keys(base / "case.txt")["seed"] == check_case.keys(folder / "case.txt")["seed"]


@pytest.mark.parametrize("folder", sorted(p.name for p in CASES_DIR.glob("model_*")))
def test_model_case_writes_profile_constants(folder):
    path = CASES_DIR / folder / "regs.txt"
    written = {int(r[0], 16): int(r[1], 16) for r in check_case.rows(path)}
    image = check_case.register_image(path)
    profiles = {
        (address - regs.PROFILE_BASE) // regs.PROFILE_STRIDE
        for address in written
        if regs.PROFILE_BASE <= address < regs.COEF_BASE
    }
    assert profiles
    for number in profiles:
        base = regs.PROFILE_BASE + regs.PROFILE_STRIDE * number
        for offset, value in image.constant_words(image.profiles[number]):
            assert written.get(base + offset) == value, (number, hex(offset))


def test_minislot_after_a_jump_is_placed_in_the_jumped_scale():
    jumps = [(20000, 2048.0)]
    ts_start = 1 << 24
    instant = ts_start + 20000 / 37.5
    assert check_case.timeline_start(instant - 100, jumps, ts_start, 8) == instant - 100
    assert check_case.timeline_start(instant + 2048 + 100, jumps, ts_start, 8) == instant + 100


def test_grant_with_its_window_open_keeps_its_place_across_a_backward_jump():
    jumps = [(30000, -4096.0)]
    ts_start = 1 << 24
    instant = ts_start + 30000 / 37.5
    assert check_case.timeline_start(instant + 96, jumps, ts_start, 8) == instant + 96
    assert check_case.timeline_start(instant - 160, jumps, ts_start, 8) == instant - 160
    assert check_case.timeline_start(instant + 600, jumps, ts_start, 8) == instant + 4696


@pytest.mark.parametrize("length", [1, 2, 16, 31])
def test_grants_shorter_than_the_preamble(length):
    case = Case("short")
    case.profile(0, k=1)
    case.grant(0, 1, 200, length, expect.CLASS_DATA, 0)
    case.grant(1, 2, 200, length, expect.CLASS_DATA, 0, arrivals=[Arrival(1.3)])
    case.build()
    seen = receiver.receive(case, fields=True)
    assert set(seen) == {1, 2}
    assert all(np.isfinite(value) for result in seen.values() for value in result[2:])


def test_grant_accepted_after_a_backward_jump_is_read_in_the_new_scale():
    jumps = [(30000, -512.0)]
    ts_start = 1 << 24
    instant = ts_start + 30000 / 37.5
    assert check_case.timeline_start(instant + 100, jumps, ts_start, 8, accepted=31000) == instant + 612
    assert check_case.timeline_start(instant + 100, jumps, ts_start, 8, accepted=29000) == instant + 100
