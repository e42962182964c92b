# =============================================================================
# test_faults.py : robustness stream construction
# =============================================================================
import numpy as np

from ao_model import case
from ao_model import words as wd

REGS = dict(RING_COUNT=24, CRYSTALS_PER_RING=256, NEAR_MIN=64, TOF_LIMIT=300,
            GATE_MASK=0x0FF0)


def clean_words(count, rng):
    words = []
    for _ in range(count):
        index = int(rng.integers(256))
        words.append(wd.event_word(int(rng.integers(24)), index,
                                   int(rng.integers(24)), (index + 128) % 256,
                                   int(rng.integers(-300, 301)), 1 << 20, 0,
                                   gate=5))
    return words


def test_crc_faults_flip_one_to_three_bits():
    rng = np.random.default_rng(1)
    word = wd.with_seq(clean_words(1, rng)[0], 9)
    for _ in range(500):
        bad = case.crc_fault(word, rng)
        assert 1 <= bin(bad ^ word).count("1") <= 3
        assert not wd.crc_ok(bad)


def test_faulted_stream_numbering():
    rng = np.random.default_rng(2)
    clean = clean_words(400, rng)
    faulted, kept, injected, seq = case.faulted_stream(clean, REGS, rng, 0.05,
                                                       250)
    assert len(faulted) == len(kept) + sum(injected.values())
    for kind, count in injected.items():
        assert count >= 0.05 * len(faulted), kind
    expected = 250
    previous_stale = False
    for word in faulted:
        count = wd.field(word, wd.SEQ)
        if wd.crc_ok(word) and (count - expected) & 0xFF >= 128:
            behind = (expected - count) & 0xFF
            assert 1 <= behind <= 127
            assert not previous_stale
            previous_stale = True
            continue
        previous_stale = False
        if wd.crc_ok(word):
            assert count == expected & 0xFF
        expected += 1
    assert expected & 0xFF == seq
    assert [wd.field(w, wd.SEQ) for w in kept] != \
        [(250 + k) & 0xFF for k in range(len(kept))]


def test_sens_has_no_tof_class():
    assert "TOF" not in case.reject_classes(True)
    assert len(case.reject_classes(False)) == 7
