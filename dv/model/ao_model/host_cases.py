# =============================================================================
# host_cases.py : host traffic, first access, sens image window
# =============================================================================
from . import case as cs
from . import events as ev
from . import transaction as tm
from . import words as wd
from .control_cases import acc_pattern, bg_burst, queue_invsens
from .projector import Projector

STATE = cs.STATE_CODE
BEAT_BYTES = 32
PAGE_BEATS = 4096 // BEAT_BYTES


# -----------------------------------------------------------------------------
# Memory helpers
# -----------------------------------------------------------------------------
def image_pattern(session, beats):
    values = [int(v) for v in session.rng.integers(0, 1 << 16, 16 * beats)]
    return [wd.pack_beat(values[16 * k:16 * k + 16], 16) for k in range(beats)]


def window_of(session, addr, count):
    """Model contents of COUNT beats from ADDR, in one window."""
    nvox = session.size.nvox
    if addr >= tm.ACC_BASE:
        first = (addr - tm.ACC_BASE) // BEAT_BYTES
        beats = session.model.acc_beats()
        limit = nvox // 8
    else:
        first = addr // BEAT_BYTES
        beats = session.model.image_beats()
        limit = nvox // 16
    if first + count > limit:
        raise cs.CaseError("beats at %x run past their window" % addr)
    return beats[first:first + count]


def write_model(session, addr, beats):
    if session.model.mem_write(addr, beats) != tm.OKAY:
        raise cs.CaseError("host write at %x refused" % addr)


def mem_mix(session, write_addr, written, read_addr, count):
    """A file written and another read back at once, over apart ranges."""
    write_end = write_addr + BEAT_BYTES * len(written)
    read_end = read_addr + BEAT_BYTES * count
    if write_addr < read_end and read_addr < write_end:
        raise cs.CaseError("mixed write and read ranges overlap")
    expected = window_of(session, read_addr, count)
    write_model(session, write_addr, written)
    write_name = session.file_name("mix_wr")
    read_name = session.file_name("mix_rd")
    wd.write_mem(session.path(write_name), written)
    wd.write_mem(session.path(read_name), expected)
    session.emit("mem_mix", "%x" % write_addr, write_name, "%x" % read_addr,
                 read_name)


def mem_rw(session, addr, fresh):
    """A write burst and a read burst over the same beats at once."""
    stale = window_of(session, addr, len(fresh))
    write_model(session, addr, fresh)
    fresh_name = session.file_name("rw_new")
    stale_name = session.file_name("rw_old")
    wd.write_mem(session.path(fresh_name), fresh)
    wd.write_mem(session.path(stale_name), stale)
    session.emit("mem_rw", "%x" % addr, fresh_name, stale_name)


def random_span(session, base, window_beats):
    """Start address and length of a burst inside one window and page."""
    rng = session.rng
    first = int(rng.integers(0, window_beats))
    room = min(PAGE_BEATS - first % PAGE_BEATS, window_beats - first)
    count = int(rng.integers(1, min(room, 24) + 1))
    return base + BEAT_BYTES * first, count


def reg_pair(session, write_addr, data, read_addr):
    """A register write and read at once. The read gives the old or new value."""
    model = session.model
    _, previous = model.read_reg(read_addr)
    response = model.write_reg(write_addr, data)
    read_response, updated = model.read_reg(read_addr)
    if read_response != tm.OKAY:
        raise cs.CaseError("register pair reads an unlisted address")
    session.emit("rw" if response == tm.OKAY else "rw_err", "%x" % write_addr,
                 "%x" % data, "%x" % read_addr, "%x" % previous,
                 "%x" % updated)


# -----------------------------------------------------------------------------
# Host traffic: loads and readbacks at once in IDLE, refused outside it
# -----------------------------------------------------------------------------
PAIR_REGISTERS = ("IRQ_ENABLE", "GATE_MASK", "SUBSET_NEXT", "TOF_LIMIT",
                  "NEAR_MIN", "FLOOR")


def register_pairs(session, count):
    rng = session.rng
    model = session.model
    kept = {name: model.read_reg(tm.REG[name])[1] for name in PAIR_REGISTERS}
    readable = list(PAIR_REGISTERS) + ["ID", "HW_UNITS", "STATUS", "CTRL"]
    for _ in range(count):
        target = PAIR_REGISTERS[int(rng.integers(0, len(PAIR_REGISTERS)))]
        if rng.random() < 0.6:
            source = target
        else:
            source = readable[int(rng.integers(0, len(readable)))]
        data = int(rng.integers(0, 1 << 32))
        reg_pair(session, tm.REG[target], data, tm.REG[source])
    session.comment("settings back for the subset")
    for name, value in kept.items():
        session.wr(tm.REG[name], value)


def build_host_traffic(session, desc):
    scanner, _ = cs.start(session, desc)
    model = session.model
    size = session.size
    image_beats = size.nvox // 16
    acc_beats = size.nvox // 8

    session.comment("accumulator load, then image load beside its readback")
    acc = acc_pattern(session, acc_beats)
    write_model(session, tm.ACC_BASE, acc)
    name = session.file_name("acc_in")
    wd.write_mem(session.path(name), acc)
    session.emit("mem_wr", "%x" % tm.ACC_BASE, name)
    mem_mix(session, tm.IMAGE_BASE, image_pattern(session, image_beats),
            tm.ACC_BASE, acc_beats)

    session.comment("accumulator load beside an image readback")
    mem_mix(session, tm.ACC_BASE, acc_pattern(session, acc_beats),
            tm.IMAGE_BASE, image_beats)

    session.comment("one window written and read back in halves")
    half = image_beats // 2
    mem_mix(session, tm.IMAGE_BASE + BEAT_BYTES * half,
            image_pattern(session, half), tm.IMAGE_BASE, half)
    half = acc_beats // 2
    mem_mix(session, tm.ACC_BASE, acc_pattern(session, half),
            tm.ACC_BASE + BEAT_BYTES * half, half)

    session.comment("write and read bursts over the same beats")
    for _ in range(desc.get("same_beat_pairs", 24)):
        if session.rng.random() < 0.5:
            addr, count = random_span(session, tm.IMAGE_BASE, image_beats)
            fresh = image_pattern(session, count)
        else:
            addr, count = random_span(session, tm.ACC_BASE, acc_beats)
            fresh = acc_pattern(session, count)
        mem_rw(session, addr, fresh)

    session.comment("register writes and reads at once")
    register_pairs(session, desc.get("register_pairs", 40))

    session.comment("uniform image loaded beside an accumulator readback")
    image = cs.uniform_image(session)
    mem_mix(session, tm.IMAGE_BASE, wd.voxel_beats(image, 16), tm.ACC_BASE,
            acc_beats)
    session.clear_acc()

    session.comment("host accesses refused while the subset runs")
    generator = ev.Generator(scanner, model.reg, session.rng)
    phantom = ev.Cylinder(size, desc.get("phantom_radius", 14.0))
    stream = ev.Stream(0)
    words = stream.numbered(generator.events(phantom, desc["events"]))
    invsens = cs.subset_invsens_of(session, words, model.image)
    session.invsens(wd.frame_beats(invsens))
    session.run()
    session.stream(words + stream.numbered([cs.marker(session, 0)]),
                   wait=False)
    for _ in range(desc.get("refused_rounds", 4)):
        addr, count = random_span(session, tm.ACC_BASE, acc_beats)
        bg_burst(session, True, addr, acc_pattern(session, count), 0,
                 "slverr")
        addr, count = random_span(session, tm.IMAGE_BASE, image_beats)
        bg_burst(session, False, addr, [0] * count, 0, "slverr")
        reg_pair(session, tm.REG["GATE_MASK"], 0x00FF, tm.REG["GATE_MASK"])
        reg_pair(session, tm.TOF_TABLE, 0, tm.REG["ID"])
        session.emit("wait_bg")
    session.wait_out()
    session.emit("wait_state", STATE["RUN"])
    session.stop()
    session.counters()

    session.comment("image readback beside an accumulator load")
    mem_mix(session, tm.ACC_BASE, acc_pattern(session, acc_beats),
            tm.IMAGE_BASE, image_beats)
    session.emit("contended", desc.get("contended_min", 100))
    cs.finish(session)


# -----------------------------------------------------------------------------
# First access: every port offers a transfer in the first cycle after reset
# -----------------------------------------------------------------------------
def first_accesses(session, desc):
    """A write and a read burst over one span and a register pair, at once.

    Both bursts wait from the same cycle, so the write goes first and the
    read returns the new data.
    """
    addr = tm.ACC_BASE + BEAT_BYTES * desc.get("probe_beat", 40)
    beats = acc_pattern(session, desc.get("probe_beats", 6))
    bg_burst(session, True, addr, beats, 0)
    bg_burst(session, False, addr, beats, 0)
    reg_pair(session, tm.IRQ_ENABLE, 0x20, tm.IRQ_ENABLE)
    session.emit("wait_bg")
    session.wr(tm.IRQ_ENABLE, 0)


def build_reset_first(session, desc):
    scanner, regs = cs.start(session, desc)
    model = session.model
    size = session.size
    image = cs.uniform_image(session)
    session.load_image(image)
    session.clear_acc()
    generator = ev.Generator(scanner, model.reg, session.rng)
    phantom = ev.Cylinder(size, desc.get("phantom_radius", 14.0))
    stream = ev.Stream(0)

    session.comment("host ports in the first cycle after a reset")
    session.reset(desc.get("reset_cycles", 4))
    first_accesses(session, desc)
    session.emit("first_offer", "axil", "axi")

    session.comment("every port in the first cycle after a background reset")
    words = stream.numbered(generator.events(phantom, desc["events"]))
    invsens = cs.subset_invsens_of(session, words, model.image)
    session.reset(desc.get("reset_cycles", 4), delay=0)
    # queue the streams while aresetn is low, so no word is lost to it
    session.emit("wait", 1)
    name = session.file_name("events")
    wd.write_words(session.path(name), words)
    session.emit("events", name)
    session.emit("invsens",
                 queue_invsens(session, wd.frame_beats(invsens)))
    session.emit("wait_bg")
    first_accesses(session, desc)
    session.emit("first_offer")
    session.emit("contended", 2)

    session.comment("queued words run with a fresh configuration")
    session.configure(regs)
    session.clear_acc()
    session.run()
    projector = Projector(model)
    session.summary["event_words"] += len(words)
    for word in words:
        image = model.image
        if model.take(word) == "event":
            session.summary["accepted"] += 1
            session.accepted_log.append((word, model.trace[-1]))
            session.ratio_event(projector, image, word, model.trace[-1])
    session.stream(stream.numbered([cs.marker(session, 0)]))
    session.wait_out()
    session.emit("wait_state", STATE["RUN"])
    cs.finish(session)


# -----------------------------------------------------------------------------
# Sens image window: every beat there is an error beat
# -----------------------------------------------------------------------------
def acc_load(session, addr, beats):
    write_model(session, addr, beats)
    name = session.file_name("acc_in")
    wd.write_mem(session.path(name), beats)
    session.emit("mem_wr", "%x" % addr, name)


def acc_readback(session, addr, count):
    name = session.file_name("acc_part")
    wd.write_mem(session.path(name), window_of(session, addr, count))
    session.emit("mem_rd", "%x" % addr, name)


def build_sens_window(session, desc):
    scanner, _ = cs.start(session, desc)
    size = session.size
    image_beats = size.nvox // 16
    acc_beats = size.nvox // 8
    if not session.sens:
        raise cs.CaseError("the image window is an error window in the sens "
                           "build only")

    session.comment("accumulator load")
    acc_load(session, tm.ACC_BASE, acc_pattern(session, acc_beats))

    session.comment("image window writes and reads")
    spans = [(tm.IMAGE_BASE, 1), (tm.IMAGE_BASE + BEAT_BYTES, 4),
             (tm.IMAGE_BASE + BEAT_BYTES * (image_beats - 3), 3),
             (tm.IMAGE_BASE + BEAT_BYTES * PAGE_BEATS, PAGE_BEATS)]
    for addr, count in spans:
        session.mem_error(True, addr, count)
        session.mem_error(False, addr, count)
    session.rd(tm.STATUS)
    session.check_acc()

    session.comment("accumulator access right after each error burst")
    for addr, count in spans:
        target = tm.ACC_BASE + BEAT_BYTES * int(session.rng.integers(
            0, acc_beats - 8))
        session.mem_error(True, addr, count)
        acc_load(session, target, acc_pattern(session, 8))
        session.mem_error(False, addr, count)
        acc_readback(session, target, 8)
    session.check_acc()

    session.comment("LORs and the sens sweep after the error bursts")
    session.clear_acc()
    session.mem_error(True, tm.IMAGE_BASE, 2)
    session.mem_error(False, tm.IMAGE_BASE, 2)
    rng = session.rng
    words = cs.random_lors(session, scanner, desc["events"],
                           lambda: int(round(rng.uniform(0.5, 1.5) * (1 << 20))))
    stream = ev.Stream(0)
    session.wr(tm.REG["SENS_SCALE"], desc.get("sens_scale", 1 << 30))
    session.run()
    session.stream(stream.numbered(words))
    session.stop()
    session.check_acc()
    session.run()
    session.stream(stream.numbered([cs.marker(session, 0)]))
    session.wait_out()
    session.emit("wait_state", STATE["RUN"])
    session.stop()
    session.mem_error(True, tm.IMAGE_BASE, 4)
    session.mem_error(False, tm.IMAGE_BASE, 4)
    cs.finish(session)


BUILDERS = {
    "host_traffic": build_host_traffic,
    "reset_first": build_reset_first,
    "sens_window": build_sens_window,
}
