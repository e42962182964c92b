# =============================================================================
# test_motion_counters.py : screen, balance, registers and counters
# =============================================================================
import numpy as np

from ao_model import words as wd
from ao_model.motion import fields as fd
from ao_model.motion import stream as st
from ao_model.motion.model import Motion

from motion_helpers import counter, running


def generated(seed, **options):
    rng = np.random.default_rng(seed)
    scanner = st.Scanner(rings=120, crystals=1000)
    events, poses = st.acquisition(rng, scanner, **options)
    return rng, scanner, events, poses


def test_balance_on_a_faulted_stream():
    rng, scanner, events, poses = generated(1, events=3000, marks=20, motion="random",
                                            pose_rate=4)
    model = running(**scanner.registers())
    faulted, kept, counts, _ = st.inject_events(rng, events, model.reg, 0.05)
    pose_faulted, pose_kept, pose_counts, _ = st.inject_poses(rng, poses, 0.05)
    model.offer_poses(pose_faulted)
    model.feed(faulted)
    assert fd.balance_errors(model.counters) == (0, 0)
    for name, value in list(counts.items()) + list(pose_counts.items()):
        assert counter(model, name) == value
    assert counter(model, "WORDS_LOST") == 0 and counter(model, "POSES_LOST") == 0

    clean = running(**scanner.registers())
    clean.offer_poses(pose_kept)
    clean.feed(kept)
    assert clean.out == model.out
    assert model.counters[fd.C["EVENTS_WRITTEN"]] + model.counters[fd.C["MISS"]] + \
        model.counters[fd.C["AXIAL"]] + model.counters[fd.C["TOF"]] == \
        len([w for w in kept if wd.field(w, wd.KIND) == 0])


def test_output_sequence_and_crc():
    _, scanner, events, poses = generated(2, events=600, marks=3)
    model = running(**scanner.registers())
    model.offer_poses(st.number_poses(poses)[0])
    model.feed(st.number_events(events, seq=77)[0])
    assert [wd.field(w, wd.SEQ) for w in model.out] == \
        [k & 0xFF for k in range(len(model.out))]
    assert all(wd.crc_ok(w) for w in model.out)
    assert sum(1 for w in model.out if wd.field(w, wd.KIND) == 1) == 3


def test_sequence_rules_follow_the_kernel():
    model = running(RESYNC_LENGTH=2)
    word = wd.event_word(60, 0, 60, 512, 0, 0, 0)
    seqs = [10, 11, 14, 12, 13, 20, 3, 4, 5, 6]
    model.feed([wd.with_seq(word, s) for s in seqs])
    assert counter(model, "WORDS_LOST") == 2 + 5
    # 12, 13 and then 3, 4 are stale runs of two, 5 makes a run of three
    # and resynchronizes
    assert counter(model, "STALE") == 4
    assert counter(model, "RESYNCS") == 1
    assert counter(model, "EVENTS_WRITTEN") == 6
    bad = wd.with_seq(word, 7) ^ (1 << 60)
    model.feed([bad, wd.with_seq(word, 8)])
    assert counter(model, "CRC") == 1 and counter(model, "WORDS_LOST") == 7


def test_format_and_crystal_classes():
    model = running(RING_COUNT=100, CRYSTALS_PER_RING=1000)
    words = [wd.event_word(60, 0, 60, 512, 0, 0, 0, kind=2),
             wd.subset_marker(0, code=5),
             wd.event_word(100, 0, 60, 512, 0, 0, 0),
             wd.event_word(60, 1000, 60, 512, 0, 0, 0),
             wd.subset_marker(4)]
    model.feed([wd.with_seq(w, k) for k, w in enumerate(words)])
    assert counter(model, "FORMAT") == 2 and counter(model, "CRYSTAL") == 2
    assert counter(model, "MARKERS_WRITTEN") == 1
    assert model.sticky & fd.STICKY_EVENT_ERROR


def test_counter_words_latch_and_saturate():
    model = Motion()
    model.deposit(fd.C["MISS"], (5 << 32) | 7)
    model.deposit(fd.C["TOF"], fd.COUNTER_MAX - 1)
    base = fd.COUNTER_BASE
    assert model.read(base + 8 * fd.C["MISS"]) == (fd.OKAY, 7)
    model.deposit(fd.C["MISS"], 9 << 32)
    assert model.read(base + 8 * fd.C["MISS"] + 4) == (fd.OKAY, 5)
    assert model.read(base + 8 * fd.C["TOF"] + 4) == (fd.OKAY, 0xFFFF)
    model.count("TOF", 3)
    assert model.counters[fd.C["TOF"]] == fd.COUNTER_MAX
    assert model.sticky & fd.STICKY_SATURATED
    assert model.read(base + 8 * fd.COUNTER_END) == (fd.SLVERR, 0)


def test_refused_writes_and_limits():
    model = Motion()
    assert model.read(fd.REG["ID"]) == (fd.OKAY, fd.ID_VALUE)
    assert model.read(fd.REG["VERSION"]) == (fd.OKAY, 0x00010002)
    assert model.read(fd.REG["HW_CONFIG"]) == (fd.OKAY, 0x06008008)
    assert model.write(fd.REG["RING_COUNT"], 200) == fd.OKAY
    assert model.read(fd.REG["RING_COUNT"])[1] == 128
    assert model.write(fd.REG["RESYNC_LENGTH"], 0) == fd.OKAY
    assert model.read(fd.REG["RESYNC_LENGTH"])[1] == 1
    model.write(fd.REG["CTRL"], fd.CTRL_RUN)
    assert model.write(fd.REG["RADIUS"], 1) == fd.SLVERR
    assert model.read(fd.REG["RADIUS"])[1] == 400 << 16
    assert model.write(fd.REG["CTRL"], fd.CTRL_RUN | fd.CTRL_COUNTER_CLEAR) == fd.SLVERR
    assert model.write(fd.REG["CTRL"], fd.CTRL_RUN | fd.CTRL_RESYNC) == fd.OKAY
    assert model.write(0x058, 1) == fd.SLVERR
    assert model.sticky == fd.STICKY_CONFIG_ERROR
    model.write(fd.REG["IRQ_ENABLE"], fd.STICKY_CONFIG_ERROR)
    assert model.irq()
    model.write(fd.REG["STICKY"], fd.STICKY_CONFIG_ERROR)
    assert not model.irq()
