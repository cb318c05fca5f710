"""Planted faults of the CI units, each run against the test that catches it"""

import importlib.util
import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[1]

pytestmark = pytest.mark.mutant


def load_runner():
    spec = importlib.util.spec_from_file_location("mns_mutants", ROOT / "scripts" / "mutants.py")
    module = importlib.util.module_from_spec(spec)
    sys.modules[spec.name] = module
    spec.loader.exec_module(module)
    return module


MUTANTS = load_runner()
ROWS = MUTANTS.ci_rows(MUTANTS.TABLE, list(MUTANTS.CI_UNITS))


def test_every_ci_unit_has_mutants():
    units = {row["unit"] for row in ROWS}
    missing = [unit for unit in MUTANTS.CI_UNITS if unit not in units]
    assert not missing, f"no live mutant rows for {missing} in {MUTANTS.TABLE}"


@pytest.mark.parametrize("row", ROWS, ids=[row["id"] for row in ROWS])
def test_mutant_is_killed(row):
    # Run the catching test on one worker, since this test holds one
    print(f"{row['id']} {row['file']}:{row['line']}: {row['new']} against {row['test']}", flush=True)
    outcome = MUTANTS.run_one(row, workers="0")
    print(f"{row['id']}: {outcome}", flush=True)
    assert outcome == "killed", f"{row['id']} {outcome}, see {MUTANTS.WORK / row['id'] / 'pytest.log'}"
