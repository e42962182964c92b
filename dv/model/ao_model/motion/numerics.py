# =============================================================================
# numerics.py : fixed-point event path of the motion corrector
# =============================================================================
import math

import numpy as np

# -----------------------------------------------------------------------------
# Formats (fraction bits)
# -----------------------------------------------------------------------------
POS_FRAC = 16           # positions, translation, radii, pitches, L
POS_W = 29              # signed Q12.16
QUAT_FRAC = 22
MAT_FRAC = 24
ANGLE_W = 32            # unsigned turns
CORDIC_GUARD = 6
CORDIC_ITER = 24
QUAD_FRAC = 8           # a, h, c and s in mm^2
DISC_FRAC = 2 * QUAD_FRAC
U_FRAC = 24             # u1, u2, v = h / a, w = sqrt(D) / a
U_W = 30
RECIP_FRAC = 28         # RING_PITCH_RECIP and TOF_BIN_RECIP
A_MIN = 1 << (12 + QUAD_FRAC)    # a below 4096 mm^2 (64 mm across) is a MISS
NEWTON_STEPS = 2

POS_MAX = (1 << (POS_W - 1)) - 1
POS_MIN = -(1 << (POS_W - 1))
U_MAX = (1 << (U_W - 1)) - 1
U_MIN = -(1 << (U_W - 1))
OFFSET_W = 32           # TOF offset, signed Q15.16 mm
OFFSET_MAX = (1 << (OFFSET_W - 1)) - 1
OFFSET_MIN = -(1 << (OFFSET_W - 1))
TURN = 1 << ANGLE_W


# -----------------------------------------------------------------------------
# Constant tables
# -----------------------------------------------------------------------------
def round_half_up(value):
    return int(math.floor(value + 0.5))


ATAN = [round_half_up(TURN * math.atan(2.0 ** -i) / (2.0 * math.pi))
        for i in range(CORDIC_ITER)]


def _kinv():
    gain = 1.0
    for i in range(CORDIC_ITER):
        gain *= math.sqrt(1.0 + 2.0 ** (-2 * i))
    return round_half_up(TURN / gain)


KINV = _kinv()

# Reciprocal seed over m in [1, 2), six index bits, at the middle of each step
RCP_SEED = [round_half_up(2.0 ** 38 / (129 + 2 * j)) for j in range(64)]

# Inverse square root seed over m in [1, 4), index j from 32 to 127
RSQ_SEED = [0] * 32 + [round_half_up(2.0 ** 34 / math.sqrt(2 * j + 1))
                       for j in range(32, 128)]

_RCP = np.array(RCP_SEED, dtype=np.int64)
_RSQ = np.array(RSQ_SEED, dtype=np.int64)
_ATAN = [int(v) for v in ATAN]


# -----------------------------------------------------------------------------
# Integer helpers on int64 arrays
# -----------------------------------------------------------------------------
def i64(value):
    return np.asarray(value, dtype=np.int64)


def msb(x):
    """Index of the highest set bit of every x > 0 (zero for x <= 0)."""
    x = i64(x)
    safe = np.maximum(x, 1)
    p = np.frexp(safe.astype(np.float64))[1].astype(np.int64) - 1
    p = np.where((safe >> p) == 0, p - 1, p)
    p = np.where((safe >> np.minimum(p + 1, 62)) != 0, p + 1, p)
    return p


def shift_left(x, s):
    """x * 2^s for a per-element s that may be negative (floor)."""
    s = i64(s)
    return np.where(s >= 0, x << np.maximum(s, 0), x >> np.maximum(-s, 0))


def round_shift(x, s):
    """x / 2^s rounded half up, s >= 1 per element."""
    return (x + (i64(1) << (s - 1))) >> s


def clamp(x, low, high):
    return np.minimum(np.maximum(x, low), high)


def wrap_signed(x, width):
    half = 1 << (width - 1)
    return ((x + half) & ((1 << width) - 1)) - half


# -----------------------------------------------------------------------------
# Reciprocal and square root
# -----------------------------------------------------------------------------
def recip(a):
    """(y, p) with 1 / a close to y 2^-(31 + p), for integers 1 <= a < 2^31."""
    a = i64(a)
    p = msb(a)
    m = a << (31 - p)
    y = _RCP[(m >> 25) & 63]
    for _ in range(NEWTON_STEPS):
        t = (m * y) >> 31
        y = (y * ((i64(1) << 32) - t)) >> 31
    return y, p


def isqrt_fixed(x):
    """sqrt(x) rounded to an integer by the seed and Newton procedure,
    for integers 0 <= x < 2^62 (zero gives zero)."""
    x = i64(x)
    positive = x > 0
    safe = np.where(positive, x, 1)
    p = msb(safe)
    k = (p - 30) >> 1
    m = shift_left(safe, -2 * k)
    y = _RSQ[m >> 25]
    for _ in range(NEWTON_STEPS):
        t = (y * y) >> 31
        t = (m * t) >> 31
        y = (y * (3 * (i64(1) << 30) - t)) >> 31
    r = (m * y) >> 31
    up = np.maximum(k - 15, 0)
    down = np.maximum(15 - k, 1)
    s = np.where(k >= 15, r << up, (r + (i64(1) << (down - 1))) >> down)
    return np.where(positive, s, 0)


# -----------------------------------------------------------------------------
# CORDIC
# -----------------------------------------------------------------------------
def cordic_rotate(phi, x0):
    """(R cos, R sin) of phi turns, Q.16, from x0 = R / K with guard bits."""
    phi = i64(phi) & (TURN - 1)
    quadrant = ((phi + (1 << 29)) >> 30) & 3
    z = wrap_signed(phi - (quadrant << 30), ANGLE_W)
    x = np.broadcast_to(i64(x0), z.shape).copy()
    y = np.zeros_like(z)
    for i in range(CORDIC_ITER):
        up = z >= 0
        dx = y >> i
        dy = x >> i
        x = np.where(up, x - dx, x + dx)
        y = np.where(up, y + dy, y - dy)
        z = np.where(up, z - _ATAN[i], z + _ATAN[i])
    qx = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [x, -y, -x], y)
    qy = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [y, x, -y], -x)
    return round_shift(qx, CORDIC_GUARD), round_shift(qy, CORDIC_GUARD)


def cordic_angle(px, py):
    """atan2(py, px) in unsigned turns, 32 bits."""
    x = i64(px) << CORDIC_GUARD
    y = i64(py) << CORDIC_GUARD
    back = x < 0
    x = np.where(back, -x, x)
    y = np.where(back, -y, y)
    z = np.where(back, i64(1) << 31, 0)
    for i in range(CORDIC_ITER):
        down = y >= 0
        dx = y >> i
        dy = x >> i
        x = np.where(down, x + dx, x - dx)
        y = np.where(down, y - dy, y + dy)
        z = np.where(down, z + _ATAN[i], z - _ATAN[i])
    return z & (TURN - 1)


# -----------------------------------------------------------------------------
# Pose
# -----------------------------------------------------------------------------
def quaternion_matrix(w, x, y, z):
    """Rows of M in Q.24 from a Q.22 quaternion, without normalization."""
    one = 1 << (2 * QUAT_FRAC)
    terms = [[one - 2 * (y * y + z * z), 2 * (x * y - w * z), 2 * (x * z + w * y)],
             [2 * (x * y + w * z), one - 2 * (x * x + z * z), 2 * (y * z - w * x)],
             [2 * (x * z - w * y), 2 * (y * z + w * x), one - 2 * (x * x + y * y)]]
    shift = 2 * QUAT_FRAC - MAT_FRAC
    return [[(t + (1 << (shift - 1))) >> shift for t in row] for row in terms]


def norm_error(w, x, y, z):
    """|w^2 + x^2 + y^2 + z^2 - 1| in Q.44."""
    return abs(w * w + x * x + y * y + z * z - (1 << (2 * QUAT_FRAC)))


IDENTITY_MATRIX = quaternion_matrix(1 << QUAT_FRAC, 0, 0, 0)
IDENTITY_TRANSLATION = [0, 0, 0]


# -----------------------------------------------------------------------------
# Event path
# -----------------------------------------------------------------------------
def crystal_positions(geo, ring, index):
    """Crystal centres in Q.16 mm."""
    ring = i64(ring)
    index = i64(index)
    phi = (geo["PHI0"] + index * geo["ANGLE_STEP"]) & (TURN - 1)
    x0 = (geo["RADIUS"] * KINV + (1 << 25)) >> 26
    x, y = cordic_rotate(phi, x0)
    z = ((2 * ring + 1 - geo["RING_COUNT"]) * geo["RING_PITCH"] + 1) >> 1
    return x, y, z


def transform_point(matrix, translation, point):
    out = []
    for row, t in zip(matrix, translation):
        total = row[0] * point[0] + row[1] * point[1] + row[2] * point[2]
        total = total + (i64(t) << MAT_FRAC)
        out.append((total + (1 << (MAT_FRAC - 1))) >> MAT_FRAC)
    return out


def endpoint_along(cs, u, d):
    """(Cs / 2 + u d) in Q.16, saturated. u d is split so that it fits int64."""
    high = u >> 12
    low = u & 0xFFF
    coarse = (cs << 11) + high * d
    fine = low * d + (1 << 23)
    return clamp((coarse + (fine >> 12)) >> 12, POS_MIN, POS_MAX)


def correct(geo, matrix, translation, ring_a, index_a, ring_b, index_b, tof):
    """Fixed-point event path. Returns a dict of output fields, drop flags and
    the main intermediate values, all as int64 arrays."""
    ax, ay, az = crystal_positions(geo, ring_a, index_a)
    bx, by, bz = crystal_positions(geo, ring_b, index_b)

    # Length before the move
    length_sq = (bx - ax) ** 2 + (by - ay) ** 2 + (bz - az) ** 2
    length = isqrt_fixed(length_sq)

    # Rigid transform
    a1 = transform_point(matrix, translation, (ax, ay, az))
    b1 = transform_point(matrix, translation, (bx, by, bz))
    cs = [b + a for a, b in zip(a1, b1)]
    d = [b - a for a, b in zip(a1, b1)]

    # Line and cylinder
    a = (d[0] * d[0] + d[1] * d[1] + (1 << 23)) >> 24
    h = (cs[0] * d[0] + cs[1] * d[1] + (1 << 24)) >> 25
    q = cs[0] * cs[0] + cs[1] * cs[1]
    c_r = (q - 4 * geo["RADIUS"] ** 2 + (1 << 25)) >> 26
    c_f = (q - 4 * geo["FOV_RADIUS"] ** 2 + (1 << 25)) >> 26
    disc = h * h - a * c_r
    guard = h * h - a * c_f
    miss = (a < A_MIN) | (guard < 0) | (disc <= 0)

    # Roots
    s = isqrt_fixed(np.where(miss, 1, disc))
    y, p = recip(np.where(miss, A_MIN, a))
    v = clamp(round_shift(h * y, 7 + p), U_MIN, U_MAX)
    w = clamp(round_shift(s * y, 7 + p), U_MIN, U_MAX)
    u1 = clamp(-v - w, U_MIN, U_MAX)
    u2 = clamp(w - v, U_MIN, U_MAX)
    p1 = [endpoint_along(c, u1, dc) for c, dc in zip(cs, d)]
    p2 = [endpoint_along(c, u2, dc) for c, dc in zip(cs, d)]

    # TOF
    shift = (length * v + (1 << 23)) >> 24
    offset = clamp(i64(tof) * geo["TOF_BIN_WIDTH"] + shift, OFFSET_MIN, OFFSET_MAX)
    tof_value = offset * geo["TOF_BIN_RECIP"]
    tof_new = (tof_value + (i64(1) << 43)) >> 44

    # Re-binning
    n = geo["CRYSTALS_PER_RING"]
    rc = geo["RING_COUNT"]
    rings = []
    indices = []
    values = []
    for point in (p1, p2):
        theta = cordic_angle(point[0], point[1])
        delta = (theta - geo["PHI0"]) & (TURN - 1)
        index_value = delta * n
        k = (index_value + (i64(1) << 31)) >> 32
        indices.append(np.where(k >= n, k - n, k))
        ring_value = point[2] * geo["RING_PITCH_RECIP"] + (i64(rc - 1) << 43)
        rings.append((ring_value + (i64(1) << 43)) >> 44)
        values.append((index_value, ring_value))
    axial = ~miss & ((rings[0] < 0) | (rings[0] >= rc) | (rings[1] < 0) | (rings[1] >= rc))
    limit = geo["TOF_LIMIT"]
    tof_drop = ~miss & ~axial & ((tof_new > limit) | (tof_new < -limit))
    return dict(ring_a=rings[0], index_a=indices[0], ring_b=rings[1],
                index_b=indices[1], tof=tof_new, miss=miss, axial=axial,
                tof_drop=tof_drop, a=a, h=h, c=c_r, disc=disc, guard=guard,
                u1=u1, u2=u2, v=v, length=length, p1=p1, p2=p2,
                index_a_value=values[0][0], index_b_value=values[1][0],
                ring_a_value=values[0][1], ring_b_value=values[1][1],
                tof_value=tof_value)
