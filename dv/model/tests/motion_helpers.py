# =============================================================================
# motion_helpers.py : shared pieces of the motion corrector tests
# =============================================================================
import math

import numpy as np

from ao_model.geometry import round_half_up
from ao_model.motion import fields as fd
from ao_model.motion import model as md
from ao_model.motion import stream as st


def random_pose(rng, degrees=15.0, mm=30.0):
    """A pose word's quaternion and translation, up to the limits given."""
    q, t = st.random_pose(rng, degrees, mm)
    return st.pose_fields(q, t)


def running(**regs):
    model = md.Motion()
    for name, value in regs.items():
        assert model.write(fd.REG[name], value) == fd.OKAY
    assert model.write(fd.REG["CTRL"], fd.CTRL_RUN) == fd.OKAY
    return model


def geometry(**scanner):
    return st.Scanner(**scanner).registers()


def random_events(rng, regs, count):
    n = regs["CRYSTALS_PER_RING"]
    rings = regs["RING_COUNT"]
    return (rng.integers(0, rings, count), rng.integers(0, n, count),
            rng.integers(0, rings, count), rng.integers(0, n, count),
            rng.integers(-511, 512, count))


def identity_quaternion():
    return [1 << 22, 0, 0, 0]


def pose(quat, trans, time, seq):
    return fd.seal_pose(fd.pose_word(quat, trans, time), seq)


def degrees_about(axis, degrees):
    q = st.quaternion(axis, math.radians(degrees))
    return [round_half_up(v * (1 << 22)) for v in q]


def counter(model, name):
    return model.counters[fd.C[name]]


__all__ = ["np", "random_pose", "running", "geometry", "random_events",
           "identity_quaternion", "pose", "degrees_about", "counter"]
