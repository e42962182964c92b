# =============================================================================
# window_cases.py : TOF window edges one LSB from a plane
# =============================================================================
from . import case as cs
from . import events as ev
from . import transaction as tm
from . import words as wd

# A half-width whose dropped sixteen bits lie this close to a carry is the
# one that rounding in the window product can move
CARRY_MARGIN = 511
FRACTION = 1 << 16


# -----------------------------------------------------------------------------
# Window terms of one LOR, as the setup forms them
# -----------------------------------------------------------------------------
def window_terms(model, ends):
    """FOV range, IL, doubled midpoint and direction of a LOR, or None."""
    a = model.endpoint(ends[0], ends[1])
    b = model.endpoint(ends[2], ends[3])
    axis = model.axis_of(b[0] - a[0], b[1] - a[1], b[2] - a[2])
    ua = model.rename(axis, a)[0]
    ub = model.rename(axis, b)[0]
    options = model.reg["OPTIONS"]
    model.reg["OPTIONS"] = 0
    rec = model.setup(*ends, 0, 1 << 20, 0)
    model.reg["OPTIONS"] = options
    if rec is None:
        return None
    return (rec.start, rec.start + rec.steps - 1, rec.inv_length, ua + ub,
            ub < ua)


def tof_range(middle, half, fov):
    lo = max(fov[0], ((middle - half) >> 16) - 1)
    hi = min(fov[1], ((middle + half) >> 16) + 1)
    return lo, hi


# -----------------------------------------------------------------------------
# Search
# -----------------------------------------------------------------------------
def edge_candidates(model, rings, crystals, side, window_min, steps):
    """(TOF_WINDOW, ends, tof) of events whose range is empty by one LSB.

    On the lo side the window's low edge lands exactly on plane hi + 2, so
    the clipped start lies one plane past the FOV range. On the hi side the
    high edge lies one LSB below plane lo - 1, so the clipped end lies one
    plane before it. TOF_WINDOW is chosen so that its product with IL lies
    within CARRY_MARGIN of a carry, and a half-width one LSB wider then
    opens the range.
    """
    found = []
    tof_bin = model.reg["TOF_BIN"]
    limit = model.reg["TOF_LIMIT"]
    near = model.reg["NEAR_MIN"]
    for index_a in range(0, crystals, steps[0]):
        for apart in range(near, crystals - near + 1, steps[1]):
            ends = (rings[0], index_a, rings[1], (index_a + apart) % crystals)
            terms = window_terms(model, ends)
            if terms is None:
                continue
            lo, hi, inv_length, mid2, neg = terms
            for tof in range(-limit, limit + 1):
                center = tof * tof_bin
                middle = (mid2 << 1) + \
                    (((-center if neg else center) * inv_length) >> 16)
                if side == "lo":
                    half = middle - FRACTION * (hi + 2)
                else:
                    half = FRACTION * (lo - 1) - 1 - middle
                if half < (window_min * inv_length) >> 16:
                    continue
                first = -(-(half << 16) // inv_length)
                last = ((half << 16) + FRACTION - 1) // inv_length
                for window in range(first, min(last, 0xFFFFFF) + 1):
                    product = window * inv_length
                    if product >> 16 == half and \
                            product % FRACTION >= FRACTION - CARRY_MARGIN:
                        found.append((window, ends, tof))
    return found


def pick_window(found, window_min):
    """The smallest TOF_WINDOW and every event found for it."""
    if not found:
        raise cs.CaseError("no event lies on a window edge")
    window = min(w for w, _, _ in found if w >= window_min)
    return window, [(ends, tof) for w, ends, tof in found if w == window]


def check_edge(model, ends, tof, window):
    """The range is empty, and one LSB more of half-width opens it."""
    if model.setup(*ends, tof, 1 << 20, 0) is not None:
        raise cs.CaseError("edge event %s has a step range" % (ends,))
    lo, hi, inv_length, mid2, neg = window_terms(model, ends)
    center = tof * model.reg["TOF_BIN"]
    middle = (mid2 << 1) + (((-center if neg else center) * inv_length) >> 16)
    half = (window * inv_length) >> 16
    low, high = tof_range(middle, half, (lo, hi))
    wide_low, wide_high = tof_range(middle, half + 1, (lo, hi))
    if low <= high or wide_low > wide_high:
        raise cs.CaseError("edge event %s is not one LSB from a plane"
                           % (ends,))


# -----------------------------------------------------------------------------
# Case
# -----------------------------------------------------------------------------
def build_window_edges(session, desc):
    scanner, regs = cs.start(session, desc)
    model = session.model
    image = cs.uniform_image(session)
    session.load_image(image)
    session.clear_acc()
    generator = ev.Generator(scanner, model.reg, session.rng)
    phantom = ev.Cylinder(session.size, desc.get("phantom_radius", 14.0))
    stream = ev.Stream(0)
    window_min = regs["TOF_WINDOW"]
    edges = {}

    for side, rings in desc["edges"]:
        found = edge_candidates(model, rings, scanner.crystals, side,
                                window_min, desc.get("search_steps", [2, 8]))
        window, events = pick_window(found, window_min)
        session.comment("window edges on the %s side, TOF_WINDOW %x"
                        % (side, window))
        session.wr(tm.REG["TOF_WINDOW"], window)
        edge_words = []
        for ends, tof in events:
            check_edge(model, ends, tof, window)
            swapped = ends[2:] + ends[:2]
            check_edge(model, swapped, -tof, window)
            for pair, value in ((ends, tof), (swapped, -tof)):
                edge_words.append(wd.event_word(*pair, value, 1 << 20, 1 << 8))
        words = generator.events(phantom, desc["events"])
        step = max(1, len(words) // len(edge_words))
        for k, word in enumerate(edge_words):
            words.insert(k * (step + 1), word)
        before = model.counters[tm.CNT["EMPTY_RANGE"]]
        session.run()
        session.stream(stream.numbered(words))
        session.stop()
        if model.counters[tm.CNT["EMPTY_RANGE"]] - before < len(edge_words):
            raise cs.CaseError("edge events did not all have empty ranges")
        session.counters()
        session.check_acc()
        edges[side] = dict(tof_window=window, events=len(edge_words))

    session.summary["window_edges"] = edges
    session.summary["empty_range"] = model.counters[tm.CNT["EMPTY_RANGE"]]
    cs.finish(session)


BUILDERS = {
    "window_edges": build_window_edges,
}
