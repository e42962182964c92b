# =============================================================================
# test_accuracy.py : fixed point against the float64 projector
# =============================================================================
import json
import pathlib

import pytest

from ao_model.case import generate


def run_case(tmp_path, **fields):
    desc = dict(name="accuracy", kind="smoke", size="pnr", seed=31,
                events=400, phantom="cylinder")
    desc.update(fields)
    session = generate(desc, str(tmp_path))
    with open(tmp_path / "summary.json") as handle:
        assert json.load(handle)["name"] == "accuracy"
    return session.summary


def test_uniform_cylinder(tmp_path):
    summary = run_case(tmp_path)
    print("forward worst %.3g, image RMS %.3g"
          % (summary["forward_worst_relative"], summary["image_rms_relative"]))
    assert summary["forward_compared"] > 300
    assert summary["forward_worst_relative"] < 2.0 ** -10
    assert summary["image_rms_relative"] < 1e-3


def test_structured_phantom(tmp_path):
    summary = run_case(tmp_path, phantom="structured", seed=32)
    assert summary["forward_worst_relative"] < 2.0 ** -10
    assert summary["image_rms_relative"] < 1e-3


# sorter and motion cases have their own writers and tests
CASES = sorted(p for p in (pathlib.Path(__file__).resolve().parents[2] / "tests" /
                           "cases").glob("*.json")
               if not p.stem.startswith(("sorter_", "motion_")))


def check_script(tmp_path):
    commands = {"reset", "wr", "wr_err", "rd", "rd_err", "mem_wr", "mem_rd",
                "mem_wr_err", "mem_rd_err", "events", "invsens", "expect",
                "wait_events", "wait_out", "wait_state", "wait", "counter",
                "irq", "end", "reset_at", "bg_mem_wr", "bg_mem_rd",
                "wait_bg", "pace", "deposit", "rw", "rw_err", "mem_mix",
                "mem_rw", "contended", "first_offer"}
    lines = (tmp_path / "script.txt").read_text().splitlines()
    assert lines[0].startswith("# case") and lines[1].startswith("reset ")
    assert lines[-1] == "end"
    for line in lines:
        line = line.split("#", 1)[0].split()
        if not line:
            continue
        assert line[0] in commands
        if line[0] in ("events", "invsens", "expect", "mem_wr", "mem_rd",
                       "bg_mem_wr", "bg_mem_rd"):
            name = line[2] if line[0].startswith("bg_") else line[-1]
            data = (tmp_path / name).read_text().splitlines()
            assert data
            width = 32 if line[0] == "events" else 64
            for row in data:
                digits = row.split()[0]
                assert len(digits) == width
                int(digits, 16)
                if line[0] in ("invsens", "expect"):
                    assert row.split()[1] in ("0", "1")


def test_script_contract(tmp_path):
    run_case(tmp_path, events=50)
    check_script(tmp_path)


@pytest.mark.parametrize("path", CASES, ids=[p.stem for p in CASES])
def test_case(tmp_path, path):
    """Every case is written, keeps the script contract and its targets."""
    desc = json.loads(path.read_text())
    assert desc["name"] == path.stem
    if "reduced" in desc:
        # the full-size case is written at its reduced size with few events
        desc.update(desc.pop("reduced"))
        desc["events"] = 500
    summary = generate(desc, str(tmp_path)).summary
    check_script(tmp_path)
    if "forward_worst_relative" in summary:
        print("%s: forward worst %.3g, image RMS %.3g"
              % (path.stem, summary["forward_worst_relative"],
                 summary["image_rms_relative"]))
        assert summary["forward_over_limit"] == 0
        assert summary["forward_worst_relative"] < 2.0 ** -10
        assert summary["image_rms_relative"] < 1e-3


def test_shuffle_uses_smoke_events():
    by_name = {p.stem: json.loads(p.read_text()) for p in CASES}
    smoke, shuffle = by_name["smoke_4lane"], by_name["shuffle_4lane"]
    for key in ("size", "seed", "events", "phantom", "registers", "scanner",
                "phantom_radius"):
        assert smoke.get(key) == shuffle.get(key), key
