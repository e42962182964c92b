# =============================================================================
# singles.py : singles generator, stream split and link faults
# =============================================================================
import math

import numpy as np

from .. import geometry as geo
from . import fields as fd

PS_PER_UNIT = 1000.0 / 64.0
SPEED_MM_PER_PS = geo.SPEED_MM_PER_PS
MM_PER_VOXEL = geo.VOXEL_MM

# Full-size scanner of the kernel, in voxels of 2 mm
SCANNER = dict(rings=128, crystals=1024, radius=200.0, ring_pitch=1.25)

DEFAULTS = dict(
    rate=150e6,               # singles a second over all inputs
    singles=10000,
    inputs=4,
    detect=0.6,               # chance that one photon is detected
    uncorrelated=0.1,         # share of singles with no partner
    scatter=0.3,              # share of annihilation photons in the tail
    energy_fwhm=0.12,         # at 511 keV
    tof_fwhm_ps=200.0,
    phantom_radius=60.0,      # voxels
    phantom_height=96.0,      # voxels
    heartbeat=32000,          # units, 0.5 us
    start=0,                  # units
)


class Scanner:
    def __init__(self):
        self.size = geo.Size("full")
        self.table = geo.Scanner(self.size, SCANNER["rings"], SCANNER["crystals"],
                                 SCANNER["radius"], ring_pitch=SCANNER["ring_pitch"])
        self.rings = SCANNER["rings"]
        self.crystals = SCANNER["crystals"]
        self.radius = SCANNER["radius"]
        self.ring_z = np.array(self.table.ring, dtype=np.float64) / geo.COORD_ONE
        self.pitch = SCANNER["ring_pitch"]

    def hit(self, points, directions):
        """Ring, index and path length (voxels) of rays leaving points;
        ring is -1 where the ray leaves the rings axially."""
        cx, cy, _ = self.size.center
        px = points[:, 0] - cx
        py = points[:, 1] - cy
        dx, dy, dz = directions[:, 0], directions[:, 1], directions[:, 2]
        a = dx * dx + dy * dy
        b = 2.0 * (px * dx + py * dy)
        c = px * px + py * py - self.radius ** 2
        t = (-b + np.sqrt(b * b - 4.0 * a * c)) / (2.0 * a)
        hx = px + t * dx
        hy = py + t * dy
        hz = points[:, 2] + t * dz
        angle = np.arctan2(hy, hx)
        index = np.rint(angle / (2.0 * math.pi) * self.crystals).astype(np.int64) \
            % self.crystals
        ring = np.rint((hz - self.ring_z[0]) / self.pitch).astype(np.int64)
        ring = np.where((ring >= 0) & (ring < self.rings), ring, -1)
        return ring, index, t


def photopeak(rng, count, fwhm):
    sigma = 511.0 * fwhm / (2.0 * math.sqrt(2.0 * math.log(2.0)))
    return rng.normal(511.0, sigma, count)


def generate(rng, **options):
    """Singles of a uniform cylinder and a flat background, sorted by time.

    Returns a structured record of arrays: time (units, not wrapped), ring,
    index, energy and the annihilation number (-1 for background)."""
    opt = dict(DEFAULTS)
    opt.update(options)
    scanner = Scanner()
    center = scanner.size.center

    # Photons that reach a ring, from a pilot sample
    pilot = 4000
    points, directions = sample_rays(rng, pilot, opt, center)
    ring_a, _, _ = scanner.hit(points, directions)
    ring_b, _, _ = scanner.hit(points, -directions)
    reach = ((ring_a >= 0).sum() + (ring_b >= 0).sum()) / float(2 * pilot)
    per_annihilation = 2.0 * reach * opt["detect"]

    duration_s = opt["singles"] / opt["rate"]
    annihilations = int(rng.poisson((1.0 - opt["uncorrelated"]) * opt["singles"]
                                    / per_annihilation))
    background = int(rng.poisson(opt["uncorrelated"] * opt["singles"]))
    span_ps = duration_s * 1e12

    points, directions = sample_rays(rng, annihilations, opt, center)
    t0 = np.sort(rng.uniform(0.0, span_ps, annihilations))
    sigma = opt["tof_fwhm_ps"] / (2.0 * math.sqrt(2.0 * math.log(2.0))) / math.sqrt(2.0)
    parts = []
    for sign in (1.0, -1.0):
        ring, index, length = scanner.hit(points, sign * directions)
        seen = (ring >= 0) & (rng.uniform(size=annihilations) < opt["detect"])
        arrival = t0 + length * MM_PER_VOXEL / SPEED_MM_PER_PS \
            + rng.normal(0.0, sigma, annihilations)
        tail = rng.uniform(size=annihilations) < opt["scatter"]
        energy = np.where(tail, rng.uniform(150.0, 500.0, annihilations),
                          photopeak(rng, annihilations, opt["energy_fwhm"]))
        parts.append((arrival[seen], ring[seen], index[seen], energy[seen],
                      np.nonzero(seen)[0]))
    parts.append((rng.uniform(0.0, span_ps, background),
                  rng.integers(0, scanner.rings, background),
                  rng.integers(0, scanner.crystals, background),
                  rng.uniform(80.0, 750.0, background),
                  np.full(background, -1)))

    time = np.concatenate([p[0] for p in parts])
    order = np.argsort(time, kind="stable")
    record = dict(
        time=np.rint(time[order] / PS_PER_UNIT).astype(np.int64) + int(opt["start"]),
        ring=np.concatenate([p[1] for p in parts])[order].astype(np.int64),
        index=np.concatenate([p[2] for p in parts])[order].astype(np.int64),
        energy=np.clip(np.rint(np.concatenate([p[3] for p in parts])[order]),
                       0, 1023).astype(np.int64),
        annihilation=np.concatenate([p[4] for p in parts])[order].astype(np.int64))
    # keep non-decreasing after rounding
    record["time"] = np.maximum.accumulate(record["time"])
    return record


def sample_rays(rng, count, opt, center):
    radius = opt["phantom_radius"] * np.sqrt(rng.uniform(size=count))
    phi = rng.uniform(0.0, 2.0 * math.pi, count)
    points = np.stack([center[0] + radius * np.cos(phi),
                       center[1] + radius * np.sin(phi),
                       center[2] + rng.uniform(-0.5, 0.5, count)
                       * opt["phantom_height"]], axis=1)
    cos_polar = rng.uniform(-1.0, 1.0, count)
    azimuth = rng.uniform(0.0, 2.0 * math.pi, count)
    sin_polar = np.sqrt(1.0 - cos_polar ** 2)
    directions = np.stack([sin_polar * np.cos(azimuth),
                           sin_polar * np.sin(azimuth), cos_polar], axis=1)
    return points, directions


def select(record, keep):
    return {name: values[keep] for name, values in record.items()}


# -----------------------------------------------------------------------------
# Streams
# -----------------------------------------------------------------------------
def sector(index, inputs, crystals=1024):
    return index * inputs // crystals


def split(record, inputs, heartbeat, end=None):
    """Words of every input in time order, with a time word after every
    heartbeat of quiet and a closing time word at one common end time."""
    times = record["time"]
    if end is None:
        end = int(times.max()) + 1 if len(times) else 1
    owner = sector(record["index"], inputs)
    streams = []
    for n in range(inputs):
        rows = np.nonzero(owner == n)[0]
        words = []
        last = None
        for row in rows:
            t = int(times[row])
            if heartbeat and last is not None:
                beat = last + heartbeat
                while beat < t:
                    words.append(fd.time_word(beat))
                    beat += heartbeat
            words.append(fd.single_word(int(record["ring"][row]),
                                        int(record["index"][row]),
                                        int(record["energy"][row]), t))
            last = t
        if heartbeat and last is not None:
            beat = last + heartbeat
            while beat < end:
                words.append(fd.time_word(beat))
                beat += heartbeat
        words.append(fd.time_word(end))
        streams.append(words)
    return streams, end


def acquisition(rng, **options):
    """Generated singles split into input streams."""
    opt = dict(DEFAULTS)
    opt.update(options)
    record = generate(rng, **opt)
    keep = np.ones(len(record["time"]), dtype=bool)
    if "ring_count" in opt:
        keep &= record["ring"] < opt["ring_count"]
    if "energy_window" in opt:
        low, high = opt["energy_window"]
        keep &= (record["energy"] >= low) & (record["energy"] <= high)
    record = select(record, keep)
    streams, end = split(record, opt["inputs"], opt["heartbeat"],
                         opt.get("end"))
    return record, streams, end


# -----------------------------------------------------------------------------
# Link faults
# -----------------------------------------------------------------------------
FAULT_CLASSES = ("CRC", "KIND", "RANGE", "ORDER", "ENERGY")


def fault_word(rng, kind, last_time, regs):
    """One extra word that the screen rejects in class kind and that changes
    nothing else: time order is kept by reusing the last accepted time."""
    ring = int(rng.integers(0, regs["RING_COUNT"]))
    index = int(rng.integers(0, regs["CRYSTALS_PER_RING"]))
    energy = int(rng.integers(regs["E_LOW"], regs["E_HIGH"] + 1))
    if kind == "CRC":
        word = fd.single_word(ring, index, energy, last_time)
        while True:
            flipped = word
            for bit in rng.choice(64, int(rng.integers(1, 4)), replace=False):
                flipped ^= 1 << int(bit)
            if not fd.single_crc_ok(flipped):
                return flipped
    if kind == "KIND":
        return fd.single_word(ring, index, energy, last_time,
                              kind=int(rng.integers(2, 4)))
    if kind == "RANGE":
        if regs["RING_COUNT"] >= 128 and regs["CRYSTALS_PER_RING"] >= 1024:
            raise ValueError("no crystal is out of range at full rings and crystals")
        if regs["RING_COUNT"] < 128 and (regs["CRYSTALS_PER_RING"] >= 1024
                                         or rng.uniform() < 0.5):
            ring = int(rng.integers(regs["RING_COUNT"], 128))
        else:
            index = int(rng.integers(regs["CRYSTALS_PER_RING"], 1024))
        return fd.single_word(ring, index, energy, last_time)
    if kind == "ORDER":
        if rng.uniform() < 0.5:
            step = -int(rng.integers(1, 1 << 22))
        else:
            step = regs["JUMP_MAX"] + int(rng.integers(1, 1 << 22))
        return fd.single_word(ring, index, energy, last_time + step)
    if kind == "ENERGY":
        if regs["E_LOW"] > 0 and (regs["E_HIGH"] >= 1023 or rng.uniform() < 0.5):
            energy = int(rng.integers(0, regs["E_LOW"]))
        else:
            energy = int(rng.integers(regs["E_HIGH"] + 1, 1024))
        return fd.single_word(ring, index, energy, last_time)
    raise ValueError(kind)


def inject(rng, stream, fraction, regs):
    """Stream with fraction x singles extra words in every class.

    Each extra word follows a clean word, no two follow the same one, and
    none comes before the first clean word. Returns the faulted stream and
    the count of each class."""
    singles = sum(1 for word in stream if word >> 62 == fd.KIND_SINGLE)
    per_class = int(math.ceil(fraction * singles))
    total = per_class * len(FAULT_CLASSES)
    if total > len(stream):
        raise ValueError("stream too short for its faults")
    slots = np.sort(rng.choice(len(stream), total, replace=False))
    kinds = [kind for kind in FAULT_CLASSES for _ in range(per_class)]
    rng.shuffle(kinds)
    after = dict(zip(slots.tolist(), kinds))
    faulted = []
    for position, word in enumerate(stream):
        faulted.append(word)
        if position in after:
            faulted.append(fault_word(rng, after[position], (word >> 8) & fd.TIME_MASK,
                                      regs))
    return faulted, {kind: per_class for kind in FAULT_CLASSES}
