# =============================================================================
# zero_cases.py : zero normalize inputs at the ratio unit and setup
# =============================================================================
from . import case as cs
from . import events as ev
from . import geometry as geo
from . import words as wd


def with_factors(words, adds):
    """Each word with a mult of zero or one and an add from adds."""
    result = []
    for k, word in enumerate(words):
        mult = 0 if k % 3 == 0 else 1 << 20
        result.append(wd.put(wd.put(word, wd.MULT, mult), wd.ADD,
                             adds[k % len(adds)]))
    return result


def build_zero_ratio(session, desc):
    scanner, _ = cs.start(session, desc)
    model = session.model
    generator = ev.Generator(scanner, model.reg, session.rng)
    phantom = ev.Cylinder(session.size, desc.get("phantom_radius", 14.0))
    stream = ev.Stream(0)
    adds = [0, 0, 1, 1 << 8, 1 << 10, 1 << 14]

    session.comment("zero image, so every forward sum is zero")
    session.load_image([0] * session.size.nvox)
    session.clear_acc()
    session.run()
    words = with_factors(generator.events(phantom, desc["events"]), adds)
    session.stream(stream.numbered(words))
    session.stop()
    session.counters()
    session.check_acc()

    session.comment("uniform image with zero factors")
    session.load_image(cs.uniform_image(session))
    session.run()
    words = with_factors(generator.events(phantom, desc["events"]), adds)
    session.stream(stream.numbered(words))
    session.stop()
    session.counters()
    session.check_acc()
    cs.finish(session)


# -----------------------------------------------------------------------------
# Zero direction components: LORs along z and endpoints that coincide
# -----------------------------------------------------------------------------
def build_zero_direction(session, desc):
    """Crystals moved onto shared points, all but one inside the image.

    Crystals of one group share an in-ring position, so a pair from two rings
    runs along z (dx = dy = 0) and a pair from one ring has no direction at
    all (dx = dy = dz = 0).
    """
    scanner = cs.make_scanner(desc, session.size)
    regs = cs.make_registers(desc, scanner)
    near = regs["NEAR_MIN"]
    groups = []
    for k, point in enumerate(desc["points"]):
        first = 8 * k
        members = [first, (first + near) % scanner.crystals,
                   (first + 2 * near) % scanner.crystals]
        position = tuple(geo.to_coord(c) for c in point)
        for index in members:
            scanner.inring[index] = position
        groups.append(members)
    session.reset()
    session.identity()
    session.configure(regs)
    session.tables(scanner)
    model = session.model
    session.load_image(cs.uniform_image(session))
    session.clear_acc()
    generator = ev.Generator(scanner, model.reg, session.rng)
    phantom = ev.Cylinder(session.size, desc.get("phantom_radius", 14.0))
    stream = ev.Stream(0)

    words = generator.events(phantom, desc["events"])
    rings = scanner.rings
    for members in groups:
        for index_a, index_b in ((members[0], members[1]),
                                 (members[1], members[2]),
                                 (members[2], members[0])):
            for ring_a, ring_b, tof in ((0, rings - 1, 0), (rings - 1, 3, 17),
                                        (5, 5, 0), (9, 9, -40),
                                        (2, 20, -300)):
                words.append(wd.event_word(ring_a, index_a, ring_b, index_b,
                                           tof, 1 << 20, 1 << 8))
    order = session.rng.permutation(len(words))
    words = [words[int(k)] for k in order]
    session.run()
    session.stream(stream.numbered(words))
    session.stop()
    session.counters()
    session.check_acc()
    cs.finish(session)


BUILDERS = {
    "zero_ratio": build_zero_ratio,
    "zero_direction": build_zero_direction,
}
