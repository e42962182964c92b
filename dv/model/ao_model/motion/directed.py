# =============================================================================
# directed.py : motion corrector cases for the pose checks, stalls and precision
# =============================================================================
import copy

import numpy as np

from .. import words as wd
from . import fields as fd
from . import numerics as nm
from . import reference as rf
from . import stream as st
from .session import CaseError

MS = st.TICKS_PER_MS
IDENTITY_QUAT = [1 << nm.QUAT_FRAC, 0, 0, 0]
ZERO = [0, 0, 0]


def _cases():
    # cases.py registers these builders, so it is imported late
    from . import cases
    return cases


def expect_counter(session, name, value):
    got = session.model.counters[fd.C[name]]
    if got != value:
        raise CaseError("%s is %d, the case wants %d" % (name, got, value))


# -----------------------------------------------------------------------------
# Precision: random poses against the float64 path
# -----------------------------------------------------------------------------
def random_pairs(rng, regs, count):
    n = regs["CRYSTALS_PER_RING"]
    rings = regs["RING_COUNT"]
    limit = regs["TOF_LIMIT"]
    return (rng.integers(0, rings, count), rng.integers(0, n, count),
            rng.integers(0, rings, count), rng.integers(0, n, count),
            rng.integers(-limit, limit + 1, count))


def build_precision(session, desc):
    """Uniform crystal pairs under random poses. The model's fixed-point
    results must meet the precision target of the specification against its
    float64 path, and the figures go into the summary."""
    cases = _cases()
    cases.start(session, desc)
    rng = session.rng
    regs = session.model.reg
    number = cases.Numbering()
    poses = desc.get("poses", 12)
    per_pose = desc.get("events", 2000)
    degrees = desc.get("degrees", 15.0)
    mm = desc.get("mm", 30.0)

    records = []
    stream = []
    failures = kept = 0
    worst = near = 0.0
    for p in range(poses):
        q, t = st.random_pose(rng, degrees, mm)
        quat, trans = st.pose_fields(q, t)
        time = (p + 1) * MS
        records.append((quat, trans, time))
        batch = random_pairs(rng, regs, per_pose)
        fixed = nm.correct(regs, nm.quaternion_matrix(*quat), trans, *batch)
        values = rf.correct(regs, quat, trans, *batch)
        result = rf.compare(regs, fixed, values)
        failures += result["failures"]
        kept += result["kept"]
        worst = max(worst, result["worst_error"])
        near += result["near_fraction"] * result["kept"]
        stream.append(wd.time_marker(time))
        mult = rng.integers(0, 1 << 24, per_pose)
        stream += [wd.event_word(int(batch[0][j]), int(batch[1][j]), int(batch[2][j]),
                                 int(batch[3][j]), int(batch[4][j]), int(mult[j]),
                                 int(mult[j]) >> 2, j % 16) for j in range(per_pose)]
    records.append((IDENTITY_QUAT, ZERO, poses * MS + 1))
    near_fraction = near / max(kept, 1)
    figures = dict(events=poses * per_pose, kept=kept, failures=failures,
                   worst_error=worst, near_fraction=near_fraction)
    session.summary["precision"] = figures
    session.comment("precision: %d events, %d kept, %d failures, worst error %.2e unit, "
                    "%.2f%% near a boundary" % (poses * per_pose, kept, failures, worst,
                                                100.0 * near_fraction))
    if failures:
        raise CaseError("%d events miss the precision target" % failures)

    session.expect()
    session.poses(number.poses(records))
    session.run()
    session.events(number.events(stream))
    session.drain()
    expect_counter(session, "POSES_APPLIED", poses)
    return cases.close(session)


# -----------------------------------------------------------------------------
# Pose checks: order, norm, kind, CRC and sequence, with their limits
# -----------------------------------------------------------------------------
def quat_about(axis, degrees):
    return st.pose_fields(st.quaternion(axis, np.radians(degrees)), ZERO)[0]


def build_pose_checks(session, desc):
    cases = _cases()
    scanner = cases.start(session, desc)
    rng = session.rng
    tol = session.model.reg["NORM_TOL"] << 12
    half = 1 << nm.QUAT_FRAC
    step = int(np.sqrt(tol))
    if step * step != tol:
        raise CaseError("NORM_TOL << 12 must be a square for the norm limit poses")
    number = cases.Numbering()

    def seal(quat, time, kind=fd.KIND_POSE, trans=ZERO, skip=0):
        number.pose = (number.pose + skip) & 0xFF
        word = fd.seal_pose(fd.pose_word(quat, trans, time, kind), number.pose)
        number.pose = (number.pose + 1) & 0xFF
        return word

    session.comment("order, norm limits, kind, CRC and a sequence gap ahead of one mark")
    mark = 2 * MS
    applied = quat_about([0.3, 1.0, 0.2], 9.0)
    words = [
        seal(quat_about([1.0, 0.0, 0.0], 5.0), 1 * MS, trans=[65536 * 3, 0, -65536]),
        seal(IDENTITY_QUAT, 1 * MS),                            # same time: ORDER
        seal(IDENTITY_QUAT, MS // 2),                           # earlier: ORDER
        seal([half, step, 0, 0], 1 * MS + 100),                 # norm at the limit
        seal([half, step + 1, 0, 0], 1 * MS + 200),             # just past it: NORM
        seal([half - 32, 0, 0, 0], 1 * MS + 300),               # short, within the limit
        seal([half - 33, 0, 0, 0], 1 * MS + 400),               # short, past it: NORM
        seal(IDENTITY_QUAT, 1 * MS + 500, kind=1),              # FORMAT
        seal(IDENTITY_QUAT, 1 * MS + 600, kind=3),              # FORMAT
    ]
    broken = seal(IDENTITY_QUAT, 1 * MS + 700)
    words.append(broken ^ (1 << 100))                           # CRC
    words.append(seal(applied, mark, trans=[-65536 * 7, 65536 * 2, 65536 * 11], skip=3))
    words.append(seal(IDENTITY_QUAT, mark + 1))
    events = cases.some_events(session, scanner, 80)

    session.expect()
    session.poses(words)
    session.run()
    session.events(number.events([wd.time_marker(mark)] + events))
    session.drain()
    for name, value in (("POSES_RECEIVED", 12), ("POSES_ACCEPTED", 5), ("POSE_ORDER", 2),
                        ("POSE_NORM", 2), ("POSE_FORMAT", 2), ("POSE_CRC", 1),
                        ("POSES_LOST", 3), ("POSES_APPLIED", 1)):
        expect_counter(session, name, value)
    for name in fd.POSE_REGS:
        session.read(name)
    session.read("STATUS")
    session.read("STICKY")

    session.comment("POSE_CLEAR: queue emptied, identity in force, the order check restarts")
    session.write("CTRL", fd.CTRL_POSE_CLEAR, expect=fd.OKAY)
    session.read("STATUS")
    for name in fd.POSE_REGS:
        session.read(name)
    early = (1 << 48) - 100
    words = [seal(quat_about([0.0, 0.0, 1.0], 3.0), early),      # passes check 3
             seal(quat_about([0.0, 1.0, 0.0], 4.0), early),      # same time: ORDER
             seal(quat_about([1.0, 1.0, 0.0], 6.0), 40)]         # later across the wrap
    session.expect()
    session.poses(words)
    session.run()
    session.events(number.events([wd.time_marker(10)] + cases.some_events(session, scanner, 40)))
    session.drain()
    expect_counter(session, "POSES_APPLIED", 2)
    expect_counter(session, "POSE_ORDER", 3)
    for name in fd.POSE_REGS:
        session.read(name)
    session.read("STATUS")

    session.comment("RESYNC: the pose stream seeds again without a gap")
    session.write("CTRL", fd.CTRL_RESYNC, expect=fd.OKAY)
    session.read("STATUS")
    session.expect()
    session.poses([seal(IDENTITY_QUAT, 50, skip=40), seal(IDENTITY_QUAT, 60)])
    session.run()
    session.events(number.events([wd.time_marker(55)] + cases.some_events(session, scanner, 20)))
    session.drain()
    expect_counter(session, "POSES_LOST", 3)
    session.read("POSE_TIME_LO")
    session.read("POSE_TIME_HI")

    session.comment("a mark that empties the queue and waits it out")
    session.write("POSE_WAIT", 200, expect=fd.OKAY)
    session.expect()
    session.run()
    session.events(number.events([wd.time_marker(70)] + cases.some_events(session, scanner, 20)),
                   late_marks={0})
    session.drain()
    expect_counter(session, "POSE_LATE", 1)
    session.read("STICKY")
    session.read("POSE_TIME_LO")
    return cases.close(session)


# -----------------------------------------------------------------------------
# Mark with the queue full and later poses held at the port
# -----------------------------------------------------------------------------
def build_full_queue(session, desc):
    cases = _cases()
    scanner = cases.start(session, desc)
    rng = session.rng
    number = cases.Numbering()
    depth = fd.POSE_DEPTH
    held = desc.get("held", 5)

    session.comment("queue filled with RUN set and no events, %d poses held behind it" % held)
    mark = 3 * MS
    times = [mark - 2000 + 50 * j for j in range(depth + held)] + [mark + 1, mark + 2]
    session.expect()
    session.poses(number.poses(cases.random_records(rng, times)))
    session.run()
    session.wait_cycles(400)
    level = (session.model.status() >> fd.STATUS_LEVEL_LSB) & 0xF
    if level != depth:
        raise CaseError("queue holds %d poses before the mark, not %d" % (level, depth))
    session.read("STATUS")
    session.events(number.events([wd.time_marker(mark)] + cases.some_events(session, scanner, 60)))
    session.drain()
    expect_counter(session, "POSES_APPLIED", 1)
    expect_counter(session, "POSE_LATE", 0)
    session.read("STATUS")
    for name in fd.POSE_REGS:
        session.read(name)

    session.comment("a full queue whose head is later than the mark: nothing is popped")
    last = mark + 100 + 10 * (depth + held)
    times = [mark + 100 + 10 * j for j in range(depth + held)] + [last + 1000]
    session.expect()
    session.poses(number.poses(cases.random_records(rng, times)))
    session.run()
    session.wait_cycles(400)
    session.read("STATUS")
    session.events(number.events([wd.time_marker(mark)] + cases.some_events(session, scanner, 30)))
    session.wait_events()
    session.wait_idle()
    session.read("STATUS")
    session.read("POSE_TIME_LO")
    expect_counter(session, "POSES_APPLIED", 1)
    session.events(number.events([wd.time_marker(last)] + cases.some_events(session, scanner, 30)))
    session.drain()
    expect_counter(session, "POSES_APPLIED", 2)
    for name in fd.POSE_REGS:
        session.read(name)
    return cases.close(session)


# -----------------------------------------------------------------------------
# Output held until the FIFO is full
# -----------------------------------------------------------------------------
def outputs_per_word(model, words):
    """Output words the model writes for each input word, one at a time."""
    scratch = copy.deepcopy(model)
    counts = []
    for word in words:
        before = len(scratch.out)
        scratch.feed([word])
        counts.append(len(scratch.out) - before)
    return counts


def build_stall_full(session, desc):
    """With the output held, the input must stop only once the FIFO is full:
    every word that reaches it takes an entry, and a dropped or rejected word
    gives its place back. The testbench counts the words taken."""
    cases = _cases()
    scanner = cases.start(session, desc)
    rng = session.rng
    regs = session.model.reg
    n = regs["CRYSTALS_PER_RING"]
    number = cases.Numbering()

    words = cases.some_events(session, scanner, desc.get("events", 400))
    for j in range(10, len(words), 23):
        k = int(rng.integers(n))
        words[j] = wd.event_word(3, k, 90, (k + 20) % n, 0, 1 << 20, 0)    # MISS
    for j in range(17, len(words), 41):
        words[j] = wd.subset_marker(j)
    words = number.events(words)
    for j in range(31, len(words), 53):
        words[j] ^= 1 << 70                                                  # CRC

    session.run()
    counts = outputs_per_word(session.model, words)
    written = np.cumsum(counts)
    if written[-1] <= fd.FIFO_DEPTH:
        raise CaseError("%d words written, too few to fill the FIFO" % written[-1])
    taken = int(np.searchsorted(written, fd.FIFO_DEPTH)) + 1
    session.comment("the FIFO fills with word %d of %d" % (taken, len(words)))

    session.expect()
    session.stall(100)
    session.events(words)
    session.emit("held", taken, 20000)
    # Not idle, with the FIFO full, which the timeless model cannot say
    session.emit("read", "%03x" % fd.REG["STATUS"], "%08x" % 0, "%08x" % fd.STATUS_IDLE, fd.OKAY)
    session.stall(desc.get("release_stall", 20))
    session.drain()

    session.comment("a second fill with a generated stream under random poses")
    events, poses = st.acquisition(rng, scanner, events=600, marks=3, motion="random",
                                   start=10 * MS)
    session.write("CTRL", fd.CTRL_POSE_CLEAR | fd.CTRL_RESYNC, expect=fd.OKAY)
    session.expect()
    session.stall(100)
    session.poses(number.poses(poses))
    session.run()
    session.events(number.events(events))
    session.wait_cycles(3000)
    session.stall(desc.get("release_stall", 20))
    session.drain()
    return cases.close(session)


# -----------------------------------------------------------------------------
# Sequence rules of the event stream
# -----------------------------------------------------------------------------
def build_sequence(session, desc):
    cases = _cases()
    scanner = cases.start(session, desc)
    session.write("RESYNC_LENGTH", 3, expect=fd.OKAY)
    pool = iter(cases.some_events(session, scanner, 200))

    def word(seq, marker=False):
        body = wd.subset_marker(seq) if marker else next(pool)
        return fd.seal_event(body, seq)

    def bad(seq):
        return word(seq) ^ (1 << 90)

    session.comment("a gap, stale runs broken and carried over CRC failures, a resync")
    words = [word(s) for s in range(20)]
    words += [word(s) for s in range(25, 31)]                 # five lost
    words += [word(10), word(11), word(12, marker=True)]      # stale run of three
    words += [word(13)]                                       # a fourth: resync
    words += [word(s) for s in range(14, 18)]
    words += [word(200), bad(18), word(201), word(202)]       # run carried over a CRC
    words += [word(230)]                                      # a new run of one
    words += [word(19), word(21)]                             # in order, one lost
    words += [bad(22), word(23)]                              # CRC takes its slot
    session.expect()
    session.run()
    session.events(words)
    session.drain()
    for name, value in (("WORDS_LOST", 6), ("STALE", 7), ("RESYNCS", 1), ("CRC", 2)):
        expect_counter(session, name, value)
    session.read("STATUS")
    session.read("STICKY")

    session.comment("RESYNC: the next good word seeds the count again")
    session.write("CTRL", fd.CTRL_RESYNC, expect=fd.OKAY)
    session.read("STATUS")
    session.expect()
    session.run()
    session.events([bad(7), word(200), word(201), word(203)])
    session.drain()
    expect_counter(session, "WORDS_LOST", 7)
    expect_counter(session, "CRC", 3)

    session.comment("RESYNC_LENGTH of one: the second stale word in a row resynchronizes")
    session.write("RESYNC_LENGTH", 1, expect=fd.OKAY)
    session.expect()
    session.run()
    session.events([word(204), word(150), word(151), word(40), word(41)])
    session.drain()
    expect_counter(session, "RESYNCS", 3)
    expect_counter(session, "STALE", 9)
    return cases.close(session)


# -----------------------------------------------------------------------------
# A register write and a read offered together
# -----------------------------------------------------------------------------
def build_register_meet(session, desc):
    """Write and read pairs on one register, offered at once with random
    gaps, so that the read lands before, on and after the write's edge."""
    cases = _cases()
    cases.start(session, desc)
    rng = session.rng
    model = session.model
    names = ["RADIUS", "PHI0", "IRQ_ENABLE", "POSE_WAIT", "TOF_LIMIT", "NORM_TOL"]

    def rw(name, data, strb=0xF):
        addr = fd.REG[name]
        _, old = model.read(addr)
        if model.write(addr, data, strb) != fd.OKAY:
            raise CaseError("write of %s refused" % name)
        _, new = model.read(addr)
        session.emit("rw", "%03x" % addr, "%08x" % data, "%x" % strb, "%03x" % addr,
                     "%08x" % old, "%08x" % new)

    session.comment("configuration and interrupt enable")
    for _ in range(desc.get("pairs", 48)):
        name = names[int(rng.integers(len(names)))]
        rw(name, int(rng.integers(0, 1 << 32)), int(rng.choice([0xF, 0xF, 0x3, 0xC, 0x1])))
    session.write("IRQ_ENABLE", 0, expect=fd.OKAY)

    session.comment("STICKY cleared while read, then set again by a refused write")
    for _ in range(desc.get("sticky_pairs", 12)):
        session.write(0x01C, 0, expect=fd.SLVERR)
        rw("STICKY", fd.STICKY_CONFIG_ERROR)
    session.write(0x01C, 0, expect=fd.SLVERR)
    session.read("STICKY")
    session.configure(cases.scanner_of(desc).registers())
    return cases.close(session)


# -----------------------------------------------------------------------------
# Resets at random points of the traffic
# -----------------------------------------------------------------------------
def after_reset(session):
    """First accesses after a reset: control, status, the pose in force and
    a counter, all at their reset values."""
    session.read("CTRL")
    session.read("STATUS")
    session.read("STICKY")
    for name in ("MARK_TIME_LO", "POSE_TIME_LO", "POSE_W", "POSE_X", "POSE_TX"):
        session.read(name)
    session.read_counter(fd.C["WORDS_RECEIVED"])
    session.read_counter(fd.C["POSES_RECEIVED"])


def build_resets(session, desc):
    """A reset in each round: in mid-stream under random poses, while a mark
    waits for a pose that never comes, and with the output held and the FIFO
    full. Each reset is followed at once by register reads."""
    cases = _cases()
    scanner = cases.start(session, desc)
    rng = session.rng
    number = cases.Numbering()
    rounds = desc.get("rounds", 9)
    for round_index in range(rounds):
        kind = round_index % 3
        session.configure(scanner.registers())
        session.expect()
        if kind == 0:
            session.comment("round %d: reset in mid-stream with poses pending" % round_index)
            events, poses = st.acquisition(rng, scanner, events=800, marks=4, motion="random",
                                           start=(round_index + 1) << 36)
            session.poses(st.number_poses(poses)[0])
            session.run()
            session.events(st.number_events(events)[0])
            session.wait_cycles(int(rng.integers(20, 1200)))
        elif kind == 1:
            session.comment("round %d: reset while a mark waits" % round_index)
            session.write("POSE_WAIT", 0xFFFFFF, expect=fd.OKAY)
            session.run()
            session.events(number.events([wd.time_marker(5 * MS)]
                                         + cases.some_events(session, scanner, 40)),
                           late_marks={0})
            session.wait_cycles(int(rng.integers(100, 600)))
            session.emit("read", "%03x" % fd.REG["STATUS"], "%08x" % fd.STATUS_WAITING,
                         "%08x" % fd.STATUS_WAITING, fd.OKAY)
        else:
            session.comment("round %d: reset with the output held and the FIFO full"
                            % round_index)
            session.stall(100)
            session.run()
            session.events(number.events(cases.some_events(session, scanner, 300)))
            session.wait_cycles(int(rng.integers(400, 900)))
        session.reset(int(rng.integers(1, 12)))
        after_reset(session)
        if kind == 2:
            session.stall(desc.get("stall", 20))

    session.comment("a fresh acquisition after the last reset")
    session.configure(scanner.registers())
    events, poses = st.acquisition(rng, scanner, events=600, marks=3, motion="random",
                                   start=1 << 44)
    session.expect()
    session.poses(st.number_poses(poses)[0])
    session.run()
    session.events(st.number_events(events)[0])
    session.drain()
    return cases.close(session)


# -----------------------------------------------------------------------------
# Registers anywhere in their fields
# -----------------------------------------------------------------------------
def wild_registers(rng):
    """Configuration drawn over each register's whole field, not by the host
    rules. The precision target does not hold there, but the event path of
    the specification still does, bit for bit."""
    radius = int(rng.integers(1, 1 << 25))
    return dict(
        RADIUS=radius,
        FOV_RADIUS=int(radius * rng.uniform(0.3, 1.05)) & ((1 << 25) - 1),
        CRYSTALS_PER_RING=int(rng.integers(1, 1025)),
        RING_COUNT=int(rng.integers(1, 129)),
        RING_PITCH=int(rng.integers(0, 1 << 19)),
        RING_PITCH_RECIP=int(rng.integers(0, 1 << 29)),
        PHI0=int(rng.integers(0, 1 << 32)),
        ANGLE_STEP=int(rng.integers(0, 1 << 32)),
        TOF_BIN_WIDTH=int(rng.integers(0, 1 << 22)),
        TOF_BIN_RECIP=int(rng.integers(0, 1 << 29)),
        TOF_LIMIT=int(rng.integers(0, 512)))


def perturbed_registers(rng):
    """A random scanner by the host rules, with its reciprocals and angle
    step then moved off them by up to a few percent."""
    scanner = st.Scanner(radius=float(rng.uniform(150.0, 511.0)),
                         crystals=int(rng.integers(64, 1025)),
                         rings=int(rng.integers(8, 129)),
                         pitch=float(rng.uniform(1.0, 7.99)),
                         fov=float(rng.uniform(0.5, 0.95)),
                         bin_width=float(rng.uniform(1.0, 63.0)),
                         phi0=float(rng.uniform(0.0, 1.0)),
                         tof_limit=int(rng.integers(64, 512)))
    regs = scanner.registers()
    for name in ("RING_PITCH_RECIP", "TOF_BIN_RECIP"):
        regs[name] = min(int(regs[name] * rng.uniform(0.95, 1.05)), (1 << 29) - 1)
    regs["ANGLE_STEP"] = int(regs["ANGLE_STEP"] * rng.uniform(0.999, 1.001)) & 0xFFFFFFFF
    return regs


def extreme_pose(rng):
    """Any rotation, and translations up to the field's limits."""
    q = rng.normal(size=4)
    q /= np.linalg.norm(q)
    quat = [int(np.floor(v * (1 << nm.QUAT_FRAC) + 0.5)) for v in q]
    quat = [min(v, (1 << 23) - 1) for v in quat]
    limit = (1 << 25) - 1
    trans = [int(rng.integers(-limit, limit + 1)) for _ in range(3)]
    return quat, trans


def build_wild(session, desc):
    cases = _cases()
    cases.start(session, desc)
    rng = session.rng
    number = cases.Numbering()
    session.write("NORM_TOL", (1 << 24) - 1, expect=fd.OKAY)
    for round_index in range(desc.get("rounds", 6)):
        regs = wild_registers(rng) if round_index % 2 else perturbed_registers(rng)
        session.comment("round %d: %s" % (round_index, " ".join(
            "%s=%x" % item for item in regs.items())))
        session.configure(regs)
        n = regs["CRYSTALS_PER_RING"]
        rings = regs["RING_COUNT"]
        base = (round_index + 1) * 100 * MS
        records = []
        stream = []
        for p in range(desc.get("poses", 4)):
            if p % 2:
                quat, trans = extreme_pose(rng)
            else:
                quat, trans = st.pose_fields(*st.random_pose(rng, 15.0, 30.0))
            time = base + (p + 1) * MS
            records.append((quat, trans, time))
            stream.append(wd.time_marker(time))
            count = desc.get("events", 400)
            ring_a = rng.integers(0, rings, count)
            ring_b = rng.integers(0, rings, count)
            index_a = rng.integers(0, n, count)
            index_b = rng.integers(0, n, count)
            tof = rng.integers(-511, 512, count)
            mult = rng.integers(0, 1 << 24, count)
            stream += [wd.event_word(int(ring_a[j]), int(index_a[j]), int(ring_b[j]),
                                     int(index_b[j]), int(tof[j]), int(mult[j]), 0, 0)
                       for j in range(count)]
        records.append((IDENTITY_QUAT, ZERO, base + 50 * MS))
        session.write("CTRL", fd.CTRL_POSE_CLEAR, expect=fd.OKAY)
        session.expect()
        session.poses(number.poses(records))
        session.run()
        session.events(number.events(stream))
        session.drain()
    return cases.close(session)


BUILDERS = {
    "precision": build_precision,
    "pose_checks": build_pose_checks,
    "full_queue": build_full_queue,
    "stall_full": build_stall_full,
    "sequence": build_sequence,
    "register_meet": build_register_meet,
    "resets": build_resets,
    "wild": build_wild,
}
