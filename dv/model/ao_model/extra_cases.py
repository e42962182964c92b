# =============================================================================
# extra_cases.py : register limits, rare commands and table extremes
# =============================================================================
import bisect
import itertools

import numpy as np

from . import case as cs
from . import events as ev
from . import numerics as fp
from . import transaction as tm
from . import words as wd
from .control_cases import status_is
from .projector import Projector

STATE = cs.STATE_CODE
STATE_MASK = 0x7
FLUSHING = 1 << 5

LIMITED = (("RING_COUNT", 200), ("RING_COUNT", 0),
           ("CRYSTALS_PER_RING", 2000), ("CRYSTALS_PER_RING", 0),
           ("NEAR_MIN", 0), ("RESYNC_LENGTH", 0), ("FLOOR", 0))


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def crc_fault(session, word):
    return cs.crc_fault(word, session.rng)


def flush_frame(session, beats):
    """Junk beats with tlast on the last one only."""
    rng = session.rng
    frame = []
    for k in range(beats):
        values = [int(v) for v in rng.integers(0, 1 << 16, 16)]
        frame.append((wd.pack_beat(values, 16), k == beats - 1))
    return frame


# -----------------------------------------------------------------------------
# Control edges: limits, accesses right after reset, FLUSH with RUN, CLEAR cut
# -----------------------------------------------------------------------------
def build_control_edges(session, desc):
    scanner, regs = cs.start(session, desc)
    model = session.model
    size = session.size
    image = cs.uniform_image(session)
    session.load_image(image)
    session.clear_acc()
    generator = ev.Generator(scanner, model.reg, session.rng)
    phantom = ev.Cylinder(size, desc.get("phantom_radius", 14.0))
    stream = ev.Stream(desc.get("first_seq", 0))

    session.comment("limited register values")
    for name, value in LIMITED:
        session.wr(tm.REG[name], value)
        session.rd(tm.REG[name])
    session.configure(regs)

    session.comment("register write right after reset")
    session.reset(3)
    session.wr(tm.IRQ_ENABLE, 0x7F)
    session.rd(tm.IRQ_ENABLE)
    session.configure(regs)

    session.comment("memory write right after reset")
    beats = wd.voxel_beats(image, 16)[:desc.get("burst_beats", 8)]
    session.reset(3)
    name = session.file_name("image_in")
    wd.write_mem(session.path(name), beats)
    if model.mem_write(tm.IMAGE_BASE, beats) != tm.OKAY:
        raise cs.CaseError("image write after reset refused")
    session.emit("mem_wr", "0", name)

    session.comment("memory read right after reset")
    session.reset(3)
    name = session.file_name("image")
    wd.write_mem(session.path(name), model.image_beats()[:len(beats)])
    session.emit("mem_rd", "0", name)
    session.rd(tm.REG["ID"])
    session.configure(regs)

    session.comment("CRC failure as the first word after reset")
    words = generator.events(phantom, desc["events"])
    half = len(words) // 2
    first = stream.numbered(words[:half])
    session.run()
    session.stream([crc_fault(session, first[0])] + first)
    if model.counters[tm.CNT["REJECT_CRC"]] != 1 or \
            model.counters[tm.CNT["WORDS_LOST"]]:
        raise cs.CaseError("a CRC failure before seeding moved the count")
    session.stop()
    session.counters()

    session.comment("CRC failure as the first word after RESYNC")
    session.wr(tm.CTRL, 0x8)
    session.rd(tm.STATUS)
    stream.seq = (stream.seq + desc.get("resync_jump", 150)) & 0xFF
    second = stream.numbered(words[half:])
    session.run()
    session.stream([crc_fault(session, second[0])] + second)
    if model.counters[tm.CNT["REJECT_CRC"]] != 2 or \
            model.counters[tm.CNT["WORDS_LOST"]] or \
            model.counters[tm.CNT["REJECT_STALE"]]:
        raise cs.CaseError("a CRC failure after RESYNC moved the count")
    session.stop()
    session.counters()
    session.check_acc()

    session.comment("FLUSH and RUN in one write, no tlast offered yet")
    session.wr(tm.CTRL, 0x11)
    session.emit("wait", 50)
    status_is(session, STATE["IDLE"] | FLUSHING, STATE_MASK | FLUSHING)
    session.rd(tm.CTRL, 0x11)
    frame = flush_frame(session, desc.get("flush_beats", 5))
    session.invsens(frame)
    model.command_idle()
    if model.state != tm.RUN or model.flush_pending:
        raise cs.CaseError("the flush did not end in RUN")
    session.emit("wait_state", STATE["RUN"])
    status_is(session, STATE["RUN"], STATE_MASK | FLUSHING)
    session.rd(tm.CTRL, 0x11)
    session.stop()

    session.comment("reset in CLEAR")
    session.wr(tm.CTRL, 0x2)
    model.command_idle()
    session.emit("wait_state", STATE["CLEAR"])
    session.reset(3, delay=desc.get("clear_delay", 200))
    session.emit("wait_bg")
    session.rd(tm.REG["ID"])
    session.rd(tm.CTRL)
    session.rd(tm.STATUS)
    session.sticky()
    session.configure(regs)
    session.clear_acc()
    session.check_acc()
    session.check_image()
    cs.finish(session)


# -----------------------------------------------------------------------------
# Steep LORs: every entry of the length table on every dominant axis
# -----------------------------------------------------------------------------
def length_entry(length):
    return bisect.bisect_right(fp.LTAB, length) - 1


def within_limit(session, projector, image, ends):
    """The fixed-point forward sum of both orientations meets 2^-10."""
    model = session.model
    reg = model.reg
    floor = reg["FLOOR"] / 2.0 ** 20
    for pair in (ends, ends[2:] + ends[:2]):
        rec = model.setup(*pair, 0, 1 << 20, 0)
        fsum = sum(image[v] * w for v, w in model.corners(rec))
        fixed = rec.length / 2.0 ** 16 * fsum / 2.0 ** (24 + reg["IMG_FRAC"])
        indices, weights = projector.ray(*pair, 0)
        x = np.asarray(image, dtype=np.float64)[indices] / \
            2.0 ** reg["IMG_FRAC"]
        forward = float(np.dot(x, weights))
        if forward > floor and abs(fixed - forward) > 2.0 ** -10 * forward:
            return False
    return True


def steep_lors(session, scanner, image):
    """One LOR with a step range for each (dominant axis, table entry).

    Only the ring difference matters for the slope, so each difference is
    tried once, centered on the middle ring. A LOR whose forward sum misses
    the accuracy target is passed over, because the ratio check compares
    every event above the floor.
    """
    model = session.model
    projector = Projector(model)
    found = {}
    crystals = scanner.crystals
    last = scanner.rings - 4
    middle = last // 2
    for index_a in range(crystals):
        for index_b in range(crystals):
            if index_a == index_b:
                continue
            for apart in range(-last, last + 1):
                ring_a = middle - apart // 2
                ring_b = ring_a + apart
                a = model.endpoint(ring_a, index_a)
                b = model.endpoint(ring_b, index_b)
                axis = model.axis_of(b[0] - a[0], b[1] - a[1], b[2] - a[2])
                rec = model.setup(ring_a, index_a, ring_b, index_b, 0,
                                  1 << 20, 0)
                if rec is None:
                    continue
                key = (axis, length_entry(rec.length))
                ends = (ring_a, index_a, ring_b, index_b)
                if key not in found and \
                        within_limit(session, projector, image, ends):
                    found[key] = ends
    return found


def build_steep(session, desc):
    size = session.size
    scanner = cs.corner_scanner(size)
    regs = cs.make_registers(desc, scanner)
    regs.update(RING_COUNT=scanner.rings, CRYSTALS_PER_RING=scanner.crystals,
                NEAR_MIN=1)
    session.reset()
    session.identity()
    session.configure(regs)
    session.tables(scanner)
    image = cs.uniform_image(session)
    session.load_image(image)
    session.clear_acc()

    found = steep_lors(session, scanner, image)
    entries = sorted({entry for _, entry in found})
    wanted = desc.get("entries", [56, 62, 63])
    for entry in wanted:
        if entry not in entries:
            raise cs.CaseError("no LOR reaches length entry %d" % entry)
    words = []
    for key in sorted(found):
        ends = found[key]
        for swap in (False, True):
            pair = ends[2:] + ends[:2] if swap else ends
            words.append(wd.event_word(*pair, 0, 1 << 20, 0))
    session.summary["length_entries"] = ["%s%d" % ("xyz"[axis], entry)
                                         for axis, entry in sorted(found)]
    cs.one_subset(session, words, image)


# -----------------------------------------------------------------------------
# Sens limits: mult zero and a scale that saturates
# -----------------------------------------------------------------------------
def build_sens_limits(session, desc):
    scanner, _ = cs.start(session, desc)
    model = session.model
    session.clear_acc()
    rng = session.rng
    stream = ev.Stream(0)

    session.comment("LORs with mult zero between ordinary ones")
    words = cs.random_lors(
        session, scanner, desc["events"],
        lambda: 0 if rng.integers(2) else int(round(rng.uniform(0.5, 1.5) * (1 << 20))))
    session.wr(tm.REG["SENS_SCALE"], desc.get("sens_scale", 1 << 30))
    session.run()
    session.stream(stream.numbered(words))
    session.stop()
    session.check_acc()

    session.comment("scale above the largest mantissa")
    session.wr(tm.REG["ACC_FRAC"], desc.get("high_acc_frac", 63))
    words = cs.random_lors(session, scanner, desc["high_events"],
                           lambda: (1 << 24) - 1)
    session.run()
    session.stream(stream.numbered(words))
    if not model.counters[tm.CNT["ACC_SATURATED"]]:
        raise cs.CaseError("the saturating scale left no voxel saturated")
    session.stop()
    session.check_acc()

    session.comment("subset end and sens sweep")
    session.run()
    session.stream(stream.numbered([wd.subset_marker(0)]))
    session.wait_out()
    session.emit("wait_state", STATE["RUN"])
    cs.finish(session)


BUILDERS = {
    "control_edges": build_control_edges,
    "steep": build_steep,
    "sens_limits": build_sens_limits,
}


# -----------------------------------------------------------------------------
# Ratio burst: identical short events so that lanes finish together
# -----------------------------------------------------------------------------
def column_lors(session, scanner, indices, ring):
    """LORs parallel to y, each in its own column of banks, and the TOF bin
    that gives each step count."""
    model = session.model
    crystals = scanner.crystals
    lors = []
    for index in indices:
        ends = (ring, index, ring, (crystals - index) % crystals)
        steps = {}
        for tof in range(-511, 512):
            rec = model.setup(*ends, tof, 1 << 20, 0)
            if rec is not None and model.corners(rec):
                steps.setdefault(rec.steps, tof)
        lors.append((ends, steps))
    return lors


def build_ratio_burst(session, desc):
    """Groups of four events whose step counts fall by a fixed amount, so
    the lanes that take them one cycle apart can end their forward passes
    in one cycle."""
    scanner, _ = cs.start(session, desc)
    image = cs.uniform_image(session)
    session.load_image(image)
    session.clear_acc()

    lors = column_lors(session, scanner, desc["indices"], desc["ring"])
    # Small changes of each step count absorb the uneven dispatch spacing
    trims = list(itertools.product((0,), (-1, 0, 1), (-1, 0, 1), (-1, 0, 1)))
    words = []
    for trim in trims:
        for step in desc["differences"]:
            for shortest in desc["shortest"]:
                for rotate in range(len(lors)):
                    group = lors[rotate:] + lors[:rotate]
                    for rank, (ends, steps) in enumerate(group):
                        count = shortest + step * (len(group) - 1 - rank) + \
                            trim[rank]
                        if count not in steps:
                            raise cs.CaseError("no TOF bin gives %d steps"
                                               % count)
                        words.append(wd.event_word(*ends, steps[count],
                                                   1 << 20, 0))
    session.summary["groups"] = len(words) // len(lors)
    cs.one_subset(session, words, image)


BUILDERS["ratio_burst"] = build_ratio_burst
