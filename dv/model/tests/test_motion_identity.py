# =============================================================================
# test_motion_identity.py : the identity pose over every in-ring pair
# =============================================================================
import numpy as np

from ao_model.motion import numerics as nm
from ao_model.motion import reference as rf

from motion_helpers import geometry


def sweep(regs):
    n = regs["CRYSTALS_PER_RING"]
    rings = regs["RING_COUNT"]
    index_a, index_b = np.meshgrid(np.arange(n), np.arange(n), indexing="ij")
    index_a = index_a.ravel()
    index_b = index_b.ravel()
    k = np.arange(index_a.size)
    ring_a = (k // rings) % rings
    ring_b = k % rings
    tof = k % 1023 - 511
    return ring_a, index_a, ring_b, index_b, tof


def check_identity(regs):
    events = sweep(regs)
    fixed = nm.correct(regs, nm.IDENTITY_MATRIX, nm.IDENTITY_TRANSLATION, *events)
    kept = ~fixed["miss"]
    assert not (fixed["axial"] | fixed["tof_drop"]).any()
    for name, value in zip(("ring_a", "index_a", "ring_b", "index_b", "tof"), events):
        assert (fixed[name][kept] == value[kept]).all(), name

    # Margin of every rounding from its boundary
    margin = 0.0
    for name, scale in (("index_a_value", 2.0 ** 32), ("index_b_value", 2.0 ** 32),
                        ("ring_a_value", 2.0 ** 44), ("ring_b_value", 2.0 ** 44),
                        ("tof_value", 2.0 ** 44)):
        value = fixed[name][kept].astype(np.float64) / scale
        margin = max(margin, float(np.abs(value - np.round(value)).max()))
    assert margin < 1e-3

    # The lines outside FOV_RADIUS are the float64 path's misses
    values = rf.correct(regs, [1 << 22, 0, 0, 0], [0, 0, 0], *events)
    decided = rf.decisions(regs, values)
    differ = fixed["miss"] != decided["miss"]
    assert not (differ & ~decided["miss_near"]).any()
    return int(kept.sum()), margin


def test_identity_sweep_at_full_size():
    kept, margin = check_identity(geometry())
    print("identity: %d of %d pairs within FOV_RADIUS unchanged, margin %.2e"
          % (kept, 1024 * 1024, margin))
    assert kept > 700000


def test_identity_sweep_odd_geometry():
    kept, _ = check_identity(geometry(radius=330.0, crystals=1000, rings=97, pitch=2.3,
                                      fov=0.95, bin_width=1.0, phi0=0.37))
    assert kept > 600000
