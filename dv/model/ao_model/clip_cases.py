# =============================================================================
# clip_cases.py : crystals far outside the image on each axis
# =============================================================================
import types

from . import case as cs
from . import events as ev
from . import geometry as geo
from . import long_random as lr
from . import transaction as tm
from . import words as wd
from .projector import Projector

# TOF_WINDOW x TOF_SCALE at most 2^14 table units, in register units
WINDOW_LIMIT = 1 << 46
# Largest TOF argument a 40-bit targ holds, 2^15 table units in Q.24
ARGUMENT_REACH = 1 << 39


# -----------------------------------------------------------------------------
# Tables: two in-ring entries a line, rings shared by z
# -----------------------------------------------------------------------------
def line_tables(lines):
    """Crystal tables and the (ring, index) ends of every line.

    Line k uses in-ring entries 2k and 2k + 1, which are one apart, so
    NEAR_MIN must be one.
    """
    inring = []
    ring = []
    ends = []
    for line in lines:
        pair = []
        for point in (line["a"], line["b"]):
            z = geo.to_coord(point[2])
            if z not in ring:
                ring.append(z)
            pair += [ring.index(z), len(inring)]
            inring.append((geo.to_coord(point[0]), geo.to_coord(point[1])))
        ends.append(tuple(pair))
    return types.SimpleNamespace(inring=inring, ring=ring, rings=len(ring),
                                 crystals=len(inring)), ends


# -----------------------------------------------------------------------------
# Planes: float64 crossings against the model's increments
# -----------------------------------------------------------------------------
def plane_of(size, axis, voxel):
    x = voxel % size.nx
    y = (voxel // size.nx) % size.ny
    z = voxel // (size.nx * size.ny)
    return (x, y, z)[axis]


def float_planes(session, projector, word):
    """Dominant axis and the planes the float64 line crosses in the image."""
    a = projector.endpoint(wd.field(word, wd.RING_A), wd.field(word, wd.INDEX_A))
    b = projector.endpoint(wd.field(word, wd.RING_B), wd.field(word, wd.INDEX_B))
    axis = session.model.axis_of(*(b - a))
    indices, _ = projector.ray_of_word(word)
    return axis, {plane_of(session.size, axis, int(v)) for v in indices}


def incremented_planes(session, info):
    model = session.model
    rec = info["record"]
    return {plane_of(session.size, rec.axis, voxel)
            for voxel, weight in model.corners(rec)
            if model.increment(weight, info["mant"], info["shift"])}


def check_planes(session, words):
    """Every plane a line crosses in float64 gets an increment.

    This holds the expected accumulator to a rule that does not depend on
    the model's clip, and every line must cross every plane of its axis.
    """
    projector = Projector(session.model)
    logged = dict(session.accepted_log)
    dims = (session.size.nx, session.size.ny, session.size.nz)
    for word in words:
        axis, crossed = float_planes(session, projector, word)
        if crossed != set(range(dims[axis])):
            raise cs.CaseError("line %x does not cross every plane" % word)
        info = logged.get(word)
        if info is None:
            raise cs.CaseError("line %x has an empty range" % word)
        missing = crossed - incremented_planes(session, info)
        if missing:
            raise cs.CaseError("line %x: no increment on planes %d to %d"
                               % (word, min(missing), max(missing)))


# -----------------------------------------------------------------------------
# Line sets: tables, registers and both orientations of every line
# -----------------------------------------------------------------------------
def start_lines(session, desc, settings):
    """Reset, registers, tables, a uniform image and a cleared accumulator.

    settings override the common registers, and the case's own registers
    override both. Returns the (ring, index) ends of every line.
    """
    scanner, ends = line_tables(desc["lines"])
    regs = cs.make_registers(desc, scanner)
    regs.update(RING_COUNT=scanner.rings, CRYSTALS_PER_RING=scanner.crystals,
                NEAR_MIN=1)
    regs.update(settings)
    regs.update(desc.get("registers", {}))
    session.reset()
    session.identity()
    session.configure(regs)
    session.tables(scanner)
    if not session.sens:
        session.load_image(cs.uniform_image(session))
    session.clear_acc()
    return ends


def line_words(ends, tofs=(0,)):
    """Event words of every line in both orientations and every TOF bin."""
    words = []
    for ring_a, index_a, ring_b, index_b in ends:
        for pair in ((ring_a, index_a, ring_b, index_b),
                     (ring_b, index_b, ring_a, index_a)):
            for tof in tofs:
                words.append(wd.event_word(*pair, tof, 1 << 20, 0))
    return words


def range_summary(session):
    records = [info["record"] for _, info in session.accepted_log
               if info is not None]
    return ["%s %d %d" % ("xyz"[rec.axis], rec.start, rec.steps)
            for rec in records]


# -----------------------------------------------------------------------------
# Far crystals: both orientations of each line, one subset without a sweep
# -----------------------------------------------------------------------------
def build_clip_far(session, desc):
    ends = start_lines(session, desc, dict(OPTIONS=0, IMG_FRAC=12,
                                           ACC_FRAC=20, FLOOR=1))
    words = ev.Stream(0).numbered(line_words(ends))

    session.comment("both orientations of every line")
    session.run()
    session.stream(words)
    session.stop()
    check_planes(session, words)
    model = session.model
    if model.counters[tm.CNT["EMPTY_RANGE"]]:
        raise cs.CaseError("a far line was counted as an empty range")
    session.summary["lines"] = len(ends)
    session.summary["ranges"] = range_summary(session)
    cs.finish(session)


# -----------------------------------------------------------------------------
# TOF window at its limit: far midpoints, arguments up to the window edge
# -----------------------------------------------------------------------------
def limit_window(scale):
    """TOF_WINDOW whose product with scale is exactly the limit."""
    window = WINDOW_LIMIT // scale if scale else 0
    if window * scale != WINDOW_LIMIT or window > 0xFFFFFF:
        raise cs.CaseError("TOF_SCALE %x has no TOF_WINDOW exactly at the "
                           "limit" % scale)
    return window


def limit_settings(desc):
    """Registers of the limit case ahead of FLOOR, which needs the image."""
    scale = desc["registers"]["TOF_SCALE"]
    return dict(OPTIONS=1, TOF_LIMIT=511, TOF_WINDOW=limit_window(scale),
                IMG_FRAC=12, ACC_FRAC=20)


def tof_arguments(rec):
    """Exact TOF argument of every plane of a record, Q.24."""
    return [rec.targ + n * rec.tstep for n in range(rec.steps)]


def check_arguments(session, window_units):
    """Arguments stay within reach of targ and pass the window edge."""
    model = session.model
    widest = 0
    weighted_far = 0
    for word, info in session.accepted_log:
        if info is None:
            continue
        arguments = tof_arguments(info["record"])
        largest = max(abs(a) for a in arguments)
        if largest >= ARGUMENT_REACH:
            raise cs.CaseError("line %x: TOF argument %.1f units past the "
                               "reach of targ" % (word, largest / 2.0 ** 24))
        widest = max(widest, largest)
        if abs(arguments[0]) > window_units and \
                any(model.tof_weight(a) for a in arguments):
            weighted_far += 1
    if widest <= window_units:
        raise cs.CaseError("no TOF argument passes the window edge")
    if not weighted_far:
        raise cs.CaseError("no event steps from the window edge to a "
                           "weighted plane")
    return widest, weighted_far


def build_tof_window_limit(session, desc):
    ends = start_lines(session, desc, limit_settings(desc))
    model = session.model
    tofs = desc.get("tofs", [0, 511, -511])
    words = line_words(ends, tofs)
    session.wr(tm.REG["FLOOR"], lr.floor_for(model, words))
    words = ev.Stream(0).numbered(words)

    session.comment("every line in both orientations at TOF bins %s"
                    % " ".join(str(t) for t in tofs))
    session.run()
    session.stream(words)
    session.stop()
    window_units = model.reg["TOF_WINDOW"] * model.reg["TOF_SCALE"] >> 8
    widest, weighted_far = check_arguments(session, window_units)
    session.summary.update(
        lines=len(ends), ranges=range_summary(session),
        tof_window=model.reg["TOF_WINDOW"], tof_scale=model.reg["TOF_SCALE"],
        tof_bin=model.reg["TOF_BIN"], floor=model.reg["FLOOR"],
        widest_argument=widest / 2.0 ** 24, weighted_far=weighted_far,
        empty_range=model.counters[tm.CNT["EMPTY_RANGE"]],
        ratio_clamps=model.counters[tm.CNT["RATIO_CLAMPS"]])
    cs.finish(session)


BUILDERS = {
    "clip_far": build_clip_far,
    "tof_window_limit": build_tof_window_limit,
}
