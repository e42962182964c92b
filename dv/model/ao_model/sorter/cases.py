# =============================================================================
# cases.py : sorter case builders
# =============================================================================
from . import fields as fd
from . import singles as sg
from .session import CaseError, Session

POLICY_NAMES = {"discard": 0, "all": 1, "energy": 2}


# -----------------------------------------------------------------------------
# Common steps
# -----------------------------------------------------------------------------
def identity(session):
    session.read("ID")
    session.read("VERSION")
    session.read("HW_CONFIG")


def start(session, desc):
    identity(session)
    session.configure(desc.get("registers", {}))
    stall = desc.get("stall")
    if stall is not None:
        session.stall(*stall)


def policy_value(policy):
    return POLICY_NAMES[policy] if isinstance(policy, str) else int(policy)


def check_balance(session):
    """Counter balance of section 5: every word taken is counted once, and
    the singles into the windows are those that passed and were not late."""
    model = session.model
    counters = model.counters
    reached = 0
    for n in range(session.inputs):
        taken = sum(counters[fd.input_counter(n, name)] for name in
                    ("SINGLES", "TIME_WORDS", "CRC", "KIND", "RANGE", "ORDER",
                     "ENERGY"))
        if taken != session.fed_words[n]:
            raise CaseError("input %d: %d words taken, %d counted"
                            % (n, session.fed_words[n], taken))
        reached += counters[fd.input_counter(n, "SINGLES")] - \
            counters[fd.input_counter(n, "LATE")]
    if reached != counters[fd.GC["WINDOW_SINGLES"]]:
        raise CaseError("%d singles reached the windows, WINDOW_SINGLES %d"
                        % (reached, counters[fd.GC["WINDOW_SINGLES"]]))


def close(session, balance=True):
    if balance:
        check_balance(session)
    session.read("STICKY")
    session.counters()
    session.finish()
    return session


def generated_streams(session, desc, singles=None, start=None):
    options = dict(desc.get("generator", {}))
    if singles is not None:
        options["singles"] = singles
    if start is not None:
        options["start"] = start
    options["inputs"] = session.inputs
    record, streams, end = sg.acquisition(session.rng, **options)
    session.summary.setdefault("singles_generated", 0)
    session.summary["singles_generated"] += len(record["time"])
    return record, streams, end


# -----------------------------------------------------------------------------
# Generated acquisitions, one per policy
# -----------------------------------------------------------------------------
def build_generated(session, desc):
    start(session, desc)
    nogap = desc.get("nogap", False)
    for policy in desc.get("policies", ["all"]):
        session.comment("acquisition, policy %s" % policy)
        session.write("POLICY", policy_value(policy), expect=fd.OKAY)
        _, streams, _ = generated_streams(session, desc)
        session.acquisition([streams], nogap=nogap)
    return close(session)


BUILDERS = {
    "generated": build_generated,
}


def generate(desc, outdir):
    session = Session(desc, outdir)
    kind = desc.get("kind", "generated")
    if kind not in BUILDERS:
        raise CaseError("unknown sorter case kind %s" % kind)
    return BUILDERS[kind](session, desc)
