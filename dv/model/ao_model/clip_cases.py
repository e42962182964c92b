# =============================================================================
# clip_cases.py : crystals far outside the image on each axis
# =============================================================================
import types

from . import case as cs
from . import events as ev
from . import geometry as geo
from . import transaction as tm
from . import words as wd
from .projector import Projector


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
# Far crystals: both orientations of each line, one subset without a sweep
# -----------------------------------------------------------------------------
def build_clip_far(session, desc):
    scanner, ends = line_tables(desc["lines"])
    regs = cs.make_registers(desc, scanner)
    regs.update(RING_COUNT=scanner.rings, CRYSTALS_PER_RING=scanner.crystals,
                NEAR_MIN=1, OPTIONS=0, IMG_FRAC=12, ACC_FRAC=20, FLOOR=1)
    regs.update(desc.get("registers", {}))
    session.reset()
    session.identity()
    session.configure(regs)
    session.tables(scanner)
    if not session.sens:
        session.load_image(cs.uniform_image(session))
    session.clear_acc()

    words = []
    for ring_a, index_a, ring_b, index_b in ends:
        for pair in ((ring_a, index_a, ring_b, index_b),
                     (ring_b, index_b, ring_a, index_a)):
            words.append(wd.event_word(*pair, 0, 1 << 20, 0))
    words = ev.Stream(0).numbered(words)

    session.comment("both orientations of every line")
    session.run()
    session.stream(words)
    session.stop()
    check_planes(session, words)
    model = session.model
    if model.counters[tm.CNT["EMPTY_RANGE"]]:
        raise cs.CaseError("a far line was counted as an empty range")
    session.summary["lines"] = len(ends)
    records = [info["record"] for _, info in session.accepted_log]
    session.summary["ranges"] = ["%s %d %d" % ("xyz"[rec.axis], rec.start,
                                                rec.steps) for rec in records]
    cs.finish(session)


BUILDERS = {
    "clip_far": build_clip_far,
}
