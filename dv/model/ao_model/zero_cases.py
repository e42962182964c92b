# =============================================================================
# zero_cases.py : zero forward sums and zero factors at the ratio unit
# =============================================================================
from . import case as cs
from . import events as ev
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


BUILDERS = {
    "zero_ratio": build_zero_ratio,
}
