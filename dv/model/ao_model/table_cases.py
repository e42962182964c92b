# =============================================================================
# table_cases.py : table load order, reloads and refused table writes
# =============================================================================
from . import case as cs
from . import events as ev
from . import geometry as geo
from . import transaction as tm


# -----------------------------------------------------------------------------
# Table writes
# -----------------------------------------------------------------------------
def ring_table(session, scanner):
    session.comment("ring table")
    for ring, z in enumerate(scanner.ring):
        session.wr(tm.RING_TABLE + 4 * ring, z & geo.COORD_MASK)


def inring_table(session, scanner, indices=None):
    session.comment("in-ring table")
    for index in range(scanner.crystals) if indices is None else indices:
        x, y = scanner.inring[index]
        session.wr(tm.INRING_TABLE + 8 * index, x & geo.COORD_MASK)
        session.wr(tm.INRING_TABLE + 8 * index + 4, y & geo.COORD_MASK)


def tof_table(session):
    session.comment("TOF table")
    for k, word in enumerate(geo.tof_words()):
        session.wr(tm.TOF_TABLE + 4 * k, word)


def refused_writes(session, scanner, offset):
    """Table writes outside IDLE, which must change nothing."""
    for ring, z in enumerate(scanner.ring):
        session.wr(tm.RING_TABLE + 4 * ring, (z + offset) & geo.COORD_MASK)
    for index in range(0, scanner.crystals, 17):
        x, y = scanner.inring[index]
        session.wr(tm.INRING_TABLE + 8 * index, (x + offset) & geo.COORD_MASK)
        session.wr(tm.INRING_TABLE + 8 * index + 4,
                   (y - offset) & geo.COORD_MASK)
    session.wr(tm.TOF_TABLE + 4 * 3, 0)


# -----------------------------------------------------------------------------
# Case
# -----------------------------------------------------------------------------
def events_run(session, generator, phantom, stream, count, scanner=None,
               offset=0):
    session.run()
    if scanner is not None:
        session.comment("table writes in RUN")
        refused_writes(session, scanner, offset)
    session.stream(stream.numbered(generator.events(phantom, count)))
    session.stop()
    session.counters()
    session.check_acc()


def build_table_order(session, desc):
    scanner = cs.make_scanner(desc, session.size)
    regs = cs.make_registers(desc, scanner)
    session.reset()
    session.identity()
    session.configure(regs)
    model = session.model
    generator = ev.Generator(scanner, model.reg, session.rng)
    phantom = ev.Cylinder(session.size, desc.get("phantom_radius", 14.0))
    stream = ev.Stream(0)
    count = desc["events"]

    session.comment("tables in reverse order")
    ring_table(session, scanner)
    inring_table(session, scanner)
    tof_table(session)
    session.load_image(cs.uniform_image(session))
    session.clear_acc()
    events_run(session, generator, phantom, stream, count)

    session.comment("TOF table loaded again between runs")
    tof_table(session)
    events_run(session, generator, phantom, stream, count)

    session.comment("part of the in-ring table loaded again")
    inring_table(session, scanner, range(0, scanner.crystals, 3))
    events_run(session, generator, phantom, stream, count, scanner,
               geo.to_coord(desc.get("offset", 5.0)))
    cs.finish(session)


def build_tof_overrange(session, desc):
    """TOF entries above one, which the weight clamps to one."""
    scanner, _ = cs.start(session, desc)
    model = session.model
    generator = ev.Generator(scanner, model.reg, session.rng)
    phantom = ev.Cylinder(session.size, desc.get("phantom_radius", 14.0))
    stream = ev.Stream(0)
    session.load_image(cs.uniform_image(session))
    session.clear_acc()

    session.comment("TOF entries above one near the center")
    session.float_check = False
    words = geo.tof_words()
    for k in range(desc.get("entries", 8)):
        excess = desc.get("excess", 1 << 22) >> k
        word = min(words[k] + excess, geo.TOF_VALUE_MASK)
        session.wr(tm.TOF_TABLE + 4 * k, word)
    events_run(session, generator, phantom, stream, desc["events"])
    cs.finish(session)


BUILDERS = {
    "table_order": build_table_order,
    "tof_overrange": build_tof_overrange,
}
