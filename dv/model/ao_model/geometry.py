# =============================================================================
# geometry.py : sizes, scanner tables, TOF table and settings
# =============================================================================
import math

COORD_FRAC = 14
COORD_ONE = 1 << COORD_FRAC
COORD_MASK = (1 << 26) - 1

SIZES = {
    "full": dict(nx=128, ny=128, nz=96, lanes=4, banks=16, ram_latency=2),
    "pnr": dict(nx=32, ny=32, nz=16, lanes=4, banks=16, ram_latency=1),
    "formal": dict(nx=4, ny=4, nz=2, lanes=2, banks=4, ram_latency=1),
}

# 200 ps FWHM, 2 mm voxels
SPEED_MM_PER_PS = 0.299792458
TOF_FWHM_PS = 200.0
VOXEL_MM = 2.0
SIGMA_VOXELS = (TOF_FWHM_PS / (2.0 * math.sqrt(2.0 * math.log(2.0)))
                * SPEED_MM_PER_PS / 2.0 / VOXEL_MM)


class Size:
    def __init__(self, name):
        spec = SIZES[name]
        self.name = name
        self.nx = spec["nx"]
        self.ny = spec["ny"]
        self.nz = spec["nz"]
        self.lanes = spec["lanes"]
        self.banks = spec["banks"]
        self.ram_latency = spec["ram_latency"]
        self.nvox = self.nx * self.ny * self.nz
        self.center = ((self.nx - 1) / 2.0, (self.ny - 1) / 2.0,
                       (self.nz - 1) / 2.0)

    def fov_mask(self):
        """Voxels inside the cylinder inscribed in the image, as a flat list."""
        radius = min(self.nx, self.ny) / 2.0
        mask = []
        for z in range(self.nz):
            for y in range(self.ny):
                for x in range(self.nx):
                    dx = x - self.center[0]
                    dy = y - self.center[1]
                    mask.append(dx * dx + dy * dy <= radius * radius)
        return mask


# -----------------------------------------------------------------------------
# Crystal tables
# -----------------------------------------------------------------------------
def round_half_up(value):
    return int(math.floor(value + 0.5))


def to_coord(value):
    return round_half_up(value * COORD_ONE)


def ring_cosines(count, radius):
    """Radius times cos(2 pi k / count) in Q.14, symmetric in every quadrant.

    The quarter turn is evaluated once and mirrored, so that chords at 0, 45
    and 90 degrees come out exactly axial or diagonal in the table.
    """
    quarter = [to_coord(radius * math.cos(2.0 * math.pi * j / count))
               for j in range(count // 4 + 1)]

    def folded(k):
        k %= count
        if 4 * k <= count:
            return quarter[k]
        if 2 * k <= count:
            return -quarter[count // 2 - k]
        if 4 * k <= 3 * count:
            return -quarter[k - count // 2]
        return quarter[count - k]

    return folded


class Scanner:
    """Cylindrical scanner in the image frame (voxel units)."""

    def __init__(self, size, rings, crystals, radius, ring_z=None,
                 ring_pitch=1.0):
        assert crystals % 4 == 0
        self.size = size
        self.rings = rings
        self.crystals = crystals
        self.radius = radius
        cx, cy, cz = size.center
        cosine = ring_cosines(crystals, radius)
        self.inring = [(to_coord(cx) + cosine(k),
                        to_coord(cy) + cosine(k - crystals // 4))
                       for k in range(crystals)]
        if ring_z is None:
            ring_z = [cz + (r - (rings - 1) / 2.0) * ring_pitch
                      for r in range(rings)]
            self.ring = [to_coord(z) for z in ring_z]
        else:
            self.ring = [int(z) for z in ring_z]
        assert len(self.ring) == rings

    def endpoint(self, ring, index):
        x, y = self.inring[index]
        return (x, y, self.ring[ring])

    def endpoint_float(self, ring, index):
        return tuple(c / COORD_ONE for c in self.endpoint(ring, index))

    def angle(self, index):
        return 2.0 * math.pi * index / self.crystals


# -----------------------------------------------------------------------------
# TOF kernel and table
# -----------------------------------------------------------------------------
TOF_ENTRIES = 128
TOF_FRAC = 24
TOF_ONE = 1 << TOF_FRAC
TOF_VALUE_MASK = (1 << 25) - 1
EDGE = math.exp(-4.5)


def kernel(a):
    """Gaussian in sigmas, lowered at 3 sigma, clipped, one at the center."""
    return max(math.exp(-0.5 * a * a) - EDGE, 0.0) / (1.0 - EDGE)


def tof_table():
    """VALUE[k] in Q.24, rounded half up. VALUE[0] is exactly 2^24."""
    return [round_half_up(TOF_ONE * kernel(3.0 * k / TOF_ENTRIES))
            for k in range(TOF_ENTRIES)]


def tof_words():
    return [value & TOF_VALUE_MASK for value in tof_table()]


# -----------------------------------------------------------------------------
# Register settings
# -----------------------------------------------------------------------------
def tof_settings(sigma_voxels=SIGMA_VOXELS, bin_voxels=0.25):
    """TOF_BIN, TOF_WINDOW and TOF_SCALE in Q8.16."""
    scale = round_half_up(TOF_ENTRIES / (3.0 * sigma_voxels) * 65536)
    # TOF_WINDOW >= 128 / TOF_SCALE, rounded up
    window = -(-(TOF_ENTRIES << 32) // scale)
    return dict(tof_bin=round_half_up(bin_voxels * 65536), tof_window=window,
                tof_scale=scale)

