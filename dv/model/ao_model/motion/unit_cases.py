# =============================================================================
# unit_cases.py : intersection and re-binning unit bench cases
# =============================================================================
import collections
import json
import math
import os
import random

from .. import words as wd
from . import steps as st

MM = 1 << 16
PASS_LSB = 16
PASS_W = 112
POS_W = 29
LENGTH_SQ_W = 53
OFFSET_W = 32
NORM_TOL_MAX = (1 << 24) - 1

# Kinds of an expected line
KEPT = 0
DROPPED = 1
MARKER = 2

# Largest coordinate of a moved crystal and largest moved LOR: a crystal
# within 721 mm of the centre, LORs up to 1,443 mm, a quaternion norm up to
# 1 + 2^-8, whose matrix stretches by up to 1 + 2^-7, and 512 mm of
# translation
REACH = 1239 * MM
LENGTH_MAX = 1454 * MM


def hex_of(value, width):
    return "%0*x" % ((width + 3) // 4, value & ((1 << width) - 1))


def boundary(predicate, low, high):
    """Largest x in [low, high) with predicate(x) == predicate(low), where
    predicate changes once between low and high."""
    first = predicate(low)
    assert predicate(high) != first
    while high - low > 1:
        middle = (low + high) // 2
        if predicate(middle) == first:
            low = middle
        else:
            high = middle
    return low


def random_pose(rng, degrees, millimetres):
    """Matrix and translation of a random rigid move."""
    while True:
        axis = [rng.gauss(0.0, 1.0) for _ in range(3)]
        size = math.sqrt(sum(c * c for c in axis))
        if size > 1e-3:
            break
    half = math.radians(rng.uniform(-degrees, degrees)) / 2
    quaternion = [math.cos(half)] + [math.sin(half) * c / size for c in axis]
    quaternion = [round(c * (1 << 22)) for c in quaternion]
    translation = [round(rng.uniform(-millimetres, millimetres) * MM)
                   for _ in range(3)]
    return st.pose_matrix(*quaternion), translation


def random_geometry(rng):
    """Registers within the limits of the specification, host rules kept."""
    radius = rng.randrange(128 * MM, 512 * MM)
    pitch = rng.randrange(MM, 8 * MM)
    geometry = st.Geometry(
        radius=radius,
        fov_radius=rng.randrange(radius // 2, radius * 95 // 100),
        crystals=rng.randrange(64, 1025),
        ring_count=rng.randrange(8, 129),
        ring_pitch=pitch,
        phi0=rng.randrange(1 << 32),
        tof_bin_width=rng.randrange(MM, 64 * MM),
        tof_limit=rng.randrange(32, 512))
    return st.host_reciprocals(geometry)


# =============================================================================
# Stream of one bench
# =============================================================================
class Bench:
    """Stimulus and expected lines of one unit bench."""

    def __init__(self, rng):
        self.rng = rng
        self.stimulus = []
        self.expected = []
        self.counts = collections.Counter()
        self.label = ""

    def group(self, label):
        self.label = label

    def count(self, what):
        self.counts["%s %s" % (self.label, what)] += 1

    def bubbles(self, cycles):
        self.stimulus.append("b %d" % cycles)

    def drain(self):
        self.stimulus.append("d")

    def reset(self, cycles):
        self.stimulus.append("r %d" % cycles)
        self.counts["resets"] += 1

    def maybe_bubbles(self, chance):
        if self.rng.random() < chance:
            self.bubbles(self.rng.randrange(1, 4))

    def event_word(self, tof=None):
        rng = self.rng
        if tof is None:
            tof = rng.randrange(-512, 512)
        word = wd.event_word(rng.randrange(128), rng.randrange(1024),
                             rng.randrange(128), rng.randrange(1024), tof,
                             rng.randrange(1 << 24), rng.randrange(1 << 24),
                             rng.randrange(16))
        # Bits 29:16 are not fields of an event, and pass all the same
        word |= rng.randrange(1 << 14) << PASS_LSB
        return word >> PASS_LSB

    def marker_word(self):
        rng = self.rng
        word = wd.put(0, wd.KIND, wd.KIND_MARKER)
        word = wd.put(word, wd.CODE, rng.choice((wd.MARK_SUBSET_END, wd.MARK_TIME)))
        word |= rng.randrange(1 << 106) << PASS_LSB
        return word >> PASS_LSB

    def write(self, folder, name, summary):
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "stimulus.txt"), "w") as handle:
            handle.write("\n".join(self.stimulus + ["e"]) + "\n")
        with open(os.path.join(folder, "expected.txt"), "w") as handle:
            handle.write("\n".join(self.expected) + "\n")
        summary = dict(summary, name=name, words=len(self.expected),
                       groups=dict(sorted(self.counts.items())))
        with open(os.path.join(folder, "summary.json"), "w") as handle:
            json.dump(summary, handle, indent=1)
            handle.write("\n")
        return summary


# =============================================================================
# Intersection unit
# =============================================================================
class IntersectBench(Bench):

    def __init__(self, rng):
        super().__init__(rng)
        self.geometry = st.Geometry()
        self.seen = collections.Counter()

    def config(self, geometry):
        self.drain()
        self.geometry = geometry
        self.stimulus.append("g %s %s %s" % (
            hex_of(geometry.radius, 25), hex_of(geometry.fov_radius, 25),
            hex_of(geometry.tof_bin_width, 22)))

    def line(self, a_moved, b_moved, l2=None, tof=None, expect=None, wide=()):
        """One event on the moved endpoints; returns its terms. wide names
        the terms that may leave their format."""
        if l2 is None:
            l2 = st.length_sq(a_moved, b_moved)
        word = self.event_word(tof)
        tof = wd.signed(word >> (wd.TOF[1] - PASS_LSB), 10)
        assert all(abs(c) <= REACH for c in tuple(a_moved) + tuple(b_moved)), self.label
        assert st.length_sq(a_moved, b_moved) <= LENGTH_MAX ** 2, self.label
        terms = st.intersect_terms(a_moved, b_moved, l2, tof, self.geometry)
        faults = [name for name in st.format_faults(terms) if name not in wide]
        assert not faults, "%s: %s out of format" % (self.label, faults)
        assert 0 <= l2 < 1 << LENGTH_SQ_W
        if expect is not None:
            assert terms["miss"] == (expect == "miss"), self.label
        self.stimulus.append("w 0 %s %s %s" % (
            hex_of(word, PASS_W),
            " ".join(hex_of(v, POS_W) for v in tuple(a_moved) + tuple(b_moved)),
            hex_of(l2, LENGTH_SQ_W)))
        if terms["miss"]:
            self.expected.append("%d %s %s" % (DROPPED, hex_of(word, PASS_W),
                                               " ".join(["0"] * 7)))
            self.count("miss")
            return terms
        self.expected.append("%d %s %s %s" % (
            KEPT, hex_of(word, PASS_W),
            " ".join(hex_of(v, POS_W) for v in terms["p1"] + terms["p2"]),
            hex_of(terms["offset"], OFFSET_W)))
        self.count("kept")
        self.note(terms)
        return terms

    def note(self, terms):
        top, bottom = (1 << (POS_W - 1)) - 1, -(1 << (POS_W - 1))
        for name in ("p1", "p2"):
            if any(v in (top, bottom) for v in terms[name]):
                self.seen[name + " saturated"] += 1
        if terms["offset"] == (1 << 31) - 1:
            self.seen["offset saturated high"] += 1
        if terms["offset"] == -(1 << 31):
            self.seen["offset saturated low"] += 1
        if terms["guard"] == 0:
            self.seen["guard zero"] += 1
        if terms["a"] == st.A_MIN:
            self.seen["a at its limit"] += 1

    def marker(self):
        # The endpoint unit gives a marker zero endpoints and length
        word = self.marker_word()
        self.stimulus.append("w 1 %s %s %s" % (
            hex_of(word, PASS_W), " ".join(["0"] * 6), "0"))
        self.expected.append("%d %s %s" % (MARKER, hex_of(word, PASS_W),
                                           " ".join(["0"] * 7)))
        self.count("marker")

    def pair(self, ring_a, index_a, ring_b, index_b, matrix=st.IDENTITY_MATRIX,
             translation=(0, 0, 0), tof=None, expect=None, wide=()):
        a_moved, b_moved, l2 = st.moved_endpoints(
            ring_a, index_a, ring_b, index_b, matrix, translation, self.geometry)
        return self.line(a_moved, b_moved, l2, tof, expect, wide)


def mm_point(x, y, z):
    return (round(x * MM), round(y * MM), round(z * MM))


def unit_vector(degrees):
    return math.cos(math.radians(degrees)), math.sin(math.radians(degrees))


def chord(bench, degrees, distance, half_length, z_a=0.0, z_b=0.0, **options):
    """Line of the given direction at a signed distance from the axis."""
    ux, uy = unit_vector(degrees)
    nx, ny = -uy, ux
    a = mm_point(nx * distance - ux * half_length, ny * distance - uy * half_length, z_a)
    b = mm_point(nx * distance + ux * half_length, ny * distance + uy * half_length, z_b)
    return bench.line(a, b, **options)


def intersect_directed(bench):
    rng = bench.rng
    default = st.Geometry()
    r_mm, f_mm = default.radius / MM, default.fov_radius / MM

    # Lines through the axis
    bench.group("axis")
    bench.line(mm_point(-400, 0, 0), mm_point(400, 0, 0), tof=0, expect="kept")
    for degrees, tof in ((30, 511), (90, -512), (135, 37), (200, -1), (315, 0)):
        chord(bench, degrees, 0.0, 400.0, -100.0, 150.0, tof=tof, expect="kept")
    bench.line(mm_point(-100, 0, 10), mm_point(300, 0, -10), expect="kept")
    bench.line(mm_point(0, -250, 0), mm_point(0, 50, 300), expect="kept")
    bench.line(mm_point(-32, 0, 0), mm_point(32, 0, 0), expect="kept")
    bench.marker()

    # Field of view edge: the guard is zero at exactly FOV_RADIUS
    bench.group("fov")
    for sign in (1, -1):
        y = sign * default.fov_radius
        for step, expect in ((0, "kept"), (-sign, "kept"), (sign, "miss")):
            bench.line((-300 * MM, y + step, 0), (300 * MM, y + step, 40 * MM),
                       expect=expect)
        x = sign * default.fov_radius
        for step, expect in ((0, "kept"), (-sign, "kept"), (sign, "miss")):
            bench.line((x + step, 350 * MM, 5 * MM), (x + step, -350 * MM, -5 * MM),
                       expect=expect)
    for degrees in (10.0, 45.0, 100.0, 250.0):
        ux, uy = unit_vector(degrees)
        nx, ny = -uy, ux

        def moved(step):
            a = (round((nx * f_mm - ux * 300) * MM + nx * step),
                 round((ny * f_mm - uy * 300) * MM + ny * step), 0)
            b = (round((nx * f_mm + ux * 300) * MM + nx * step),
                 round((ny * f_mm + uy * 300) * MM + ny * step), 30 * MM)
            return a, b

        def kept(step):
            return not st.intersect_terms(*moved(step), 0, 0, bench.geometry)["miss"]

        last = boundary(kept, -64, 64)
        bench.line(*moved(last), expect="kept")
        bench.line(*moved(last + 1), expect="miss")
    bench.marker()
    bench.marker()

    # Lines that miss the cylinder or the field of view
    bench.group("outside")
    chord(bench, 0.0, 450.0, 300.0, expect="miss")
    chord(bench, 77.0, -600.0, 500.0, expect="miss")
    chord(bench, 12.0, 380.0, 300.0, expect="miss")
    chord(bench, 200.0, r_mm + 0.001, 300.0, expect="miss")
    bench.line(mm_point(1000, 1000, 0), mm_point(1100, 900, 50), expect="miss")

    # Smallest transverse extent
    bench.group("short")
    for dx, expect in (((1 << 22) - 2, "miss"), ((1 << 22) - 1, "kept"),
                       (1 << 22, "kept")):
        bench.line((-(dx // 2), 0, 0), (dx - dx // 2, 0, 0), expect=expect)
        bench.line((100 * MM, 150 * MM - dx, 7 * MM), (100 * MM, 150 * MM, -7 * MM),
                   expect=expect)
    for a, b in (((5, 7, -100 * MM), (5, 7, 100 * MM)),
                 ((200 * MM, -30 * MM, 0), (200 * MM, -30 * MM, 900 * MM)),
                 ((0, 0, 0), (1, 1, 1000 * MM)),
                 ((10 * MM, 0, 0), (10 * MM + 40 * MM, 40 * MM, 0))):
        bench.line(a, b, expect="miss")

    def short(length):
        ux, uy = unit_vector(45.0)
        a = (round(-ux * length), round(-uy * length), 0)
        b = (round(ux * length), round(uy * length), 0)
        return a, b

    last = boundary(lambda n: st.intersect_terms(*short(n), 0, 0, bench.geometry)["miss"],
                    30 * MM, 34 * MM)
    bench.line(*short(last), expect="miss")
    bench.line(*short(last + 1), expect="kept")
    bench.marker()

    # Diagonal and axis-parallel lines
    bench.group("diagonal")
    bench.line(mm_point(-250, -250, 0), mm_point(250, 250, 0), expect="kept")
    bench.line(mm_point(-250, 250, 20), mm_point(250, -250, -20), expect="kept")
    bench.line(mm_point(-200, 100, 0), mm_point(200, 500, 0), expect="kept")
    bench.line(mm_point(-300, 50, -300), mm_point(300, 50, 300), expect="kept")
    bench.line(mm_point(-100, -100, -141.421356), mm_point(100, 100, 141.421356),
               expect="kept")
    bench.line(mm_point(300, 300, 0), mm_point(-300, -300, 0), expect="kept")
    bench.group("parallel")
    for y in (0.0, 100.0, -250.0, 359.0):
        bench.line(mm_point(-390, y, 12), mm_point(390, y, 12), expect="kept")
    for x in (0.0, 200.0, -359.0):
        bench.line(mm_point(x, 390, -3), mm_point(x, -390, 60), expect="kept")
    bench.line(mm_point(-390, 10, -500), mm_point(390, 10, 500), expect="kept")
    bench.marker()

    # Crystal pairs under the identity pose
    bench.group("identity")
    pairs = [((0, 0), (127, 512)), ((64, 256), (64, 768)), ((10, 128), (100, 640)),
             ((5, 0), (5, 1)), ((0, 0), (0, 300)), ((127, 1023), (0, 511)),
             ((3, 900), (90, 387)), ((40, 17), (41, 529))]
    for step in (146, 147, 148):
        pairs.append(((20, 1000), (21, (1000 + step) % 1024)))
    for _ in range(30):
        pairs.append(((rng.randrange(128), rng.randrange(1024)),
                      (rng.randrange(128), rng.randrange(1024))))
    for (ring_a, index_a), (ring_b, index_b) in pairs:
        terms = bench.pair(ring_a, index_a, ring_b, index_b)
        if not terms["miss"]:
            bench.seen["identity h"] = max(bench.seen["identity h"], abs(terms["h"]))
        bench.maybe_bubbles(0.2)
    bench.marker()

    # Endpoints near their reach and saturated results
    bench.group("saturate")
    bench.line(mm_point(-32, 0, -700), mm_point(32, 0, 700), expect="kept")
    bench.line(mm_point(32, 0, 700), mm_point(-32, 0, -700), expect="kept")
    bench.line(mm_point(-32, 5, 536), mm_point(32, 5, 1236), expect="kept")
    bench.line(mm_point(20, -40, -1236), mm_point(84, -40, 200), expect="kept")
    bench.line((-REACH, -REACH, -REACH),
               (-REACH + 900 * MM, -REACH + 900 * MM, -REACH + 500 * MM), expect="kept")
    bench.line((REACH, -REACH, REACH),
               (REACH - 700 * MM, -REACH + 800 * MM, REACH - 600 * MM))
    bench.line((-600 * MM, 0, 1000 * MM), (700 * MM, 0, 400 * MM), expect="kept")
    bench.line((0, 0, 0), (1, 0, 0), l2=0, expect="miss")
    bench.line(mm_point(-400, 0, 0), mm_point(400, 0, 0), l2=0, tof=5, expect="kept")
    bench.line(mm_point(-400, 0, 0), mm_point(400, 0, 0), l2=(1 << 53) - 1, tof=-5,
               expect="kept")
    bench.line(mm_point(-100, 20, 0), mm_point(700, 20, 0), l2=(1 << 53) - 1,
               expect="kept")
    bench.marker()

    # Offset at the limits of its format
    bench.group("offset")
    bench.config(default._replace(tof_bin_width=(1 << 22) - 1))
    for tof, shift in ((511, 1), (-512, -1), (511, -1), (-512, 1), (0, 1)):
        a, b = mm_point(-300 + shift * 200, 0, 0), mm_point(500 + shift * 200, 0, 0)
        bench.line(a, b, l2=(1 << 53) - 1, tof=tof, expect="kept")
        bench.line(a, b, l2=0, tof=tof, expect="kept")
    bench.config(default._replace(tof_bin_width=MM))
    bench.line(mm_point(-100, 0, 0), mm_point(500, 0, 0), tof=-512, expect="kept")
    bench.config(default._replace(tof_bin_width=0))
    bench.line(mm_point(-100, 0, 0), mm_point(500, 0, 0), tof=300, expect="kept")

    # Tangent lines where the field of view reaches the cylinder and past it
    bench.group("tangent")
    bench.config(default._replace(fov_radius=default.radius))
    y = default.radius
    bench.line((-300 * MM, y, 0), (300 * MM, y, 0), expect="miss")
    bench.line((-300 * MM, y - 1, 0), (300 * MM, y - 1, 0), expect="kept")
    bench.line((-300 * MM, -y, 0), (300 * MM, -y, 9 * MM), expect="miss")
    bench.config(default._replace(fov_radius=480 * MM))
    chord(bench, 33.0, r_mm + 5.0, 300.0, expect="miss")
    chord(bench, 33.0, r_mm - 5.0, 300.0, expect="kept")
    chord(bench, 210.0, 470.0, 300.0, expect="miss")
    bench.config(st.Geometry(radius=(1 << 25) - 1, fov_radius=((1 << 25) - 1) * 19 // 20))
    chord(bench, 71.0, 0.0, 511.0, 500.0, -500.0, expect="kept")
    chord(bench, 250.0, 480.0, 300.0, expect="kept")

    # The largest scanner under a pose at the norm tolerance: a LOR turned
    # into the transverse plane takes all 30 bits of a
    bench.group("wide")
    largest = st.host_reciprocals(st.Geometry(radius=(1 << 25) - 1,
                                              fov_radius=((1 << 25) - 1) * 19 // 20,
                                              ring_pitch=(1 << 19) - 1))
    bench.config(largest)
    quaternion = (1600487, 0, 3885784, 0)
    assert abs(sum(c * c for c in quaternion) - (1 << 44)) <= NORM_TOL_MAX << 12
    terms = bench.pair(0, 0, 127, 512, st.pose_matrix(*quaternion), (0, 0, 0), tof=0,
                       expect="kept")
    assert terms["a"] >= 1 << 29
    bench.config(st.Geometry(radius=64 * MM, fov_radius=60 * MM))
    chord(bench, 5.0, 0.0, 64.0, expect="kept")
    chord(bench, 5.0, 59.0, 64.0, expect="kept")
    bench.config(default)

    # Markers back to back, and a reset in mid-stream
    bench.group("markers")
    for _ in range(4):
        bench.marker()
    chord(bench, 60.0, 100.0, 390.0, expect="kept")
    bench.marker()
    chord(bench, 61.0, 100.0, 390.0, expect="kept")
    bench.group("reset")
    for _ in range(12):
        chord(bench, rng.uniform(0, 360), rng.uniform(-350, 350), 390.0)
    bench.reset(3)
    chord(bench, 15.0, 20.0, 390.0, expect="kept")
    bench.marker()
    for _ in range(6):
        chord(bench, rng.uniform(0, 360), rng.uniform(-350, 350), 390.0)
    bench.reset(1)
    bench.marker()
    chord(bench, 16.0, 20.0, 390.0, expect="kept")
    bench.drain()

    for what in ("p1 saturated", "p2 saturated", "offset saturated high",
                 "offset saturated low", "guard zero", "a at its limit"):
        assert bench.seen[what], "no directed case with " + what
    assert bench.seen["identity h"] < 64


# Lattice segments on lines of direction (12, 5), (5, 12) and (8, 15), which
# pass 3/13, 1/13 and 1/17 of a unit inside the default FOV_RADIUS. Each one
# puts Q - 4 F^2 three units below a rounding boundary of cF and leaves G
# between zero and a, so one unit more of cF would drop the line.
FOV_ROUNDING = [
    ((-5712741, 23178731, 0), (12435687, 30740576, 20 * MM)),
    ((5712741, -23178731, 0), (-12435687, -30740576, 20 * MM)),
    ((-15374302, 24443371, 0), (-11492557, 33759559, 20 * MM)),
    ((-23687801, 5720413, 0), (-18938369, 14625598, 20 * MM)),
]


def intersect_edges(bench):
    """Lines whose outcome turns on one unit of an intermediate term."""
    default = st.Geometry()
    f = default.fov_radius

    # Tangent to the field of view, cF at a rounding
    bench.group("fov rounding")
    for a, b in FOV_ROUNDING:
        dx, dy = b[0] - a[0], b[1] - a[1]
        cross = dx * a[1] - dy * a[0]
        assert (f - 1) ** 2 * (dx * dx + dy * dy) < cross * cross <= f * f * (dx * dx + dy * dy)
        q = (a[0] + b[0]) ** 2 + (a[1] + b[1]) ** 2
        assert (q - 4 * f * f + (1 << 25)) % (1 << 26) >= (1 << 26) - 4
        terms = bench.line(a, b, expect="kept")
        assert 0 <= terms["guard"] < terms["a"]
    bench.marker()

    # A field of view of zero radius keeps only lines through the axis
    bench.group("fov zero")
    bench.config(default._replace(fov_radius=0))
    bench.line(mm_point(-400, 0, 0), mm_point(400, 0, 30), expect="kept")
    bench.line(mm_point(-300, -200, 0), mm_point(300, 200, 0), expect="kept")
    bench.line(mm_point(-400, 1, 0), mm_point(400, 1, 0), expect="miss")
    # G of a line through the axis is a rounding error, so either outcome
    bench.line(mm_point(5, -400, 0), mm_point(-5, 400, 0))
    bench.line(mm_point(-400, -100, 0), mm_point(400, -100, 0), expect="miss")
    bench.config(default)
    bench.marker()

    # Segments of 128 mm along an axis, so that a is 2^22 and its reciprocal
    # starts from a mantissa of exactly 2^31. Far out on the axis h / a is
    # about 8.1 or 8.6, where one unit of the reciprocal changes the rounding
    # of v.
    bench.group("power of two")
    for centre in (1101, -1101, 1037, -1037):
        for axis in (0, 1):
            ends = [[0, 0, 0], [0, 0, 0]]
            ends[0][axis] = (centre - 64) * MM
            ends[1][axis] = (centre + 64) * MM
            terms = bench.line(tuple(ends[0]), tuple(ends[1]), expect="kept")
            assert terms["a"] == 1 << 22
            bench.maybe_bubbles(0.3)
    bench.line(mm_point(-1165, 100, 0), mm_point(-1037, 100, 50), expect="kept")
    bench.marker()
    bench.drain()

    # Reset in mid-stream, a word in the first cycle after it
    bench.group("reset")
    for a, b in FOV_ROUNDING:
        bench.line(a, b)
    bench.reset(3)
    bench.line(*FOV_ROUNDING[0], expect="kept")
    bench.marker()
    bench.line(mm_point(1037, 0, 0), mm_point(1165, 0, 0), expect="kept")
    bench.drain()
    for a, b in FOV_ROUNDING[2:]:
        bench.line(a, b)
    bench.reset(1)
    bench.marker()
    bench.line(mm_point(0, -1165, 0), mm_point(0, -1037, 0), expect="kept")
    bench.drain()


def random_line(rng):
    """Moved endpoints anywhere within reach, at most LENGTH_MAX apart."""
    while True:
        a = [rng.randrange(-REACH, REACH + 1) for _ in range(3)]
        length = rng.uniform(0, LENGTH_MAX)
        direction = [rng.gauss(0, 1) for _ in range(3)]
        size = math.sqrt(sum(c * c for c in direction)) or 1.0
        b = [round(p + length * c / size) for p, c in zip(a, direction)]
        if all(abs(c) <= REACH for c in b):
            return tuple(a), tuple(b)


def intersect_random(bench, count):
    rng = bench.rng
    geometries = [st.Geometry()] + [random_geometry(rng) for _ in range(3)]
    share = count // len(geometries)
    for number, geometry in enumerate(geometries):
        bench.group("random")
        bench.config(geometry)
        matrix, translation = random_pose(rng, 15.0, 30.0)
        for index in range(share):
            if index % 400 == 399:
                large = rng.random() < 0.5
                matrix, translation = random_pose(rng, 180.0 if large else 15.0,
                                                  512.0 if large else 30.0)
            pick = rng.random()
            if pick < 0.05:
                bench.marker()
            elif pick < 0.15:
                # Retry lines that leave a format of section 6
                while True:
                    a, b = random_line(rng)
                    l2 = rng.randrange(1 << LENGTH_SQ_W)
                    word_tof = rng.randrange(-512, 512)
                    terms = st.intersect_terms(a, b, l2, word_tof, bench.geometry)
                    if not st.format_faults(terms):
                        break
                bench.line(a, b, l2, word_tof)
            else:
                # Pairs mostly across the ring, so that most lines are kept
                index_a = rng.randrange(geometry.crystals)
                index_b = rng.randrange(geometry.crystals)
                if rng.random() < 0.8:
                    index_b = round(index_a + geometry.crystals * rng.uniform(0.2, 0.8))
                bench.pair(rng.randrange(geometry.ring_count), index_a,
                           rng.randrange(geometry.ring_count),
                           index_b % geometry.crystals, matrix, translation)
            bench.maybe_bubbles(0.1)
        if number == 1:
            bench.reset(2)


# =============================================================================
# Re-binning unit
# =============================================================================
class RebinBench(Bench):

    def __init__(self, rng):
        super().__init__(rng)
        self.geometry = st.Geometry()

    def config(self, geometry):
        self.drain()
        self.geometry = geometry
        self.stimulus.append("g %s %s %s %s %s %s" % (
            hex_of(geometry.phi0, 32), hex_of(geometry.crystals, 11),
            hex_of(geometry.ring_count, 8), hex_of(geometry.ring_pitch_recip, 29),
            hex_of(geometry.tof_bin_recip, 29), hex_of(geometry.tof_limit, 9)))

    def points(self, p1, p2, offset, miss=False, expect=None):
        assert all(-(1 << 28) <= v < 1 << 28 for v in p1 + p2)
        assert -(1 << 31) <= offset < 1 << 31
        word = self.event_word()
        result = st.rebin(p1, p2, offset, self.geometry, miss)
        if expect is not None:
            assert result.drop == expect, "%s: drop %d" % (self.label, result.drop)
        self.stimulus.append("w 0 %d %s %s %s" % (
            int(miss), hex_of(word, PASS_W),
            " ".join(hex_of(v, POS_W) for v in tuple(p1) + tuple(p2)),
            hex_of(offset, OFFSET_W)))
        if result.drop != st.DROP_NONE:
            self.expected.append("%d %d %s" % (DROPPED, result.drop,
                                               hex_of(word, PASS_W)))
            self.count(("none", "miss", "axial", "tof")[result.drop])
            return result
        full = word << PASS_LSB
        for bits, value in ((wd.RING_A, result.ring_a), (wd.INDEX_A, result.index_a),
                            (wd.RING_B, result.ring_b), (wd.INDEX_B, result.index_b),
                            (wd.TOF, result.tof)):
            full = wd.put(full, bits, value & ((1 << (bits[0] - bits[1] + 1)) - 1))
        self.expected.append("%d %d %s" % (KEPT, st.DROP_NONE,
                                           hex_of(full >> PASS_LSB, PASS_W)))
        self.count("written")
        return result

    def marker(self):
        # The intersection unit gives a marker no MISS and zero numbers
        word = self.marker_word()
        self.stimulus.append("w 1 0 %s %s %s" % (
            hex_of(word, PASS_W), " ".join(["0"] * 6), "0"))
        self.expected.append("%d %d %s" % (MARKER, st.DROP_NONE, hex_of(word, PASS_W)))
        self.count("marker")

    def on_cylinder(self, radius_mm=400.0, ring=None):
        """A point at a random angle, on a ring centre unless given."""
        rng = self.rng
        turns = rng.random()
        if ring is None:
            ring = rng.randrange(self.geometry.ring_count)
        z = ((2 * ring + 1 - self.geometry.ring_count) * self.pitch() + 1) >> 1
        return (round(radius_mm * MM * math.cos(2 * math.pi * turns)),
                round(radius_mm * MM * math.sin(2 * math.pi * turns)), z)

    def pitch(self):
        return round((1 << 44) / self.geometry.ring_pitch_recip)

    def safe_offset(self):
        limit = self.geometry.tof_limit
        bins = self.rng.randrange(-limit, limit + 1)
        return round(bins * (1 << 44) / self.geometry.tof_bin_recip)


def point_at(turns_q32, radius, z):
    phase = 2 * math.pi * turns_q32 / (1 << 32)
    return (round(radius * math.cos(phase)), round(radius * math.sin(phase)), z)


def rebin_directed(bench):
    rng = bench.rng
    configs = [
        st.Geometry(),
        st.host_reciprocals(st.Geometry(phi0=0xC0123456, crystals=1000, ring_count=97,
                                        ring_pitch=round(3.3 * MM),
                                        tof_bin_width=round(1.7 * MM), tof_limit=300)),
        st.host_reciprocals(st.Geometry(crystals=1, ring_count=1, tof_limit=0)),
        st.host_reciprocals(st.Geometry(phi0=0xFFFFFFFF, crystals=7, tof_limit=1,
                                        ring_pitch=8 * MM - 1)),
        st.host_reciprocals(st.Geometry(phi0=0x00000001, crystals=1024,
                                        ring_pitch=MM, tof_bin_width=64 * MM - 1)),
    ]
    radius = 400 * MM
    for number, geometry in enumerate(configs):
        bench.config(geometry)
        n = geometry.crystals
        z0 = bench.on_cylinder(ring=0)[2]
        safe = bench.on_cylinder

        # In-ring index at the wrap and beside it
        bench.group("wrap")
        # A single crystal takes every angle, so it has no boundary to search
        for centre in (-0.5, 0.5, n - 1.5) if n > 1 else ():
            target = geometry.phi0 + round(centre * (1 << 32) / n)

            def index_of(t):
                return st.crystal_index(point_at(t, radius, z0), geometry)

            last = boundary(lambda t: index_of(t) == index_of(target - 4096),
                            target - 4096, target + 4096)
            for t in (last, last + 1):
                point = point_at(t, radius, z0)
                bench.points(point, safe(), bench.safe_offset())
                bench.points(safe(), point, bench.safe_offset())
        for index in sorted({0, n - 1, n // 2}):
            point = st.crystal_position(number % geometry.ring_count, index, geometry)
            bench.points(point, safe(), bench.safe_offset())
        bench.points(point_at(geometry.phi0 - 1, radius, z0), safe(), bench.safe_offset())
        bench.marker()

        # Rings at and past the first and last
        bench.group("ring")
        rings = geometry.ring_count
        for target in (-0.5, rings - 0.5):
            edge = round((target - (rings - 1) / 2) * (1 << 44) / geometry.ring_pitch_recip)
            xy = bench.on_cylinder()[:2]
            last = boundary(lambda z: st.ring_of(xy + (z,), geometry) < round(target + 0.5),
                            edge - 64, edge + 64)
            for z in (last, last + 1):
                bench.points(xy + (z,), safe(), bench.safe_offset())
                bench.points(safe(), xy + (z,), bench.safe_offset())
        for z in ((1 << 28) - 1, -(1 << 28)):
            bench.points(bench.on_cylinder()[:2] + (z,), safe(), bench.safe_offset(),
                         expect=st.DROP_AXIAL)
        bench.points(bench.on_cylinder(ring=rings - 1), bench.on_cylinder(ring=0),
                     bench.safe_offset())
        bench.marker()

        # TOF at and past TOF_LIMIT in both signs
        bench.group("tof")
        limit = geometry.tof_limit
        for target in (limit + 0.5, -limit - 0.5):
            edge = round(target * (1 << 44) / geometry.tof_bin_recip)
            last = boundary(lambda o: abs(st.tof_bin(o, geometry)) > limit,
                            edge - 64, edge + 64)
            for offset in (last, last + 1):
                bench.points(safe(), safe(), offset)
        for offset in ((1 << 31) - 1, -(1 << 31), 0, 1, -1):
            bench.points(safe(), safe(), offset)
        bench.points(bench.on_cylinder()[:2] + ((1 << 28) - 1,), safe(), (1 << 31) - 1,
                     expect=st.DROP_AXIAL)
        bench.marker()

        # Vectoring on the axes, in every quadrant and near the origin
        bench.group("quadrant")
        r = radius
        diagonal = round(radius / math.sqrt(2))
        points = [(r, 0), (0, r), (-r, 0), (0, -r), (r, 1), (r, -1), (-r, 1), (-r, -1),
                  (1, r), (-1, r), (1, -r), (-1, -r), (diagonal, diagonal),
                  (-diagonal, diagonal), (-diagonal, -diagonal), (diagonal, -diagonal),
                  (1, 0), (0, 1), (-1, 0), (0, -1), (1, 1), (-1, -1), (0, 0),
                  ((1 << 28) - 1, 0), (-(1 << 28), 0), (-(1 << 28), -(1 << 28)),
                  ((1 << 28) - 1, -(1 << 28)), (-(1 << 28), 1)]
        for xy in points:
            bench.points(xy + (z0,), safe(), bench.safe_offset())
            bench.points(safe(), xy + (z0,), bench.safe_offset())
            bench.maybe_bubbles(0.2)
        for _ in range(8):
            turns = rng.randrange(1 << 32)
            bench.points(point_at(turns, rng.randrange(MM, 1 << 28), z0), safe(),
                         bench.safe_offset())

        # MISS decided upstream, whatever the points
        bench.group("miss")
        for _ in range(4):
            garbage = tuple(rng.randrange(-(1 << 28), 1 << 28) for _ in range(6))
            bench.points(garbage[:3], garbage[3:], rng.randrange(-(1 << 31), 1 << 31),
                         miss=True, expect=st.DROP_MISS)
        bench.points(safe(), safe(), bench.safe_offset(), miss=True, expect=st.DROP_MISS)
        bench.marker()
        bench.marker()

    # Reset in mid-stream, a word in the first cycle after it
    bench.config(configs[0])
    bench.group("reset")
    for _ in range(10):
        bench.points(bench.on_cylinder(), bench.on_cylinder(), bench.safe_offset())
    bench.reset(3)
    bench.points(bench.on_cylinder(), bench.on_cylinder(), bench.safe_offset())
    bench.marker()
    for _ in range(5):
        bench.points(bench.on_cylinder(), bench.on_cylinder(), bench.safe_offset())
    bench.reset(1)
    bench.marker()
    bench.points(bench.on_cylinder(), bench.on_cylinder(), bench.safe_offset())
    bench.drain()

    for what in ("written", "miss", "axial", "tof"):
        assert any(key.endswith(" " + what) for key in bench.counts), "no directed " + what


def rebin_random(bench, count):
    rng = bench.rng
    geometries = [st.Geometry()] + [random_geometry(rng) for _ in range(3)]
    share = count // len(geometries)
    for number, geometry in enumerate(geometries):
        bench.group("random")
        bench.config(geometry)
        matrix, translation = random_pose(rng, 15.0, 30.0)
        rings = geometry.ring_count
        for _ in range(share):
            pick = rng.random()
            if pick < 0.05:
                bench.marker()
            elif pick < 0.45:
                # Points on the cylinder, rings and bins a little past the limits
                radius_mm = geometry.radius / MM
                points = []
                for _ in range(2):
                    turns = rng.random()
                    ring = rng.uniform(-1.5, rings + 0.5)
                    z = round((ring - (rings - 1) / 2) * bench.pitch())
                    points.append((round(radius_mm * MM * math.cos(2 * math.pi * turns)),
                                   round(radius_mm * MM * math.sin(2 * math.pi * turns)),
                                   z))
                bins = rng.uniform(-geometry.tof_limit - 3, geometry.tof_limit + 3)
                offset = round(bins * (1 << 44) / geometry.tof_bin_recip)
                bench.points(points[0], points[1], max(-(1 << 31), min((1 << 31) - 1, offset)))
            elif pick < 0.55:
                values = [rng.randrange(-(1 << 28), 1 << 28) for _ in range(6)]
                bench.points(tuple(values[:3]), tuple(values[3:]),
                             rng.randrange(-(1 << 31), 1 << 31), miss=rng.random() < 0.2)
            else:
                # Results of the intersection step for moved crystal pairs
                a_moved, b_moved, l2 = st.moved_endpoints(
                    rng.randrange(rings), rng.randrange(geometry.crystals),
                    rng.randrange(rings), rng.randrange(geometry.crystals),
                    matrix, translation, geometry)
                line = st.intersect(a_moved, b_moved, l2, rng.randrange(-512, 512), geometry)
                if line.miss:
                    bench.points(a_moved, b_moved, 0, miss=True)
                else:
                    bench.points(line.p1, line.p2, line.offset)
            bench.maybe_bubbles(0.1)
        if number == 2:
            bench.reset(2)


# =============================================================================
# Entry
# =============================================================================
UNITS = {
    "intersect": (IntersectBench, intersect_directed, intersect_random),
    "rebin": (RebinBench, rebin_directed, rebin_random),
}


# Directed parts that a case can name in place of its unit's own
PARTS = {
    "intersect_edges": intersect_edges,
}


def generate(desc, folder):
    kind, directed, random_part = UNITS[desc["unit"]]
    bench = kind(random.Random(desc["seed"]))
    bench.config(st.Geometry())
    part = desc.get("directed", True)
    if isinstance(part, str):
        PARTS[part](bench)
    elif part:
        directed(bench)
    if desc.get("random", 0):
        random_part(bench, desc["random"])
    bench.drain()
    return bench.write(folder, desc["name"], {"unit": desc["unit"],
                                              "seed": desc["seed"]})
