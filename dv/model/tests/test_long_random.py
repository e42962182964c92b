# =============================================================================
# test_long_random.py : long random case and its faulted link
# =============================================================================
import json

import numpy as np
import pytest

from ao_model import case as cs
from ao_model import gen_case
from ao_model import geometry as geo
from ao_model import long_random as lr
from ao_model import transaction as tm
from ao_model import words as wd

REGS = dict(RING_COUNT=24, CRYSTALS_PER_RING=256, NEAR_MIN=40, TOF_LIMIT=350,
            GATE_MASK=0x0FF0, RESYNC_LENGTH=3)
RATES = {kind: 0.04 for kind in cs.REJECT_CLASSES}


def clean_words(count, rng):
    words = []
    for _ in range(count):
        index = int(rng.integers(256))
        words.append(wd.event_word(int(rng.integers(24)), index,
                                   int(rng.integers(24)), (index + 128) % 256,
                                   int(rng.integers(-300, 301)), 1 << 20, 0,
                                   gate=int(rng.integers(4, 12))))
    return words


def screen_model():
    model = tm.Model(geo.Size("pnr"))
    for name, value in REGS.items():
        model.write_reg(tm.REG[name], value)
    return model


def screened(model, words):
    return [model.screen(word) for word in words]


# -----------------------------------------------------------------------------
# Link
# -----------------------------------------------------------------------------
def test_every_injection_is_counted_in_its_class():
    rng = np.random.default_rng(5)
    link = lr.Link(REGS, rng, RATES, 0.01, 0.005, 200)
    model = screen_model()
    kept = []
    for fresh, count in ((True, 600), (False, 700)):
        faulted, clean = link.chunk(clean_words(count, rng), fresh)
        results = screened(model, faulted)
        kept += clean
        assert results.count("event") + results.count("time") == len(clean)
    for kind, count in link.injected.items():
        assert count > 0, kind
        assert model.counters[tm.CNT["REJECT_" + kind]] == count, kind
    assert link.resyncs > 0 and link.lost > 0
    assert model.counters[tm.CNT["RESYNCS"]] == link.resyncs
    assert model.counters[tm.CNT["WORDS_LOST"]] == link.lost
    assert model.counters[tm.CNT["WORDS_RECEIVED"]] == link.words
    assert model.counters[tm.CNT["TIME_MARKS"]] == link.resyncs


def test_fresh_chunk_seeds_with_its_first_word():
    rng = np.random.default_rng(6)
    link = lr.Link(REGS, rng, {kind: 0.1 for kind in cs.REJECT_CLASSES},
                   0.3, 0.0, 17)
    words = clean_words(50, rng)
    faulted, _ = link.chunk(words, True)
    assert faulted[0] == wd.with_seq(words[0], 17)


def test_resync_run_ends_in_order():
    rng = np.random.default_rng(7)
    link = lr.Link(REGS, rng, {kind: 0.0 for kind in cs.REJECT_CLASSES},
                   0.0, 0.2, 3)
    model = screen_model()
    faulted, kept = link.chunk(clean_words(300, rng), True)
    results = screened(model, faulted)
    assert results.count("STALE") == REGS["RESYNC_LENGTH"] * link.resyncs
    assert results.count("time") == link.resyncs
    assert model.counters[tm.CNT["WORDS_LOST"]] == 0
    assert len(kept) == 300 + link.resyncs


def test_split_sizes_add_up():
    rng = np.random.default_rng(8)
    for parts in (3, 4, 5):
        sizes = lr.split_sizes(rng, 20000, parts)
        assert sum(sizes) == 20000 and min(sizes) > 20000 // parts // 3


def test_gate_mask_leaves_open_and_closed_gates():
    rng = np.random.default_rng(9)
    for _ in range(200):
        mask = lr.random_gate_mask(rng)
        assert 2 <= bin(mask).count("1") <= 15


# -----------------------------------------------------------------------------
# Floor
# -----------------------------------------------------------------------------
def test_floor_covers_the_precision_bound():
    model = screen_model()
    model.write_reg(tm.REG["IMG_FRAC"], 10)
    model.image = [512] * model.size.nvox
    word = wd.event_word(0, 0, 0, 128, 0, 1 << 20, 0)
    floor = lr.floor_for(model, [word])
    bound = lr.LENGTH_MAX * lr.PRECISION * 32 * 0.5
    assert bound * 2 ** 20 <= floor < bound * 2 ** 20 + 1
    model.image[5] = 65535
    # every image at IMG_FRAC 10 fits for factors up to 1.25, not up to 15
    lr.floor_for(model, [wd.put(word, wd.MULT, 5 << 18)])
    with pytest.raises(cs.CaseError):
        lr.floor_for(model, [wd.put(word, wd.MULT, 15 << 20)])


# -----------------------------------------------------------------------------
# Case
# -----------------------------------------------------------------------------
DESC = dict(name="long_random", kind="long_random", size="pnr", lanes=4,
            build="recon", seed=4, events=600, subsets=3, max_subsets=4,
            resync_rate=0.005, gap_rate=0.01)


def test_small_case(tmp_path):
    session = cs.generate(dict(DESC), str(tmp_path))
    summary = session.summary
    subsets = len(summary["subsets"])
    assert 3 <= subsets <= 4 and summary["sweeps"] == subsets
    assert sum(s["events"] for s in summary["subsets"]) == 600
    assert summary["accepted"] == 600
    assert all(count > 0 for count in summary["injected"].values())
    lines = (tmp_path / "script.txt").read_text().splitlines()
    commands = [line.split()[0] for line in lines
                if line and not line.startswith("#")]
    assert commands.count("pace") == len(summary["pacing"]) >= 2 * subsets
    assert commands.count("expect") == subsets
    reads = [line.split() for line in lines if line.startswith("mem_rd ")]
    image_reads = [r for r in reads if r[1] == "0"]
    acc_reads = [r for r in reads if r[1] == "%x" % tm.ACC_BASE]
    assert len(image_reads) == subsets + 1
    assert len(acc_reads) >= 2 * subsets
    counters = [line for line in lines if line.startswith("counter ")]
    assert len(counters) >= len(tm.COUNTERS) * (2 * subsets + 1)


def test_seed_override(tmp_path):
    path = tmp_path / "long.json"
    path.write_text(json.dumps(DESC))
    outputs = []
    for seed, folder in ((4, "a"), (4, "b"), (5, "c")):
        out = tmp_path / folder
        args = ["gen_case", str(path), str(out), "--seed", str(seed)]
        assert gen_case.main(args) == 0
        outputs.append((out / "script.txt").read_text())
        assert json.loads((out / "summary.json").read_text())["seed"] == seed
    assert outputs[0] == outputs[1]
    assert outputs[0] != outputs[2]


def test_inverse_sensitivity_narrows_and_limits_the_image(tmp_path):
    session = cs.Session(dict(DESC), str(tmp_path))
    model = session.model
    model.write_reg(tm.REG["IMG_FRAC"], 10)
    model.write_reg(tm.REG["ACC_FRAC"], 20)
    rng = np.random.default_rng(10)
    mask = np.array(session.size.fov_mask())
    acc = rng.uniform(0.5, 4.0, session.size.nvox) * 2 ** 20
    model.acc = [int(a) if inside else 0 for a, inside in zip(acc, mask)]
    model.image = [300] * session.size.nvox

    def new_image(invsens, frac):
        x = np.asarray(model.image, dtype=np.float64)
        return x * np.asarray(model.acc, dtype=np.float64) * \
            np.asarray(invsens) / 2.0 ** (20 + frac) / 2.0 ** 10

    wide = new_image(*lr.invsens_for(session, 100.0, 0.0))[mask]
    narrow = new_image(*lr.invsens_for(session, 100.0, 0.5))[mask]
    assert narrow.max() / np.median(narrow) < wide.max() / np.median(wide)
    assert abs(np.median(narrow) - 300 / 1024.0) < 0.01
    limited = new_image(*lr.invsens_for(session, 0.25, 0.5))[mask]
    assert limited.max() <= 0.25 * 1.001
