# =============================================================================
# steps.py : motion corrector fixed-point steps
# =============================================================================
from collections import namedtuple
from decimal import Decimal, localcontext
from fractions import Fraction
from math import isqrt

# -----------------------------------------------------------------------------
# Integer helpers
# -----------------------------------------------------------------------------
def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def msb(value):
    return value.bit_length() - 1


def signed(value, width):
    """value modulo 2^width read as a signed width-bit number."""
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def fits(value, width, is_signed=True):
    if is_signed:
        return -(1 << (width - 1)) <= value < 1 << (width - 1)
    return 0 <= value < 1 << width


# -----------------------------------------------------------------------------
# Constant tables, round half up
# -----------------------------------------------------------------------------
CORDIC_ITER = 24


def _round_fraction(value):
    return (2 * value.numerator + value.denominator) // (2 * value.denominator)


def _round_sqrt(numerator, denominator):
    # floor(sqrt(n / d) + 1/2) = (floor(2 sqrt(n / d)) + 1) // 2
    return (isqrt((4 * numerator) // denominator) + 1) // 2


def _atan_turns():
    """round(2^32 atan(2^-i) / (2 pi)) from 60-digit series."""
    def arctan_inverse(n):
        # atan(1 / n)
        total, term, k, sign = Decimal(0), Decimal(1) / n, 1, 1
        while term > Decimal(10) ** -58:
            total += sign * term / k
            term /= n * n
            k += 2
            sign = -sign
        return total

    with localcontext() as context:
        context.prec = 60
        pi = 16 * arctan_inverse(Decimal(5)) - 4 * arctan_inverse(Decimal(239))
        table = []
        for i in range(CORDIC_ITER):
            angle = pi / 4 if i == 0 else arctan_inverse(Decimal(1 << i))
            turns = angle * (1 << 32) / (2 * pi)
            whole = int(turns.to_integral_value(rounding="ROUND_FLOOR"))
            fraction = turns - whole
            # No entry lies near a tie, so 60 digits decide every rounding
            assert abs(fraction - Decimal("0.5")) > Decimal(10) ** -30
            table.append(whole + (1 if fraction >= Decimal("0.5") else 0))
    return table


def _kinv():
    gain_sq = Fraction(1)
    for i in range(CORDIC_ITER):
        gain_sq *= 1 + Fraction(1, 1 << (2 * i))
    # round(2^32 / sqrt(g)) = round(sqrt(2^64 / g))
    return _round_sqrt((1 << 64) * gain_sq.denominator, gain_sq.numerator)


ATAN = _atan_turns()
KINV = _kinv()
RCP = [_round_fraction(Fraction(1 << 38, 129 + 2 * j)) for j in range(64)]
RSQ = {j: _round_sqrt(1 << 68, 2 * j + 1) for j in range(32, 128)}

# -----------------------------------------------------------------------------
# Arithmetic leaves
# -----------------------------------------------------------------------------
QUARTER = 1 << 30
HALF_TURN = 1 << 31
TURN = 1 << 32


def rotate(phi, x0):
    """(x0 cos phi, x0 sin phi) over the CORDIC gain, Q14.22 in, Q12.16 out."""
    q = ((phi + (1 << 29)) >> 30) % 4
    z = signed(phi - q * QUARTER, 32)
    x, y = x0, 0
    for i in range(CORDIC_ITER):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
    x, y = ((x, y), (-y, x), (-x, -y), (y, -x))[q]
    return rnd(x, 6), rnd(y, 6)


def angle(px, py):
    """Angle of (px, py) in Q0.32 turns."""
    x, y, z = px << 6, py << 6, 0
    if x < 0:
        x, y, z = -x, -y, HALF_TURN
    for i in range(CORDIC_ITER):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
    return z % TURN


def recip(a):
    """(y, p) with 1 / a = y 2^-(31 + p)."""
    assert 1 <= a < 1 << 31
    p = msb(a)
    m = a << (31 - p)
    y = RCP[(m >> 25) % 64]
    for _ in range(2):
        t = (m * y) >> 31
        y = (y * ((1 << 32) - t)) >> 31
    return y, p


def root(value):
    """Square root in the units of the square root of value's units."""
    assert 0 <= value < 1 << 62
    if value == 0:
        return 0
    p = msb(value)
    k = (p - 30) >> 1
    m = value >> (2 * k) if k >= 0 else value << (-2 * k)
    y = RSQ[m >> 25]
    for _ in range(2):
        t = (y * y) >> 31
        t = (m * t) >> 31
        y = (y * (3 * (1 << 30) - t)) >> 31
    r = (m * y) >> 31
    return r << (k - 15) if k >= 15 else rnd(r, 15 - k)


# -----------------------------------------------------------------------------
# Registers of the steps, at their reset values
# -----------------------------------------------------------------------------
Geometry = namedtuple(
    "Geometry",
    "radius fov_radius crystals ring_count ring_pitch ring_pitch_recip phi0 "
    "angle_step tof_bin_width tof_bin_recip tof_limit",
    defaults=(0x1900000, 0x1680000, 1024, 128, 0x40000, 0x4000000, 0,
              0x400000, 0x20000, 0x8000000, 511))

IDENTITY_MATRIX = ((1 << 24, 0, 0), (0, 1 << 24, 0), (0, 0, 1 << 24))


def from_registers(registers):
    """Geometry from a map of register names to values."""
    names = dict(radius="RADIUS", fov_radius="FOV_RADIUS", crystals="CRYSTALS_PER_RING",
                 ring_count="RING_COUNT", ring_pitch="RING_PITCH",
                 ring_pitch_recip="RING_PITCH_RECIP", phi0="PHI0", angle_step="ANGLE_STEP",
                 tof_bin_width="TOF_BIN_WIDTH", tof_bin_recip="TOF_BIN_RECIP",
                 tof_limit="TOF_LIMIT")
    return Geometry(**{field: registers[name] for field, name in names.items()})


def host_reciprocals(geometry):
    """ANGLE_STEP, RING_PITCH_RECIP and TOF_BIN_RECIP by the host rules."""
    return geometry._replace(
        angle_step=_round_fraction(Fraction(1 << 32, geometry.crystals)),
        ring_pitch_recip=_round_fraction(Fraction(1 << 44, geometry.ring_pitch)),
        tof_bin_recip=_round_fraction(Fraction(1 << 44, geometry.tof_bin_width)))


# -----------------------------------------------------------------------------
# Endpoint step
# -----------------------------------------------------------------------------
def crystal_position(ring, index, geometry):
    x0 = rnd(geometry.radius * KINV, 26)
    phi = (geometry.phi0 + index * geometry.angle_step) % TURN
    x, y = rotate(phi, x0)
    z = ((2 * ring + 1 - geometry.ring_count) * geometry.ring_pitch + 1) >> 1
    return x, y, z


def length_sq(point_a, point_b):
    return sum((b - a) ** 2 for a, b in zip(point_a, point_b))


def pose_matrix(w, x, y, z):
    one = 1 << 44
    return ((rnd(one - 2 * (y * y + z * z), 20), rnd(2 * (x * y - w * z), 20),
             rnd(2 * (x * z + w * y), 20)),
            (rnd(2 * (x * y + w * z), 20), rnd(one - 2 * (x * x + z * z), 20),
             rnd(2 * (y * z - w * x), 20)),
            (rnd(2 * (x * z - w * y), 20), rnd(2 * (y * z + w * x), 20),
             rnd(one - 2 * (x * x + y * y), 20)))


def transform(matrix, translation, point):
    return tuple(rnd(sum(m * p for m, p in zip(row, point)) + (t << 24), 24)
                 for row, t in zip(matrix, translation))


# -----------------------------------------------------------------------------
# Intersection step
# -----------------------------------------------------------------------------
A_MIN = 1 << 20
POS_W = 29
OFFSET_W = 32
U_W = 30

Intersection = namedtuple("Intersection", "miss p1 p2 offset")

# Formats of the terms: width and signedness
TERM_FORMATS = {
    "sx": (30, True), "sy": (30, True), "sz": (30, True),
    "dx": (29, True), "dy": (29, True), "dz": (29, True),
    "a": (30, False), "h": (30, True), "c": (30, True), "cf": (30, True),
    "disc": (60, True), "guard": (60, True), "s": (30, False),
    "length": (27, False), "shift": (32, True),
}


def intersect_terms(a_moved, b_moved, length_sq, tof, geometry):
    """Every term of the intersection, the MISS decision and the results."""
    s = [a + b for a, b in zip(a_moved, b_moved)]
    d = [b - a for a, b in zip(a_moved, b_moved)]
    terms = dict(zip(("sx", "sy", "sz"), s))
    terms.update(zip(("dx", "dy", "dz"), d))

    a = rnd(d[0] ** 2 + d[1] ** 2, 24)
    h = rnd(s[0] * d[0] + s[1] * d[1], 25)
    q = s[0] ** 2 + s[1] ** 2
    c = rnd(q - 4 * geometry.radius ** 2, 26)
    cf = rnd(q - 4 * geometry.fov_radius ** 2, 26)
    disc = h * h - a * c
    guard = h * h - a * cf
    miss = a < A_MIN or guard < 0 or disc <= 0
    terms.update(a=a, h=h, c=c, cf=cf, disc=disc, guard=guard, miss=miss)
    if miss:
        return terms

    root_d = root(disc)
    y, p = recip(a)
    v = sat(rnd(h * y, 7 + p), U_W)
    w = sat(rnd(root_d * y, 7 + p), U_W)
    u1 = sat(-v - w, U_W)
    u2 = sat(w - v, U_W)
    p1 = tuple(sat(rnd((si << 23) + u1 * di, 24), POS_W) for si, di in zip(s, d))
    p2 = tuple(sat(rnd((si << 23) + u2 * di, 24), POS_W) for si, di in zip(s, d))
    length = root(length_sq)
    shift = rnd(length * v, 24)
    offset = sat(tof * geometry.tof_bin_width + shift, OFFSET_W)
    terms.update(s=root_d, y=y, p=p, v=v, w=w, u1=u1, u2=u2, p1=p1, p2=p2,
                 length=length, shift=shift, offset=offset)
    return terms


def intersect(a_moved, b_moved, length_sq, tof, geometry):
    """New endpoints and TOF offset of the moved line, or a MISS."""
    terms = intersect_terms(a_moved, b_moved, length_sq, tof, geometry)
    if terms["miss"]:
        return Intersection(True, None, None, None)
    return Intersection(False, terms["p1"], terms["p2"], terms["offset"])


def format_faults(terms):
    """Terms that leave the format of section 6, which the spec assumes."""
    return [name for name, (width, is_signed) in TERM_FORMATS.items()
            if name in terms and not fits(terms[name], width, is_signed)]


# -----------------------------------------------------------------------------
# Re-binning step
# -----------------------------------------------------------------------------
DROP_NONE = 0
DROP_MISS = 1
DROP_AXIAL = 2
DROP_TOF = 3

Rebin = namedtuple("Rebin", "drop ring_a index_a ring_b index_b tof")


def crystal_index(point, geometry):
    theta = angle(point[0], point[1])
    index = rnd(((theta - geometry.phi0) % TURN) * geometry.crystals, 32)
    return 0 if index == geometry.crystals else index


def ring_of(point, geometry):
    return rnd(point[2] * geometry.ring_pitch_recip
               + ((geometry.ring_count - 1) << 43), 44)


def tof_bin(offset, geometry):
    return rnd(offset * geometry.tof_bin_recip, 44)


def rebin(p1, p2, offset, geometry, miss=False):
    """Crystal pair, TOF bin and drop class of two new endpoints."""
    if miss:
        return Rebin(DROP_MISS, None, None, None, None, None)
    ring_a, ring_b = ring_of(p1, geometry), ring_of(p2, geometry)
    index_a, index_b = crystal_index(p1, geometry), crystal_index(p2, geometry)
    tof = tof_bin(offset, geometry)
    if not (0 <= ring_a < geometry.ring_count and 0 <= ring_b < geometry.ring_count):
        drop = DROP_AXIAL
    elif abs(tof) > geometry.tof_limit:
        drop = DROP_TOF
    else:
        drop = DROP_NONE
    return Rebin(drop, ring_a, index_a, ring_b, index_b, tof)


# -----------------------------------------------------------------------------
# Whole event
# -----------------------------------------------------------------------------
def moved_endpoints(ring_a, index_a, ring_b, index_b, matrix, translation,
                    geometry):
    """A', B' and L^2 of the unmoved pair."""
    point_a = crystal_position(ring_a, index_a, geometry)
    point_b = crystal_position(ring_b, index_b, geometry)
    return (transform(matrix, translation, point_a),
            transform(matrix, translation, point_b),
            length_sq(point_a, point_b))


def correct(ring_a, index_a, ring_b, index_b, tof, matrix, translation,
            geometry):
    """Outcome of one event under the pose (matrix, translation)."""
    a_moved, b_moved, l2 = moved_endpoints(ring_a, index_a, ring_b, index_b,
                                           matrix, translation, geometry)
    line = intersect(a_moved, b_moved, l2, tof, geometry)
    return rebin(line.p1, line.p2, line.offset, geometry, line.miss)
