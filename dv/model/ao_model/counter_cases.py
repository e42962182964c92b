# =============================================================================
# counter_cases.py : counters deposited near the top and counted over
# =============================================================================
from . import case as cs
from . import events as ev
from . import transaction as tm
from . import words as wd

# Counter, deposited value, words that count it (each word counts once)
DEPOSITS = (("WORDS_RECEIVED", tm.COUNTER_MAX - 5),
            ("EVENTS_ACCEPTED", tm.COUNTER_MAX - 1),
            ("REJECT_CRC", tm.COUNTER_MAX - 2),
            ("TIME_MARKS", tm.COUNTER_MAX - 10))


def deposit(session, name, value):
    """The testbench writes the counter flops directly, between two edges."""
    index = tm.CNT[name]
    session.model.counters[index] = value
    session.emit("deposit", index, "%x" % value)


def build_counter_saturate(session, desc):
    scanner, _ = cs.start(session, desc)
    model = session.model
    image = cs.uniform_image(session)
    session.load_image(image)
    session.clear_acc()
    generator = ev.Generator(scanner, model.reg, session.rng)
    phantom = ev.Cylinder(session.size, desc.get("phantom_radius", 14.0))
    words = generator.events(phantom, desc["events"])
    stream = ev.Stream(desc.get("first_seq", 0))

    session.comment("counters deposited just below the top")
    for name, value in DEPOSITS:
        deposit(session, name, value)
    session.counters()

    session.comment("events, CRC faults and time marks past the top")
    part = stream.numbered(words[:8])
    part += [cs.crc_fault(stream.number(word), session.rng) for word in words[8:12]]
    part += stream.numbered([wd.time_marker(0x123456789A + k) for k in range(2)])
    session.run()
    session.stream(part)
    session.stop()
    session.counters()
    for name, _ in DEPOSITS[:3]:
        if model.counters[tm.CNT[name]] != tm.COUNTER_MAX:
            raise cs.CaseError("%s does not reach the top" % name)

    session.comment("a saturated counter clears and counts again")
    session.wr(tm.CTRL, 1 << 2)
    session.counters()
    session.run()
    session.stream(stream.numbered(words[12:]))
    session.stop()
    cs.finish(session)


BUILDERS = {"counter_saturate": build_counter_saturate}
