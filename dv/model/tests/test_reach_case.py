# =============================================================================
# test_reach_case.py
# check_case against the rule at the rate limits
# =============================================================================

import importlib.util
import shutil
from pathlib import Path

import pytest

MODEL = Path(__file__).resolve().parents[1]
CASE = MODEL.parent / "tests" / "cases" / "rate_reach"

spec = importlib.util.spec_from_file_location("check_case", MODEL / "check_case.py")
check_case = importlib.util.module_from_spec(spec)
spec.loader.exec_module(check_case)


def edited(tmp_path, name, old, new):
    folder = tmp_path / CASE.name
    shutil.copytree(CASE, folder)
    path = folder / name
    text = path.read_text()
    assert old in text
    path.write_text(text.replace(old, new))
    return folder


def test_rate_reach_as_written(tmp_path):
    assert check_case.check(edited(tmp_path, "case.txt", "esn0_db", "esn0_db")) == 0


@pytest.mark.parametrize("name, old, new", [
    # Flags of the late burst without the boundary, and of its on-time successor with it
    ("expect.txt", "0 3584 0411 ffff", "0 3584 0401 ffff"),
    ("expect.txt", "0 3584 0411 ffff", "0 3584 0011 ffff"),
    ("expect.txt", "0 3585 0001 ffff", "0 3585 0411 ffff"),
    # A symbol that reads across the limit listed as a point, and one inside listed as zero
    ("symbols.txt", "0 3584 61 0 0 0", "0 3584 61 5793 5793 819"),
    ("symbols.txt", "0 3584 58 -5793 5793 819", "0 3584 58 0 0 0"),
])
def test_check_case_refuses_what_the_rule_forbids(tmp_path, name, old, new):
    assert check_case.check(edited(tmp_path, name, old, new)) == 1


@pytest.mark.parametrize("line", ["0 3584 60 0 0 0", "0 3584 60 5793 5793 819"])
def test_check_case_takes_either_outcome_in_the_band(tmp_path, line):
    # Symbol 60 of the late burst ends one sample short of the limit
    assert check_case.check(edited(tmp_path, "symbols.txt", "0 3584 61 0 0 0", f"{line}\n0 3584 61 0 0 0")) == 0
