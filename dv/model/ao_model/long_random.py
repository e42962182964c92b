# =============================================================================
# long_random.py : long random case over several subsets
# =============================================================================
import copy
import math

import numpy as np

from . import case as cs
from . import events as ev
from . import transaction as tm
from . import words as wd

STATE = cs.STATE_CODE
GAP_CHOICES = (0, 10, 25, 50)
STALL_CHOICES = (0, 25, 50, 75)
PHANTOMS = ("cylinder", "structured")
FLOOR_MAX = (1 << 24) - 1
# Forward sum bound over the 2^-10 target, per step and largest voxel
PRECISION = 4.8e-4
LENGTH_MAX = math.sqrt(3.0)
SPREAD_MAX = 4.0


# -----------------------------------------------------------------------------
# Random settings
# -----------------------------------------------------------------------------
def random_gate_mask(rng):
    """At least two gates open and one closed."""
    while True:
        mask = int(rng.integers(1, 0xFFFF))
        if 2 <= bin(mask).count("1") <= 15:
            return mask


def random_registers(desc, rng):
    low, high = desc.get("tof_limit_range", [300, 511])
    near_low, near_high = desc.get("near_min_range", [32, 80])
    regs = dict(GATE_MASK=random_gate_mask(rng),
                TOF_LIMIT=int(rng.integers(low, high + 1)),
                NEAR_MIN=int(rng.integers(near_low, near_high + 1)),
                RESYNC_LENGTH=int(rng.integers(2, 9)),
                IMG_FRAC=int(rng.integers(10, 13)))
    regs.update(desc.get("registers", {}))
    return regs


def split_sizes(rng, total, parts, spread=0.4):
    """Random sizes of PARTS parts that add up to TOTAL."""
    weights = rng.uniform(1.0 - spread, 1.0 + spread, parts)
    sizes = [int(total * w / weights.sum()) for w in weights]
    sizes[-1] += total - sum(sizes)
    return sizes


def make_phantom(session, name, radius):
    if name == "structured":
        return ev.Structured(session.size, radius)
    return ev.Cylinder(session.size, radius)


# -----------------------------------------------------------------------------
# Faulted link with rejects, sequence gaps and resync runs
# -----------------------------------------------------------------------------
class Link:
    """Numbers words the way the link would and injects faults at random.

    Each reject class has its own rate per clean event. At most one injected
    word or one stale run sits in front of a clean word, so a single stale
    word never grows into a run. A resync run repeats RESYNC_LENGTH stale
    counts in a row and ends with a time mark, which the screen takes in
    order. Clean words are kept unsealed for the reference, which numbers
    them without any gap.
    """

    def __init__(self, regs, rng, rates, gap_rate, resync_rate, first_seq):
        self.regs = regs
        self.rng = rng
        self.rates = rates
        self.gap_rate = gap_rate
        self.resync_rate = resync_rate
        self.seq = first_seq
        self.injected = {kind: 0 for kind in cs.REJECT_CLASSES}
        self.lost = 0
        self.resyncs = 0
        self.commands = 0
        self.words = 0

    def draw(self):
        """Reject class, 'RESYNC' or None for the slot ahead of an event."""
        roll = self.rng.uniform()
        if roll < self.resync_rate:
            return "RESYNC"
        roll -= self.resync_rate
        for kind in cs.REJECT_CLASSES:
            if roll < self.rates[kind]:
                return kind
            roll -= self.rates[kind]
        return None

    def seal(self, word):
        sealed = wd.with_seq(word, self.seq)
        self.seq = (self.seq + 1) & 0xFF
        return sealed

    def resync_run(self, donor):
        length = self.regs["RESYNC_LENGTH"]
        behind = int(self.rng.integers(length + 1, 129))
        first = (self.seq - behind) & 0xFF
        run = [wd.with_seq(donor, first + k) for k in range(length)]
        mark = wd.time_marker(int(self.rng.integers(0, 1 << 48)))
        self.seq = (first + length) & 0xFF
        run.append(self.seal(mark))
        self.injected["STALE"] += length
        self.resyncs += 1
        return run, mark

    def chunk(self, clean, fresh):
        """Faulted words of CLEAN and the clean words the screen must take.

        FRESH marks a chunk that follows a reset or RESYNC, whose first word
        seeds the count and so gets nothing in front of it.
        """
        faulted = []
        kept = []
        for k, word in enumerate(clean):
            slot = None
            if wd.field(word, wd.KIND) == wd.KIND_EVENT and \
                    not (fresh and k == 0):
                slot = self.draw()
            if slot == "RESYNC":
                run, mark = self.resync_run(word)
                faulted += run
                kept.append(mark)
            elif slot == "STALE":
                behind = int(self.rng.integers(1, 128))
                faulted.append(wd.with_seq(word, self.seq - behind))
            elif slot == "CRC":
                faulted.append(cs.crc_fault(self.seal(word), self.rng))
            elif slot is not None:
                faulted.append(self.seal(cs.faulty_word(slot, word, self.regs,
                                                        self.rng)))
            if slot in cs.REJECT_CLASSES:
                self.injected[slot] += 1
            if not (fresh and k == 0) and self.rng.uniform() < self.gap_rate:
                gap = int(self.rng.integers(1, 128))
                self.seq = (self.seq + gap) & 0xFF
                self.lost += gap
            faulted.append(self.seal(word))
            kept.append(word)
        self.words += len(faulted)
        return faulted, kept


# -----------------------------------------------------------------------------
# Reference model of the clean words
# -----------------------------------------------------------------------------
class Reference:
    def __init__(self, model):
        self.model = copy.deepcopy(model)
        self.stream = ev.Stream(0)

    def take(self, words):
        model = self.model
        model.write_reg(tm.CTRL, 1)
        model.command_idle()
        for word in self.stream.numbered(words):
            model.take(word)
        model.stop()

    def write(self, name, value):
        if self.model.write_reg(tm.REG[name], value) != tm.OKAY:
            raise cs.CaseError("reference refused %s" % name)

    def compare(self, model, label, image=True):
        if model.acc != self.model.acc:
            raise cs.CaseError("%s: faulted and clean accumulators differ"
                               % label)
        if image and (model.image != self.model.image or
                      model.outputs[-1:] != self.model.outputs[-1:]):
            raise cs.CaseError("%s: faulted and clean images differ" % label)
        for name in cs.EVENT_COUNTERS:
            if model.counters[tm.CNT[name]] != \
                    self.model.counters[tm.CNT[name]]:
                raise cs.CaseError("%s: %s differs from the clean stream"
                                   % (label, name))


def check_link(model, link, label):
    """Every injected word and gap is counted where it belongs."""
    for kind, count in link.injected.items():
        counted = model.counters[tm.CNT["REJECT_" + kind]]
        if counted != count:
            raise cs.CaseError("%s: %s %d injected, %d counted"
                               % (label, kind, count, counted))
    expected = dict(WORDS_LOST=link.lost, RESYNCS=link.resyncs,
                    WORDS_RECEIVED=link.words)
    for name, value in expected.items():
        if model.counters[tm.CNT[name]] != value:
            raise cs.CaseError("%s: %s is %d, expected %d"
                               % (label, name, model.counters[tm.CNT[name]],
                                  value))


# -----------------------------------------------------------------------------
# Floor from the precision bound
# -----------------------------------------------------------------------------
def floor_for(model, words):
    """FLOOR at or above the expected count of the precision bound.

    The bound grows with the largest voxel, so after an update the image can
    hold events whose forward sum is too small to trust. Those are clamped.
    """
    size = model.size
    steps = max(size.nx, size.ny, size.nz)
    x_max = max(model.image) / 2.0 ** model.reg["IMG_FRAC"]
    mult = max(wd.field(w, wd.MULT) for w in words
               if wd.field(w, wd.KIND) == wd.KIND_EVENT) / 2.0 ** 20
    floor = mult * LENGTH_MAX * PRECISION * steps * x_max
    value = int(math.ceil(floor * 2 ** 20))
    if value > FLOOR_MAX:
        raise cs.CaseError("largest voxel %.3g needs a FLOOR of %.3g counts"
                           % (x_max, floor))
    return max(value, 1)


def invsens_for(session, x_limit, power):
    """Inverse sensitivity with the z profile of the other cases, times the
    accumulator to the power -POWER, so that the new image is narrower than
    the accumulator. It is scaled for a median update ratio near one, or
    lower where the new image would pass X_LIMIT. Returns the image and its
    fraction bits.

    A wide image needs a high FLOOR (floor_for), which would clamp most
    events of the later subsets.
    """
    model = session.model
    size = session.size
    reg = model.reg
    mask = np.array(size.fov_mask())
    z = np.repeat(np.arange(size.nz), size.nx * size.ny)
    shape = 1.0 + 0.5 * np.abs(z - size.center[2]) / (size.nz / 2.0)
    acc = np.asarray(model.acc, dtype=np.float64) / 2.0 ** reg["ACC_FRAC"]
    used = mask & (acc > 0)
    if not used.any():
        raise cs.CaseError("the subset left the accumulator empty")
    spread = np.ones_like(acc)
    spread[used] = (acc[used] / np.median(acc[used])) ** -power
    shape *= np.minimum(spread, SPREAD_MAX)
    inverse = np.where(mask, shape / np.median(acc[used] * shape[used]), 0.0)
    image = np.asarray(model.image, dtype=np.float64) / 2.0 ** reg["IMG_FRAC"]
    largest = float((image * acc * inverse).max())
    if largest > x_limit:
        inverse *= x_limit / largest
    frac = int(math.floor(math.log2(65535.0 / inverse.max())))
    frac = max(0, min(frac, 63 - reg["ACC_FRAC"]))
    values = np.floor(inverse * 2.0 ** frac + 0.5).astype(np.int64)
    return [int(v) for v in values], frac


def ratio_figures(session):
    """The model's own forward sums against float64 above the floor."""
    worst = 0.0
    compared = over = 0
    for _, entries in session.ratio_segments:
        for fsum, mult, _, length, img_frac, floor, forward in entries:
            if mult * forward <= floor:
                continue
            fixed = length / 2.0 ** 16 * fsum / 2.0 ** (24 + img_frac)
            error = abs(fixed - forward) / forward
            compared += 1
            worst = max(worst, error)
            over += int(error > 2.0 ** -10)
    if over:
        raise cs.CaseError("%d forward sums of the model beyond 2^-10, worst "
                           "%.3g" % (over, worst))
    return dict(ratio_compared=compared, ratio_worst_relative=worst)


# -----------------------------------------------------------------------------
# Script steps
# -----------------------------------------------------------------------------
def pace(session, record):
    rng = session.rng
    gap = int(rng.choice(GAP_CHOICES))
    stall = int(rng.choice(STALL_CHOICES))
    session.emit("pace", gap, stall)
    record.append([gap, stall])


def irq_level(session):
    model = session.model
    # sticky bits and irq trail their cause by up to 16 cycles
    session.emit("wait 16")
    session.emit("irq", 1 if model.sticky & model.irq_enable else 0)


def readback(session, image):
    """Host view in IDLE: status, time, sticky, irq, counters and memory."""
    session.rd(tm.STATUS)
    session.rd(tm.REG["TIME_LO"])
    session.rd(tm.REG["TIME_HI"])
    session.sticky()
    irq_level(session)
    session.counters()
    session.check_acc()
    if image:
        session.check_image()


def with_time_marks(rng, words, count):
    words = list(words)
    for _ in range(count):
        where = int(rng.integers(1, len(words) + 1))
        words.insert(where, wd.time_marker(int(rng.integers(0, 1 << 48))))
    return words


# -----------------------------------------------------------------------------
# Builder
# -----------------------------------------------------------------------------
def build_long_random(session, desc):
    rng = session.rng
    scanner = cs.make_scanner(desc, session.size)
    regs = cs.make_registers(desc, scanner)
    regs.update(random_registers(desc, rng))
    subsets = int(rng.integers(desc.get("subsets", 3),
                               desc.get("max_subsets", 3) + 1))
    regs["SUBSET_COUNT"] = subsets
    session.reset()
    session.identity()
    session.configure(regs)
    session.tables(scanner)
    model = session.model
    irq_enable = int(rng.integers(0, 0x80))
    session.wr(tm.IRQ_ENABLE, irq_enable)
    session.load_image(cs.uniform_image(
        session, float(rng.uniform(*desc.get("image_range", [0.1, 0.3])))))
    session.clear_acc()
    reference = Reference(model)

    top_rate = desc.get("rate", 0.05)
    rates = {kind: float(rng.uniform(top_rate / 5.0, top_rate))
             for kind in cs.REJECT_CLASSES}
    link = Link(model.reg, rng, rates, desc.get("gap_rate", 0.002),
                desc.get("resync_rate", 0.0005),
                int(rng.integers(0, 256)))
    generator = ev.Generator(scanner, model.reg, rng)
    open_gates = [g for g in range(16) if (model.reg["GATE_MASK"] >> g) & 1]
    radius = desc.get("phantom_radius", 14.0)
    power = float(rng.uniform(*desc.get("invsens_power", [0.5, 0.9])))
    record = dict(subsets=[], pacing=[], rates=rates, invsens_power=power)

    fresh = True
    for index, count in enumerate(split_sizes(rng, desc["events"], subsets)):
        label = "subset %d" % index
        phantom_name = str(rng.choice(desc.get("phantoms", PHANTOMS)))
        phantom = make_phantom(session, phantom_name, radius)
        clean = [wd.put(word, wd.GATE, int(rng.choice(open_gates)))
                 for word in generator.events(phantom, count)]
        clean = with_time_marks(rng, clean, int(rng.integers(1, 4)))
        chunks = int(rng.integers(1, desc.get("max_chunks", 3) + 1))
        cuts = sorted(int(c) for c in
                      rng.choice(np.arange(1, len(clean)), chunks - 1,
                                 replace=False))
        pieces = [clean[a:b] for a, b in zip([0] + cuts, cuts + [len(clean)])]
        floor = floor_for(model, clean)
        session.wr(tm.REG["FLOOR"], floor)
        reference.write("FLOOR", floor)
        record["subsets"].append(dict(events=count, chunks=chunks,
                                      phantom=phantom_name, floor=floor))

        for number, piece in enumerate(pieces):
            session.comment("%s, part %d of %d" % (label, number + 1, chunks))
            pace(session, record["pacing"])
            faulted, kept = link.chunk(piece, fresh)
            fresh = False
            session.run()
            session.stream(faulted)
            session.stop()
            reference.take(kept)
            check_link(model, link, label)
            reference.compare(model, label, image=False)
            readback(session, image=False)
            last = index == subsets - 1 and number == chunks - 1
            if rng.uniform() < desc.get("resync_command_rate", 0.25) or \
                    (last and not link.commands):
                session.comment("RESYNC command and a jump of the count")
                session.wr(tm.CTRL, 0x8)
                session.rd(tm.STATUS, 1 << 6)
                link.seq = (link.seq + int(rng.integers(1, 256))) & 0xFF
                link.commands += 1
                fresh = True

        session.comment("%s end and update sweep" % label)
        invsens, frac = invsens_for(session, desc.get("image_limit", 1.0),
                                    power)
        shift = model.reg["ACC_FRAC"] + frac
        session.wr(tm.REG["UPDATE_SHIFT"], shift)
        reference.write("UPDATE_SHIFT", shift)
        frame = wd.frame_beats(invsens)
        session.invsens(frame)
        reference.model.invsens_queue.extend(frame)
        pace(session, record["pacing"])
        marker = cs.marker(session, model.reg["SUBSET_NEXT"])
        session.run()
        session.stream([link.seal(marker)])
        link.words += 1
        session.wait_out()
        session.emit("wait_state", STATE["RUN"])
        session.stop()
        reference.take([marker])
        check_link(model, link, label)
        reference.compare(model, label)
        session.rd(tm.REG["SUBSET_NEXT"])
        readback(session, image=True)
        session.wr(tm.STICKY, 0x7F)
        irq_level(session)

    session.summary.update(record)
    session.summary["seed"] = desc.get("seed", 1)
    session.summary["injected"] = dict(link.injected)
    session.summary["words_lost"] = link.lost
    session.summary["resyncs"] = link.resyncs
    session.summary["resync_commands"] = link.commands
    session.summary["stream_words"] = link.words
    session.summary.update(ratio_figures(session))
    for name in ("EMPTY_RANGE", "RATIO_CLAMPS", "ACC_SATURATED",
                 "UPDATE_SATURATIONS", "TIME_MARKS"):
        session.summary[name.lower()] = model.counters[tm.CNT[name]]
    cs.finish(session)


BUILDERS = {"long_random": build_long_random}
