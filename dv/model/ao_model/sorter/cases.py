# =============================================================================
# cases.py : sorter case builders
# =============================================================================
import copy

import numpy as np

from . import directed as dr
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
    """Every word taken is counted once, and the singles into the windows
    are those that passed and were not late."""
    counters = session.model.counters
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


def close(session):
    if not session.deposited:
        check_balance(session)
    session.read("STICKY")
    session.counters()
    session.finish()
    return session


def generated_streams(session, desc, singles=None, start=None, **extra):
    options = dict(desc.get("generator", {}))
    if singles is not None:
        options["singles"] = singles
    if start is not None:
        options["start"] = start
    options.update(extra)
    options["inputs"] = session.inputs
    record, streams, end = sg.acquisition(session.rng, **options)
    session.summary["singles_generated"] = \
        session.summary.get("singles_generated", 0) + len(record["time"])
    return record, streams, end


def unwrapped_times(words):
    times = []
    previous = None
    for word in words:
        time = (word >> 8) & fd.TIME_MASK
        times.append(time if previous is None else times[-1] + fd.d27(time, previous))
        previous = time
    return times


def cut(streams, parts, rng):
    """The streams in parts at common times, every part ending on a time word
    at its boundary so that no input is left behind."""
    times = [unwrapped_times(words) for words in streams]
    first = min(t[0] for t in times)
    last = max(t[-1] for t in times)
    bounds = sorted(int(b) for b in rng.uniform(first, last, parts - 1))
    pieces = []
    position = [0] * len(streams)
    for bound in bounds + [None]:
        piece = []
        for n, words in enumerate(streams):
            stop = len(words) if bound is None else \
                next((k for k in range(position[n], len(words))
                      if times[n][k] >= bound), len(words))
            chunk = words[position[n]:stop]
            if bound is not None:
                chunk = chunk + [fd.time_word(bound)]
            piece.append(chunk)
            position[n] = stop
        pieces.append(piece)
    return pieces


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
        if desc.get("measure"):
            session.expect()
            session.run()
            session.emit("measure_start")
            session.feed(streams, nogap=nogap)
            session.wait_fed()
            session.emit("measure_stop", desc["measure"])
            session.flush()
        else:
            session.acquisition([streams], nogap=nogap)
    return close(session)


# -----------------------------------------------------------------------------
# RUN cleared and set again in mid-stream
# -----------------------------------------------------------------------------
def build_run_pause(session, desc):
    start(session, desc)
    _, streams, _ = generated_streams(session, desc)
    session.expect()
    session.run()
    session.feed(streams)
    timeout = session.model.reg["TIMEOUT"]
    for pause in desc.get("pauses", [400, 300, 700]):
        session.wait_cycles(pause)
        session.stop()
        session.wait_cycles(3 * timeout)
        session.run()
    session.wait_fed()
    session.flush()
    for n in range(session.inputs):
        dr.expect_input_counter(session, n, "TIMEOUTS", 0)
        dr.expect_input_counter(session, n, "LATE", 0)
    return close(session)


# -----------------------------------------------------------------------------
# Robustness: extra words in every reject class
# -----------------------------------------------------------------------------
def build_robust(session, desc):
    start(session, desc)
    regs = session.model.reg
    fraction = desc.get("fraction", 0.05)
    clean_model = None
    injected_total = {kind: [0] * session.inputs for kind in sg.FAULT_CLASSES}
    for policy in desc.get("policies", ["all"]):
        session.comment("faulted acquisition, policy %s" % policy)
        session.write("POLICY", policy_value(policy), expect=fd.OKAY)
        if clean_model is None:
            clean_model = copy.deepcopy(session.model)
            p0 = len(clean_model.prompt_out)
            d0 = len(clean_model.delayed_out)
            m0 = (len(session.model.prompt_out), len(session.model.delayed_out))
        else:
            clean_model.write(fd.REG["POLICY"], policy_value(policy))
        window = (regs["E_LOW"], regs["E_HIGH"])
        _, streams, _ = generated_streams(session, desc, ring_count=regs["RING_COUNT"],
                                          energy_window=window)
        faulted = []
        for n, stream in enumerate(streams):
            words, counts = sg.inject(session.rng, stream, fraction, regs)
            faulted.append(words)
            for kind, count in counts.items():
                injected_total[kind][n] += count
        clean_model.write(fd.REG["CTRL"], fd.CTRL_RUN)
        clean_model.feed(streams)
        clean_model.write(fd.REG["CTRL"], 0)
        clean_model.write(fd.REG["CTRL"], fd.CTRL_FLUSH)
        clean_model.flush_done()
        clean_model.write(fd.REG["STICKY"], fd.STICKY_FLUSH_DONE)
        session.acquisition([faulted])

    model = session.model
    if model.prompt_out[m0[0]:] != clean_model.prompt_out[p0:] or \
            model.delayed_out[m0[1]:] != clean_model.delayed_out[d0:]:
        raise CaseError("faulted outputs differ from the clean stream's")
    for k in fd.mapped_counters(session.inputs):
        name = fd.counter_name(k)
        expected = clean_model.counters[k]
        if k < fd.GLOBAL_BASE:
            n, c = divmod(k, fd.INPUT_STRIDE)
            kind = fd.INPUT_COUNTERS[c]
            if kind in injected_total:
                if clean_model.counters[k]:
                    raise CaseError("clean stream has %s rejects" % name)
                expected = injected_total[kind][n]
        if model.counters[k] != expected:
            raise CaseError("%s is %d, expected %d" % (name, model.counters[k],
                                                       expected))
    session.summary["injected"] = {kind: sum(v) for kind, v in injected_total.items()}
    return close(session)


# -----------------------------------------------------------------------------
# Long random run
# -----------------------------------------------------------------------------
def random_registers(rng, depth):
    window = int(rng.integers(150, 420))
    delay = int(rng.integers(window + 1, (depth - 2) * window + 1))
    low = int(rng.integers(250, 420))
    return dict(
        WINDOW=window, DELAY=delay, E_LOW=low, E_HIGH=int(rng.integers(560, 800)),
        NEAR_MIN=int(rng.integers(0, 260)), RING_DIFF_MAX=int(rng.integers(30, 128)),
        TOF_RECIP=int(rng.integers(0x3000, 0x20000)),
        MULT=int(rng.integers(0, 1 << 24)), ADD=int(rng.integers(0, 1 << 24)),
        GATE=int(rng.integers(0, 16)),
        MARK_SHIFT=int(rng.choice([0, 12, 14, 16, 18])))


def build_long_random(session, desc):
    start(session, desc)
    rng = session.rng
    inputs = session.inputs
    fraction = desc.get("fraction", 0.01)
    for policy in desc.get("policies", ["discard", "all", "energy"]):
        regs = random_registers(rng, session.model.opener_depth)
        regs["POLICY"] = policy_value(policy)
        session.comment("acquisition, policy %s" % policy)
        session.configure(regs)
        session.stall(int(rng.integers(0, 60)), int(rng.integers(0, 60)))
        _, streams, _ = generated_streams(
            session, desc, start=int(rng.integers(0, fd.TIME_MOD)),
            rate=float(rng.uniform(60e6, 200e6)),
            heartbeat=int(rng.integers(600, 6000)))
        session.expect()
        session.run()
        for piece in cut(streams, int(rng.integers(2, 5)), rng):
            session.feed([sg.inject(rng, words, fraction, session.model.reg)[0]
                          for words in piece])
            if rng.uniform() < 0.5:
                session.wait_cycles(int(rng.integers(100, 2000)))
                session.stop()
                session.wait_cycles(int(rng.integers(10, 500)))
                session.run()
            session.wait_fed()
        session.flush()
        session.counters()
        session.write("CTRL", fd.CTRL_COUNTER_CLEAR, expect=fd.OKAY)
    return close(session)


BUILDERS = {
    "generated": build_generated,
    "run_pause": build_run_pause,
    "robust": build_robust,
    "long_random": build_long_random,
    "equal_times": dr.build_equal_times,
    "window_edges": dr.build_window_edges,
    "dead_input": dr.build_dead_input,
    "wrap": dr.build_wrap,
    "multiples": dr.build_multiples,
    "pair_limits": dr.build_pair_limits,
    "flush_open": dr.build_flush_open,
    "delay_limits": dr.build_delay_limits,
    "stall_burst": dr.build_stall_burst,
    "energy_delayed": dr.build_energy_delayed,
    "counters": dr.build_counters,
    "registers": dr.build_registers,
    "strobes": dr.build_strobes,
    "reset": dr.build_reset,
    "resync": dr.build_resync,
    "mark_reseed": dr.build_mark_reseed,
    "flush_ahead": dr.build_flush_ahead,
}
DIRECTED = {"equal_times", "window_edges", "dead_input", "wrap", "multiples",
            "pair_limits", "flush_open", "delay_limits", "stall_burst",
            "energy_delayed", "counters", "registers", "strobes", "reset",
            "resync", "mark_reseed"}


def generate(desc, outdir):
    session = Session(desc, outdir)
    kind = desc.get("kind", "generated")
    if kind not in BUILDERS:
        raise CaseError("unknown sorter case kind %s" % kind)
    result = BUILDERS[kind](session, desc)
    if kind in DIRECTED:
        result = close(result)
    return result
