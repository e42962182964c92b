# =============================================================================
# test_motion_poses.py : pose checks, queue, selection at marks and banks
# =============================================================================
import pytest

from ao_model import words as wd
from ao_model.motion import fields as fd
from ao_model.motion import numerics as nm
from ao_model.motion.model import ModelError

from motion_helpers import counter, degrees_about, identity_quaternion, pose, running

ONE = identity_quaternion()
TILT = degrees_about([1.0, 0.0, 0.0], 10.0)


def mark(time, seq):
    return wd.with_seq(wd.time_marker(time), seq)


def event(seq, ring_a=60, index_a=0, ring_b=60, index_b=512, tof=0):
    return wd.with_seq(wd.event_word(ring_a, index_a, ring_b, index_b, tof, 1 << 20, 0), seq)


def test_pose_crc_covers_bits_255_to_8():
    word = pose(ONE, [1, 2, 3], 1000, 5)
    assert fd.pose_crc_ok(word)
    for bit in (8, 100, 255):
        assert not fd.pose_crc_ok(word ^ (1 << bit))
    crc = 0xFF
    for bit in range(255, 7, -1):
        feedback = ((crc >> 7) & 1) ^ ((word >> bit) & 1)
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= 0x07
    assert crc == word & 0xFF


def test_checks_in_order_and_first_failure_counted():
    model = running()
    model.pose(pose(ONE, [0, 0, 0], 100, 0))
    bad_crc = pose(ONE, [0, 0, 0], 50, 1) ^ (1 << 200)
    model.pose(bad_crc)
    model.pose(fd.seal_pose(fd.pose_word(ONE, [0, 0, 0], 50, kind=2), 2))
    model.pose(pose(ONE, [0, 0, 0], 100, 3))
    model.pose(pose([(1 << 22) + 300, 0, 0, 0], [0, 0, 0], 200, 4))
    model.pose(pose(ONE, [0, 0, 0], 200, 5))
    assert [counter(model, n) for n in fd.POSE_FATES] == [2, 1, 1, 1, 1]
    assert counter(model, "POSES_RECEIVED") == 6
    assert counter(model, "POSES_LOST") == 0
    assert model.sticky & fd.STICKY_POSE_ERROR


def test_norm_tolerance_in_q44():
    model = running(NORM_TOL=1 << 16)
    # w = 2^22 + k gives an error of 2^23 k + k^2 in Q.44, against 2^28
    model.pose(pose([(1 << 22) + 31, 0, 0, 0], [0, 0, 0], 10, 0))
    model.pose(pose([(1 << 22) + 33, 0, 0, 0], [0, 0, 0], 20, 1))
    assert counter(model, "POSES_ACCEPTED") == 1
    assert counter(model, "POSE_NORM") == 1


def test_gaps_count_without_stale_handling():
    model = running()
    model.pose(pose(ONE, [0, 0, 0], 10, 7))
    model.pose(pose(ONE, [0, 0, 0], 20, 9))
    model.pose(pose(ONE, [0, 0, 0], 30, 5))
    assert counter(model, "POSES_LOST") == 1 + 251
    assert counter(model, "POSES_ACCEPTED") == 3


def test_selection_takes_the_newest_pose_not_later_than_the_mark():
    model = running()
    model.offer_poses([pose(ONE, [0, 0, 0], 90, 0), pose(TILT, [5, 0, 0], 100, 1),
                       pose(ONE, [7, 0, 0], 101, 2)])
    model.feed([mark(100, 0), event(1)])
    assert model.in_force.time == 100
    assert model.in_force.translation == (5, 0, 0)
    assert model.bank == 1
    assert counter(model, "POSES_APPLIED") == 1
    assert [p.time for p in model.queue] == [101]


def test_full_queue_drains_while_the_mark_waits():
    model = running()
    words = [pose(ONE, [k, 0, 0], 100 + k, k) for k in range(fd.POSE_DEPTH + 4)]
    words.append(pose(ONE, [99, 0, 0], 600, fd.POSE_DEPTH + 4))
    model.offer_poses(words)
    assert len(model.queue) == fd.POSE_DEPTH
    model.feed([mark(550, 0)])
    assert model.in_force.time == 100 + fd.POSE_DEPTH + 3
    assert [p.time for p in model.queue] == [600]
    assert counter(model, "POSE_LATE") == 0


def test_wait_that_runs_out_must_be_stated():
    model = running(POSE_WAIT=100)
    with pytest.raises(ModelError):
        model.feed([mark(100, 0)])
    model = running(POSE_WAIT=100)
    model.feed([mark(100, 0), event(1)], late_marks={0})
    assert counter(model, "POSE_LATE") == 1
    assert model.sticky & fd.STICKY_POSE_LATE
    model.offer_poses([pose(TILT, [0, 0, 0], 90, 0), pose(ONE, [0, 0, 0], 300, 1)])
    assert model.bank == 0
    model.feed([mark(200, 2)])
    assert model.in_force.time == 90 and model.bank == 1


def test_no_wait_leaves_at_once_and_counts_nothing():
    model = running(POSE_WAIT=0)
    model.feed([mark(100, 0), event(1)])
    assert counter(model, "POSE_LATE") == 0
    assert model.in_force.time == 0 and model.bank == 0


def test_marks_without_candidate_keep_the_pose_and_bank():
    model = running()
    model.offer_poses([pose(TILT, [0, 0, 0], 100, 0), pose(ONE, [0, 0, 0], 1000, 1)])
    model.feed([mark(150, 0), event(1), mark(160, 2), event(3)])
    assert counter(model, "POSES_APPLIED") == 1
    assert model.bank == 1


def test_times_compare_modulo_2_to_48():
    model = running()
    top = (1 << 48) - 10
    model.offer_poses([pose(TILT, [0, 0, 0], top, 0), pose(ONE, [1, 0, 0], 5, 1),
                       pose(ONE, [2, 0, 0], 50, 2)])
    model.feed([mark(6, 0)])
    assert model.in_force.time == 5
    assert counter(model, "POSE_ORDER") == 0


def test_pose_clear_and_run_rules():
    model = running()
    model.offer_poses([pose(TILT, [0, 0, 0], 100, 0), pose(ONE, [0, 0, 0], 400, 1)])
    model.feed([mark(200, 0)])
    assert model.write(fd.REG["CTRL"], fd.CTRL_POSE_CLEAR) == fd.SLVERR
    assert model.sticky & fd.STICKY_CONFIG_ERROR
    assert model.write(fd.REG["CTRL"], 0) == fd.OKAY
    assert model.write(fd.REG["CTRL"], fd.CTRL_POSE_CLEAR) == fd.OKAY
    assert model.in_force.time == 0 and not model.queue and model.bank == 0
    assert model.read(fd.REG["POSE_W"]) == (fd.OKAY, 1 << 22)
    # The order reference is forgotten
    model.write(fd.REG["CTRL"], fd.CTRL_RUN)
    model.pose(pose(ONE, [0, 0, 0], 50, 9))
    assert counter(model, "POSE_ORDER") == 0


def test_pose_registers_show_the_pose_in_force():
    model = running()
    quat = degrees_about([0.0, 1.0, 0.0], -7.0)
    model.offer_poses([pose(quat, [-3, 4, -5], (7 << 32) + 9, 0),
                       pose(ONE, [0, 0, 0], 8 << 32, 1)])
    model.feed([mark((7 << 32) + 10, 0)])
    assert model.read(fd.REG["POSE_TIME_LO"])[1] == 9
    assert model.read(fd.REG["POSE_TIME_HI"])[1] == 7
    assert model.read(fd.REG["MARK_TIME_LO"])[1] == 10
    assert model.read(fd.REG["POSE_Y"])[1] == quat[2] & 0xFFFFFFFF
    assert model.read(fd.REG["POSE_TX"])[1] == (-3) & 0xFFFFFFFF
    assert model.status() >> fd.STATUS_LEVEL_LSB == 1


def test_words_behind_a_mark_use_its_pose():
    model = running()
    shift = [0, 0, 8 << 16]
    model.offer_poses([pose(ONE, shift, 100, 0), pose(ONE, [0, 0, 0], 1000, 1)])
    model.feed([event(0), mark(100, 1), event(2)])
    first, _, last = model.out
    assert wd.field(first, wd.RING_A) == 60
    assert wd.field(last, wd.RING_A) == 62
    assert model.in_force.matrix == nm.IDENTITY_MATRIX
