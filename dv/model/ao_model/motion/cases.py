# =============================================================================
# cases.py : motion corrector case builders
# =============================================================================
import copy
import math

import numpy as np

from .. import words as wd
from . import fields as fd
from . import numerics as nm
from . import stream as st
from .session import CaseError, Session


# -----------------------------------------------------------------------------
# Common steps
# -----------------------------------------------------------------------------
def scanner_of(desc):
    return st.Scanner(**desc.get("scanner", {}))


def start(session, desc):
    session.read("ID")
    session.read("VERSION")
    session.read("HW_CONFIG")
    scanner = scanner_of(desc)
    regs = scanner.registers()
    regs.update(desc.get("registers", {}))
    session.configure(regs)
    if desc.get("stall"):
        session.stall(desc["stall"])
    return scanner


def close(session):
    session.check_balance()
    session.read("STICKY")
    session.read("STATUS")
    session.counters()
    return session.finish()


def pose_words(records, seq=0):
    return st.number_poses(records, seq)[0]


def one_pose(quat, trans, time, seq):
    return fd.seal_pose(fd.pose_word(quat, trans, time), seq)


def identity_record(time):
    return ([1 << nm.QUAT_FRAC, 0, 0, 0], [0, 0, 0], time)


# -----------------------------------------------------------------------------
# Generated acquisitions: smooth head motion or random poses
# -----------------------------------------------------------------------------
def build_generated(session, desc):
    scanner = start(session, desc)
    options = dict(desc.get("generator", {}))
    events, poses = st.acquisition(session.rng, scanner, **options)
    words, _ = st.number_events(events)
    session.expect()
    session.poses(pose_words(poses))
    session.run()
    if desc.get("measure"):
        session.emit("measure_start")
        session.events(words)
        session.wait_events()
        session.emit("measure_stop", desc["measure"])
    else:
        session.events(words)
    session.drain()
    return close(session)


# -----------------------------------------------------------------------------
# Identity: a clean stream within the field of view leaves bit-identical
# -----------------------------------------------------------------------------
def identity_pairs(regs, stride, rng):
    n = regs["CRYSTALS_PER_RING"]
    rings = regs["RING_COUNT"]
    index_a, index_b = np.meshgrid(np.arange(0, n, stride), np.arange(n), indexing="ij")
    index_a = index_a.ravel()
    index_b = index_b.ravel()
    k = np.arange(index_a.size)
    ring_a = (k // rings) % rings
    ring_b = k % rings
    tof = (k * 37) % 1023 - 511
    result = nm.correct(regs, nm.IDENTITY_MATRIX, nm.IDENTITY_TRANSLATION,
                        ring_a, index_a, ring_b, index_b, tof)
    keep = ~result["miss"]
    return ring_a[keep], index_a[keep], ring_b[keep], index_b[keep], tof[keep]


def build_identity(session, desc):
    start(session, desc)
    regs = session.model.reg
    ring_a, index_a, ring_b, index_b, tof = identity_pairs(regs, desc.get("stride", 64),
                                                           session.rng)
    mult = session.rng.integers(0, 1 << 24, ring_a.size)
    words = [wd.event_word(int(ring_a[j]), int(index_a[j]), int(ring_b[j]),
                           int(index_b[j]), int(tof[j]), int(mult[j]), int(mult[j]) >> 1,
                           int(j % 16)) for j in range(ring_a.size)]
    words, _ = st.number_events(words)
    session.expect()
    session.run()
    session.events(words)
    session.drain()
    if session.model.out != words:
        raise CaseError("the identity pose changed a word")
    return close(session)


# -----------------------------------------------------------------------------
# Robustness: every event and pose reject class at a fixed rate
# -----------------------------------------------------------------------------
def build_robust(session, desc):
    scanner = start(session, desc)
    fraction = desc.get("fraction", 0.05)
    events, poses = st.acquisition(session.rng, scanner, **desc.get("generator", {}))
    faulted, kept, event_counts, _ = st.inject_events(session.rng, events,
                                                       session.model.reg, fraction)
    pose_faulted, pose_kept, pose_counts, _ = st.inject_poses(session.rng, poses, fraction)

    clean = copy.deepcopy(session.model)
    clean.write(fd.REG["CTRL"], fd.CTRL_RUN)
    clean.offer_poses(pose_kept)
    clean.feed(kept)

    first = len(session.model.out)
    session.expect()
    session.poses(pose_faulted)
    session.run()
    session.events(faulted)
    session.drain()

    model = session.model
    if model.out[first:] != clean.out:
        raise CaseError("faulted output differs from the clean stream's")
    injected = dict(event_counts)
    injected.update(pose_counts)
    for k, name in enumerate(fd.COUNTERS):
        expected = injected.get(name, clean.counters[k])
        if name == "WORDS_RECEIVED":
            expected = len(faulted)
        elif name == "POSES_RECEIVED":
            expected = len(pose_faulted)
        elif name in ("WORDS_LOST", "POSES_LOST"):
            # The clean streams keep the sequence slots of the injected words
            expected = 0
        if model.counters[k] != expected:
            raise CaseError("%s is %d, expected %d" % (name, model.counters[k], expected))
    session.summary["injected"] = injected
    return close(session)


# -----------------------------------------------------------------------------
# Marks and the pose queue
# -----------------------------------------------------------------------------
def some_events(session, scanner, count, head=None):
    head = head or (np.array([1.0, 0.0, 0.0, 0.0]), np.zeros(3))
    return st.coincidences(session.rng, scanner, count, *head)


class Numbering:
    def __init__(self):
        self.event = 0
        self.pose = 0

    def events(self, words):
        out, self.event = st.number_events(words, self.event)
        return out

    def poses(self, records):
        out, self.pose = st.number_poses(records, self.pose)
        return out


def random_records(rng, times):
    records = []
    for time in times:
        q, t = st.random_pose(rng)
        quat, trans = st.pose_fields(q, t)
        records.append((quat, trans, time & fd.TIME_MASK))
    return records


def build_marks(session, desc):
    scanner = start(session, desc)
    rng = session.rng
    number = Numbering()
    ms = st.TICKS_PER_MS
    depth = fd.POSE_DEPTH

    session.comment("no wait: a mark with the queue empty leaves at once")
    session.write("POSE_WAIT", 0, expect=fd.OKAY)
    session.expect()
    session.run()
    session.events(number.events([wd.time_marker(1 * ms)] + some_events(session, scanner, 40)))
    session.drain()

    session.comment("several poses pending, the newest not later than the mark applies")
    session.write("POSE_WAIT", 4096, expect=fd.OKAY)
    session.expect()
    session.poses(number.poses(random_records(rng, [2 * ms - 30, 2 * ms - 20, 2 * ms,
                                                    2 * ms + 1])))
    session.run()
    session.events(number.events([wd.time_marker(2 * ms)] + some_events(session, scanner, 60)))
    session.drain()
    session.read("POSE_TIME_LO")
    session.read("POSE_W")

    session.comment("queue full and later poses held at the port")
    times = [3 * ms - 1000 + 10 * j for j in range(depth + 6)] + [3 * ms + 5]
    session.expect()
    session.poses(number.poses(random_records(rng, times)))
    session.run()
    session.events(number.events([wd.time_marker(3 * ms)] + some_events(session, scanner, 60)))
    session.drain()
    session.read("POSE_TIME_LO")

    session.comment("two marks back to back, each changing the pose, after an idle gap")
    session.expect()
    session.poses(number.poses(random_records(rng, [4 * ms, 4 * ms + 10, 4 * ms + 20])))
    session.run()
    session.wait_poses()
    session.wait_cycles(200)
    burst = some_events(session, scanner, 1) + [wd.time_marker(4 * ms),
                                                wd.time_marker(4 * ms + 10)]
    session.events(number.events(burst + some_events(session, scanner, 60)))
    session.drain()

    session.comment("the wait runs out with no pose, the late pose applies at the next mark")
    session.write("POSE_WAIT", 300, expect=fd.OKAY)
    session.expect()
    session.run()
    words = number.events([wd.time_marker(5 * ms)] + some_events(session, scanner, 30))
    session.events(words, late_marks={0})
    session.wait_events()
    session.wait_cycles(600)
    session.poses(number.poses(random_records(rng, [5 * ms - 5, 6 * ms + 1])))
    session.wait_poses()
    session.events(number.events([wd.time_marker(6 * ms)] + some_events(session, scanner, 30)))
    session.drain()
    session.write("STICKY", fd.STICKY_POSE_LATE)

    session.comment("a pose at exactly the mark's time and one a tick later")
    session.write("POSE_WAIT", 4096, expect=fd.OKAY)
    session.expect()
    session.poses(number.poses(random_records(rng, [7 * ms, 7 * ms + 1])))
    session.run()
    session.events(number.events([wd.time_marker(7 * ms)] + some_events(session, scanner, 30)))
    session.drain()
    session.read("POSE_TIME_LO")

    session.comment("RUN cleared while a mark waits: the pose input stays open")
    session.expect()
    session.run()
    late_poses = number.poses(random_records(rng, [8 * ms - 3, 8 * ms + 2]))
    seg = session.pose_file(late_poses)
    session.model.pending.extend(late_poses)
    session.events(number.events([wd.time_marker(8 * ms)] + some_events(session, scanner, 30)))
    session.wait_cycles(100)
    session.emit("read", "%03x" % fd.REG["STATUS"], "%08x" % fd.STATUS_WAITING,
                 "%08x" % fd.STATUS_WAITING, fd.OKAY)
    session.emit("write", "%03x" % fd.REG["CTRL"], "%08x" % 0, "f", fd.OKAY)
    session.model.run = False
    session.emit("poses", seg)
    session.wait_poses()
    session.expect_done()
    session.wait_idle()
    session.read("POSE_TIME_LO")
    return close(session)


# -----------------------------------------------------------------------------
# Geometry edges
# -----------------------------------------------------------------------------
def chord_through(n, index, offset):
    """In-ring index opposite index, offset crystals from the diameter."""
    return (index + n // 2 + offset) % n


def fov_pairs(regs, count, rng, margin_mm):
    """Pairs whose identity line passes within margin_mm of FOV_RADIUS."""
    n = regs["CRYSTALS_PER_RING"]
    radius = regs["RADIUS"] / 65536.0
    fov = regs["FOV_RADIUS"] / 65536.0
    pairs = []
    for index in rng.integers(0, n, 4 * count):
        for apart in range(1, n // 2):
            rho = radius * math.cos(math.pi * apart / n)
            if abs(rho - fov) < margin_mm:
                pairs.append((int(index), int((index + apart) % n)))
    rng.shuffle(pairs)
    return pairs[:count]


def build_edges(session, desc):
    scanner = start(session, desc)
    rng = session.rng
    regs = session.model.reg
    n = regs["CRYSTALS_PER_RING"]
    rings = regs["RING_COUNT"]
    number = Numbering()
    ms = st.TICKS_PER_MS
    steps = []

    def event(ring_a, index_a, ring_b, index_b, tof=0):
        return wd.event_word(ring_a, index_a % n, ring_b, index_b % n, tof,
                             1 << 20, 0, 0)

    identity = []
    for index in (0, n // 8, n // 4, 3 * n // 8, n - 1):
        identity.append(event(10, index, 100, index + n // 2))
    for index_a, index_b in fov_pairs(regs, 20, rng, 2.0):
        identity.append(event(int(rng.integers(rings)), index_a, int(rng.integers(rings)),
                              index_b, int(rng.integers(-40, 41))))
    identity.append(event(5, 3, 6, 3))
    identity.append(event(0, 0, rings - 1, n // 2, 0))
    identity.append(event(0, 7, 0, 7 + n // 2, 511))
    identity.append(event(0, 7, 0, 7 + n // 2, -511))
    steps.append(("identity: 45 degrees, wrap, lines at FOV_RADIUS, equal crystals",
                  identity_record(1 * ms), identity))

    tilt = st.quaternion([1.0, 0.0, 0.0], math.radians(15.0))
    quat, trans = st.pose_fields(tilt, [0.0, 0.0, 0.0])
    equal = [event(30, 10, 90, 10), event(20, n // 4, 100, n // 4),
             event(0, 0, rings - 1, 0), event(64, 500, 63, 500)]
    steps.append(("equal in-ring indices under a 15 degree tilt", (quat, trans, 2 * ms), equal))

    quat, trans = st.pose_fields([1.0, 0.0, 0.0, 0.0], [0.0, 0.0, 30.0])
    axial = [event(r, k, r2, k + n // 2 + 5) for r, r2 in ((0, 0), (0, 3), (rings - 1, rings - 1),
                                                          (rings - 2, rings - 1), (2, 120))
             for k in (0, 100)]
    steps.append(("endpoints pushed past the first and last ring", (quat, trans, 3 * ms), axial))

    quat, trans = st.pose_fields([1.0, 0.0, 0.0, 0.0], [0.0, 300.0, 0.0])
    misses = [event(60, k, 60, k + n // 2 + off) for k in (0, n // 4, n // 2) for off in (0, 40, 200)]
    steps.append(("a 300 mm shift: lines missing the field of view and the cylinder",
                  (quat, trans, 4 * ms), misses))

    quat, trans = st.pose_fields([1.0, 0.0, 0.0, 0.0], [25.0, 0.0, 0.0])
    tofs = [event(64, 0, 64, n // 2, t) for t in (490, 495, 500, 505, 511, -511, -500, -495)]
    tofs += [event(64, n // 2, 64, 0, t) for t in (500, 505, 511, -511)]
    steps.append(("TOF shifted past TOF_LIMIT along a diameter", (quat, trans, 5 * ms), tofs))

    quarter = st.quaternion([0.0, 0.0, 1.0], 2.0 * math.pi * 0.5 / n)
    quat, trans = st.pose_fields(quarter, [0.0, 0.0, 0.0])
    wrap = [event(10, 0, 20, n // 2), event(10, n - 1, 20, n // 2 - 1),
            event(10, n - 1, 20, n // 2 + 3), event(10, 0, 20, n // 2 - 3)]
    steps.append(("half a crystal about the axis: angle wrap at 0 and N - 1",
                  (quat, trans, 6 * ms), wrap))

    axis = st.quaternion([0.0, 0.0, 1.0], math.pi / 2.0)
    quat, trans = st.pose_fields(axis, [0.0, 0.0, 0.0])
    parallel = [event(40, n // 8, 80, 5 * n // 8), event(40, 0, 40, n // 2),
                event(0, n // 4, rings - 1, 3 * n // 4)]
    steps.append(("a quarter turn about the axis: lines parallel to the axes and at 45 degrees",
                  (quat, trans, 7 * ms), parallel))

    records = [record for _, record, _ in steps]
    records.append(identity_record(8 * ms + 1))
    session.expect()
    session.poses(number.poses(records))
    session.run()
    for text, record, events in steps:
        session.comment(text)
        session.events(number.events([wd.time_marker(record[2])] + events))
    session.drain()
    return close(session)


# -----------------------------------------------------------------------------
# Registers, counters and commands
# -----------------------------------------------------------------------------
def build_registers(session, desc):
    session.comment("reset values")
    for name in ("ID", "VERSION", "HW_CONFIG", "CTRL", "STATUS", "STICKY", "IRQ_ENABLE"):
        session.read(name)
    for name in fd.CONFIG:
        session.read(name)
    for name in fd.POSE_REGS:
        session.read(name)

    session.comment("every configuration register written and read back")
    rng = session.rng
    for name, (_, width, _) in fd.CONFIG.items():
        value = int(rng.integers(0, 1 << width))
        session.write(name, value | (0xFFFFFFFF ^ ((1 << width) - 1)), expect=fd.OKAY)
        session.read(name)
    session.comment("limited values")
    for name, value in (("RING_COUNT", 0), ("RING_COUNT", 200), ("CRYSTALS_PER_RING", 0),
                        ("CRYSTALS_PER_RING", 2047), ("RESYNC_LENGTH", 0)):
        session.write(name, value, expect=fd.OKAY)
        session.read(name)
    session.comment("byte strobes")
    session.write("PHI0", 0x11223344, expect=fd.OKAY)
    session.write("PHI0", 0xAABBCCDD, strb=0x5, expect=fd.OKAY)
    session.read("PHI0")
    session.write("IRQ_ENABLE", 0x1F, strb=0x2, expect=fd.OKAY)
    session.read("IRQ_ENABLE")

    session.comment("refused writes while RUN is one")
    session.configure(scanner_of(desc).registers())
    session.run()
    session.write("RADIUS", 300 << 16, expect=fd.SLVERR)
    session.write("CTRL", fd.CTRL_RUN | fd.CTRL_COUNTER_CLEAR, expect=fd.SLVERR)
    session.write("CTRL", fd.CTRL_POSE_CLEAR, expect=fd.SLVERR)
    session.read("STICKY")
    session.read("CTRL")
    session.write("CTRL", fd.CTRL_RUN | fd.CTRL_RESYNC, expect=fd.OKAY)
    session.stop()
    session.write("CTRL", fd.CTRL_COUNTER_CLEAR | fd.CTRL_POSE_CLEAR, expect=fd.OKAY)
    session.write("STICKY", fd.STICKY_CONFIG_ERROR)
    session.read("STICKY")
    session.write("IRQ_ENABLE", 0x1F, expect=fd.OKAY)
    session.write("RADIUS", 300 << 16, expect=fd.OKAY)
    session.read("RADIUS")
    session.emit("irq", 0)

    session.comment("read-only registers and unmapped addresses")
    session.write("ID", 0, expect=fd.OKAY)
    session.write("STATUS", 0xFFFFFFFF, expect=fd.OKAY)
    session.write(fd.COUNTER_BASE, 5, expect=fd.OKAY)
    for addr in (0x01C, 0x058, 0x07C, 0x0AC, 0x3FC, fd.COUNTER_BASE + 8 * fd.COUNTER_END,
                 0xFFC):
        session.read(addr)
        session.write(addr, 1, expect=fd.SLVERR)
    session.read("STICKY")
    session.emit("irq", 1)
    session.write("STICKY", fd.STICKY_MASK)
    session.emit("irq", 0)
    return close(session)


def build_counters(session, desc):
    scanner = start(session, desc)
    near = fd.COUNTER_MAX - 3
    for name in ("WORDS_RECEIVED", "EVENTS_WRITTEN", "MARKERS_WRITTEN", "TIME_MARKS",
                 "POSES_RECEIVED", "POSES_ACCEPTED", "POSES_APPLIED", "AXIAL"):
        session.deposit(fd.C[name], near)
    session.deposit(fd.C["MISS"], 0x0000FFFFFFFE)
    session.expect()
    events, poses = st.acquisition(session.rng, scanner, events=400, marks=4,
                                   motion="random")
    session.poses(pose_words(poses))
    session.run()
    session.events(st.number_events(events)[0])
    session.drain()
    session.read("STICKY")
    session.comment("high word latch: low of one counter, high of another")
    low = fd.COUNTER_BASE + 8 * fd.C["MISS"]
    session.read(low)
    session.read(fd.COUNTER_BASE + 8 * fd.C["WORDS_RECEIVED"] + 4)
    session.read(low + 4)
    session.counters()
    session.write("CTRL", fd.CTRL_COUNTER_CLEAR, expect=fd.OKAY)
    session.counters()
    session.finish()
    return session


# -----------------------------------------------------------------------------
# Reset, run pauses, stalls and latency
# -----------------------------------------------------------------------------
def build_reset(session, desc):
    scanner = start(session, desc)
    events, poses = st.acquisition(session.rng, scanner, events=1500, marks=6,
                                   motion="random")
    session.expect()
    session.poses(pose_words(poses))
    session.run()
    session.events(st.number_events(events)[0])
    session.wait_cycles(desc.get("reset_after", 700))
    session.reset()
    session.comment("first accesses after the reset")
    session.read("CTRL")
    session.read("STATUS")
    session.read(fd.COUNTER_BASE)
    session.read("POSE_TIME_LO")
    session.configure(scanner.registers())
    events, poses = st.acquisition(session.rng, scanner, events=600, marks=3,
                                   motion="random", start=1 << 40)
    session.expect()
    session.poses(pose_words(poses))
    session.run()
    session.events(st.number_events(events)[0])
    session.drain()
    return close(session)


def build_run_pause(session, desc):
    scanner = start(session, desc)
    events, poses = st.acquisition(session.rng, scanner, events=3000, marks=8,
                                   motion="smooth")
    words = st.number_events(events)[0]
    cut = sorted(int(c) for c in session.rng.integers(100, len(words) - 100, 3))
    session.expect()
    session.poses(pose_words(poses))
    session.run()
    begin = 0
    for end in cut + [len(words)]:
        session.events(words[begin:end])
        session.wait_cycles(int(session.rng.integers(0, 60)))
        session.stop()
        session.wait_cycles(int(session.rng.integers(50, 400)))
        session.run()
        begin = end
    session.drain()
    return close(session)


def build_latency(session, desc):
    scanner = start(session, desc)
    number = Numbering()
    session.expect()
    session.run()
    words = number.events(some_events(session, scanner, 1))
    session.emit("latency", fd.LATENCY)
    session.events(words)
    session.drain()
    session.expect()
    session.run()
    session.emit("latency", fd.LATENCY)
    session.events(number.events([wd.subset_marker(3)]))
    session.drain()
    return close(session)


BUILDERS = {
    "generated": build_generated,
    "identity": build_identity,
    "robust": build_robust,
    "marks": build_marks,
    "edges": build_edges,
    "registers": build_registers,
    "counters": build_counters,
    "reset": build_reset,
    "run_pause": build_run_pause,
    "latency": build_latency,
}


def generate(desc, outdir):
    session = Session(desc, outdir)
    kind = desc.get("kind", "generated")
    if kind not in BUILDERS:
        raise CaseError("unknown motion case kind %s" % kind)
    return BUILDERS[kind](session, desc)
