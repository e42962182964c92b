# =============================================================================
# test_sorter_cases.py : every sorter case is written and holds its checks
# =============================================================================
import glob
import json
import os

import pytest

from ao_model.sorter import cases

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..",
                     "tests", "cases")
SOURCES = sorted(glob.glob(os.path.join(CASES, "sorter_*.json")))


@pytest.mark.parametrize("source", SOURCES,
                         ids=[os.path.basename(s)[:-5] for s in SOURCES])
def test_case_is_written(source, tmp_path):
    with open(source) as handle:
        desc = json.load(handle)
    session = cases.generate(desc, str(tmp_path))
    script = (tmp_path / "script.txt").read_text().splitlines()
    assert script[-1] == "end"
    assert session.summary["words_fed"] > 0
