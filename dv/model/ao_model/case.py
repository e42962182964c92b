# =============================================================================
# case.py : case builders and the script writer
# =============================================================================
import copy
import math

import numpy as np

from . import events as ev
from . import geometry as geo
from . import transaction as tm
from . import words as wd
from .projector import Projector
from .script import ScriptWriter

STATE_CODE = {"IDLE": 0, "RUN": 1, "DRAIN": 2, "SWEEP": 3, "CLEAR": 4}
RATIO_EXPECTED = "ratio_expected.txt"


class CaseError(Exception):
    pass


# -----------------------------------------------------------------------------
# Session: drives the model and writes the script beside it
# -----------------------------------------------------------------------------
class Session(ScriptWriter):
    def __init__(self, desc, outdir):
        self.desc = desc
        self.size = geo.Size(desc.get("size", "pnr"))
        self.size.ram_latency = desc.get("ram_latency", self.size.ram_latency)
        self.lanes = desc.get("lanes", self.size.lanes)
        self.sens = desc.get("build", "recon") == "sens"
        self.model = tm.Model(self.size, self.lanes, self.sens)
        self.rng = np.random.default_rng(desc.get("seed", 1))
        super().__init__(outdir, "# case %s, size %s, %d lanes, %s build"
                         % (desc["name"], self.size.name, self.lanes,
                            "sens" if self.sens else "recon"))
        self.files = {}
        self.summary = dict(name=desc["name"], size=self.size.name,
                            lanes=self.lanes,
                            build="sens" if self.sens else "recon",
                            event_words=0, accepted=0, sweeps=0)
        self.outputs_written = 0
        self.accepted_log = []
        self.ratio_segments = []
        # A case whose tables depart from the float64 projector writes no
        # float64 sum, so only the record itself is compared.
        self.float_check = True
        self.unsettled = False

    # -------------------------------------------------------------------------
    # Files and lines
    # -------------------------------------------------------------------------
    def file_name(self, stem):
        count = self.files.get(stem, 0)
        self.files[stem] = count + 1
        return "%s_%d.hex" % (stem, count)

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    def reset(self, cycles=10, delay=None, drop=False, partial=None):
        """Foreground reset, or a scheduled one when delay is given.

        A reset cuts the ratio record into segments. A segment cut while
        events may be in flight only has to contain what the design took.
        """
        if partial is None:
            partial = self.unsettled
        if self.ratio_segments:
            self.ratio_segments[-1][0] = "partial" if partial else "exact"
        self.ratio_segments.append(["exact", []])
        self.unsettled = False
        self.model.reset()
        tokens = ["reset", cycles] if delay is None else \
            ["reset_at", cycles, delay]
        if drop:
            tokens.append("drop")
        self.emit(*tokens)

    def wr(self, addr, data):
        response = self.model.write_reg(addr, data)
        self.emit("wr" if response == tm.OKAY else "wr_err",
                  "%x" % addr, "%x" % (data & 0xFFFFFFFF))
        return response

    def rd(self, addr, mask=0xFFFFFFFF):
        response, value = self.model.read_reg(addr)
        if response == tm.OKAY:
            if mask == 0xFFFFFFFF:
                self.emit("rd", "%x" % addr, "%x" % value)
            else:
                self.emit("rd", "%x" % addr, "%x" % (value & mask), "%x" % mask)
        else:
            self.emit("rd_err", "%x" % addr)
        return value

    def identity(self):
        for name in ("ID", "VERSION", "HW_SIZE", "HW_UNITS"):
            self.rd(tm.REG[name])

    def configure(self, regs):
        for name, value in regs.items():
            self.wr(tm.REG[name], value)

    def tables(self, scanner):
        if not self.sens:
            self.comment("TOF table")
            for k, word in enumerate(geo.tof_words()):
                self.wr(tm.TOF_TABLE + 4 * k, word)
        self.comment("in-ring table")
        for k, (x, y) in enumerate(scanner.inring):
            self.wr(tm.INRING_TABLE + 8 * k, x & geo.COORD_MASK)
            self.wr(tm.INRING_TABLE + 8 * k + 4, y & geo.COORD_MASK)
        self.comment("ring table")
        for k, z in enumerate(scanner.ring):
            self.wr(tm.RING_TABLE + 4 * k, z & geo.COORD_MASK)

    def counters(self):
        for n, value in enumerate(self.model.counters):
            self.emit("counter", n, "%x" % value)

    def sticky(self, mask=0x7F):
        self.rd(tm.STICKY, mask)

    # -------------------------------------------------------------------------
    # Host memory
    # -------------------------------------------------------------------------
    def load_image(self, image):
        beats = wd.voxel_beats(image, 16)
        name = self.file_name("image_in")
        wd.write_mem(self.path(name), beats)
        if self.model.mem_write(tm.IMAGE_BASE, beats) != tm.OKAY:
            raise CaseError("image load refused")
        self.emit("mem_wr", "0", name)

    def check_image(self):
        if self.sens:
            raise CaseError("the sens build has no image window")
        name = self.file_name("image")
        wd.write_mem(self.path(name), self.model.image_beats())
        self.emit("mem_rd", "0", name)

    def mem_error(self, write, addr, beats):
        """A burst of error beats only, answered with SLVERR and changing
        nothing. The testbench writes random data, so no beat may reach a
        window."""
        kind = "write" if write else "read"
        if any(answer != (tm.SLVERR, 0)
               for answer in self.model.mem_read(addr, beats)):
            raise CaseError("%s burst at %x reaches a window" % (kind, addr))
        if write:
            image, acc = list(self.model.image), list(self.model.acc)
            dirty = self.model.acc_dirty
            if self.model.mem_write(addr, [0] * beats) != tm.SLVERR or \
                    image != self.model.image or acc != self.model.acc or \
                    dirty != self.model.acc_dirty:
                raise CaseError("write burst at %x is not an error" % addr)
        self.emit("mem_wr_err" if write else "mem_rd_err", "%x" % addr,
                  "%x" % beats)

    def check_acc(self):
        name = self.file_name("acc")
        wd.write_mem(self.path(name), self.model.acc_beats())
        self.emit("mem_rd", "%x" % tm.ACC_BASE, name)

    # -------------------------------------------------------------------------
    # Commands
    # -------------------------------------------------------------------------
    def clear_acc(self):
        self.wr(tm.CTRL, 2 | self.model.ctrl_run)
        self.model.command_idle()
        self.emit("wait_state", STATE_CODE["CLEAR"])
        self.emit("wait_state", STATE_CODE["IDLE"] if not self.model.ctrl_run
                  else STATE_CODE["RUN"])
        self.rd(tm.CTRL, 0x2)
        self.rd(tm.STICKY, 1 << 5)
        self.wr(tm.STICKY, 1 << 5)

    def run(self):
        self.wr(tm.CTRL, 1)
        self.model.command_idle()
        self.emit("wait_state", STATE_CODE["RUN"])

    def stop(self):
        self.wr(tm.CTRL, 0)
        self.model.stop()
        self.unsettled = False
        self.emit("wait_state", STATE_CODE["IDLE"])

    def flush(self):
        self.wr(tm.CTRL, 0x10 | self.model.ctrl_run)
        self.model.command_idle()
        self.emit("wait", 50)
        self.rd(tm.STATUS, 1 << 5)

    # -------------------------------------------------------------------------
    # Streams
    # -------------------------------------------------------------------------
    def invsens(self, beats):
        name = self.file_name("invsens")
        wd.write_frame(self.path(name), beats)
        self.model.invsens_queue.extend(beats)
        self.emit("invsens", name)

    def stream(self, words, wait=True):
        """Feed words to the model, then queue expected output and words."""
        results = []
        projector = None if self.sens else Projector(self.model)
        # the image only changes at a sweep, so convert it once per subset
        image = np.asarray(self.model.image, dtype=np.float64)
        for word in words:
            result = self.model.take(word)
            results.append(result)
            if result == "event":
                self.accepted_log.append((word, self.model.trace[-1]))
                self.unsettled = True
                if projector is not None:
                    self.ratio_event(projector, image, word,
                                     self.model.trace[-1])
            elif result == "subset":
                self.unsettled = False
                image = np.asarray(self.model.image, dtype=np.float64)
        self.summary["event_words"] += len(words)
        self.summary["accepted"] += results.count("event")
        while self.outputs_written < len(self.model.outputs):
            name = self.file_name("expect")
            wd.write_frame(self.path(name),
                           self.model.outputs[self.outputs_written])
            self.outputs_written += 1
            self.summary["sweeps"] += 1
            self.emit("expect", name)
        name = self.file_name("events")
        wd.write_words(self.path(name), words)
        self.emit("events", name)
        if wait:
            self.emit("wait_events")
            # counters may trail the last word by up to 16 cycles
            self.emit("wait 16")
        return results

    def wait_out(self):
        self.emit("wait_out")

    # -------------------------------------------------------------------------
    # Ratio record: every event the ratio unit must see, and its float64 sum
    # -------------------------------------------------------------------------
    def ratio_event(self, projector, image, word, info):
        if info is None or not self.ratio_segments:
            return
        indices, weights = projector.ray_of_word(word)
        if not isinstance(image, np.ndarray):
            image = np.asarray(image, dtype=np.float64)
        x = image[indices]
        forward = float(np.dot(x, weights)) / 2.0 ** self.model.reg["IMG_FRAC"]
        if not self.float_check:
            forward = float("nan")
        record = info["record"]
        self.ratio_segments[-1][1].append(
            (info["fsum"], record.mult, record.add, record.length,
             self.model.reg["IMG_FRAC"], self.model.reg["FLOOR"], forward))

    def write_ratio(self):
        lines = []
        for kind, entries in self.ratio_segments:
            lines.append("segment %s" % kind)
            for fsum, mult, add, length, img_frac, floor, forward in entries:
                lines.append("%012x %06x %06x %05x %d %x %r"
                             % (fsum, mult, add, length, img_frac, floor,
                                forward))
        with open(self.path(RATIO_EXPECTED), "w") as handle:
            handle.write("\n".join(lines) + "\n")

    def end(self):
        self.emit("end")
        if not self.sens:
            self.write_ratio()
        self.write_script(self.summary, indent=2)


# -----------------------------------------------------------------------------
# Common settings
# -----------------------------------------------------------------------------
def make_scanner(desc, size):
    spec = dict(rings=24, crystals=256, radius=60.0, ring_pitch=1.0)
    spec.update(desc.get("scanner", {}))
    return geo.Scanner(size, spec["rings"], spec["crystals"], spec["radius"],
                       ring_z=spec.get("ring_z"), ring_pitch=spec["ring_pitch"])


def make_registers(desc, scanner):
    tof = geo.tof_settings()
    regs = dict(RING_COUNT=scanner.rings, CRYSTALS_PER_RING=scanner.crystals,
                NEAR_MIN=64, TOF_LIMIT=511, GATE_MASK=0xFFFF,
                RESYNC_LENGTH=8, SUBSET_NEXT=0, SUBSET_COUNT=1, OPTIONS=1,
                TOF_BIN=tof["tof_bin"], TOF_WINDOW=tof["tof_window"],
                TOF_SCALE=tof["tof_scale"], IMG_FRAC=10, ACC_FRAC=20,
                UPDATE_SHIFT=0, FLOOR=1 << 10, SENS_SCALE=0)
    regs.update(desc.get("registers", {}))
    return regs


def invsens_image(session, accumulator, frac_limit=63):
    """Inverse sensitivity with a z profile inside the FOV cylinder.

    Scaled so that the median update ratio inside the FOV is near one.
    Returns the integer image and its fraction bits.
    """
    size = session.size
    mask = np.array(size.fov_mask())
    z = np.repeat(np.arange(size.nz), size.nx * size.ny)
    profile = 1.0 + 0.5 * np.abs(z - size.center[2]) / (size.nz / 2.0)
    acc_real = np.asarray(accumulator) / 2.0 ** session.model.reg["ACC_FRAC"]
    ratio = acc_real * profile
    used = mask & (ratio > 0)
    constant = 1.0 / float(np.median(ratio[used])) if used.any() else 1.0
    inverse = np.where(mask, constant * profile, 0.0)
    frac = int(math.floor(math.log2(65535.0 / inverse.max())))
    frac = max(0, min(frac, frac_limit - session.model.reg["ACC_FRAC"]))
    values = np.floor(inverse * 2.0 ** frac + 0.5).astype(np.int64)
    return [int(v) for v in values], frac


def accuracy(session, projector, words, image, accepted, new_image, invsens):
    """Per-event forward projection error and image RMS against float64."""
    reg = session.model.reg
    forward, acc = projector.subset(words, image)
    floor = reg["FLOOR"] / 2.0 ** 20
    worst = 0.0
    compared = 0
    over = 0
    for k, word in enumerate(words):
        info = accepted[k]
        mult = wd.field(word, wd.MULT) / 2.0 ** 20
        if mult * forward[k] <= floor:
            continue
        compared += 1
        if info is None:
            worst = max(worst, 1.0)
            over += 1
            continue
        fixed = info["record"].length / 2.0 ** 16 * info["fsum"] / \
            2.0 ** (24 + reg["IMG_FRAC"])
        error = abs(fixed - forward[k]) / forward[k]
        worst = max(worst, error)
        over += int(error > 2.0 ** -10)
    x = np.asarray(image, dtype=np.float64)
    reference = x * acc * np.asarray(invsens, dtype=np.float64) / \
        2.0 ** reg["UPDATE_SHIFT"]
    mask = np.array(session.size.fov_mask())
    difference = np.asarray(new_image, dtype=np.float64)[mask] - reference[mask]
    rms = math.sqrt(np.mean(difference ** 2)) / \
        math.sqrt(np.mean(reference[mask] ** 2))
    return dict(forward_compared=compared, forward_worst_relative=float(worst),
                forward_over_limit=over,
                forward_limit=2.0 ** -10, image_rms_relative=rms,
                image_limit=1e-3)


def start(session, desc):
    """Reset, identity, configuration and tables. Returns scanner and regs."""
    scanner = make_scanner(desc, session.size)
    regs = make_registers(desc, scanner)
    session.reset()
    session.identity()
    session.configure(regs)
    session.tables(scanner)
    return scanner, regs


def uniform_image(session, value=1.0):
    return [int(round(value * 2 ** session.model.reg["IMG_FRAC"]))] * \
        session.size.nvox


def set_update_shift(session, frac):
    shift = session.model.reg["ACC_FRAC"] + frac
    session.wr(tm.REG["UPDATE_SHIFT"], shift)


def finish(session):
    session.stop()
    session.rd(tm.STATUS)
    session.sticky()
    session.rd(tm.REG["SUBSET_NEXT"])
    session.counters()
    if not session.sens:
        session.check_image()
    session.check_acc()
    session.end()


# -----------------------------------------------------------------------------
# One subset: accumulator checked at a RUN clear, then the sweep
# -----------------------------------------------------------------------------
def one_subset(session, words, image, first_seq=0):
    model = session.model
    projector = Projector(model)
    stream = ev.Stream(first_seq)
    words = stream.numbered(words)
    _, float_acc = projector.subset(words, image)
    invsens, frac = invsens_image(session, float_acc)
    set_update_shift(session, frac)

    session.comment("events of subset 0")
    session.run()
    session.stream(words)
    session.stop()
    session.rd(tm.STATUS)
    session.counters()
    session.check_acc()

    session.comment("subset end and update sweep")
    session.invsens(wd.frame_beats(invsens))
    session.run()
    session.stream(stream.numbered([wd.subset_marker(0)]))
    session.wait_out()
    session.emit("wait_state", STATE_CODE["RUN"])

    accepted = [info for _, info in session.accepted_log]
    figures = accuracy(session, projector, words, image, accepted,
                       model.image, invsens)
    session.summary.update(figures)
    session.summary["invsens_frac"] = frac
    for name in ("EMPTY_RANGE", "RATIO_CLAMPS"):
        session.summary[name.lower()] = model.counters[tm.CNT[name]]
    finish(session)


def build_smoke(session, desc):
    scanner, _ = start(session, desc)
    image = uniform_image(session, desc.get("image_value", 1.0))
    session.load_image(image)
    session.clear_acc()
    generator = ev.Generator(scanner, session.model.reg, session.rng)
    radius = desc.get("phantom_radius", 14.0)
    if desc.get("phantom", "cylinder") == "structured":
        phantom = ev.Structured(session.size, radius)
    else:
        phantom = ev.Cylinder(session.size, radius)
    words = generator.events(phantom, desc["events"])
    one_subset(session, words, image, desc.get("first_seq", 0))


# -----------------------------------------------------------------------------
# Corners: axis ties, FOV edges and TOF centers outside the FOV
# -----------------------------------------------------------------------------
def corner_scanner(size):
    """Small ring with a long axial span and three extra rings."""
    radius = 24.0
    cz = size.center[2]
    ring_z = [geo.to_coord(cz + r - 24) for r in range(49)]
    scanner = geo.Scanner(size, 49, 64, radius, ring_z=ring_z)
    diagonal = abs(scanner.inring[40][0] - scanner.inring[8][0])
    scanner.ring.append(scanner.ring[0] + diagonal)
    scanner.ring.append(geo.to_coord(cz - 37.5))
    scanner.ring.append(geo.to_coord(cz + 37.5))
    scanner.rings = len(scanner.ring)
    return scanner


def corner_lors(scanner, size):
    """(ring A, index A, ring B, index B) of every corner LOR."""
    n = scanner.crystals
    lors = [
        (24, 8, 24, 40),        # x and y tie through the center
        (0, 0, 48, 32),         # x and z tie
        (0, 16, 48, 48),        # y and z tie, dx = 0
        (0, 8, 49, 40),         # x, y and z tie
        (50, 0, 51, 32),        # z dominant
        (24, 0, 24, 32),        # along x through the center
    ]
    # 45 degree chords off the center
    for k in range(n // 2):
        other = (n // 4 - k) % n
        if k != other:
            lors.append((24, k, 30, other))
    # chords parallel to x and y near the image edges
    edges = []
    for k in range(n):
        other = (n // 2 - k) % n
        if k == other:
            continue
        y = scanner.inring[k][1] / geo.COORD_ONE
        if -2.0 < y < 1.0 or size.ny - 2.0 < y < size.ny + 1.0:
            edges.append((10, k, 12, other))
        other = (n - k) % n
        x = scanner.inring[k][0] / geo.COORD_ONE
        if k != other and (-2.0 < x < 1.0 or size.nx - 2.0 < x < size.nx + 1.0):
            edges.append((12, k, 10, other))
    lors.extend(edges)
    # chords tangent to the inscribed cylinder and missing the image
    for k in range(0, n, 5):
        lors.append((20, k, 28, (k + 12) % n))
        lors.append((20, k, 28, (k + 22) % n))
    return lors


def build_corners(session, desc):
    size = session.size
    scanner = corner_scanner(size)
    tof = geo.tof_settings()
    regs = dict(RING_COUNT=scanner.rings, CRYSTALS_PER_RING=scanner.crystals,
                NEAR_MIN=1, TOF_LIMIT=511, OPTIONS=1, TOF_BIN=tof["tof_bin"],
                TOF_WINDOW=tof["tof_window"], TOF_SCALE=tof["tof_scale"],
                IMG_FRAC=10, ACC_FRAC=20, FLOOR=1 << 10)
    regs.update(desc.get("registers", {}))
    session.reset()
    session.identity()
    session.configure(regs)
    session.tables(scanner)
    image = uniform_image(session)
    session.load_image(image)
    session.clear_acc()

    words = []
    tofs = desc.get("tofs", [0, 40, -40, 80, -80, 120, -120, 511, -511])
    for ring_a, index_a, ring_b, index_b in corner_lors(scanner, size):
        for tof_value in tofs:
            for swap in (False, True):
                if swap:
                    ends = (ring_b, index_b, ring_a, index_a)
                else:
                    ends = (ring_a, index_a, ring_b, index_b)
                mult = 1 << 20
                add = 0 if tof_value % 80 else 1 << 12
                words.append(wd.event_word(*ends, tof_value, mult, add))
    session.summary["lors"] = len(words)
    one_subset(session, words, image)


# -----------------------------------------------------------------------------
# Rejects: every reject class at a fixed rate, checked against a clean stream
# -----------------------------------------------------------------------------
REJECT_CLASSES = ("CRC", "STALE", "FORMAT", "CRYSTAL", "TOF", "NEAR", "GATE")


def faulty_word(kind, clean, regs, rng):
    """An unsealed word of one reject class (CRC and STALE are made later)."""
    rings = regs["RING_COUNT"]
    crystals = regs["CRYSTALS_PER_RING"]
    fields = dict(ring_a=wd.field(clean, wd.RING_A),
                  index_a=wd.field(clean, wd.INDEX_A),
                  ring_b=wd.field(clean, wd.RING_B),
                  index_b=wd.field(clean, wd.INDEX_B),
                  tof=wd.signed(wd.field(clean, wd.TOF), 10),
                  mult=wd.field(clean, wd.MULT), add=wd.field(clean, wd.ADD),
                  gate=wd.field(clean, wd.GATE))
    if kind == "FORMAT":
        choice = rng.integers(3)
        if choice < 2:
            fields["kind"] = 2 + int(choice)
            return wd.event_word(**fields)
        payload = int(rng.integers(0, 1 << 62)) << 64
        return wd.subset_marker(0, code=int(rng.integers(2, 16)),
                                payload=payload)
    if kind == "CRYSTAL":
        which = rng.integers(4)
        if which == 0:
            fields["ring_a"] = int(rng.integers(rings, 128))
        elif which == 1:
            fields["ring_b"] = int(rng.integers(rings, 128))
        elif which == 2:
            fields["index_a"] = int(rng.integers(crystals, 1024))
        else:
            fields["index_b"] = int(rng.integers(crystals, 1024))
    elif kind == "TOF":
        limit = regs["TOF_LIMIT"]
        magnitude = int(rng.integers(limit + 1, 513))
        fields["tof"] = magnitude if magnitude < 512 and rng.integers(2) \
            else -magnitude
    elif kind == "NEAR":
        apart = int(rng.integers(0, regs["NEAR_MIN"]))
        fields["index_b"] = (fields["index_a"] + apart *
                             (1 if rng.integers(2) else -1)) % crystals
    elif kind == "GATE":
        closed = [g for g in range(16) if not (regs["GATE_MASK"] >> g) & 1]
        fields["gate"] = int(rng.choice(closed))
    return wd.event_word(**fields)


def reject_classes(sens):
    return tuple(kind for kind in REJECT_CLASSES if not (sens and kind == "TOF"))


def injection_count(rate, clean, classes):
    """Words per class so that each class is at least rate of all words."""
    share = rate * len(classes)
    if share >= 0.5:
        raise CaseError("reject rate too high for one injection per gap")
    return max(1, int(math.ceil(rate * clean / (1.0 - share))))


def crc_fault(word, rng):
    """Flip one to three bits of a sealed word until its CRC fails."""
    while True:
        bad = word
        for bit in rng.choice(128, int(rng.integers(1, 4)), replace=False):
            bad ^= 1 << int(bit)
        if not wd.crc_ok(bad):
            return bad


def faulted_stream(clean, regs, rng, rate, first_seq, sens=False):
    """Number a faulted stream the way the link would and strip it.

    Returns the faulted stream, the clean stream (the faulted one without the
    injected words) and the count of each class.
    """
    classes = reject_classes(sens)
    count = injection_count(rate, len(clean), classes)
    slots = []
    for kind in classes:
        slots += [kind] * count
    rng.shuffle(slots)
    # One injection at most between two clean words, so a stale word is
    # always a run of one, and none before the word that seeds the sequence.
    positions = rng.choice(np.arange(1, len(clean)), len(slots), replace=False)
    plan = {int(p): kind for p, kind in zip(positions, slots)}
    seq = first_seq
    faulted = []
    kept = []
    injected = {kind: 0 for kind in classes}
    for k, word in enumerate(clean):
        kind = plan.get(k)
        if kind == "STALE":
            behind = int(rng.integers(1, 128))
            donor = clean[int(rng.integers(len(clean)))]
            faulted.append(wd.with_seq(donor, seq - behind))
        elif kind == "CRC":
            faulted.append(crc_fault(wd.with_seq(word, seq), rng))
            seq += 1
        elif kind is not None:
            faulted.append(wd.with_seq(faulty_word(kind, word, regs, rng), seq))
            seq += 1
        if kind is not None:
            injected[kind] += 1
        sealed = wd.with_seq(word, seq)
        seq += 1
        faulted.append(sealed)
        kept.append(sealed)
    return faulted, kept, injected, seq & 0xFF


def build_rejects(session, desc):
    scanner, regs = start(session, desc)
    model = session.model
    image = uniform_image(session)
    session.load_image(image)
    session.clear_acc()

    generator = ev.Generator(scanner, model.reg, session.rng)
    phantom = ev.Cylinder(session.size, 14.0)
    clean = generator.events(phantom, desc["events"])
    open_gates = [g for g in range(16) if (model.reg["GATE_MASK"] >> g) & 1]
    clean = [wd.put(word, wd.GATE, int(session.rng.choice(open_gates)))
             for word in clean]
    faulted, kept, injected, seq = faulted_stream(
        clean, model.reg, session.rng, desc.get("rate", 0.05), 0, model.sens)

    # Reference run of the clean stream on a copy of the model
    reference = copy.deepcopy(model)
    reference.ctrl_run = 1
    reference.command_idle()
    for word in kept:
        reference.take(word)

    projector = Projector(model)
    _, float_acc = projector.subset(kept, image)
    invsens, frac = invsens_image(session, float_acc)
    set_update_shift(session, frac)

    session.comment("faulted stream")
    session.run()
    session.stream(faulted)
    if model.acc != reference.acc:
        raise CaseError("faulted and clean streams give different accumulators")
    for kind in injected:
        counted = model.counters[tm.CNT["REJECT_" + kind]]
        if counted != injected[kind]:
            raise CaseError("%s: %d injected, %d counted"
                            % (kind, injected[kind], counted))
    session.summary["injected"] = injected
    session.stop()
    session.counters()
    session.check_acc()

    session.comment("sequence gap, stale run with resync, time mark")
    stream = ev.Stream(seq)
    more = generator.events(phantom, 40)
    gap = stream.numbered(more[:10])
    stream.seq = (stream.seq + 50) & 0xFF
    gap += stream.numbered(more[10:20])
    rewind = (stream.seq - 100) & 0xFF
    run_length = model.reg["RESYNC_LENGTH"]
    stale = [wd.with_seq(more[k], rewind + k) for k in range(run_length)]
    stale.append(wd.with_seq(wd.time_marker(0x123456789ABC), rewind + run_length))
    stream.seq = (rewind + run_length + 1) & 0xFF
    after = stream.numbered(more[20:30])
    session.run()
    session.stream(gap + stale + after)
    session.stop()
    session.rd(tm.REG["TIME_LO"])
    session.rd(tm.REG["TIME_HI"])

    session.comment("RESYNC command")
    session.rd(tm.STATUS)
    session.wr(tm.CTRL, 0x8)
    session.rd(tm.STATUS)
    stream.seq = (stream.seq + 200) & 0xFF
    session.run()
    session.stream(stream.numbered(more[30:40]))
    session.counters()

    session.comment("subset end and update sweep")
    session.invsens(wd.frame_beats(invsens))
    session.stream(stream.numbered([wd.subset_marker(0)]))
    session.wait_out()
    session.emit("wait_state", STATE_CODE["RUN"])
    finish(session)


# -----------------------------------------------------------------------------
# Markers: two subsets, back-to-back and gated subsets, a wrong subset index
# -----------------------------------------------------------------------------
def marker(session, subset):
    payload = int(session.rng.integers(0, 1 << 58)) << 64
    payload |= int(session.rng.integers(0, 1 << 30)) << 32
    return wd.subset_marker(subset, payload=payload)


def prepare(session, desc):
    scanner, _ = start(session, desc)
    image = uniform_image(session)
    session.load_image(image)
    session.clear_acc()
    generator = ev.Generator(scanner, session.model.reg, session.rng)
    phantom = ev.Structured(session.size, 14.0)
    return generator, phantom, image


def subset_invsens(session, generator, phantom, image):
    """Inverse sensitivity sized on a trial subset, and UPDATE_SHIFT set."""
    trial = [wd.with_seq(w, 0) for w in generator.events(phantom, 300)]
    _, float_acc = Projector(session.model).subset(trial, image)
    invsens, frac = invsens_image(session, float_acc)
    set_update_shift(session, frac)
    return invsens


def build_markers(session, desc):
    generator, phantom, image = prepare(session, desc)
    model = session.model
    invsens = subset_invsens(session, generator, phantom, image)
    count = desc["events"]
    stream = ev.Stream(0)

    words = generator.events(phantom, count)
    words.insert(count // 2, wd.time_marker(0xFEDCBA987654))
    words.append(marker(session, 0))
    words += generator.events(phantom, count)
    words.append(marker(session, 1))
    words += [marker(session, 0), marker(session, 1)]
    gated = generator.events(phantom, 20)
    words += [wd.put(w, wd.GATE, 15) for w in gated]
    words.append(marker(session, 0))

    session.comment("errors in IDLE")
    session.rd(0x154)
    session.wr(0x154, 0x1)
    session.rd(0x80)
    session.mem_error(False, session.size.nvox * 2, 2)
    session.mem_error(True, tm.ACC_BASE + session.size.nvox * 4, 1)
    session.rd(tm.STATUS)

    session.comment("two subsets, two empty subsets and a gated subset")
    for _ in range(5):
        session.invsens(wd.frame_beats(invsens))
    session.run()
    session.comment("errors in RUN")
    session.wr(tm.REG["FLOOR"], 0x10)
    session.wr(tm.TOF_TABLE, 0)
    session.mem_error(False, 0, 4)
    session.mem_error(True, 0x20, 2)
    session.mem_error(False, tm.ACC_BASE, 1)
    session.rd(tm.STATUS)
    session.stream(stream.numbered(words))
    session.wait_out()
    session.emit("wait_state", STATE_CODE["RUN"])
    session.rd(tm.REG["SUBSET_NEXT"])
    session.sticky()
    session.counters()

    session.comment("wrong subset index")
    session.stream(stream.numbered(generator.events(phantom, 30) +
                                   [marker(session, 7)]))
    session.emit("wait_state", STATE_CODE["IDLE"])
    session.rd(tm.CTRL, 0x3)
    session.sticky(0x7F & ~(1 << 5))
    session.counters()
    session.check_acc()
    session.check_image()
    session.wr(tm.STICKY, 0x7F)
    session.wr(tm.CTRL, 0x4)
    session.counters()

    session.comment("recovery")
    session.wr(tm.REG["SUBSET_NEXT"], 0)
    session.invsens(wd.frame_beats(invsens))
    session.run()
    session.stream(stream.numbered(generator.events(phantom, count) +
                                   [marker(session, 0)]))
    session.wait_out()
    session.emit("wait_state", STATE_CODE["RUN"])
    session.summary["update_saturations"] = \
        model.counters[tm.CNT["UPDATE_SATURATIONS"]]
    finish(session)


# -----------------------------------------------------------------------------
# Framing: short and long inverse sensitivity frames, flush, recovery
# -----------------------------------------------------------------------------
def build_framing(session, desc):
    generator, phantom, image = prepare(session, desc)
    model = session.model
    invsens = subset_invsens(session, generator, phantom, image)
    frame = wd.frame_beats(invsens)
    count = desc["events"]
    stream = ev.Stream(0)

    session.comment("early tlast")
    cut = desc.get("cut", 100)
    short = frame[:cut] + [(frame[cut][0], True)]
    session.invsens(short)
    session.run()
    session.stream(stream.numbered(generator.events(phantom, count) +
                                   [marker(session, 0)]))
    session.wait_out()
    session.emit("wait_state", STATE_CODE["IDLE"])
    session.rd(tm.CTRL, 0x1)
    session.sticky()
    session.counters()
    session.wr(tm.STICKY, 0x7F)

    session.comment("missing tlast, then flush")
    extra = desc.get("extra", 3)
    long_frame = frame[:-1] + [(frame[-1][0], False)]
    long_frame += [(frame[k][0], k == extra - 1) for k in range(extra)]
    session.invsens(long_frame)
    session.run()
    session.stream(stream.numbered(generator.events(phantom, count) +
                                   [marker(session, 0)]))
    session.wait_out()
    session.emit("wait_state", STATE_CODE["IDLE"])
    session.sticky()
    session.flush()
    session.counters()
    session.wr(tm.STICKY, 0x7F)

    session.comment("correct frame")
    session.invsens(frame)
    session.run()
    session.stream(stream.numbered(generator.events(phantom, count) +
                                   [marker(session, 0)]))
    session.wait_out()
    session.emit("wait_state", STATE_CODE["RUN"])
    session.counters()

    session.comment("pass-through sweep with early tlast")
    session.invsens(frame[:cut] + [(frame[cut][0], True)])
    session.stream(stream.numbered([marker(session, 0)]))
    session.wait_out()
    session.emit("wait_state", STATE_CODE["IDLE"])
    if model.counters[tm.CNT["EMPTY_SUBSETS"]] != 1:
        raise CaseError("the last sweep did not pass the image through")
    session.rd(tm.CTRL, 0x1)
    session.sticky()
    finish(session)


def random_lors(session, scanner, count, mult):
    """Random LORs at least NEAR_MIN apart in the ring, TOF 0, add 0, with
    the factor drawn by mult() after the rings."""
    rng = session.rng
    crystals = scanner.crystals
    near = session.model.reg["NEAR_MIN"]
    words = []
    for _ in range(count):
        index_a = int(rng.integers(crystals))
        index_b = (index_a + int(rng.integers(near, crystals - near + 1))) \
            % crystals
        words.append(wd.event_word(int(rng.integers(scanner.rings)),
                                   index_a,
                                   int(rng.integers(scanner.rings)),
                                   index_b, 0, mult(), 0))
    return words


# -----------------------------------------------------------------------------
# Sens build: backprojection of random LORs and the inverse sweep
# -----------------------------------------------------------------------------
def build_sens(session, desc):
    scanner, _ = start(session, desc)
    model = session.model
    session.clear_acc()
    rng = session.rng
    crystals = scanner.crystals
    near = model.reg["NEAR_MIN"]
    words = []
    for _ in range(desc["events"]):
        index_a = int(rng.integers(crystals))
        index_b = (index_a + int(rng.integers(near, crystals - near + 1))) % \
            crystals
        mult = int(round(rng.uniform(0.5, 1.5) * (1 << 20)))
        tof = int(rng.integers(-512, 512))
        words.append(wd.event_word(int(rng.integers(scanner.rings)), index_a,
                                   int(rng.integers(scanner.rings)), index_b,
                                   tof, mult, 0))
    stream = ev.Stream(0)
    words = stream.numbered(words)
    _, float_acc = Projector(model).subset(words, [0] * session.size.nvox)
    used = float_acc[float_acc > 0]
    target = desc.get("target", 4096)
    scale = min(int(target * float(np.median(used))), (1 << 32) - 1)
    session.wr(tm.REG["SENS_SCALE"], scale)

    session.comment("LORs")
    session.run()
    session.stream(words)
    session.stop()
    session.check_acc()
    fixed = np.asarray(model.acc, dtype=np.float64)
    mask = np.array(session.size.fov_mask())
    session.summary["acc_rms_relative"] = float(
        math.sqrt(np.mean((fixed[mask] - float_acc[mask]) ** 2)) /
        math.sqrt(np.mean(float_acc[mask] ** 2)))

    session.comment("subset end and sens sweep")
    session.run()
    session.stream(stream.numbered([wd.subset_marker(0)]))
    session.wait_out()
    session.emit("wait_state", STATE_CODE["RUN"])
    finish(session)


# -----------------------------------------------------------------------------
# Order freedom: one event set in two orders must give the same results
# -----------------------------------------------------------------------------
def same_results(model, reference, label):
    if model.acc != reference.acc:
        raise CaseError("%s: accumulators differ between orders" % label)
    if model.image != reference.image:
        raise CaseError("%s: images differ between orders" % label)
    if model.counters != reference.counters or model.sticky != reference.sticky:
        raise CaseError("%s: counters differ between orders" % label)


def replay_subset(model, words, marker_word, invsens):
    """Take a subset on a copy of a model that is in RUN."""
    reference = copy.deepcopy(model)
    for word in words:
        reference.take(word)
    reference.stop()
    acc = list(reference.acc)
    reference.invsens_queue.extend(invsens)
    reference.write_reg(tm.CTRL, 1)
    reference.command_idle()
    reference.take(marker_word)
    return reference, acc


def subset_in_order(session, stream, words, invsens, reference_words, label):
    """One subset in script order, checked against another order.

    The accumulator is read at a RUN clear before the marker, and the copy
    that takes reference_words must match the model to the bit.
    """
    model = session.model
    first = stream.seq
    numbered = stream.numbered(words)
    marker_word = stream.number(wd.subset_marker(model.reg["SUBSET_NEXT"]))
    reference_numbered = ev.Stream(first).numbered(reference_words)
    frame = wd.frame_beats(invsens)

    session.comment("events of the %s subset" % label)
    session.run()
    reference, reference_acc = replay_subset(model, reference_numbered,
                                             marker_word, frame)
    session.stream(numbered)
    session.stop()
    if model.acc != reference_acc:
        raise CaseError("%s: accumulators differ between orders" % label)
    session.rd(tm.STATUS)
    session.counters()
    session.check_acc()

    session.comment("subset end and update sweep")
    session.invsens(frame)
    session.run()
    session.stream([marker_word])
    session.wait_out()
    session.emit("wait_state", STATE_CODE["RUN"])
    same_results(model, reference, label)
    if model.outputs[-1] != reference.outputs[-1]:
        raise CaseError("%s: output frames differ between orders" % label)


def subset_invsens_of(session, words, image):
    """Inverse sensitivity sized on the subset itself, UPDATE_SHIFT set."""
    numbered = ev.Stream(0).numbered(words)
    _, float_acc = Projector(session.model).subset(numbered, image)
    invsens, frac = invsens_image(session, float_acc)
    set_update_shift(session, frac)
    return invsens


def hot_sphere(session, desc):
    size = session.size
    offset = desc.get("hot_offset", [4.0, -3.0, 1.0])
    center = [size.center[k] + offset[k] for k in range(3)]
    return ev.Sphere(center, desc.get("hot_radius", 1.5))


def build_shuffle(session, desc):
    scanner, _ = start(session, desc)
    model = session.model
    image = uniform_image(session)
    session.load_image(image)
    session.clear_acc()
    generator = ev.Generator(scanner, model.reg, session.rng)
    phantom = ev.Cylinder(session.size, desc.get("phantom_radius", 14.0))
    sets = [("cylinder", generator.events(phantom, desc["events"]))]
    sets.append(("hot region",
                 generator.events(hot_sphere(session, desc),
                                  desc["hot_events"])))
    shuffler = np.random.default_rng(desc.get("shuffle_seed", 1))
    stream = ev.Stream(0)
    for label, words in sets:
        order = shuffler.permutation(len(words))
        shuffled = [words[int(k)] for k in order]
        if label != "cylinder":
            session.stop()
        invsens = subset_invsens_of(session, words, model.image)
        subset_in_order(session, stream, shuffled, invsens, words, label)
    session.summary["order_checked"] = [label for label, _ in sets]
    finish(session)


# -----------------------------------------------------------------------------
# Saturation: a hot region that saturates the accumulator, in two orders
# -----------------------------------------------------------------------------
def build_saturate(session, desc):
    scanner, _ = start(session, desc)
    model = session.model
    image = uniform_image(session, desc.get("image_value", 1.0))
    session.load_image(image)
    session.clear_acc()
    generator = ev.Generator(scanner, model.reg, session.rng)
    words = generator.events(hot_sphere(session, desc), desc["events"])
    order = np.random.default_rng(desc.get("shuffle_seed", 1)).permutation(
        len(words))
    shuffled = [words[int(k)] for k in order]
    invsens = subset_invsens_of(session, words, image)
    stream = ev.Stream(0)

    subset_in_order(session, stream, words, invsens, shuffled, "first order")
    first = dict(image=list(model.image), counters=list(model.counters),
                 sticky=model.sticky, output=model.outputs[-1])
    saturated = model.counters[tm.CNT["ACC_SATURATED"]]
    if saturated == 0:
        raise CaseError("no accumulator voxel saturated")
    session.sticky()

    session.comment("same state, second order")
    session.stop()
    session.load_image(image)
    session.wr(tm.STICKY, 0x7F)
    session.wr(tm.CTRL, 0x4)
    session.counters()
    subset_in_order(session, stream, shuffled, invsens, words, "second order")
    if model.image != first["image"] or model.counters != first["counters"] or \
            model.sticky != first["sticky"] or model.outputs[-1] != first["output"]:
        raise CaseError("the two orders give different results")
    session.summary["acc_saturated"] = saturated
    session.summary["update_saturations"] = \
        model.counters[tm.CNT["UPDATE_SATURATIONS"]]
    finish(session)


# -----------------------------------------------------------------------------
# Reset in mid-stream, then a fresh configuration and a full subset
# -----------------------------------------------------------------------------
def reset_values(session):
    """Read back every register and counter after a reset."""
    for offset in sorted(tm.CONFIG):
        session.rd(offset)
    for name in ("CTRL", "STATUS", "STICKY", "IRQ_ENABLE", "TIME_LO",
                 "TIME_HI"):
        session.rd(tm.REG[name])
    session.counters()
    # sticky bits and irq trail their cause by up to 16 cycles
    session.emit("wait 16")
    session.emit("irq", 0)


def read_only_writes(session):
    """Writes to read-only registers and zero ring and crystal counts."""
    for name in ("ID", "HW_UNITS", "STATUS", "TIME_LO"):
        session.wr(tm.REG[name], 0xFFFFFFFF)
        session.rd(tm.REG[name])
    session.wr(tm.COUNTER_BASE + 4 * tm.CNT["SWEEPS"], 0x5)
    session.emit("counter", tm.CNT["SWEEPS"], "0")
    for name in ("RING_COUNT", "CRYSTALS_PER_RING"):
        session.wr(tm.REG[name], 0)
        session.rd(tm.REG[name])


def build_reset(session, desc):
    scanner, regs = start(session, desc)
    model = session.model
    image = uniform_image(session)
    session.load_image(image)
    session.clear_acc()
    generator = ev.Generator(scanner, model.reg, session.rng)
    phantom = ev.Cylinder(session.size, desc.get("phantom_radius", 14.0))
    words = generator.events(phantom, desc["events"])

    session.comment("settings that reset must undo")
    session.configure(desc.get("first_registers", {}))
    session.wr(tm.IRQ_ENABLE, 0x7F)
    session.wr(tm.CTRL, 0x2)
    model.command_idle()
    session.emit("wait_state", STATE_CODE["CLEAR"])
    session.emit("wait_state", STATE_CODE["IDLE"])
    # sticky bits and irq trail their cause by up to 16 cycles
    session.emit("wait 16")
    session.emit("irq", 1)

    session.comment("part of a subset, then reset with work in flight")
    cut = desc.get("cut", len(words) // 2)
    part = list(words[:cut])
    part.insert(cut // 2, wd.time_marker(0x0A5A5A5A5A5A))
    session.run()
    session.stream(ev.Stream(desc.get("first_seq", 77)).numbered(part))
    session.reset(desc.get("reset_cycles", 3))
    reset_values(session)
    read_only_writes(session)

    session.comment("image banks keep their contents")
    session.check_image()

    session.comment("fresh configuration, tables kept")
    session.configure(regs)
    session.clear_acc()
    session.check_acc()
    session.accepted_log = []
    one_subset(session, words, image)


# -----------------------------------------------------------------------------
# Robustness: faulted stream against its clean copy, image and counters
# -----------------------------------------------------------------------------
EVENT_COUNTERS = ("EVENTS_ACCEPTED", "SUBSET_MARKERS", "TIME_MARKS",
                  "EMPTY_RANGE", "RATIO_CLAMPS", "ACC_SATURATED",
                  "UPDATE_SATURATIONS", "FRAME_ERRORS", "EMPTY_SUBSETS",
                  "SWEEPS", "SUBSET_ERRORS")


def build_robust(session, desc):
    scanner, _ = start(session, desc)
    model = session.model
    if model.reg["RING_COUNT"] >= 128 and model.reg["CRYSTALS_PER_RING"] >= 1024:
        raise CaseError("the geometry leaves no crystal range class")
    image = uniform_image(session)
    session.load_image(image)
    session.clear_acc()

    generator = ev.Generator(scanner, model.reg, session.rng)
    phantom = ev.Cylinder(session.size, desc.get("phantom_radius", 14.0))
    clean = generator.events(phantom, desc["events"])
    open_gates = [g for g in range(16) if (model.reg["GATE_MASK"] >> g) & 1]
    clean = [wd.put(word, wd.GATE, int(session.rng.choice(open_gates)))
             for word in clean]
    rate = desc.get("rate", 0.05)
    faulted, kept, injected, seq = faulted_stream(
        clean, model.reg, session.rng, rate, desc.get("first_seq", 0),
        model.sens)
    marker_word = wd.with_seq(wd.subset_marker(0), seq)
    invsens = subset_invsens_of(session, kept, image)
    frame = wd.frame_beats(invsens)

    session.comment("faulted stream, %d words" % len(faulted))
    session.run()
    reference, reference_acc = replay_subset(model, kept, marker_word, frame)
    session.stream(faulted)
    session.stop()
    if model.acc != reference_acc:
        raise CaseError("faulted and clean streams give different accumulators")
    session.counters()
    session.check_acc()

    session.comment("subset end and update sweep")
    session.invsens(frame)
    session.run()
    session.stream([marker_word])
    session.wait_out()
    session.emit("wait_state", STATE_CODE["RUN"])

    if model.image != reference.image or \
            model.outputs[-1] != reference.outputs[-1]:
        raise CaseError("faulted and clean streams give different images")
    for name in EVENT_COUNTERS:
        if model.counters[tm.CNT[name]] != reference.counters[tm.CNT[name]]:
            raise CaseError("%s differs from the clean stream" % name)
    for kind, count in injected.items():
        counted = model.counters[tm.CNT["REJECT_" + kind]]
        if counted != count:
            raise CaseError("%s: %d injected, %d counted" % (kind, count, counted))
        if count < rate * (len(faulted) + 1):
            raise CaseError("%s: %d injected, below the rate" % (kind, count))
    expected_words = len(faulted) + 1
    if model.counters[tm.CNT["WORDS_RECEIVED"]] != expected_words or \
            model.counters[tm.CNT["WORDS_LOST"]] != 0 or \
            model.counters[tm.CNT["RESYNCS"]] != 0:
        raise CaseError("faulted stream lost or resynchronized words")
    session.summary["injected"] = injected
    session.summary["stream_words"] = expected_words
    finish(session)


BUILDERS = {
    "smoke": build_smoke,
    "corners": build_corners,
    "rejects": build_rejects,
    "markers": build_markers,
    "framing": build_framing,
    "sens": build_sens,
    "shuffle": build_shuffle,
    "saturate": build_saturate,
    "reset": build_reset,
    "robust": build_robust,
}


def generate(desc, outdir):
    session = Session(desc, outdir)
    BUILDERS[desc.get("kind", "smoke")](session, desc)
    return session


# Control, dirty flag and reset builders live apart and register here
from . import control_cases  # noqa: E402

BUILDERS.update(control_cases.BUILDERS)

from . import throughput_case  # noqa: E402

BUILDERS.update(throughput_case.BUILDERS)

from . import extra_cases  # noqa: E402

BUILDERS.update(extra_cases.BUILDERS)

from . import counter_cases  # noqa: E402

BUILDERS.update(counter_cases.BUILDERS)

from . import long_random  # noqa: E402

BUILDERS.update(long_random.BUILDERS)

from . import host_cases  # noqa: E402

BUILDERS.update(host_cases.BUILDERS)

from . import window_cases  # noqa: E402

BUILDERS.update(window_cases.BUILDERS)

from . import table_cases  # noqa: E402

BUILDERS.update(table_cases.BUILDERS)

from . import zero_cases  # noqa: E402

BUILDERS.update(zero_cases.BUILDERS)

from . import contrast_case  # noqa: E402

BUILDERS.update(contrast_case.BUILDERS)

from . import clip_cases  # noqa: E402

BUILDERS.update(clip_cases.BUILDERS)
