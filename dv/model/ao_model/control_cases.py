# =============================================================================
# control_cases.py : control modes, dirty flag, resets, subset index
# =============================================================================
import copy

from . import case as cs
from . import events as ev
from . import transaction as tm
from . import words as wd
from .projector import Projector

STATE = cs.STATE_CODE
BURST_OPEN = 1 << 4
ACC_DIRTY = 1 << 7
STATE_MASK = 0x7


# -----------------------------------------------------------------------------
# Script helpers
# -----------------------------------------------------------------------------
def status_is(session, value, mask):
    session.emit("rd", "%x" % tm.STATUS, "%x" % value, "%x" % mask)


def bg_burst(session, write, addr, beats, hold, outcome="okay"):
    """Background burst. An okay write is applied to the model at once."""
    name = session.file_name("bg_wr" if write else "bg_rd")
    wd.write_mem(session.path(name), beats)
    if write and outcome == "okay":
        if session.model.mem_write(addr, beats) != tm.OKAY:
            raise cs.CaseError("background write at %x refused" % addr)
    session.emit("bg_mem_wr" if write else "bg_mem_rd", "%x" % addr, name,
                 hold, outcome)


def error_bursts(session, read_addr, write_addr, read_beats=7, write_beats=5):
    """Bursts outside IDLE: SLVERR on every beat and nothing changes."""
    session.emit("mem_rd_err", "%x" % read_addr, "%x" % read_beats)
    session.emit("mem_wr_err", "%x" % write_addr, "%x" % write_beats)


def drain_load(scanner, generator, count):
    """Equal LORs through the image center, each as long as the image is wide.

    Every lane steps the same voxels at once, so the lanes queue behind each
    other on the same banks and the last records keep DRAIN busy for
    hundreds of cycles after the marker leaves the dispatch.
    """
    ring = scanner.rings // 2
    mult, add = generator.factors()
    word = wd.event_word(ring, 0, ring, scanner.crystals // 2, 0, mult, add, gate=0)
    return [word] * count


def acc_pattern(session, beats):
    rng = session.rng
    values = [int(v) for v in rng.integers(1, 1 << 32, 8 * beats)]
    return [wd.pack_beat(values[8 * k:8 * k + 8], 32) for k in range(beats)]


def queue_invsens(session, frame):
    """Queue a frame in the model now and return the script step for later."""
    session.model.invsens_queue.extend(frame)
    name = session.file_name("invsens")
    wd.write_frame(session.path(name), frame)
    return name


def take_lost(session, words, invsens=None):
    """Words the design takes before a reset, run on a copy of the model.

    The events go into the ratio record, and the copy's output frames are
    returned, so the beats sent before the reset can be compared.
    """
    model = copy.deepcopy(session.model)
    if invsens is not None:
        model.invsens_queue.extend(invsens)
    projector = Projector(model)
    for word in words:
        image = model.image
        if model.take(word) == "event":
            session.ratio_event(projector, image, word, model.trace[-1])
    name = session.file_name("events")
    wd.write_words(session.path(name), words)
    return name, model.outputs


def queued_subset(session, stream, words, frame):
    """A subset whose words are already queued: RUN, marker, sweep."""
    session.invsens(frame)
    session.run()
    projector = Projector(session.model)
    for word in words:
        image = session.model.image
        if session.model.take(word) == "event":
            session.accepted_log.append((word, session.model.trace[-1]))
            session.ratio_event(projector, image, word,
                                session.model.trace[-1])
    session.stream(stream.numbered([cs.marker(session, 0)]))
    session.wait_out()
    session.emit("wait_state", STATE["RUN"])
    session.stop()
    session.counters()
    session.check_image()


def full_subset(session, stream, generator, phantom, count):
    words = stream.numbered(generator.events(phantom, count))
    invsens = cs.subset_invsens_of(session, words, session.model.image)
    session.invsens(wd.frame_beats(invsens))
    session.run()
    session.stream(words + stream.numbered([cs.marker(session, 0)]))
    session.wait_out()
    session.emit("wait_state", STATE["RUN"])
    session.stop()
    session.counters()
    session.check_image()


# -----------------------------------------------------------------------------
# Control modes: commands against open bursts, CLEAR, DRAIN and SWEEP
# -----------------------------------------------------------------------------
def build_control_modes(session, desc):
    scanner, _ = cs.start(session, desc)
    model = session.model
    size = session.size
    image = cs.uniform_image(session)
    session.load_image(image)
    session.clear_acc()
    generator = ev.Generator(scanner, model.reg, session.rng)
    phantom = ev.Cylinder(size, desc.get("phantom_radius", 14.0))
    count = desc["events"]
    stream = ev.Stream(0)
    hold = desc.get("hold", 300)

    session.comment("RUN written while a write burst is open")
    bg_burst(session, True, tm.ACC_BASE, acc_pattern(session, 64), hold)
    session.emit("wait", 20)
    status_is(session, BURST_OPEN, BURST_OPEN | ACC_DIRTY | STATE_MASK)
    session.wr(tm.CTRL, 1)
    session.rd(tm.CTRL, 0x1)
    status_is(session, BURST_OPEN, BURST_OPEN | STATE_MASK)
    model.command_idle()
    session.emit("wait_bg")
    session.emit("wait_state", STATE["RUN"])
    session.stop()
    session.check_acc()

    session.comment("CLEAR_ACC written while a read burst is open")
    bg_burst(session, False, tm.ACC_BASE, model.acc_beats()[:64], hold)
    session.emit("wait", 20)
    session.wr(tm.CTRL, 2)
    session.emit("rd", "%x" % tm.CTRL, "2", "2")
    status_is(session, BURST_OPEN | ACC_DIRTY,
              BURST_OPEN | ACC_DIRTY | STATE_MASK)
    model.command_idle()
    session.emit("wait_bg")
    session.emit("wait_state", STATE["CLEAR"])
    session.comment("bursts and idle writes in CLEAR")
    error_bursts(session, 0, tm.ACC_BASE + 0x40)
    session.emit("wr_err", "%x" % tm.REG["FLOOR"], "10")
    session.emit("wait_state", STATE["IDLE"])
    session.rd(tm.STICKY, 1 << 5)
    session.wr(tm.STICKY, 1 << 5)
    session.rd(tm.STATUS)
    session.check_acc()

    session.comment("RUN and CLEAR_ACC in one write over a loaded accumulator")
    name = session.file_name("acc_in")
    beats = acc_pattern(session, size.nvox // 8)
    wd.write_mem(session.path(name), beats)
    model.mem_write(tm.ACC_BASE, beats)
    session.emit("mem_wr", "%x" % tm.ACC_BASE, name)
    session.rd(tm.STATUS)
    words = stream.numbered(generator.events(phantom, count) +
                            drain_load(scanner, generator, desc.get("drain_events", 48)))
    invsens = cs.subset_invsens_of(session, words, model.image)
    session.wr(tm.CTRL, 3)
    model.command_idle()
    session.emit("wait_state", STATE["CLEAR"])
    session.emit("wait_state", STATE["RUN"])
    session.rd(tm.STATUS)
    session.rd(tm.STICKY, 1 << 5)
    session.wr(tm.STICKY, 1 << 5)

    session.comment("RUN cleared in DRAIN, inverse sensitivity held back")
    invsens_name = queue_invsens(session, wd.frame_beats(invsens))
    session.stream(words + stream.numbered([cs.marker(session, 0)]),
                   wait=False)
    session.emit("wait_events")
    session.emit("wait_state", STATE["DRAIN"])
    session.emit("wr", "%x" % tm.CTRL, "0")
    session.comment("bursts in DRAIN, which the equal LORs still hold")
    error_bursts(session, 0x40, tm.ACC_BASE)
    status_is(session, STATE["DRAIN"], STATE_MASK)
    session.emit("rd", "%x" % tm.CTRL, "0", "1")
    session.emit("wait_state", STATE["SWEEP"])
    session.comment("long inverse sensitivity stall in SWEEP")
    error_bursts(session, tm.ACC_BASE + 0x100, 0x20)
    session.emit("wr_err", "%x" % tm.REG["FLOOR"], "10")
    session.emit("wr_err", "%x" % tm.TOF_TABLE, "0")
    session.emit("wait", desc.get("stall", 3000))
    status_is(session, STATE["SWEEP"], STATE_MASK)
    session.emit("invsens", invsens_name)
    session.wait_out()
    session.emit("wait_state", STATE["IDLE"])
    model.write_reg(tm.CTRL, 0)
    model.stop()
    session.rd(tm.CTRL)
    session.sticky()
    session.counters()
    session.check_image()
    session.wr(tm.STICKY, 0x7F)

    session.comment("RUN written during CLEAR")
    words = stream.numbered(generator.events(phantom, count))
    invsens = cs.subset_invsens_of(session, words, model.image)
    session.wr(tm.CTRL, 2)
    model.command_idle()
    session.emit("wait_state", STATE["CLEAR"])
    session.wr(tm.CTRL, 1)
    session.emit("rd", "%x" % tm.CTRL, "3", "3")
    status_is(session, STATE["CLEAR"], STATE_MASK)
    model.command_idle()
    session.emit("wait_state", STATE["RUN"])
    session.rd(tm.CTRL, 0x3)
    session.comment("bursts in RUN")
    error_bursts(session, 0x80, tm.ACC_BASE + 0x20)

    session.comment("RUN cleared during SWEEP")
    invsens_name = queue_invsens(session, wd.frame_beats(invsens))
    session.stream(words + stream.numbered([cs.marker(session, 0)]),
                   wait=False)
    session.emit("wait_events")
    session.emit("wait_state", STATE["SWEEP"])
    session.emit("wr", "%x" % tm.CTRL, "0")
    session.emit("wait", 200)
    status_is(session, STATE["SWEEP"], STATE_MASK)
    session.emit("invsens", invsens_name)
    session.wait_out()
    session.emit("wait_state", STATE["IDLE"])
    model.write_reg(tm.CTRL, 0)
    model.stop()
    session.counters()
    session.check_image()

    session.comment("empty subset, then a subset and back-to-back markers")
    words = stream.numbered(generator.events(phantom, count))
    invsens = cs.subset_invsens_of(session, words, model.image)
    frame = wd.frame_beats(invsens)
    for _ in range(3):
        session.invsens(frame)
    session.run()
    empty_before = model.counters[tm.CNT["EMPTY_SUBSETS"]]
    session.stream(stream.numbered([cs.marker(session, 0)]) + words +
                   stream.numbered([cs.marker(session, 0),
                                    cs.marker(session, 0)]))
    session.wait_out()
    session.emit("wait_state", STATE["RUN"])
    if model.counters[tm.CNT["EMPTY_SUBSETS"]] - empty_before != 2:
        raise cs.CaseError("the empty subsets did not pass the image through")
    session.summary["sweeps"] = len(model.outputs)
    cs.finish(session)


# -----------------------------------------------------------------------------
# Dirty flag: accepted events that add nothing leave the image as it was
# -----------------------------------------------------------------------------
def null_lors(session, scanner, count):
    """Events with a non-empty step range and no used corner.

    Their TOF window misses the image by less than a plane, so the range
    keeps its one-plane margin while every TOF weight there is zero.
    """
    model = session.model
    rng = session.rng
    crystals = scanner.crystals
    near = model.reg["NEAR_MIN"]
    found = []
    tries = 0
    while len(found) < count:
        tries += 1
        if tries > 400:
            raise cs.CaseError("no LOR with a range and no corner found")
        index_a = int(rng.integers(crystals))
        index_b = (index_a + int(rng.integers(near, crystals - near + 1))) % \
            crystals
        ring_a = int(rng.integers(scanner.rings))
        ring_b = int(rng.integers(scanner.rings))
        for tof in range(-511, 512):
            rec = model.setup(ring_a, index_a, ring_b, index_b, tof, 1 << 20, 0)
            if rec is None or rec.steps > 3 or model.corners(rec):
                continue
            mult = int(rng.integers(1 << 19, 1 << 21))
            add = int(rng.integers(0, 1 << 12))
            found.append(wd.event_word(ring_a, index_a, ring_b, index_b, tof,
                                       mult, add))
            break
    return found


def build_dirty_flag(session, desc):
    scanner, _ = cs.start(session, desc)
    model = session.model
    size = session.size
    image = cs.uniform_image(session)
    session.load_image(image)
    session.clear_acc()
    generator = ev.Generator(scanner, model.reg, session.rng)
    phantom = ev.Cylinder(size, desc.get("phantom_radius", 14.0))
    stream = ev.Stream(0)

    session.comment("zero bytes written to the accumulator")
    name = session.file_name("acc_zero")
    wd.write_mem(session.path(name), [0] * 4)
    model.mem_write(tm.ACC_BASE + 0x200, [0] * 4)
    session.emit("mem_wr", "%x" % (tm.ACC_BASE + 0x200), name)
    session.rd(tm.STATUS)

    session.comment("events with mult zero and LORs with no used corner")
    zero_mult = [wd.put(w, wd.MULT, 0)
                 for w in generator.events(phantom, desc["zero_mult"])]
    nothing = null_lors(session, scanner, desc["null_lors"])
    words = []
    for k in range(max(len(zero_mult), len(nothing))):
        words += zero_mult[k:k + 1] + nothing[k:k + 1]
    words = stream.numbered(words)
    real = stream.numbered(generator.events(phantom, desc["events"]))
    invsens = cs.subset_invsens_of(session, real, image)
    frame = wd.frame_beats(invsens)
    session.run()
    results = session.stream(words)
    if results.count("event") != len(words):
        raise cs.CaseError("not every null event was accepted")
    session.stop()
    if model.acc_dirty or any(model.acc):
        raise cs.CaseError("the null events wrote the accumulator")
    if model.counters[tm.CNT["EMPTY_RANGE"]]:
        raise cs.CaseError("a null LOR has an empty range")
    session.rd(tm.STATUS)
    session.counters()
    session.check_acc()

    session.comment("pass-through sweep")
    session.invsens(frame)
    session.run()
    session.stream(stream.numbered([cs.marker(session, 0)]))
    session.wait_out()
    session.emit("wait_state", STATE["RUN"])
    if model.counters[tm.CNT["EMPTY_SUBSETS"]] != 1 or model.image != image:
        raise cs.CaseError("the null subset did not pass the image through")
    session.stop()
    session.sticky()
    session.counters()
    session.check_image()
    session.wr(tm.STICKY, 0x7F)

    session.comment("a nonzero host byte sets ACC_DIRTY, CLEAR clears it")
    name = session.file_name("acc_byte")
    beat = [1 << 200]
    wd.write_mem(session.path(name), beat)
    model.mem_write(tm.ACC_BASE + 0x400, beat)
    session.emit("mem_wr", "%x" % (tm.ACC_BASE + 0x400), name)
    session.rd(tm.STATUS)
    session.clear_acc()
    session.rd(tm.STATUS)

    session.comment("a real subset updates the image")
    session.invsens(frame)
    session.run()
    session.stream(real + stream.numbered([cs.marker(session, 0)]))
    session.wait_out()
    session.emit("wait_state", STATE["RUN"])
    session.summary["null_events"] = len(words)
    cs.finish(session)


# -----------------------------------------------------------------------------
# Resets: mid-stream, in DRAIN, in SWEEP and with a host burst open
# -----------------------------------------------------------------------------
def after_reset(session, regs, reload_image=None):
    """First access right after reset, reset values, fresh configuration."""
    session.emit("wait_bg")
    session.rd(tm.REG["ID"])
    cs.reset_values(session)
    if reload_image is None:
        session.check_image()
    else:
        session.load_image(reload_image)
    session.configure(regs)
    session.clear_acc()
    session.check_acc()


def build_resets(session, desc):
    scanner, regs = cs.start(session, desc)
    model = session.model
    size = session.size
    image = cs.uniform_image(session)
    session.load_image(image)
    session.clear_acc()
    generator = ev.Generator(scanner, model.reg, session.rng)
    phantom = ev.Cylinder(size, desc.get("phantom_radius", 14.0))
    count = desc["events"]
    stream = ev.Stream(desc.get("first_seq", 0))
    delay = desc.get("delay", 300)

    session.comment("reset in mid-stream, queues dropped")
    words = stream.numbered(generator.events(phantom, count))
    invsens = cs.subset_invsens_of(session, words, image)
    session.run()
    name, _ = take_lost(session, words)
    session.emit("events", name)
    session.reset(3, delay=delay, drop=True, partial=True)
    after_reset(session, regs)
    full_subset(session, stream, generator, phantom, count)

    session.comment("reset in DRAIN, next words wait on the bus")
    words = stream.numbered(generator.events(phantom, count))
    marker_word = stream.number(cs.marker(session, model.reg["SUBSET_NEXT"]))
    following = stream.numbered(generator.events(phantom, count))
    invsens = cs.subset_invsens_of(session, words, model.image)
    kept_image = list(model.image)
    session.run()
    name, _ = take_lost(session, words + [marker_word],
                        wd.frame_beats(invsens))
    session.emit("events", name)
    later = session.file_name("events")
    wd.write_words(session.path(later), following)
    session.emit("events", later)
    session.emit("wait_state", STATE["DRAIN"])
    # the first following word is on the bus and is lost with the reset
    session.reset(2, delay=0, partial=True)
    after_reset(session, regs)
    if model.image != kept_image:
        raise cs.CaseError("image changed without a sweep")
    invsens = cs.subset_invsens_of(session, following[1:], model.image)
    queued_subset(session, stream, following[1:], wd.frame_beats(invsens))

    session.comment("reset in SWEEP with part of the frame taken")
    words = stream.numbered(generator.events(phantom, count))
    marker_word = stream.number(cs.marker(session, model.reg["SUBSET_NEXT"]))
    invsens = cs.subset_invsens_of(session, words, model.image)
    frame = wd.frame_beats(invsens)
    session.run()
    name, outputs = take_lost(session, words + [marker_word], frame)
    expect = session.file_name("expect")
    wd.write_frame(session.path(expect), outputs[-1])
    session.emit("expect", expect)
    part = session.file_name("invsens")
    wd.write_frame(session.path(part), frame[:desc.get("taken_beats", 300)])
    session.emit("invsens", part)
    session.emit("events", name)
    session.emit("wait_state", STATE["SWEEP"])
    session.emit("wait", 1500)
    status_is(session, STATE["SWEEP"], STATE_MASK)
    session.reset(2, delay=0, drop=True, partial=True)
    after_reset(session, regs, reload_image=image)
    full_subset(session, stream, generator, phantom, count)

    session.comment("reset with a host write burst open")
    beats = wd.voxel_beats([0x1234] * size.nvox, 16)[:64]
    bg_burst(session, True, tm.IMAGE_BASE, beats, 400, "lost")
    session.emit("wait", 30)
    status_is(session, BURST_OPEN, BURST_OPEN | STATE_MASK)
    session.reset(2, delay=0)
    after_reset(session, regs)
    full_subset(session, stream, generator, phantom, count)
    cs.finish(session)


# -----------------------------------------------------------------------------
# Subset index: SUBSET_NEXT above SUBSET_COUNT climbs, then wraps after 65535
# -----------------------------------------------------------------------------
def index_sweep(session, stream, words, index, frame, following):
    """A subset whose marker carries index, and SUBSET_NEXT after it."""
    model = session.model
    errors = model.counters[tm.CNT["SUBSET_ERRORS"]]
    session.invsens(frame)
    session.stream(stream.numbered(words + [cs.marker(session, index)]))
    session.wait_out()
    session.emit("wait_state", STATE["RUN"])
    if model.counters[tm.CNT["SUBSET_ERRORS"]] != errors or \
            model.reg["SUBSET_NEXT"] != following:
        raise cs.CaseError("index %d is followed by %d, not %d"
                           % (index, model.reg["SUBSET_NEXT"], following))
    session.rd(tm.REG["SUBSET_NEXT"])
    session.rd(tm.STATUS)
    session.counters()


def build_subset_index(session, desc):
    generator, phantom, image = cs.prepare(session, desc)
    model = session.model
    frame = wd.frame_beats(cs.subset_invsens(session, generator, phantom,
                                             image))
    count = desc["events"]
    stream = ev.Stream(0)
    first = model.reg["SUBSET_NEXT"]
    if first < model.reg["SUBSET_COUNT"]:
        raise cs.CaseError("SUBSET_NEXT starts below SUBSET_COUNT")

    session.comment("marker index above SUBSET_COUNT")
    session.rd(tm.REG["SUBSET_NEXT"])
    session.run()
    index_sweep(session, stream, generator.events(phantom, count), first,
                frame, first + 1)

    session.comment("the following index in order")
    index_sweep(session, stream, generator.events(phantom, count), first + 1,
                frame, first + 2)
    session.stop()
    session.check_image()

    session.comment("wrap after 65535 and on reaching SUBSET_COUNT")
    for index in (65535, model.reg["SUBSET_COUNT"] - 1):
        session.wr(tm.REG["SUBSET_NEXT"], index)
        session.run()
        index_sweep(session, stream, generator.events(phantom, count), index,
                    frame, 0)
        session.stop()
    session.sticky()
    cs.finish(session)


BUILDERS = {
    "control_modes": build_control_modes,
    "dirty_flag": build_dirty_flag,
    "resets": build_resets,
    "subset_index": build_subset_index,
}
