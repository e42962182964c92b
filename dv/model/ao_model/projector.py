# =============================================================================
# projector.py : float64 Joseph projector with TOF weights
# =============================================================================
import numpy as np

from . import geometry as geo
from . import words as wd

PERMUTATION = ((0, 1, 2), (1, 0, 2), (2, 0, 1))


class Projector:
    """Float64 reference on the crystal tables and registers of a model."""

    def __init__(self, model):
        self.size = model.size
        self.inring = model.inring
        self.ring = model.ring
        self.reg = model.reg
        self.tof_en = model.tof_enabled()
        self.sens = model.sens
        self.entries_per_voxel = self.reg["TOF_SCALE"] / 65536.0
        if self.tof_en:
            values = [word & geo.TOF_VALUE_MASK for word in model.tof_words]
            self.table = np.array(values + [0], dtype=np.float64) / geo.TOF_ONE
        self.tof_bin = self.reg["TOF_BIN"] / 65536.0

    def endpoint(self, ring, index):
        x, y = self.inring[index]
        return np.array([x, y, self.ring[ring]], dtype=np.float64) / geo.COORD_ONE

    def tof_kernel(self, arg):
        """TOF table values as reals, linearly interpolated."""
        inside = arg < geo.TOF_ENTRIES
        index = np.where(inside, np.floor(arg), 0).astype(np.int64)
        fraction = np.where(inside, arg - index, 0.0)
        low = self.table[index]
        high = self.table[index + 1]
        return np.where(inside, low + (high - low) * fraction, 0.0)

    def ray(self, ring_a, index_a, ring_b, index_b, tof):
        """Voxel indices and system matrix elements of one LOR."""
        a = self.endpoint(ring_a, index_a)
        b = self.endpoint(ring_b, index_b)
        d = b - a
        mag = np.abs(d)
        if mag[0] >= mag[1] and mag[0] >= mag[2]:
            axis = 0
        elif mag[1] >= mag[2]:
            axis = 1
        else:
            axis = 2
        order = PERMUTATION[axis]
        dims = (self.size.nx, self.size.ny, self.size.nz)
        nu, nv, nw = (dims[k] for k in order)
        ua, va, wa = (a[k] for k in order)
        du, dv, dw = (d[k] for k in order)
        empty = (np.zeros(0, dtype=np.int64), np.zeros(0))
        if du == 0.0:
            return empty
        plane = np.arange(nu, dtype=np.float64)
        param = (plane - ua) / du
        pos_v = va + param * dv
        pos_w = wa + param * dw
        length = np.sqrt(1.0 + (dv / du) ** 2 + (dw / du) ** 2)

        if self.tof_en:
            middle = ua + 0.5 * du
            along = (plane - middle) * length * np.sign(du)
            arg = np.abs(along - tof * self.tof_bin) * self.entries_per_voxel
            tof_weight = self.tof_kernel(arg)
        else:
            tof_weight = np.ones(nu)

        base_v = np.floor(pos_v)
        base_w = np.floor(pos_w)
        frac_v = pos_v - base_v
        frac_w = pos_w - base_w
        indices = []
        weights = []
        for ov, ow in ((0, 0), (1, 0), (0, 1), (1, 1)):
            cv = base_v.astype(np.int64) + ov
            cw = base_w.astype(np.int64) + ow
            bil = (frac_v if ov else 1.0 - frac_v) * (frac_w if ow else 1.0 - frac_w)
            weight = length * bil * tof_weight
            keep = (cv >= 0) & (cv < nv) & (cw >= 0) & (cw < nw) & (weight > 0)
            coords = [None, None, None]
            coords[order[0]] = plane[keep].astype(np.int64)
            coords[order[1]] = cv[keep]
            coords[order[2]] = cw[keep]
            x, y, z = coords
            indices.append(x + self.size.nx * (y + self.size.ny * z))
            weights.append(weight[keep])
        return np.concatenate(indices), np.concatenate(weights)

    def ray_of_word(self, word):
        return self.ray(wd.field(word, wd.RING_A), wd.field(word, wd.INDEX_A),
                        wd.field(word, wd.RING_B), wd.field(word, wd.INDEX_B),
                        wd.signed(wd.field(word, wd.TOF), 10))

    def subset(self, words, image):
        """Float64 forward projections and accumulator of one subset.

        image holds integer voxels with IMG_FRAC fraction bits. Returns the
        forward projections (voxel units, image in real units) and the
        accumulator in units of 2^-ACC_FRAC.
        """
        x = np.asarray(image, dtype=np.float64) / 2.0 ** self.reg["IMG_FRAC"]
        acc = np.zeros(self.size.nvox)
        floor = self.reg["FLOOR"] / 2.0 ** 20
        forward = []
        for word in words:
            indices, weights = self.ray_of_word(word)
            mult = wd.field(word, wd.MULT) / 2.0 ** 20
            add = wd.field(word, wd.ADD) / 2.0 ** 20
            if self.sens:
                forward.append(0.0)
                np.add.at(acc, indices, mult * weights)
                continue
            projection = float(np.dot(x[indices], weights))
            forward.append(projection)
            expected = max(mult * projection + add, floor)
            np.add.at(acc, indices, mult * weights / expected)
        return np.array(forward), acc * 2.0 ** self.reg["ACC_FRAC"]
