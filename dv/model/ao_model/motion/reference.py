# =============================================================================
# reference.py : float64 event path and precision check
# =============================================================================
import numpy as np

from . import numerics as nm

BAND = 1.0 / 256.0

SPAN_MIN = 64.0

# Scale of the unrounded fixed-point values
UNSCALE = dict(index_a=2.0 ** 32, index_b=2.0 ** 32, ring_a=2.0 ** 44,
               ring_b=2.0 ** 44, tof=2.0 ** 44)

POS_ONE = float(1 << nm.POS_FRAC)
TURN = float(nm.TURN)


# -----------------------------------------------------------------------------
# Geometry and pose as reals
# -----------------------------------------------------------------------------
def real_geometry(geo):
    """Register values as reals, with exact reciprocals."""
    return dict(radius=geo["RADIUS"] / POS_ONE, fov=geo["FOV_RADIUS"] / POS_ONE,
                crystals=geo["CRYSTALS_PER_RING"], rings=geo["RING_COUNT"],
                pitch=geo["RING_PITCH"] / POS_ONE, phi0=geo["PHI0"] / TURN,
                bin_width=geo["TOF_BIN_WIDTH"] / POS_ONE,
                tof_limit=geo["TOF_LIMIT"])


def real_matrix(quaternion):
    w, x, y, z = (v / float(1 << nm.QUAT_FRAC) for v in quaternion)
    return np.array([[1 - 2 * (y * y + z * z), 2 * (x * y - w * z), 2 * (x * z + w * y)],
                     [2 * (x * y + w * z), 1 - 2 * (x * x + z * z), 2 * (y * z - w * x)],
                     [2 * (x * z - w * y), 2 * (y * z + w * x), 1 - 2 * (x * x + y * y)]])


def real_translation(translation):
    return np.array([t / POS_ONE for t in translation])


# -----------------------------------------------------------------------------
# Event path
# -----------------------------------------------------------------------------
def crystal(real, ring, index):
    phi = 2.0 * np.pi * (real["phi0"] + np.asarray(index, dtype=np.float64)
                         / real["crystals"])
    z = (np.asarray(ring, dtype=np.float64) - (real["rings"] - 1) / 2.0) * real["pitch"]
    return np.stack([real["radius"] * np.cos(phi), real["radius"] * np.sin(phi), z])


def correct(geo, quaternion, translation, ring_a, index_a, ring_b, index_b, tof):
    """Unrounded values of the float64 path: in-ring index, ring and TOF bin
    before rounding, the moved line's distance from the axis and sqrt(a)."""
    real = real_geometry(geo)
    m = real_matrix(quaternion)
    t = real_translation(translation)[:, None]
    a0 = crystal(real, ring_a, index_a)
    b0 = crystal(real, ring_b, index_b)
    length = np.sqrt(((b0 - a0) ** 2).sum(axis=0))
    a1 = m @ a0 + t
    b1 = m @ b0 + t
    c = 0.5 * (a1 + b1)
    d = b1 - a1
    a = d[0] ** 2 + d[1] ** 2
    with np.errstate(divide="ignore", invalid="ignore"):
        h = c[0] * d[0] + c[1] * d[1]
        cc = c[0] ** 2 + c[1] ** 2
        rho = np.sqrt(np.maximum(cc - h * h / a, 0.0))
        root = np.sqrt(np.maximum(h * h - a * (cc - real["radius"] ** 2), 0.0))
        u1 = (-h - root) / a
        u2 = (-h + root) / a
        p1 = c + u1 * d
        p2 = c + u2 * d
        shift = length * h / a
    n = real["crystals"]
    values = {}
    for name, p in (("a", p1), ("b", p2)):
        theta = np.arctan2(p[1], p[0]) / (2.0 * np.pi)
        values["index_" + name] = np.mod(theta - real["phi0"], 1.0) * n
        values["ring_" + name] = p[2] / real["pitch"] + (real["rings"] - 1) / 2.0
    values["tof"] = (np.asarray(tof, dtype=np.float64) * real["bin_width"] + shift) \
        / real["bin_width"]
    values["rho"] = rho
    values["span"] = np.sqrt(a)
    return values


# -----------------------------------------------------------------------------
# Decisions and comparison
# -----------------------------------------------------------------------------
def round_value(value):
    return np.floor(np.nan_to_num(value) + 0.5).astype(np.int64)


def boundary_distance(value):
    """Distance of value from the nearest rounding boundary (a half)."""
    return np.abs(value - np.floor(value) - 0.5)


def decisions(geo, values):
    """MISS, AXIAL and TOF drops of the float64 path, with flags for values
    that lie within the band of their limit."""
    real = real_geometry(geo)
    rings = real["rings"]
    limit = real["tof_limit"]
    span = values["span"]
    rho = values["rho"]
    miss = (span < SPAN_MIN) | (rho > real["fov"]) | ~np.isfinite(rho)
    miss_near = (np.abs(span - SPAN_MIN) < BAND) | (np.abs(rho - real["fov"]) < BAND)
    ra = values["ring_a"]
    rb = values["ring_b"]
    outside = (ra < -0.5) | (ra >= rings - 0.5) | (rb < -0.5) | (rb >= rings - 0.5)
    axial = ~miss & outside
    axial_near = np.zeros_like(miss)
    for r in (ra, rb):
        axial_near |= (np.abs(r + 0.5) < BAND) | (np.abs(r - (rings - 0.5)) < BAND)
    tv = values["tof"]
    tof_drop = ~miss & ~axial & ((tv >= limit + 0.5) | (tv < -limit - 0.5))
    tof_near = (np.abs(tv - (limit + 0.5)) < BAND) | (np.abs(tv + limit + 0.5) < BAND)
    return dict(miss=miss, miss_near=miss_near, axial=axial, axial_near=axial_near,
                tof_drop=tof_drop, tof_near=tof_near)


def compare(geo, fixed, values):
    """Check the fixed-point path against the float64 path.

    Returns a dict with the failing count, the worst error of a kept event's
    fields in units, the events compared and the fraction near a boundary."""
    dec = decisions(geo, values)
    n = geo["CRYSTALS_PER_RING"]
    near_any = dec["miss_near"] | dec["axial_near"] | dec["tof_near"]
    fail = np.zeros(fixed["miss"].shape, dtype=bool)
    for name in ("miss", "axial", "tof_drop"):
        near = dec[name.split("_")[0] + "_near"]
        fail |= (fixed[name] != dec[name]) & ~near_any
    kept = ~dec["miss"] & ~dec["axial"] & ~dec["tof_drop"] & \
        ~fixed["miss"] & ~fixed["axial"] & ~fixed["tof_drop"]
    worst = 0.0
    near_count = np.zeros(fixed["miss"].shape, dtype=bool)
    for name in ("index_a", "index_b", "ring_a", "ring_b", "tof"):
        value = values[name]
        got = fixed[name]
        rounded = round_value(value)
        near = boundary_distance(value) < BAND
        if name.startswith("index"):
            rounded = np.mod(rounded, n)
            diff = np.mod(got - rounded + n // 2, n) - n // 2
        else:
            diff = got - rounded
        bad = kept & (diff != 0) & ~(near & (np.abs(diff) <= 1))
        fail |= bad
        near_count |= kept & near
        exact = fixed[name + "_value"].astype(np.float64) / UNSCALE[name]
        if name.startswith("index"):
            error = np.abs(np.mod(exact - value + n / 2.0, n) - n / 2.0)
        else:
            error = np.abs(exact - value)
        error = np.where(kept, error, 0.0)
        if error.size:
            worst = max(worst, float(error.max()))
    total = int(kept.sum())
    return dict(failures=int(fail.sum()), kept=total, events=int(fail.size),
                near_fraction=float(near_count.sum()) / max(total, 1),
                worst_error=worst, fail_mask=fail, kept_mask=kept,
                near_decision=int(near_any.sum()))
