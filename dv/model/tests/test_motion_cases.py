# =============================================================================
# test_motion_cases.py : every motion case builds against the model
# =============================================================================
import glob
import json
import os

import pytest

from ao_model.motion.cases import generate

CASES = sorted(glob.glob(os.path.join(os.path.dirname(__file__), "..", "..", "tests",
                                      "cases", "motion_*.json")))


@pytest.mark.parametrize("path", CASES, ids=[os.path.basename(p) for p in CASES])
def test_case_builds(path, tmp_path):
    with open(path) as handle:
        desc = json.load(handle)
    session = generate(desc, str(tmp_path))
    assert (tmp_path / "script.txt").exists()
    assert session.summary["name"] == desc["name"]


def test_there_are_motion_cases():
    assert len(CASES) >= 10
