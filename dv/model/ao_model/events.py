# =============================================================================
# events.py : phantoms, event generator and stream builder
# =============================================================================
import math

import numpy as np

from . import geometry as geo
from . import words as wd


# -----------------------------------------------------------------------------
# Phantoms
# -----------------------------------------------------------------------------
class Cylinder:
    def __init__(self, size, radius, height=None):
        self.center = size.center
        self.radius = radius
        self.height = size.nz if height is None else height
        self.peak = 1.0

    def activity(self, point):
        dx = point[0] - self.center[0]
        dy = point[1] - self.center[1]
        inside = dx * dx + dy * dy <= self.radius ** 2 and \
            abs(point[2] - self.center[2]) <= self.height / 2.0
        return 1.0 if inside else 0.0

    def sample(self, rng):
        while True:
            point = (self.center[0] + rng.uniform(-self.radius, self.radius),
                     self.center[1] + rng.uniform(-self.radius, self.radius),
                     self.center[2] + rng.uniform(-0.5, 0.5) * self.height)
            if rng.uniform(0.0, self.peak) < self.activity(point):
                return np.array(point)


class Structured(Cylinder):
    """Cylinder with a hot sphere and a cold rod."""

    def __init__(self, size, radius, height=None):
        super().__init__(size, radius, height)
        self.peak = 4.0
        self.hot = (self.center[0] + 0.35 * radius, self.center[1], self.center[2])
        self.hot_radius = 0.25 * radius
        self.cold = (self.center[0] - 0.4 * radius, self.center[1] + 0.2 * radius)
        self.cold_radius = 0.2 * radius

    def activity(self, point):
        base = super().activity(point)
        if base == 0.0:
            return 0.0
        if sum((point[k] - self.hot[k]) ** 2 for k in range(3)) <= \
                self.hot_radius ** 2:
            return 4.0
        if (point[0] - self.cold[0]) ** 2 + (point[1] - self.cold[1]) ** 2 <= \
                self.cold_radius ** 2:
            return 0.0
        return 1.0


class Sphere:
    """Small uniform sphere, for events that meet on the same voxels."""

    def __init__(self, center, radius):
        self.center = np.array(center, dtype=np.float64)
        self.radius = radius

    def sample(self, rng):
        while True:
            offset = rng.uniform(-self.radius, self.radius, 3)
            if float(np.dot(offset, offset)) <= self.radius ** 2:
                return self.center + offset


# -----------------------------------------------------------------------------
# Coincidences
# -----------------------------------------------------------------------------
class Generator:
    def __init__(self, scanner, regs, rng, sigma=geo.SIGMA_VOXELS):
        self.scanner = scanner
        self.regs = regs
        self.rng = rng
        self.sigma = sigma

    def crystal_hit(self, point, direction):
        """Ring and in-ring index where a ray from point meets the ring."""
        cx, cy, _ = self.scanner.size.center
        px, py = point[0] - cx, point[1] - cy
        dx, dy = direction[0], direction[1]
        a = dx * dx + dy * dy
        b = 2.0 * (px * dx + py * dy)
        c = px * px + py * py - self.scanner.radius ** 2
        t = (-b + math.sqrt(b * b - 4.0 * a * c)) / (2.0 * a)
        hit = point + t * direction
        angle = math.atan2(hit[1] - cy, hit[0] - cx)
        index = int(round(angle / (2.0 * math.pi) * self.scanner.crystals)) \
            % self.scanner.crystals
        ring_z = [z / geo.COORD_ONE for z in self.scanner.ring]
        pitch = ring_z[1] - ring_z[0] if len(ring_z) > 1 else 1.0
        ring = int(round((hit[2] - ring_z[0]) / pitch))
        if ring < 0 or ring >= self.scanner.rings:
            return None
        return ring, index

    def tof_bin(self, point, end_a, end_b, blur=True):
        a = np.array(self.scanner.endpoint_float(*end_a))
        b = np.array(self.scanner.endpoint_float(*end_b))
        axis = (b - a) / np.linalg.norm(b - a)
        along = float(np.dot(point - 0.5 * (a + b), axis))
        if blur:
            along += self.rng.normal(0.0, self.sigma)
        return int(round(along / (self.regs["TOF_BIN"] / 65536.0)))

    def factors(self):
        mult = int(round(self.rng.uniform(0.8, 1.25) * (1 << 20)))
        add = int(round(self.rng.uniform(0.0, 0.05) * (1 << 20)))
        return mult, add

    def coincidence(self, phantom):
        while True:
            point = phantom.sample(self.rng)
            cos_polar = self.rng.uniform(-0.3, 0.3)
            azimuth = self.rng.uniform(0.0, 2.0 * math.pi)
            sin_polar = math.sqrt(1.0 - cos_polar ** 2)
            direction = np.array([sin_polar * math.cos(azimuth),
                                  sin_polar * math.sin(azimuth), cos_polar])
            end_a = self.crystal_hit(point, direction)
            end_b = self.crystal_hit(point, -direction)
            if end_a is None or end_b is None:
                continue
            apart = abs(end_a[1] - end_b[1])
            apart = min(apart, self.scanner.crystals - apart)
            if apart < self.regs["NEAR_MIN"]:
                continue
            tof = self.tof_bin(point, end_a, end_b)
            if abs(tof) > self.regs["TOF_LIMIT"]:
                continue
            mult, add = self.factors()
            return wd.event_word(end_a[0], end_a[1], end_b[0], end_b[1], tof,
                                 mult, add, gate=0)

    def events(self, phantom, count):
        return [self.coincidence(phantom) for _ in range(count)]


# -----------------------------------------------------------------------------
# Sequence numbering
# -----------------------------------------------------------------------------
class Stream:
    def __init__(self, seq=0):
        self.seq = seq

    def number(self, word):
        sealed = wd.with_seq(word, self.seq)
        self.seq = (self.seq + 1) & 0xFF
        return sealed

    def numbered(self, words):
        return [self.number(word) for word in words]
