# =============================================================================
# stream.py : scanner, cylinder source, poses and faults for motion cases
# =============================================================================
import math

import numpy as np

from .. import words as wd
from ..geometry import round_half_up
from . import fields as fd
from . import numerics as nm

SPEED_MM_PER_PS = 0.299792458
TOF_FWHM_PS = 200.0
SIGMA_MM = TOF_FWHM_PS / (2.0 * math.sqrt(2.0 * math.log(2.0))) * SPEED_MM_PER_PS / 2.0

# Time base of marks and poses: 1/64 ns, as the sorter's
TICKS_PER_MS = 64 * 1000 * 1000


# -----------------------------------------------------------------------------
# Scanner and registers
# -----------------------------------------------------------------------------
class Scanner:
    """Whole-body cylinder in millimetres."""

    def __init__(self, radius=400.0, crystals=1024, rings=128, pitch=4.0,
                 fov=0.9, bin_width=2.0, phi0=0.0, tof_limit=511):
        self.radius = radius
        self.crystals = crystals
        self.rings = rings
        self.pitch = pitch
        self.fov = fov
        self.bin_width = bin_width
        self.phi0 = phi0
        self.tof_limit = tof_limit

    def registers(self):
        """Register values by the host rules of the specification."""
        one = 1 << nm.POS_FRAC
        pitch = round_half_up(self.pitch * one)
        width = round_half_up(self.bin_width * one)
        return dict(RADIUS=round_half_up(self.radius * one),
                    FOV_RADIUS=round_half_up(self.fov * self.radius * one),
                    CRYSTALS_PER_RING=self.crystals, RING_COUNT=self.rings,
                    RING_PITCH=pitch,
                    RING_PITCH_RECIP=round_half_up(2.0 ** 44 / pitch),
                    PHI0=round_half_up(self.phi0 * nm.TURN) % nm.TURN,
                    ANGLE_STEP=round_half_up(2.0 ** 32 / self.crystals),
                    TOF_BIN_WIDTH=width,
                    TOF_BIN_RECIP=round_half_up(2.0 ** 44 / width),
                    TOF_LIMIT=self.tof_limit)

    def hit(self, point, direction):
        """Ring and in-ring index where the rays from point along +direction
        meet the cylinder, or None outside the rings."""
        px, py = point[0], point[1]
        dx, dy = direction[0], direction[1]
        a = dx * dx + dy * dy
        b = px * dx + py * dy
        c = px * px + py * py - self.radius ** 2
        t = (-b + np.sqrt(b * b - a * c)) / a
        x = px + t * dx
        y = py + t * dy
        z = point[2] + t * direction[2]
        turns = np.arctan2(y, x) / (2.0 * math.pi) - self.phi0
        index = np.mod(np.floor(turns * self.crystals + 0.5), self.crystals).astype(np.int64)
        ring = np.floor(z / self.pitch + (self.rings - 1) / 2.0 + 0.5).astype(np.int64)
        inside = (ring >= 0) & (ring < self.rings)
        return ring, index, inside

    def position(self, ring, index):
        phi = 2.0 * math.pi * (self.phi0 + np.asarray(index) / self.crystals)
        z = (np.asarray(ring) - (self.rings - 1) / 2.0) * self.pitch
        return np.stack([self.radius * np.cos(phi), self.radius * np.sin(phi), z])


# -----------------------------------------------------------------------------
# Rigid motion
# -----------------------------------------------------------------------------
def quaternion(axis, angle):
    axis = np.asarray(axis, dtype=np.float64)
    axis = axis / np.linalg.norm(axis)
    return np.concatenate([[math.cos(angle / 2.0)], math.sin(angle / 2.0) * axis])


def rotation(q):
    w, x, y, z = q
    return np.array([[1 - 2 * (y * y + z * z), 2 * (x * y - w * z), 2 * (x * z + w * y)],
                     [2 * (x * y + w * z), 1 - 2 * (x * x + z * z), 2 * (y * z - w * x)],
                     [2 * (x * z - w * y), 2 * (y * z + w * x), 1 - 2 * (x * x + y * y)]])


def pose_fields(q, t_mm):
    """Quaternion in Q1.22 and translation in Q9.16 of a real pose."""
    quat = [round_half_up(v * (1 << nm.QUAT_FRAC)) for v in q]
    trans = [round_half_up(v * (1 << nm.POS_FRAC)) for v in t_mm]
    return quat, trans


def correction(q_head, t_head):
    """The pose word's transform for a head moved by (q_head, t_head): the
    inverse, which maps scanner coordinates back to the reference frame."""
    q_inv = np.array([q_head[0], -q_head[1], -q_head[2], -q_head[3]])
    t_inv = -rotation(q_inv) @ np.asarray(t_head)
    return q_inv, t_inv


class SmoothMotion:
    """Slow nodding and turning with a small drift, as a head does."""

    def __init__(self, rng, degrees=6.0, mm=8.0):
        self.amp = np.radians(degrees) * rng.uniform(0.5, 1.0, 3)
        self.freq = rng.uniform(0.1, 0.4, 3)
        self.phase = rng.uniform(0.0, 2.0 * math.pi, 3)
        self.shift = mm * rng.uniform(0.3, 1.0, 3)
        self.drift = rng.uniform(0.05, 0.3, 3)

    def at(self, seconds):
        angles = self.amp * np.sin(2.0 * math.pi * self.freq * seconds + self.phase)
        q = np.array([1.0, 0.0, 0.0, 0.0])
        for axis, angle in enumerate(angles):
            unit = np.zeros(3)
            unit[axis] = 1.0
            q = multiply(q, quaternion(unit, angle))
        t = self.shift * np.sin(2.0 * math.pi * self.drift * seconds + self.phase)
        return q, t


def multiply(p, q):
    pw, px, py, pz = p
    qw, qx, qy, qz = q
    return np.array([pw * qw - px * qx - py * qy - pz * qz,
                     pw * qx + px * qw + py * qz - pz * qy,
                     pw * qy - px * qz + py * qw + pz * qx,
                     pw * qz + px * qy - py * qx + pz * qw])


def random_pose(rng, degrees=15.0, mm=30.0):
    axis = rng.normal(size=3)
    angle = math.radians(rng.uniform(-degrees, degrees))
    return quaternion(axis, angle), rng.uniform(-mm, mm, 3)


# -----------------------------------------------------------------------------
# Cylinder source
# -----------------------------------------------------------------------------
def coincidences(rng, scanner, count, q_head, t_head, source_radius=150.0,
                 source_length=300.0, blur=True):
    """Events from a uniform cylinder fixed to the head, seen by the scanner
    while the head is moved by (q_head, t_head). Returns unsealed words."""
    rot = rotation(q_head)
    words = []
    while len(words) < count:
        n = 2 * (count - len(words)) + 16
        r = source_radius * np.sqrt(rng.uniform(0.0, 1.0, n))
        phi = rng.uniform(0.0, 2.0 * math.pi, n)
        z = rng.uniform(-source_length / 2.0, source_length / 2.0, n)
        point = rot @ np.stack([r * np.cos(phi), r * np.sin(phi), z]) + \
            np.asarray(t_head)[:, None]
        cos_polar = rng.uniform(-1.0, 1.0, n)
        sin_polar = np.sqrt(1.0 - cos_polar ** 2)
        azimuth = rng.uniform(0.0, 2.0 * math.pi, n)
        direction = np.stack([sin_polar * np.cos(azimuth), sin_polar * np.sin(azimuth),
                              cos_polar])
        ring_1, index_1, in_1 = scanner.hit(point, direction)
        ring_2, index_2, in_2 = scanner.hit(point, -direction)
        keep = in_1 & in_2
        # Crystal A is the one with the smaller {ring, index}
        swap = (ring_1 * 1024 + index_1) > (ring_2 * 1024 + index_2)
        ring_a = np.where(swap, ring_2, ring_1)
        index_a = np.where(swap, index_2, index_1)
        ring_b = np.where(swap, ring_1, ring_2)
        index_b = np.where(swap, index_1, index_2)
        end_a = scanner.position(ring_a, index_a)
        end_b = scanner.position(ring_b, index_b)
        axis = end_b - end_a
        length = np.linalg.norm(axis, axis=0)
        keep &= length > 0
        along = ((point - 0.5 * (end_a + end_b)) * axis).sum(axis=0) / np.maximum(length, 1e-9)
        if blur:
            along = along + rng.normal(0.0, SIGMA_MM, n)
        tof = np.floor(along / scanner.bin_width + 0.5).astype(np.int64)
        keep &= np.abs(tof) <= scanner.tof_limit
        mult = rng.integers(int(0.8 * (1 << 20)), int(1.25 * (1 << 20)), n)
        add = rng.integers(0, int(0.05 * (1 << 20)), n)
        gate = rng.integers(0, 16, n)
        for j in np.flatnonzero(keep)[:count - len(words)]:
            words.append(wd.event_word(int(ring_a[j]), int(index_a[j]), int(ring_b[j]),
                                       int(index_b[j]), int(tof[j]), int(mult[j]),
                                       int(add[j]), int(gate[j])))
    return words


# -----------------------------------------------------------------------------
# Acquisition: events with time marks, and poses ahead of the marks
# -----------------------------------------------------------------------------
def acquisition(rng, scanner, events=4000, marks=20, motion="smooth",
                pose_rate=2, start=0, mark_ms=1.0, degrees=15.0, mm=30.0):
    """Event words with time marks and the pose words that go with them.

    The head moves at every mark. pose_rate poses are sent for each mark
    interval, the last of them at the next mark's time, and the stream ends
    with one pose later than the last mark, so every mark finds a later pose.
    Returns (event words, pose records), words unsealed, poses as
    (quaternion, translation, time) in register formats."""
    mover = SmoothMotion(rng) if motion == "smooth" else None
    per_mark = max(1, events // marks)
    period = int(mark_ms * TICKS_PER_MS)
    stream = []
    poses = []
    head = (np.array([1.0, 0.0, 0.0, 0.0]), np.zeros(3))
    for m in range(marks + 1):
        mark_time = start + m * period
        if m == 0:
            times = [mark_time]
        else:
            times = [mark_time - period + (p + 1) * period // pose_rate
                     for p in range(pose_rate)]
        for time in times:
            if mover is not None:
                head = mover.at(max(time - start, 0) / (1000.0 * TICKS_PER_MS))
            elif motion == "random":
                head = random_pose(rng, degrees, mm)
            q, t = correction(*head)
            quat, trans = pose_fields(q, t)
            poses.append((quat, trans, time & fd.TIME_MASK))
        if m == marks:
            break
        stream.append(wd.time_marker(mark_time & fd.TIME_MASK))
        stream += coincidences(rng, scanner, per_mark, *head)
    q, t = correction(*head)
    quat, trans = pose_fields(q, t)
    poses.append((quat, trans, (start + marks * period + 1) & fd.TIME_MASK))
    return stream, poses


def number_events(words, seq=0):
    out = []
    for word in words:
        out.append(wd.with_seq(word, seq))
        seq = (seq + 1) & 0xFF
    return out, seq


def number_poses(records, seq=0):
    out = []
    for quat, trans, time in records:
        out.append(fd.seal_pose(fd.pose_word(quat, trans, time), seq))
        seq = (seq + 1) & 0xFF
    return out, seq


# -----------------------------------------------------------------------------
# Faults
# -----------------------------------------------------------------------------
EVENT_FAULTS = ("CRC", "STALE", "FORMAT", "CRYSTAL")
POSE_FAULTS = ("POSE_CRC", "POSE_FORMAT", "POSE_ORDER", "POSE_NORM")


def flip_bits(word, width, check, rng):
    """Flip one to three bits until the CRC fails."""
    while True:
        bad = word
        for bit in rng.choice(width, int(rng.integers(1, 4)), replace=False):
            bad ^= 1 << int(bit)
        if not check(bad):
            return bad


def bad_event(kind, clean, regs, rng):
    if kind == "FORMAT":
        if rng.integers(3) < 2:
            return wd.put(clean, wd.KIND, 2 + int(rng.integers(2)))
        return wd.subset_marker(0, code=int(rng.integers(2, 16)))
    word = clean if wd.field(clean, wd.KIND) == wd.KIND_EVENT else \
        wd.event_word(0, 0, 1, 512, 0, 0, 0)
    rings, crystals = regs["RING_COUNT"], regs["CRYSTALS_PER_RING"]
    choices = [] if rings == 128 else [(wd.RING_A, rings, 128), (wd.RING_B, rings, 128)]
    if crystals < 1024:
        choices += [(wd.INDEX_A, crystals, 1024), (wd.INDEX_B, crystals, 1024)]
    if not choices:
        raise ValueError("no crystal range fault exists at 128 rings of 1024 crystals")
    bits, low, high = choices[int(rng.integers(len(choices)))]
    return wd.put(word, bits, int(rng.integers(low, high)))


def inject_events(rng, clean, regs, fraction, seq=0):
    """Number the clean words and insert fraction of their count in each
    class, one insertion at most between two clean words and none before
    the first. Returns the faulted stream, the numbered clean stream, the
    count of each class and the next sequence count."""
    count = max(1, int(round(fraction * len(clean))))
    slots = [kind for kind in EVENT_FAULTS for _ in range(count)]
    if len(slots) >= len(clean):
        raise ValueError("stream too short for the faults asked")
    rng.shuffle(slots)
    positions = rng.choice(np.arange(1, len(clean)), len(slots), replace=False)
    plan = {int(p): kind for p, kind in zip(positions, slots)}
    faulted = []
    kept = []
    counts = {kind: 0 for kind in EVENT_FAULTS}
    for k, word in enumerate(clean):
        kind = plan.get(k)
        if kind == "STALE":
            donor = clean[int(rng.integers(len(clean)))]
            faulted.append(wd.with_seq(donor, seq - int(rng.integers(1, 128))))
        elif kind == "CRC":
            faulted.append(flip_bits(wd.with_seq(word, seq), 128, fd.event_crc_ok, rng))
            seq += 1
        elif kind is not None:
            faulted.append(wd.with_seq(bad_event(kind, word, regs, rng), seq))
            seq += 1
        if kind is not None:
            counts[kind] += 1
        sealed = wd.with_seq(word, seq)
        seq += 1
        faulted.append(sealed)
        kept.append(sealed)
    return faulted, kept, counts, seq & 0xFF


def inject_poses(rng, records, fraction, seq=0):
    """The same for poses: CRC, reserved kind, a time not later than the
    last pose, and a quaternion off the unit norm."""
    count = max(1, int(round(fraction * len(records))))
    slots = [kind for kind in POSE_FAULTS for _ in range(count)]
    if len(slots) >= len(records):
        raise ValueError("pose stream too short for the faults asked")
    rng.shuffle(slots)
    positions = rng.choice(np.arange(1, len(records)), len(slots), replace=False)
    plan = {int(p): kind for p, kind in zip(positions, slots)}
    faulted = []
    kept = []
    counts = {kind: 0 for kind in POSE_FAULTS}
    for k, (quat, trans, time) in enumerate(records):
        kind = plan.get(k)
        previous = records[k - 1]
        if kind == "POSE_CRC":
            word = fd.seal_pose(fd.pose_word(quat, trans, time), seq)
            faulted.append(flip_bits(word, 256, fd.pose_crc_ok, rng))
        elif kind == "POSE_FORMAT":
            word = fd.pose_word(quat, trans, time, kind=1 + int(rng.integers(3)))
            faulted.append(fd.seal_pose(word, seq))
        elif kind == "POSE_ORDER":
            back = int(rng.integers(0, 1 << 20))
            word = fd.pose_word(quat, trans, (previous[2] - back) & fd.TIME_MASK)
            faulted.append(fd.seal_pose(word, seq))
        elif kind == "POSE_NORM":
            scale = 1.0 + float(rng.choice([-1.0, 1.0])) * float(rng.uniform(2e-3, 5e-2))
            bad = [round_half_up(v * scale) for v in previous[0]]
            faulted.append(fd.seal_pose(fd.pose_word(bad, trans, time), seq))
        if kind is not None:
            counts[kind] += 1
            seq += 1
        word = fd.seal_pose(fd.pose_word(quat, trans, time), seq)
        seq += 1
        faulted.append(word)
        kept.append(word)
    return faulted, kept, counts, seq & 0xFF
