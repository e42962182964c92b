# =============================================================================
# test_ratio_check.py : compare of the ratio unit's inputs
# =============================================================================
import pytest

from ao_model import ratio_check as rc


def expected_file(tmp_path, segments):
    lines = []
    for kind, entries in segments:
        lines.append("segment " + kind)
        for fsum, forward in entries:
            lines.append("%012x 100000 000000 10000 10 400 %r" % (fsum, forward))
    path = tmp_path / "expected.txt"
    path.write_text("\n".join(lines) + "\n")
    return str(path)


def observed_file(tmp_path, segments):
    lines = []
    for entries in segments:
        lines.append("reset")
        lines += ["%012x 100000 000000 10000" % fsum for fsum in entries]
    path = tmp_path / "observed.txt"
    path.write_text("\n".join(lines) + "\n")
    return str(path)


def run(tmp_path, expected, observed):
    return rc.compare(rc.read_expected(expected_file(tmp_path, expected)),
                      rc.read_observed(observed_file(tmp_path, observed)))


# A unit forward sum at IMG_FRAC 10 and a length of one
ONE = 1 << 34


def test_equal_sets_pass(tmp_path):
    figures = run(tmp_path, [("exact", [(ONE, 1.0), (2 * ONE, 2.0)])],
                  [[2 * ONE, ONE]])
    assert figures["compared"] == 2 and figures["worst"] == 0.0


def test_missing_event_fails_exact_only(tmp_path):
    with pytest.raises(rc.RatioError):
        run(tmp_path, [("exact", [(ONE, 1.0), (2 * ONE, 2.0)])], [[ONE]])
    run(tmp_path, [("partial", [(ONE, 1.0), (2 * ONE, 2.0)]),
                   ("exact", [])], [[ONE], []])


def test_unknown_event_fails(tmp_path):
    with pytest.raises(rc.RatioError):
        run(tmp_path, [("exact", [(ONE, 1.0)])], [[ONE + 1]])


def test_reset_count_must_match(tmp_path):
    with pytest.raises(rc.RatioError):
        run(tmp_path, [("exact", [])], [[], []])


def test_forward_error_over_limit_fails(tmp_path):
    with pytest.raises(rc.RatioError):
        run(tmp_path, [("exact", [(ONE, 1.0 + 2.0 ** -9)])], [[ONE]])


def test_below_floor_is_not_compared(tmp_path):
    figures = run(tmp_path, [("exact", [(1 << 20, 2.0 ** -18)])], [[1 << 20]])
    assert figures["compared"] == 0 and figures["events"] == 1


def test_missing_log_fails(tmp_path):
    expected = expected_file(tmp_path, [("exact", [])])
    assert rc.main([expected, str(tmp_path / "absent.txt")]) == 1
