# =============================================================================
# throughput_case.py : full-size throughput case
# =============================================================================
import copy
import time

from . import case
from . import events as ev
from . import long_random
from . import transaction as tm
from . import words as wd


def event_work(model):
    """Image reads and accumulator increments of every traced event."""
    reads = increments = steps = 0
    for info in model.trace:
        if info is None:
            continue
        rec = info["record"]
        steps += rec.steps
        for _, weight in model.corners(rec):
            reads += 1
            if model.increment(weight, info["mant"], info["shift"]):
                increments += 1
    return dict(steps=steps, image_reads=reads, acc_increments=increments)


def build(session, desc):
    model = session.model
    started = time.time()
    scanner, _ = case.start(session, desc)
    image = case.uniform_image(session, desc.get("image_value", 1.0))
    session.load_image(image)
    session.clear_acc()

    generator = ev.Generator(scanner, model.reg, session.rng)
    phantom = ev.Cylinder(session.size, desc["phantom_radius"])
    stream = ev.Stream(0)
    words = stream.numbered(generator.events(phantom, desc["events"]))
    marker = stream.numbered([wd.subset_marker(0)])
    generated = time.time()

    # FLOOR by the precision rule, where the case asks for it, so that every
    # event above it meets the per-event target
    if desc.get("floor_rule"):
        session.wr(tm.REG["FLOOR"], long_random.floor_for(model, words))

    # UPDATE_SHIFT is an idle register, so the inverse sensitivity is scaled
    # from a pilot run of the first events on a copy of the model.
    pilot = copy.deepcopy(model)
    pilot.write_reg(tm.CTRL, 1)
    pilot.command_idle()
    sample = words[:desc.get("pilot_events", 2000)]
    for word in sample:
        pilot.take(word)
    scale = len(words) / float(len(sample))
    invsens, frac = case.invsens_image(
        session, [int(a * scale) for a in pilot.acc])
    case.set_update_shift(session, frac)
    session.invsens(wd.frame_beats(invsens))

    # Events and marker run back to back, so nothing stops the block between
    # the first event and the last beat of the sweep.
    session.run()
    results = session.stream(words, wait=False)
    if results.count("event") != len(words):
        raise case.CaseError("event word rejected by the screen")
    projected = time.time()
    session.stream(marker, wait=False)
    session.wait_out()
    session.emit("wait_state", case.STATE_CODE["RUN"])

    session.stop()
    session.rd(tm.STATUS)
    session.sticky()
    session.rd(tm.REG["SUBSET_NEXT"])
    session.counters()

    # The work counts go into the summary that end() writes, where the
    # throughput check reads them.
    session.summary.update(event_work(model))
    session.summary["invsens_frac"] = frac
    session.summary["empty_range"] = model.counters[tm.CNT["EMPTY_RANGE"]]
    session.summary["ratio_clamps"] = model.counters[tm.CNT["RATIO_CLAMPS"]]
    session.summary["model_seconds"] = dict(
        generate=round(generated - started, 1),
        project=round(projected - generated, 1),
        sweep=round(time.time() - projected, 1))
    session.end()


BUILDERS = {"throughput": build}
