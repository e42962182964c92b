# =============================================================================
# contrast_case.py : hot region against a cold background, FLOOR by rule
# =============================================================================
from . import case as cs
from . import events as ev
from . import long_random as lr
from . import transaction as tm
from . import words as wd
from .projector import Projector


# -----------------------------------------------------------------------------
# Phantom
# -----------------------------------------------------------------------------
class HotSpot(ev.Cylinder):
    """Cylinder with one hot sphere, RATIO times the background."""

    def __init__(self, size, radius, ratio):
        super().__init__(size, radius)
        self.peak = float(ratio)
        self.ratio = float(ratio)
        self.hot = (self.center[0] + 0.35 * radius, self.center[1],
                    self.center[2])
        self.hot_radius = 0.25 * radius

    def activity(self, point):
        base = super().activity(point)
        if base and sum((point[k] - self.hot[k]) ** 2 for k in range(3)) <= \
                self.hot_radius ** 2:
            return self.ratio
        return base

    def image(self, size, background):
        values = []
        for z in range(size.nz):
            for y in range(size.ny):
                for x in range(size.nx):
                    values.append(background * self.activity((x, y, z)))
        return values


# -----------------------------------------------------------------------------
# One subset with FLOOR by the precision rule
# -----------------------------------------------------------------------------
def contrast_subset(session, stream, label, words, x_limit):
    """Events, accumulator check and update sweep of one subset.

    Returns the subset's forward projection figures against float64, its
    FLOOR and the events that the ratio unit clamped.
    """
    model = session.model
    image = list(model.image)
    clamps_before = model.counters[tm.CNT["RATIO_CLAMPS"]]
    logged_before = len(session.accepted_log)
    floor = lr.floor_for(model, words)
    session.wr(tm.REG["FLOOR"], floor)
    words = stream.numbered(words)

    session.comment("%s, FLOOR %d by the precision rule" % (label, floor))
    session.run()
    session.stream(words)
    session.stop()
    session.rd(tm.STATUS)
    session.counters()
    session.check_acc()

    session.comment("%s end and update sweep" % label)
    invsens, frac = lr.invsens_for(session, x_limit, 0.0)
    cs.set_update_shift(session, frac)
    session.invsens(wd.frame_beats(invsens))
    session.run()
    session.stream(stream.numbered([cs.marker(session,
                                              model.reg["SUBSET_NEXT"])]))
    session.wait_out()
    session.emit("wait_state", cs.STATE_CODE["RUN"])
    session.stop()

    accepted = [info for _, info in session.accepted_log[logged_before:]]
    figures = cs.accuracy(session, Projector(model), words, image, accepted,
                          model.image, invsens)
    clamped = model.counters[tm.CNT["RATIO_CLAMPS"]] - clamps_before
    figures.update(floor=floor, events=len(accepted), clamped=clamped,
                   clamped_fraction=clamped / float(max(len(accepted), 1)),
                   x_max=max(image) / 2.0 ** model.reg["IMG_FRAC"])
    return figures


def build_contrast(session, desc):
    scanner, _ = cs.start(session, desc)
    model = session.model
    size = session.size
    phantom = HotSpot(size, desc.get("phantom_radius", 14.0),
                      desc.get("hot_ratio", 100.0))
    scale = 2.0 ** model.reg["IMG_FRAC"]
    session.load_image([int(round(v * scale)) for v in
                        phantom.image(size, desc.get("background", 0.6))])
    session.clear_acc()

    generator = ev.Generator(scanner, model.reg, session.rng)
    stream = ev.Stream(0)
    subsets = []
    for index in range(desc.get("subsets", 2)):
        words = generator.events(phantom, desc["events"])
        subsets.append(contrast_subset(session, stream, "subset %d" % index,
                                       words, desc.get("image_limit", 60.0)))

    events = sum(s["events"] for s in subsets)
    session.summary.update(
        subsets=subsets,
        forward_compared=sum(s["forward_compared"] for s in subsets),
        forward_over_limit=sum(s["forward_over_limit"] for s in subsets),
        forward_worst_relative=max(s["forward_worst_relative"]
                                   for s in subsets),
        image_rms_relative=max(s["image_rms_relative"] for s in subsets),
        clamped_fraction=sum(s["clamped"] for s in subsets) / float(events),
        ratio_clamps=model.counters[tm.CNT["RATIO_CLAMPS"]])
    cs.finish(session)


BUILDERS = {"contrast": build_contrast}
