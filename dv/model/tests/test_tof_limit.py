# =============================================================================
# test_tof_limit.py : TOF argument reach at the TOF_WINDOW limit
# =============================================================================
import contextlib
import json
import pathlib

import pytest

from ao_model import case
from ao_model import clip_cases as clip
from ao_model import words as wd

CASE = (pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases" /
        "tof_window_limit.json")
FIELD_MAX = 0xFFFFFF
WRAP = 1 << 40


@pytest.fixture(scope="module")
def limit_case(tmp_path_factory):
    """Model of the limit case after its events, and the ends of its lines."""
    desc = json.loads(CASE.read_text())
    folder = tmp_path_factory.mktemp("tof_window_limit")
    session = case.generate(desc, str(folder))
    _, ends = clip.line_tables(desc["lines"])
    return session.model, ends, desc["tofs"]


@contextlib.contextmanager
def settings(model, window, scale):
    saved = dict(model.reg)
    model.reg.update(TOF_WINDOW=window, TOF_SCALE=scale)
    try:
        yield
    finally:
        model.reg.clear()
        model.reg.update(saved)


def line_records(model, line, tofs):
    """Records of one line in both orientations at every TOF bin."""
    records = []
    for word in clip.line_words([line], tofs):
        ends = [wd.field(word, name) for name in (wd.RING_A, wd.INDEX_A,
                                                  wd.RING_B, wd.INDEX_B)]
        tof = wd.signed(wd.field(word, wd.TOF), 10)
        rec = model.setup(*ends, tof, 1 << 20, 0)
        if rec is not None:
            records.append(rec)
    return records


def largest_argument(records):
    return max(abs(a) for rec in records for a in clip.tof_arguments(rec))


def wrapped(argument):
    argument %= WRAP
    return argument - WRAP if argument >= WRAP // 2 else argument


# -----------------------------------------------------------------------------
# At the limit
# -----------------------------------------------------------------------------
def test_case_sits_at_the_limit(limit_case):
    model, _, _ = limit_case
    window, scale = model.reg["TOF_WINDOW"], model.reg["TOF_SCALE"]
    assert window * scale == clip.WINDOW_LIMIT
    assert window <= FIELD_MAX and scale <= FIELD_MAX


def test_arguments_stay_within_reach(limit_case):
    model, ends, tofs = limit_case
    window_units = clip.WINDOW_LIMIT >> 8
    widest = 0
    for line in ends:
        records = line_records(model, line, tofs)
        assert records
        largest = largest_argument(records)
        assert largest < clip.ARGUMENT_REACH
        widest = max(widest, largest)
    # the window edge is passed on a nonempty range
    assert widest > window_units


# -----------------------------------------------------------------------------
# Four times the limit
# -----------------------------------------------------------------------------
def four_times(model):
    """Window four times the limit at the case's TOF_SCALE.

    TOF_WINDOW cannot hold it at this TOF_SCALE, so it is set in the model
    directly. The largest programmable pair is the other setting.
    """
    return 4 * model.reg["TOF_WINDOW"], model.reg["TOF_SCALE"]


@pytest.mark.parametrize("choice", ["window", "fields"])
def test_arguments_pass_reach_beyond_the_limit(limit_case, choice):
    model, ends, tofs = limit_case
    pair = four_times(model) if choice == "window" else (FIELD_MAX, FIELD_MAX)
    assert pair[0] * pair[1] >= 4 * clip.WINDOW_LIMIT - (1 << 25)
    with settings(model, *pair):
        for line in ends:
            assert largest_argument(line_records(model, line, tofs)) >= \
                clip.ARGUMENT_REACH


def test_wrapped_argument_weights_a_far_plane(limit_case):
    # a 40-bit targ at the largest programmable window gives a plane the
    # weight of one near the TOF center
    model, ends, tofs = limit_case
    far = 0
    with settings(model, FIELD_MAX, FIELD_MAX):
        for line in ends:
            for rec in line_records(model, line, tofs):
                for argument in clip.tof_arguments(rec):
                    if not model.tof_weight(argument) and \
                            model.tof_weight(wrapped(argument)):
                        far += 1
    assert far
    for line in ends:
        for rec in line_records(model, line, tofs):
            for argument in clip.tof_arguments(rec):
                assert wrapped(argument) == argument
