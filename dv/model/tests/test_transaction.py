# =============================================================================
# test_transaction.py : screen, setup, accumulator and sweep rules
# =============================================================================
import random

import pytest

from ao_model import geometry as geo
from ao_model import numerics as fp
from ao_model import transaction as tm
from ao_model import words as wd


def pnr_model(sens=False):
    size = geo.Size("pnr")
    model = tm.Model(size, sens=sens)
    scanner = geo.Scanner(size, 24, 256, 60.0)
    for k, (x, y) in enumerate(scanner.inring):
        model.write_reg(tm.INRING_TABLE + 8 * k, x & geo.COORD_MASK)
        model.write_reg(tm.INRING_TABLE + 8 * k + 4, y & geo.COORD_MASK)
    for k, z in enumerate(scanner.ring):
        model.write_reg(tm.RING_TABLE + 4 * k, z & geo.COORD_MASK)
    for k, word in enumerate(geo.tof_words()):
        model.write_reg(tm.TOF_TABLE + 4 * k, word)
    tof = geo.tof_settings()
    for name, value in (("RING_COUNT", 24), ("CRYSTALS_PER_RING", 256),
                        ("TOF_BIN", tof["tof_bin"]),
                        ("TOF_WINDOW", tof["tof_window"]),
                        ("TOF_SCALE", tof["tof_scale"]), ("IMG_FRAC", 10),
                        ("ACC_FRAC", 20), ("FLOOR", 1 << 10),
                        ("NEAR_MIN", 16)):
        assert model.write_reg(tm.REG[name], value) == tm.OKAY
    model.image = [1 << 10] * size.nvox
    return model, scanner


def start(model):
    model.write_reg(tm.CTRL, 1)
    model.command_idle()
    assert model.state == tm.RUN


def event(seq, ring_a=5, index_a=0, ring_b=9, index_b=128, tof=0, gate=0):
    return wd.with_seq(wd.event_word(ring_a, index_a, ring_b, index_b, tof,
                                     1 << 20, 0, gate), seq)


# -----------------------------------------------------------------------------
# Screen
# -----------------------------------------------------------------------------
def test_sequence_rules():
    model, _ = pnr_model()
    start(model)
    assert model.take(event(10)) == "event"
    assert model.take(0) == "CRC"                       # E 11 -> 12
    assert model.take(event(12)) == "event"
    assert model.take(event(20)) == "event"             # 7 lost
    assert model.counters[tm.CNT["WORDS_LOST"]] == 7
    assert model.take(event(5)) == "STALE"
    assert model.take(event(6)) == "STALE"
    assert model.take(0) == "CRC"                       # neither ends nor extends
    for seq in range(7, 13):
        assert model.take(event(seq)) == "STALE"
    assert model.take(event(13)) == "event"             # ninth in the run
    assert model.counters[tm.CNT["RESYNCS"]] == 1
    assert model.take(event(14)) == "event"
    assert model.counters[tm.CNT["REJECT_STALE"]] == 8


def test_crc_before_seeding_does_not_move_count():
    model, _ = pnr_model()
    start(model)
    assert model.take(0) == "CRC"
    assert not model.seeded
    assert model.take(event(200)) == "event"
    assert model.expected == 201


def test_reject_priority():
    model, _ = pnr_model()
    model.write_reg(tm.REG["GATE_MASK"], 0x7FFF)
    model.write_reg(tm.REG["TOF_LIMIT"], 100)
    start(model)
    # bad ring, bad tof, near pair and closed gate: crystal wins
    assert model.take(event(1, ring_a=30, index_b=3, tof=200, gate=15)) == \
        "CRYSTAL"
    assert model.take(event(2, index_b=3, tof=200, gate=15)) == "TOF"
    assert model.take(event(3, index_b=250, gate=15)) == "NEAR"
    assert model.take(event(4, gate=15)) == "GATE"
    word = wd.with_seq(wd.put(event(5), wd.KIND, 3), 5)
    assert model.take(word) == "FORMAT"
    # a marker with a payload that would fail every event class
    payload = wd.event_word(120, 1000, 120, 1000, 511, 0, 0, 15)
    marker = wd.with_seq(wd.subset_marker(0, payload=payload & ~(
        (1 << 32) - 1)), 6)
    model.invsens_queue = wd.frame_beats([1] * model.size.nvox)
    assert model.take(marker) == "subset"


def test_register_limits_and_idle_rule():
    model, _ = pnr_model()
    model.write_reg(tm.REG["RING_COUNT"], 200)
    assert model.read_reg(tm.REG["RING_COUNT"]) == (tm.OKAY, 128)
    model.write_reg(tm.REG["FLOOR"], 0)
    assert model.read_reg(tm.REG["FLOOR"]) == (tm.OKAY, 1)
    start(model)
    assert model.write_reg(tm.REG["FLOOR"], 5) == tm.SLVERR
    assert model.write_reg(tm.TOF_TABLE, 0) == tm.SLVERR
    assert model.read_reg(0x154)[0] == tm.SLVERR
    assert model.read_reg(tm.TOF_TABLE) == (tm.OKAY, 0)


# -----------------------------------------------------------------------------
# Setup
# -----------------------------------------------------------------------------
def test_axis_ties():
    model, _ = pnr_model()
    assert model.axis_of(5, 5, 5) == 0
    assert model.axis_of(-5, 5, 1) == 0
    assert model.axis_of(1, -5, 5) == 1
    assert model.axis_of(1, 2, -5) == 2


def test_through_center_lor():
    model, scanner = pnr_model()
    model.reg["OPTIONS"] = 0
    rec = model.setup(12, 0, 12, 128, 0, 1 << 20, 0)
    assert rec.axis == 0 and rec.sv == 0 and rec.sw == 0
    assert rec.length == 1 << 16
    assert rec.start == 0 and rec.steps == 32
    used = model.corners(rec)
    # y = 15.5 splits into two rows of half weight on every plane
    assert sum(w for _, w in used) == 32 * (1 << 24)


def test_missing_lor_is_empty():
    model, _ = pnr_model()
    # chord between neighbours at the ring edge never crosses the image
    assert model.setup(3, 0, 3, 40, 0, 1 << 20, 0) is None


def test_tof_window_outside_is_empty():
    model, _ = pnr_model()
    assert model.setup(12, 0, 12, 128, 511, 1 << 20, 0) is None
    assert model.setup(12, 0, 12, 128, 0, 1 << 20, 0) is not None


def full_model(inring, rings):
    """Full-size model with the given in-ring (x, y) and ring z in voxels."""
    model = tm.Model(geo.Size("full"))
    for k, (x, y) in enumerate(inring):
        model.write_reg(tm.INRING_TABLE + 8 * k, geo.to_coord(x) & geo.COORD_MASK)
        model.write_reg(tm.INRING_TABLE + 8 * k + 4,
                        geo.to_coord(y) & geo.COORD_MASK)
    for k, z in enumerate(rings):
        model.write_reg(tm.RING_TABLE + 4 * k, geo.to_coord(z) & geo.COORD_MASK)
    for name, value in (("RING_COUNT", len(rings)),
                        ("CRYSTALS_PER_RING", len(inring)), ("OPTIONS", 0),
                        ("IMG_FRAC", 12), ("ACC_FRAC", 20), ("FLOOR", 1)):
        assert model.write_reg(tm.REG[name], value) == tm.OKAY
    return model


def planes_of(model, rec):
    nx, ny = model.size.nx, model.size.ny
    planes = set()
    for voxel, _ in model.corners(rec):
        x, y, z = voxel % nx, (voxel // nx) % ny, voxel // (nx * ny)
        planes.add((x, y, z)[rec.axis])
    return planes


@pytest.mark.parametrize("offset, expected", [
    (0, 0), ((1 << 26) - 1, (1 << 26) - 1), (1 << 26, (1 << 26) - 1),
    (1 << 30, (1 << 26) - 1), (-(1 << 26), -(1 << 26)),
    (-(1 << 26) - 1, -(1 << 26)), (-(1 << 30), -(1 << 26))])
def test_clip_distance_saturation_edge(offset, expected):
    one = fp.norm(1)
    assert tm.Model.clip_distance(offset, one) == expected


def test_clip_distance_saturates_the_product():
    three = fp.norm(3)
    edge = ((1 << 26) - 1) // 3
    assert tm.Model.clip_distance(edge, three) == 3 * edge
    assert tm.Model.clip_distance(edge + 1, three) == (1 << 26) - 1
    assert tm.Model.clip_distance(-edge, three) == -3 * edge
    assert tm.Model.clip_distance(-edge - 1, three) == -(1 << 26)


@pytest.mark.parametrize("xa", [-800.0, -900.0, -1000.0, -1100.0])
def test_far_crystal_keeps_every_plane(xa):
    # crystal A far outside the image on x, the line crossing all 128 planes
    model = full_model([(xa, 60.2), (1500.0, 61.7)], [40.3, 40.9])
    for ends in ((0, 0, 1, 1), (1, 1, 0, 0)):
        rec = model.setup(*ends, 0, 1 << 20, 0)
        assert rec is not None and rec.axis == 0
        assert (rec.start, rec.steps) == (0, 128)
        assert planes_of(model, rec) == set(range(128))


@pytest.mark.parametrize("axis", [0, 1, 2])
def test_widest_crossing_keeps_every_plane(axis):
    # endpoints at the table limits, so that ua + r reaches 3 x 2^25
    low = -2048.0
    high = 2048.0 - 2.0 ** -14
    if axis == 0:
        model = full_model([(low, 10.2), (high, 11.7)], [40.3, 40.9])
    elif axis == 1:
        model = full_model([(10.2, low), (11.7, high)], [40.3, 40.9])
    else:
        model = full_model([(10.2, 40.3), (11.7, 40.9)], [low, high])
    size = (128, 128, 96)[axis]
    for ends in ((0, 0, 1, 1), (1, 1, 0, 0)):
        rec = model.setup(*ends, 0, 1 << 20, 0)
        assert rec is not None and rec.axis == axis
        assert (rec.start, rec.steps) == (0, size)
        assert planes_of(model, rec) == set(range(size))


# -----------------------------------------------------------------------------
# Accumulator and sweep
# -----------------------------------------------------------------------------
def test_saturation_count_is_order_free():
    increments = [8, 5, 1, 3]
    counts = set()
    for seed in range(6):
        model, _ = pnr_model()
        model.acc[7] = tm.ACC_MAX - 10
        order = list(increments)
        random.Random(seed).shuffle(order)
        for inc in order:
            model.accumulate(7, inc)
        counts.add((model.acc[7], model.counters[tm.CNT["ACC_SATURATED"]]))
    assert counts == {(tm.ACC_MAX, 1)}


def test_increment_rounding():
    assert tm.Model.increment(3, 1, 1) == 2
    assert tm.Model.increment(1 << 24, (1 << 25) - 1, 0) == tm.ACC_MAX


def test_empty_subset_passes_through():
    model, _ = pnr_model()
    model.image = list(range(model.size.nvox))
    model.invsens_queue = wd.frame_beats([7] * model.size.nvox)
    start(model)
    model.take(wd.with_seq(wd.subset_marker(0), 0))
    assert model.image == [v & 0xFFFF for v in range(model.size.nvox)]
    assert model.counters[tm.CNT["EMPTY_SUBSETS"]] == 1
    assert model.state == tm.RUN


def test_update_zero_sensitivity_and_saturation():
    model, _ = pnr_model()
    model.reg["UPDATE_SHIFT"] = 4
    assert model.update_voxel(100, 50, 0) == (0, 0)
    assert model.update_voxel(100, 50, 3) == ((15000 + 8) >> 4, 0)
    assert model.update_voxel(60000, 60000, 60000) == (65535, 1)


def test_sens_voxel():
    model, _ = pnr_model(sens=True)
    model.reg["SENS_SCALE"] = 1 << 20
    assert model.sens_voxel(0) == 0
    assert model.sens_voxel(1 << 8) == 4096
    assert model.sens_voxel(3) == 65535
    assert abs(model.sens_voxel(300) - (1 << 20) / 300) <= 1


@pytest.mark.parametrize("cut", [0, 100])
def test_early_tlast(cut):
    model, _ = pnr_model()
    frame = wd.frame_beats([2] * model.size.nvox)
    model.invsens_queue = frame[:cut] + [(frame[cut][0], True)]
    model.acc = [1] * model.size.nvox
    model.acc_dirty = True
    model.reg["UPDATE_SHIFT"] = 0
    start(model)
    model.take(wd.with_seq(wd.subset_marker(0), 0))
    assert model.counters[tm.CNT["FRAME_ERRORS"]] == 1
    assert model.state == tm.IDLE and model.ctrl_run == 0
    updated = 16 * (cut + 1)
    assert model.image[:updated] == [2048] * updated
    assert model.image[updated:] == [1024] * (model.size.nvox - updated)
    assert model.acc == [0] * model.size.nvox


# -----------------------------------------------------------------------------
# TOF table and weights
# -----------------------------------------------------------------------------
def test_tof_table_values():
    values = geo.tof_table()
    assert values[0] == 1 << 24
    assert all(0 <= v <= 1 << 24 for v in values)
    assert all(a >= b for a, b in zip(values, values[1:]))
    for k in (1, 40, 127):
        exact = geo.kernel(3.0 * k / 128) * (1 << 24)
        assert abs(values[k] - exact) <= 0.5


def test_tof_weight_interpolation():
    model, _ = pnr_model()
    values = geo.tof_table()
    assert model.tof_weight(0) == 1 << 24
    assert model.tof_weight(-(5 << 24)) == values[5]
    half = (7 << 24) + (1 << 23)
    assert model.tof_weight(half) == values[7] + \
        ((values[8] - values[7] + 1) >> 1)
    # the last entry falls towards VALUE[128] = 0
    top = (1 << 20) - 1
    last = (127 << 24) + (top << 4)
    assert model.tof_weight(last) == values[127] + \
        ((-values[127] * top + (1 << 19)) >> 20)
    assert model.tof_weight(128 << 24) == 0


def test_tof_weight_clamped():
    model, _ = pnr_model()
    model.tof_words[3] = (1 << 25) - 1
    assert model.tof_weight(3 << 24) == 1 << 24
    model.tof_words[3] = (1 << 32) - 1      # bits above the field are ignored
    assert model.tof_weight(3 << 24) == 1 << 24


def test_sens_weight_is_one():
    model, _ = pnr_model(sens=True)
    rec = model.setup(12, 0, 12, 128, 300, 1 << 20, 0)
    assert rec.targ == 0 and rec.tstep == 0
    assert sum(w for _, w in model.corners(rec)) == 32 * (1 << 24)


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
def test_read_only_writes_are_okay():
    model, _ = pnr_model()
    start(model)
    model.counters[tm.CNT["SWEEPS"]] = 3
    for offset in (0x0, 0x4, 0x8, 0xC, tm.STATUS, 0x70, 0x74, 0x100, 0x150):
        before = model.read_reg(offset)
        assert model.write_reg(offset, 0xFFFFFFFF) == tm.OKAY
        assert model.read_reg(offset) == before
    assert model.write_reg(0x154, 1) == tm.SLVERR


def test_zero_ring_and_crystal_counts():
    model, _ = pnr_model()
    for name in ("RING_COUNT", "CRYSTALS_PER_RING"):
        assert model.write_reg(tm.REG[name], 0) == tm.OKAY
        assert model.read_reg(tm.REG[name]) == (tm.OKAY, 1)


def test_reset_keeps_memories():
    model, _ = pnr_model()
    model.acc[5] = 9
    model.write_reg(tm.REG["NEAR_MIN"], 99)
    model.write_reg(tm.IRQ_ENABLE, 0x7F)
    tables = (list(model.tof_words), [list(e) for e in model.inring],
              list(model.ring))
    model.reset()
    assert model.read_reg(tm.REG["NEAR_MIN"]) == (tm.OKAY, 1)
    assert model.read_reg(tm.IRQ_ENABLE) == (tm.OKAY, 0)
    assert model.read_reg(tm.STATUS) == (tm.OKAY, 0)
    assert model.acc[5] == 9 and model.image[0] == 1 << 10
    assert tables == (model.tof_words, model.inring, model.ring)


# -----------------------------------------------------------------------------
# Sweep outcomes
# -----------------------------------------------------------------------------
def test_pass_through_checks_frame():
    model, _ = pnr_model()
    model.write_reg(tm.REG["SUBSET_COUNT"], 3)
    frame = wd.frame_beats([5] * model.size.nvox)
    model.invsens_queue = frame[:10] + [(frame[10][0], True)] + frame
    start(model)
    model.take(wd.with_seq(wd.subset_marker(0), 0))
    assert model.counters[tm.CNT["FRAME_ERRORS"]] == 1
    assert model.counters[tm.CNT["EMPTY_SUBSETS"]] == 1
    assert model.counters[tm.CNT["SWEEPS"]] == 1
    assert model.reg["SUBSET_NEXT"] == 1
    assert model.sticky & 1 and model.state == tm.IDLE
    assert model.image == [1 << 10] * model.size.nvox
    assert len(model.invsens_queue) == len(frame)


def test_wrong_index_sets_clear_done():
    model, _ = pnr_model()
    start(model)
    model.take(event(0))
    model.take(wd.with_seq(wd.subset_marker(4), 1))
    assert model.counters[tm.CNT["SUBSET_ERRORS"]] == 1
    assert model.sticky == (1 << 4) | (1 << 5)
    assert model.reg["SUBSET_NEXT"] == 0 and model.state == tm.IDLE
    assert model.acc == [0] * model.size.nvox


def sweep_marker(model, index, seq):
    model.invsens_queue = wd.frame_beats([1] * model.size.nvox)
    return model.take(wd.with_seq(wd.subset_marker(index), seq))


def test_subset_next_climbs_above_count():
    model, _ = pnr_model()
    model.write_reg(tm.REG["SUBSET_COUNT"], 3)
    model.write_reg(tm.REG["SUBSET_NEXT"], 7)
    start(model)
    assert sweep_marker(model, 7, 0) == "subset"
    assert model.read_reg(tm.REG["SUBSET_NEXT"]) == (tm.OKAY, 8)
    assert sweep_marker(model, 8, 1) == "subset"
    assert model.reg["SUBSET_NEXT"] == 9
    assert model.counters[tm.CNT["SWEEPS"]] == 2
    assert model.counters[tm.CNT["SUBSET_ERRORS"]] == 0
    # an index below SUBSET_COUNT is now a wrong index
    assert sweep_marker(model, 0, 2) == "subset"
    assert model.counters[tm.CNT["SUBSET_ERRORS"]] == 1
    assert model.reg["SUBSET_NEXT"] == 9


@pytest.mark.parametrize("count, index, following", [
    (3, 2, 0), (3, 7, 8), (3, 65534, 65535), (3, 65535, 0), (1, 0, 0),
    (0, 65534, 65535), (0, 65535, 0), (65535, 65534, 0), (65535, 65535, 0),
])
def test_subset_next_wrap(count, index, following):
    model, _ = pnr_model()
    model.write_reg(tm.REG["SUBSET_COUNT"], count)
    model.write_reg(tm.REG["SUBSET_NEXT"], index)
    start(model)
    assert sweep_marker(model, index, 0) == "subset"
    assert model.reg["SUBSET_NEXT"] == following


# -----------------------------------------------------------------------------
# Host memory port
# -----------------------------------------------------------------------------
def test_sens_image_window_is_error():
    model, _ = pnr_model(sens=True)
    nvox = model.size.nvox
    image = list(model.image)
    model.acc = [3] * nvox
    beats = [(1 << 256) - 1] * 4
    for addr in (tm.IMAGE_BASE, tm.IMAGE_BASE + 32 * (nvox // 16 - 4)):
        assert model.mem_write(addr, beats) == tm.SLVERR
        assert model.mem_read(addr, 4) == [(tm.SLVERR, 0)] * 4
    assert model.image == image and model.acc == [3] * nvox
    assert not model.acc_dirty
    assert model.mem_write(tm.ACC_BASE + 64, beats[:1]) == tm.OKAY
    assert model.mem_read(tm.ACC_BASE + 32, 3) == [
        (tm.OKAY, wd.pack_beat([3] * 8, 32)), (tm.OKAY, beats[0]),
        (tm.OKAY, wd.pack_beat([3] * 8, 32))]
    assert model.acc_dirty


def test_memory_windows_and_states():
    model, _ = pnr_model()
    nvox = model.size.nvox
    model.acc = list(range(nvox))
    last_image = tm.IMAGE_BASE + 32 * (nvox // 16 - 1)
    last_acc = tm.ACC_BASE + 32 * (nvox // 8 - 1)
    assert model.mem_read(last_image, 2) == [
        (tm.OKAY, model.image_beats()[-1]), (tm.SLVERR, 0)]
    assert model.mem_read(last_acc, 2) == [
        (tm.OKAY, model.acc_beats()[-1]), (tm.SLVERR, 0)]
    assert model.mem_write(last_image, [0, 0]) == tm.SLVERR
    assert model.image[-16:] == [0] * 16
    start(model)
    assert model.mem_read(tm.ACC_BASE, 2) == [(tm.SLVERR, 0)] * 2
    assert model.mem_write(tm.IMAGE_BASE, [0]) == tm.SLVERR
    assert model.image[0] == 1 << 10
