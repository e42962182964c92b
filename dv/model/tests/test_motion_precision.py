# =============================================================================
# test_motion_precision.py : fixed point against the float64 path
# =============================================================================
import numpy as np
import pytest

from ao_model.motion import fields as fd
from ao_model.motion import model as md
from ao_model.motion import numerics as nm
from ao_model.motion import reference as rf
from ao_model.motion import stream as st

from motion_helpers import geometry, random_events, random_pose

BAND = 1.0 / 256.0


def measure(regs, poses, events, seed):
    rng = np.random.default_rng(seed)
    failures = kept = 0
    worst = near = 0.0
    for _ in range(poses):
        quat, trans = random_pose(rng)
        batch = random_events(rng, regs, events)
        fixed = nm.correct(regs, nm.quaternion_matrix(*quat), trans, *batch)
        values = rf.correct(regs, quat, trans, *batch)
        result = rf.compare(regs, fixed, values)
        failures += result["failures"]
        kept += result["kept"]
        worst = max(worst, result["worst_error"])
        near += result["near_fraction"] * result["kept"]
    return failures, kept, worst, near / kept


@pytest.mark.parametrize("scanner", [
    dict(),
    dict(fov=0.95),
    dict(radius=196.0, pitch=1.0, bin_width=1.0, fov=0.95),
    dict(radius=511.9, pitch=7.99, bin_width=1.0, fov=0.95),
    dict(radius=300.0, crystals=760, rings=77, pitch=2.0, bin_width=5.0, fov=0.95, phi0=0.9),
])
def test_random_poses_meet_the_target(scanner):
    regs = geometry(**scanner)
    failures, kept, worst, near = measure(regs, 12, 20000, 11)
    print("%s: %d kept, worst error %.2e unit, %.2f%% near a boundary"
          % (scanner, kept, worst, 100 * near))
    assert failures == 0
    assert worst < BAND / 4
    assert 0.02 < near < 0.06


def test_corrected_events_come_from_the_source():
    """A corrected LOR passes through the source cylinder, which is fixed in
    the reference frame, so the poses move the events the right way."""
    rng = np.random.default_rng(21)
    scanner = st.Scanner()
    events, poses = st.acquisition(rng, scanner, events=3000, marks=6, motion="random")
    model = md.Motion()
    for name, value in scanner.registers().items():
        model.write(fd.REG[name], value)
    model.write(fd.REG["CTRL"], fd.CTRL_RUN)
    model.offer_poses(st.number_poses(poses)[0])
    model.feed(st.number_events(events)[0])
    assert model.counters[fd.C["EVENTS_WRITTEN"]] > 2000
    out = [w for w in model.out if w >> 126 == 0]
    ring_a = np.array([(w >> 119) & 0x7F for w in out])
    index_a = np.array([(w >> 109) & 0x3FF for w in out])
    ring_b = np.array([(w >> 102) & 0x7F for w in out])
    index_b = np.array([(w >> 92) & 0x3FF for w in out])
    a = scanner.position(ring_a, index_a)
    b = scanner.position(ring_b, index_b)
    d = b - a
    along = -(a[0] * d[0] + a[1] * d[1]) / (d[0] ** 2 + d[1] ** 2)
    closest = a[:2] + along * d[:2]
    rho = np.hypot(closest[0], closest[1])
    assert np.percentile(rho, 99) < 150.0 + 6.0
