# =============================================================================
# test_motion_numerics.py : tables, leaves and the fixed-point event path
# =============================================================================
import math

import numpy as np
import pytest

from ao_model.motion import numerics as nm

from motion_helpers import geometry, random_events, random_pose


def test_tables_follow_their_rules():
    assert nm.ATAN[0] == 1 << 29
    assert nm.ATAN == [math.floor(2.0 ** 32 * math.atan(2.0 ** -i) / (2 * math.pi) + 0.5)
                       for i in range(24)]
    assert abs(nm.KINV / 2.0 ** 32 - 0.6072529350088813) < 1e-9
    assert nm.RCP_SEED[0] == math.floor(2.0 ** 38 / 129 + 0.5)
    assert all(seed < 1 << 31 for seed in nm.RCP_SEED)
    assert all(nm.RSQ_SEED[j] < 1 << 31 for j in range(32, 128))


def test_reciprocal_is_close_over_its_range():
    rng = np.random.default_rng(1)
    a = np.concatenate([rng.integers(1 << 20, 1 << 29, 20000),
                        np.array([1 << 20, (1 << 29) - 1, 3 << 25])])
    y, p = nm.recip(a)
    relative = y.astype(np.float64) * 2.0 ** (-31.0 - p) * a - 1.0
    assert np.abs(relative).max() < 2.0 ** -26


def test_square_root_is_close_over_its_range():
    rng = np.random.default_rng(2)
    x = np.concatenate([rng.integers(1, 1 << 61, 20000), rng.integers(1, 1 << 20, 2000),
                        np.array([1, 2, 3, 4, (1 << 61) - 1, 1 << 60])])
    s = nm.isqrt_fixed(x).astype(np.float64)
    exact = np.sqrt(x.astype(np.float64))
    assert (np.abs(s - exact) <= 0.5 + exact * 2.0 ** -25).all()
    assert nm.isqrt_fixed(np.array([0]))[0] == 0


def test_cordic_rotation_and_angle():
    phi = np.arange(0, 1 << 32, 1 << 20, dtype=np.int64)
    x0 = (400 * 65536 * nm.KINV + (1 << 25)) >> 26
    x, y = nm.cordic_rotate(phi, x0)
    turns = phi / 2.0 ** 32
    assert np.abs(x / 65536.0 - 400 * np.cos(2 * np.pi * turns)).max() < 1e-4
    assert np.abs(y / 65536.0 - 400 * np.sin(2 * np.pi * turns)).max() < 1e-4
    theta = nm.cordic_angle(x, y)
    error = (theta - phi + (1 << 31)) % (1 << 32) - (1 << 31)
    assert np.abs(error).max() < 2 ** 32 * 2e-7


def test_identity_quaternion_gives_identity_matrix():
    assert nm.IDENTITY_MATRIX == [[1 << 24, 0, 0], [0, 1 << 24, 0], [0, 0, 1 << 24]]


@pytest.mark.parametrize("seed", [3, 4])
def test_vector_path_equals_single_events(seed):
    """The event path gives the same fields one event at a time."""
    rng = np.random.default_rng(seed)
    regs = geometry(fov=0.95)
    quat, trans = random_pose(rng)
    matrix = nm.quaternion_matrix(*quat)
    events = random_events(rng, regs, 200)
    batch = nm.correct(regs, matrix, trans, *events)
    for j in range(0, 200, 7):
        one = nm.correct(regs, matrix, trans, *[e[j:j + 1] for e in events])
        for name in ("ring_a", "index_a", "ring_b", "index_b", "tof", "miss", "axial",
                     "tof_drop"):
            assert one[name][0] == batch[name][j]


def test_equal_crystals_are_a_miss():
    regs = geometry()
    result = nm.correct(regs, nm.IDENTITY_MATRIX, nm.IDENTITY_TRANSLATION,
                        np.array([3, 40]), np.array([100, 7]), np.array([3, 90]),
                        np.array([100, 7]), np.array([0, 0]))
    assert result["miss"].all()
