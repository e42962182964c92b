# =============================================================================
# directed.py : sorter corner cases built word by word
# =============================================================================
from . import fields as fd
from .session import CaseError

BASE_REGS = dict(WINDOW=100, DELAY=1000, TIMEOUT=0, MARK_SHIFT=0)


class Streams:
    """Words of every input in the order they are added."""

    def __init__(self, inputs):
        self.inputs = inputs
        self.words = [[] for _ in range(inputs)]
        self.last = [None] * inputs

    def single(self, n, time, ring, index, energy=511):
        self.words[n].append(fd.single_word(ring, index, energy, time))
        self.last[n] = time
        return self

    def tick(self, n, time):
        self.words[n].append(fd.time_word(time))
        self.last[n] = time
        return self

    def raw(self, n, word):
        self.words[n].append(word)
        return self

    def close(self, time, inputs=None):
        for n in (range(self.inputs) if inputs is None else inputs):
            self.tick(n, time)
        return self

    def take(self):
        words = self.words
        self.words = [[] for _ in range(self.inputs)]
        return words


def setup(session, desc, regs=None):
    from .cases import identity
    identity(session)
    merged = dict(BASE_REGS)
    merged.update(regs or {})
    merged.update(desc.get("registers", {}))
    session.configure(merged)
    if desc.get("stall") is not None:
        session.stall(*desc["stall"])


def expect_counter(session, name, value):
    k = fd.GC[name] if name in fd.GC else name
    actual = session.model.counters[k]
    if actual != value:
        raise CaseError("%s is %d, the case was built for %d"
                        % (fd.counter_name(k), actual, value))


def expect_input_counter(session, n, name, value):
    actual = session.model.counters[fd.input_counter(n, name)]
    if actual != value:
        raise CaseError("input %d %s is %d, the case was built for %d"
                        % (n, name, actual, value))


def crystal(n, k, inputs=4):
    """A crystal of the sector of input n, so pairs of different inputs
    are far apart in the ring."""
    return (k * 7) % 128, (n * 1024 // inputs + 3 + 5 * k) % 1024


# -----------------------------------------------------------------------------
# Equal times on every input
# -----------------------------------------------------------------------------
def build_equal_times(session, desc):
    setup(session, desc, dict(POLICY=fd.POLICY_ALL))
    inputs = session.inputs
    rng = session.rng

    session.comment("equal times offered in one cycle, no gaps")
    s = Streams(inputs)
    for n in range(inputs):
        s.single(n, 1000, *crystal(n, 0), energy=500 + n)
        s.single(n, 2000, *crystal(n, 1), energy=511)
    s.close(5000)
    session.acquisition([s.take()], nogap=True)
    expect_counter(session, "PROMPT_MULT_PAIRED", 2)

    session.comment("a time word at t, then the single at t a segment later")
    session.expect()
    session.run()
    s.tick(0, 1000)
    for n in range(1, inputs):
        s.single(n, 1000, *crystal(n, 0), energy=520)
    session.feed(s.take())
    session.wait_fed()
    session.wait_cycles(50)
    s.single(0, 1000, *crystal(0, 0), energy=520)
    # partners of the opener at 1000 on the highest input
    s.single(inputs - 1, 2000, *crystal(inputs - 1, 2))
    s.close(5000)
    session.feed(s.take())
    session.wait_fed()
    session.wait_cycles(50)
    session.flush()

    session.comment("the lowest input arrives last")
    session.expect()
    session.run()
    for n in range(1, inputs):
        s.single(n, 3000, *crystal(n, 3), energy=505)
    session.feed(s.take())
    session.wait_fed()
    session.wait_cycles(80)
    s.single(0, 3000, *crystal(0, 3), energy=505)
    s.close(6000)
    session.feed(s.take())
    session.wait_fed()
    session.flush()

    session.comment("rounds of equal times with gaps, energy ties")
    session.write("POLICY", fd.POLICY_ENERGY, expect=fd.OKAY)
    time = 10000
    for round_index in range(60):
        chosen = [n for n in range(inputs) if rng.uniform() < 0.6]
        for n in range(inputs):
            if n in chosen:
                s.single(n, time, *crystal(n, round_index % 40),
                         energy=int(rng.choice([480, 511, 511, 540])))
            elif rng.uniform() < 0.5:
                s.tick(n, time)
        for n in range(inputs):
            if rng.uniform() < 0.3:
                s.single(n, time + 1000, *crystal(n, 41 + round_index % 20),
                         energy=int(rng.choice([511, 530])))
        time += 1500 + int(rng.integers(0, 200))
    s.close(time + 5000)
    session.acquisition([s.take()])
    return session


# -----------------------------------------------------------------------------
# Window and interval edges
# -----------------------------------------------------------------------------
def build_window_edges(session, desc):
    setup(session, desc, dict(POLICY=fd.POLICY_ALL))
    window = session.model.reg["WINDOW"]
    delay = session.model.reg["DELAY"]
    s = Streams(session.inputs)
    t = 10000
    session.comment("members at exactly WINDOW join, one unit past opens")
    s.single(0, t, *crystal(0, 0))
    s.single(1, t + window, *crystal(1, 0))
    s.single(2, t + window + 1, *crystal(2, 0))
    s.single(3, t + 2 * window + 1, *crystal(3, 0))
    t += 10 * delay
    session.comment("a time word at exactly t0 + WINDOW does not close")
    s.single(0, t, *crystal(0, 1))
    s.tick(1, t + window)
    s.single(2, t + window, *crystal(2, 1))
    s.tick(3, t + window + 1)
    s.single(3, t + window + 1, *crystal(3, 1))
    t += 10 * delay
    session.comment("partners at DELAY and DELAY + WINDOW, not one outside")
    s.single(0, t, *crystal(0, 2))
    s.single(1, t + delay - 1, *crystal(1, 2))
    s.single(2, t + delay, *crystal(2, 2))
    s.single(3, t + delay + window, *crystal(3, 2))
    s.single(1, t + delay + window + 1, *crystal(1, 3))
    t += 10 * delay
    s.single(1, t, *crystal(1, 4))
    s.single(0, t + delay + window + 1, *crystal(0, 4))
    s.single(3, t + delay + window + 1, *crystal(3, 4))
    t += 10 * delay
    session.comment("interval closed by a time word at DELAY + WINDOW + 1")
    s.single(2, t, *crystal(2, 5))
    s.single(3, t + delay, *crystal(3, 5))
    s.tick(0, t + delay + window + 1)
    s.single(1, t + delay + window + 1, *crystal(1, 5))
    t += 10 * delay
    s.close(t)
    session.acquisition([s.take()])
    return session


# -----------------------------------------------------------------------------
# Dead input
# -----------------------------------------------------------------------------
def build_dead_input(session, desc):
    setup(session, desc, dict(TIMEOUT=desc.get("timeout", 2000),
                              POLICY=fd.POLICY_ALL))
    inputs = session.inputs
    rng = session.rng
    dead = desc.get("dead", 2)
    s = Streams(inputs)

    session.comment("input %d stops early, the others run on" % dead)
    session.expect()
    session.run()
    time = 1000
    for k in range(200):
        n = int(rng.integers(0, inputs))
        if n == dead and time > 20000:
            n = (dead + 1) % inputs
        s.single(n, time, *crystal(n, k % 60), energy=int(rng.integers(400, 600)))
        time += int(rng.integers(20, 400))
    end = time
    for n in range(inputs):
        if n != dead:
            s.tick(n, end + 100 * n)
    session.feed(s.take())
    session.wait_fed()
    marked = session.idle()
    if dead not in marked:
        raise CaseError("the dead input was not marked quiet")
    session.read("STATUS", 0xFF00)
    session.read("STICKY", fd.STICKY_TIMEOUT)

    session.comment("input %d resumes alone: late singles, then in time" % dead)
    last = end + 100 * (inputs - 1)
    s.single(dead, 25000, *crystal(dead, 61))
    s.tick(dead, 26000)
    s.single(dead, last - 1, *crystal(dead, 62))
    s.single(dead, last + 500, *crystal(dead, 63))
    s.single(dead, last + 520, *crystal(dead, 64))
    s.tick(dead, last + 3000)
    session.feed(s.take())
    session.wait_fed()
    session.idle()
    session.read("STATUS", 0xFF00)

    top = inputs - 1
    session.comment("input %d resumes alone after its own timeout" % top)
    s.single(top, last + 2000, *crystal(top, 65))
    s.single(top, last + 4000, *crystal(top, 66))
    s.single(top, last + 4050, *crystal(top, 67))
    s.tick(top, last + 9000)
    session.feed(s.take())
    session.wait_fed()
    session.flush()
    expect_input_counter(session, dead, "LATE", 2)
    expect_input_counter(session, top, "LATE", 1)
    return session


# -----------------------------------------------------------------------------
# Time wrap
# -----------------------------------------------------------------------------
def build_wrap(session, desc):
    setup(session, desc, dict(POLICY=fd.POLICY_ALL, MARK_SHIFT=12))
    window = session.model.reg["WINDOW"]
    delay = session.model.reg["DELAY"]
    s = Streams(session.inputs)
    top = fd.TIME_MOD
    session.comment("a group open across the wrap, its delayed interval too")
    t0 = top - 3 * delay
    s.single(0, t0, *crystal(0, 0))
    s.single(1, t0 + 40, *crystal(1, 0))
    t1 = top - 50
    s.single(2, t1, *crystal(2, 1))
    s.single(3, t1 + window, *crystal(3, 1))
    s.single(0, t1 + window - 5, *crystal(0, 2))
    s.single(1, t1 + delay, *crystal(1, 2))
    s.single(2, t1 + delay + window, *crystal(2, 2))
    s.close(t1 + 5 * delay)
    streams = s.take()
    for n, words in enumerate(streams):
        streams[n] = sorted(words, key=lambda w: (((w >> 8) - t0) & fd.TIME_MASK))
    session.acquisition([streams])
    expect_counter(session, "PROMPTS", 5)
    expect_counter(session, "DELAYEDS", 2)

    session.comment("generated singles across the wrap with time marks")
    from .cases import generated_streams
    _, streams, _ = generated_streams(session, desc, singles=1500,
                                      start=top - 200000)
    session.acquisition([streams])
    if session.model.counters[fd.GC["TIME_MARKS"]] < 10:
        raise CaseError("too few time marks")
    return session


# -----------------------------------------------------------------------------
# Multiples at MULT_MAX and one past it
# -----------------------------------------------------------------------------
def build_multiples(session, desc):
    setup(session, desc)
    inputs = session.inputs
    limit = session.model.mult_max
    delay = session.model.reg["DELAY"]
    rng = session.rng
    for policy in (fd.POLICY_DISCARD, fd.POLICY_ALL, fd.POLICY_ENERGY):
        session.comment("groups of 2 to MULT_MAX + 1, policy %d" % policy)
        session.write("POLICY", policy, expect=fd.OKAY)
        s = Streams(inputs)
        t = 5000
        slot = 0
        for size in range(1, limit + 2):
            for partners in range(0, limit + 1):
                events = [(t + 12 * j, 0) for j in range(size)]
                events += [(t + delay + 15 * j, 1) for j in range(partners)]
                for j, (time, _) in enumerate(sorted(events)):
                    n = (j + slot) % inputs
                    s.single(n, time, *crystal(n, slot % 50),
                             energy=int(rng.choice([450, 511, 511, 600])))
                    slot += 1
                t += 4 * delay
        s.close(t)
        session.acquisition([s.take()])
    expect_counter(session, "PROMPT_OVERFLOWS", 3 * (limit + 1))
    return session


# -----------------------------------------------------------------------------
# Geometry, TOF range and crystal order
# -----------------------------------------------------------------------------
def build_pair_limits(session, desc):
    regs = dict(WINDOW=1100, DELAY=2300, NEAR_MIN=100, RING_DIFF_MAX=20,
                CRYSTALS_PER_RING=1000, RING_COUNT=100, TOF_RECIP=0x8000,
                POLICY=fd.POLICY_ALL)
    setup(session, desc, regs)
    delay = regs["DELAY"]
    s = Streams(session.inputs)
    t = 10000
    prompt_pairs = [
        # (ring, index) of the first, of the second, time of the second
        ((10, 100), (10, 200), 40),     # distance at NEAR_MIN
        ((10, 100), (10, 199), 40),     # one below
        ((10, 950), (12, 50), 40),      # around the ring, at NEAR_MIN
        ((10, 951), (12, 50), 40),      # around the ring, one below
        ((30, 0), (50, 500), 40),       # ring difference at the limit
        ((30, 0), (51, 500), 40),       # one above
        ((50, 500), (30, 0), 40),       # A is the second member
        ((40, 700), (40, 300), 1022),   # bin 511
        ((40, 700), (40, 300), 1023),   # bin 512
        ((40, 300), (40, 700), 1025),   # bin -512 after rounding up
        ((40, 300), (40, 700), 1026),   # bin -513
        ((40, 700), (40, 300), 0),      # equal times
    ]
    for k, (first, second, dt) in enumerate(prompt_pairs):
        s.single(k % 4, t, *first)
        s.single((k + 1) % 4, t + dt, *second)
        t += 4 * delay
    delayed_pairs = [
        ((10, 100), (10, 200), 0),
        ((10, 100), (10, 199), 0),
        ((30, 0), (51, 500), 5),
        ((40, 700), (40, 300), 1022),   # partner is A, bin -511
        ((40, 300), (40, 700), 1025),   # opener is A, bin -512
        ((40, 300), (40, 700), 1026),   # -513
        ((40, 700), (40, 300), 1100),   # end of the interval
    ]
    for k, (opener, partner, offset) in enumerate(delayed_pairs):
        s.single(k % 4, t, *opener)
        s.single((k + 2) % 4, t + delay + offset, *partner)
        t += 4 * delay
    s.close(t)
    session.acquisition([s.take()])
    expect_counter(session, "PROMPT_GEOMETRY", 3)
    expect_counter(session, "PROMPT_TOF", 2)

    session.comment("equal crystals, A is the earlier member")
    session.configure(dict(NEAR_MIN=0, RING_DIFF_MAX=127, TOF_RECIP=0x10000,
                           WINDOW=500, DELAY=1000))
    t = 20000
    s.single(1, t, 5, 5)
    s.single(0, t + 300, 5, 5)
    s.single(2, t + 2000, 6, 6)
    s.single(3, t + 3000 + 400, 6, 6)
    s.single(1, t + 9000, 7, 900)
    s.single(0, t + 9100, 3, 10)
    s.close(t + 20000)
    session.acquisition([s.take()])
    return session


# -----------------------------------------------------------------------------
# FLUSH with work in both windows
# -----------------------------------------------------------------------------
def build_flush_open(session, desc):
    setup(session, desc, dict(POLICY=fd.POLICY_ALL))
    rng = session.rng
    s = Streams(session.inputs)
    t = 2000
    for k in range(40):
        n = int(rng.integers(0, 4))
        s.single(n, t, *crystal(n, k % 50), energy=int(rng.integers(360, 640)))
        t += int(rng.integers(30, 700))
    end = t + 3000
    session.comment("a group open at END, and intervals still pending")
    s.single(1, end - 960, *crystal(1, 51))
    s.single(2, end, *crystal(2, 52))
    s.single(3, end + 40, *crystal(3, 53))
    s.single(0, end + 50, *crystal(0, 54))
    s.close(end + 60)
    session.expect()
    session.run()
    session.feed(s.take())
    session.wait_fed()
    session.stall(0, 100)
    session.stop()
    session.write("CTRL", fd.CTRL_FLUSH, expect=fd.OKAY)
    session.comment("FLUSH held by the delayed output")
    session.read("CTRL")
    session.read("STATUS")
    session.write("WINDOW", 200, expect=fd.SLVERR)
    session.write("CTRL", fd.CTRL_RUN, expect=fd.SLVERR)
    session.write("CTRL", fd.CTRL_COUNTER_CLEAR, expect=fd.SLVERR)
    session.write("CTRL", 0, expect=fd.OKAY)
    session.read("STICKY")
    session.stall(20, 20)
    session.expect_done()
    session.poll("STICKY", fd.STICKY_FLUSH_DONE, fd.STICKY_FLUSH_DONE)
    session.model.flush_done()
    session.read("CTRL")
    session.read("STATUS")
    session.write("STICKY", 0x1F)
    if not session.model.delayed_out:
        raise CaseError("no delayed word holds the flush")
    return session


# -----------------------------------------------------------------------------
# DELAY at both limits with the delayed output stalled
# -----------------------------------------------------------------------------
def build_delay_limits(session, desc):
    setup(session, desc, dict(POLICY=fd.POLICY_ALL))
    window = session.model.reg["WINDOW"]
    depth = session.model.opener_depth
    inputs = session.inputs
    rng = session.rng

    session.comment("DELAY outside its limits: RUN refused")
    for delay in (window, (depth - 2) * window + 1):
        session.write("DELAY", delay, expect=fd.OKAY)
        session.write("CTRL", fd.CTRL_RUN, expect=fd.SLVERR)
    session.write("STICKY", fd.STICKY_CONFIG_ERROR)

    for delay, count in ((window + 1, 400), ((depth - 2) * window, 700)):
        session.comment("DELAY %d, openers WINDOW + 1 apart, delayed output "
                        "stalled" % delay)
        session.write("DELAY", delay, expect=fd.OKAY)
        s = Streams(inputs)
        t = 1000
        for k in range(count):
            n = k % inputs
            s.single(n, t, *crystal(n, k % 60), energy=int(rng.integers(400, 600)))
            if delay == window + 1 and rng.uniform() < 0.3:
                m = (n + 1) % inputs
                s.single(m, t + int(rng.integers(0, window + 1)), *crystal(m, 61))
            t += window + 1 + (int(rng.integers(0, 30)) if delay == window + 1 else 0)
        s.close(t + 2 * delay)
        session.stall(0, 100)
        session.expect()
        session.run()
        session.feed(s.take())
        session.wait_cycles(4000)
        session.stall(20, 0)
        session.wait_fed()
        session.stall(20, 20)
        session.flush()
    session.summary["delayed_at_limit"] = session.model.counters[fd.GC["DELAYEDS"]]
    return session


# -----------------------------------------------------------------------------
# Output stalls under take-all multiples
# -----------------------------------------------------------------------------
def build_stall_burst(session, desc):
    setup(session, desc, dict(POLICY=fd.POLICY_ALL))
    inputs = session.inputs
    rng = session.rng
    for stall in ((50, 50), (90, 20), (20, 90), (100, 0)):
        session.comment("bursts of groups of four, stall %d %d" % stall)
        s = Streams(inputs)
        t = 1000
        for k in range(200):
            for j, offset in enumerate((0, 10, 20, 90)):
                n = (j + k) % inputs
                s.single(n, t + offset, *crystal(n, (k + j) % 60),
                         energy=int(rng.integers(360, 640)))
            t += 260
        s.close(t + 2000)
        session.stall(*stall)
        session.expect()
        session.run()
        session.feed(s.take())
        if stall[0] == 100:
            session.wait_cycles(3000)
            session.stall(0, 0)
        session.wait_fed()
        session.flush()
    expect_counter(session, "PROMPT_MULT_PAIRED", 800)
    return session


# -----------------------------------------------------------------------------
# Best energy on delayed groups
# -----------------------------------------------------------------------------
def build_energy_delayed(session, desc):
    setup(session, desc)
    delay = session.model.reg["DELAY"]
    blocks = [
        # energies of the prompt group, then of the partners
        ([511], [520, 540]),
        ([511], [540, 520]),
        ([511], [530, 530]),
        ([511], [500, 560, 560]),
        ([511], [600]),
        ([511], []),
        ([511], [500, 510, 520, 530]),
        ([511, 511, 511], [400, 400]),
        ([500, 520, 520, 530], [450, 620, 450]),
        ([600, 590], [450, 450, 451]),
    ]
    words = Streams(session.inputs)
    t = 3000
    for k, (group, partners) in enumerate(blocks):
        for j, energy in enumerate(group):
            n = (k + j) % 4
            words.single(n, t + 15 * j, *crystal(n, 10 * k + j), energy=energy)
        for j, energy in enumerate(partners):
            n = (k + j + 2) % 4
            words.single(n, t + delay + 20 * j, *crystal(n, 10 * k + 5 + j),
                         energy=energy)
        t += 5 * delay
    words.close(t)
    streams = words.take()
    for policy in (fd.POLICY_ENERGY, fd.POLICY_DISCARD, fd.POLICY_ALL):
        session.comment("the same groups under policy %d" % policy)
        session.write("POLICY", policy, expect=fd.OKAY)
        session.acquisition([streams])
    return session


# -----------------------------------------------------------------------------
# Counters: the high-word latch and saturation
# -----------------------------------------------------------------------------
def build_counters(session, desc):
    setup(session, desc, dict(POLICY=fd.POLICY_ALL))
    inputs = session.inputs
    singles0 = fd.input_counter(0, "SINGLES")
    window_singles = fd.GC["WINDOW_SINGLES"]
    prompts = fd.GC["PROMPTS"]

    session.comment("deposits below a carry and below saturation")
    session.deposit(singles0, 0xFFFFFFF0)
    session.deposit(window_singles, fd.COUNTER_MAX - 5)
    session.deposit(prompts, (1 << 32) - 2)
    session.read_counter(window_singles)
    session.read(fd.COUNTER_BASE + 8 * singles0)

    s = Streams(inputs)
    t = 1000
    for k in range(40):
        s.single(0, t, *crystal(0, k))
        s.single(1 + k % (inputs - 1), t + 30, *crystal(1, k))
        t += 5000
    s.close(t)
    session.acquisition([s.take()])

    session.comment("high word latched by the low-word read before the run")
    session.read(fd.COUNTER_BASE + 8 * singles0 + 4)
    session.read_counter(singles0)
    session.comment("high word of another counter than the last low read")
    session.read(fd.COUNTER_BASE + 8 * prompts)
    session.read(fd.COUNTER_BASE + 8 * window_singles + 4)
    session.read(fd.COUNTER_BASE + 8 * prompts + 4)
    session.read_counter(window_singles)
    session.read("STICKY")
    if not session.model.sticky & fd.STICKY_SATURATED:
        raise CaseError("WINDOW_SINGLES did not saturate")
    session.counters()

    session.comment("COUNTER_CLEAR, then counting again")
    session.write("CTRL", fd.CTRL_COUNTER_CLEAR, expect=fd.OKAY)
    session.read("CTRL")
    session.write("STICKY", fd.STICKY_SATURATED)
    s.single(2, 1000, *crystal(2, 0))
    s.single(3, 1010, *crystal(3, 0))
    s.close(9000)
    session.acquisition([s.take()])
    return session


# -----------------------------------------------------------------------------
# Registers: reset values, masks and every refused write
# -----------------------------------------------------------------------------
def reset_values(session):
    session.comment("reset values")
    for name in ("ID", "VERSION", "HW_CONFIG", "CTRL", "STATUS", "STICKY",
                 "IRQ_ENABLE"):
        session.read(name)
    for name in fd.CONFIG:
        session.read(name)


def build_registers(session, desc):
    from .cases import identity
    model = session.model
    reset_values(session)
    session.read_counter(0)
    session.read_counter(fd.GC["WINDOW_SINGLES"])

    session.comment("every configuration field at all ones, then zero")
    for name in fd.CONFIG:
        expect = fd.SLVERR if name == "POLICY" else fd.OKAY
        session.write(name, 0xFFFFFFFF, expect=expect)
        session.read(name)
    session.write("POLICY", 2, expect=fd.OKAY)
    session.read("POLICY")
    session.write("POLICY", 3, expect=fd.SLVERR)
    session.read("POLICY")
    session.read("STICKY")
    session.write("STICKY", fd.STICKY_CONFIG_ERROR)
    session.read("STICKY")
    for name in fd.CONFIG:
        session.write(name, 0, expect=fd.OKAY)
        session.read(name)

    session.comment("read-only registers and counters ignore writes")
    for reg in ("ID", "VERSION", "HW_CONFIG", "STATUS",
                fd.COUNTER_BASE, fd.COUNTER_BASE + 4):
        session.write(reg, 0xA5A5A5A5, expect=fd.OKAY)
        session.read(reg)
    session.write("IRQ_ENABLE", 0xFFFFFFFF, expect=fd.OKAY)
    session.read("IRQ_ENABLE")
    session.write("IRQ_ENABLE", 0, expect=fd.OKAY)

    session.comment("unmapped addresses")
    unmapped = [0x01C, 0x064, 0x200, 0x3FC,
                fd.COUNTER_BASE + 8 * 10, fd.COUNTER_BASE + 8 * 15 + 4,
                fd.COUNTER_BASE + 8 * (16 * session.inputs),
                fd.COUNTER_BASE + 8 * 127 + 4,
                fd.COUNTER_BASE + 8 * fd.COUNTER_END,
                fd.COUNTER_BASE + 8 * fd.COUNTER_END + 4, 0xFFC]
    for addr in unmapped:
        session.read(addr)
        session.write(addr, 0xFFFFFFFF, expect=fd.SLVERR)
    session.read("STICKY")
    session.write("STICKY", fd.STICKY_CONFIG_ERROR)

    session.comment("RUN refused while the DELAY limit fails")
    session.configure(dict(WINDOW=0, DELAY=0))
    session.write("CTRL", fd.CTRL_RUN, expect=fd.SLVERR)
    session.configure(dict(WINDOW=100, DELAY=100))
    session.write("CTRL", fd.CTRL_RUN, expect=fd.SLVERR)
    session.configure(dict(DELAY=101))
    session.write("CTRL", fd.CTRL_RUN, expect=fd.OKAY)
    session.write("CTRL", fd.CTRL_RUN, expect=fd.OKAY)
    session.read("CTRL")
    session.write("CTRL", 0, expect=fd.OKAY)
    session.configure(dict(DELAY=(model.opener_depth - 2) * 100 + 1))
    session.write("CTRL", fd.CTRL_RUN, expect=fd.SLVERR)
    session.configure(dict(DELAY=1000, E_LOW=350, E_HIGH=650, RING_COUNT=128,
                           CRYSTALS_PER_RING=1024, RING_DIFF_MAX=127,
                           TOF_RECIP=0x10000, JUMP_MAX=0x100000,
                           RESYNC_LENGTH=4, TIMEOUT=0))

    session.comment("writes refused while RUN is one")
    session.write("CTRL", fd.CTRL_RUN, expect=fd.OKAY)
    session.write("WINDOW", 200, expect=fd.SLVERR)
    session.write("POLICY", 1, expect=fd.SLVERR)
    session.write("CTRL", fd.CTRL_FLUSH, expect=fd.SLVERR)
    session.write("CTRL", fd.CTRL_RUN | fd.CTRL_FLUSH, expect=fd.SLVERR)
    session.write("CTRL", fd.CTRL_COUNTER_CLEAR, expect=fd.SLVERR)
    session.write("CTRL", fd.CTRL_RUN | fd.CTRL_COUNTER_CLEAR, expect=fd.SLVERR)
    session.read("CTRL")

    session.comment("writes refused while the block is not empty")
    s = Streams(session.inputs)
    for n in range(session.inputs):
        s.single(n, 1000 + 30 * n, *crystal(n, 0))
    s.close(1200)
    session.expect()
    session.feed(s.take())
    session.wait_fed()
    session.stop()
    session.read("STATUS", fd.STATUS_EMPTY | fd.STATUS_FLUSHING)
    session.write("WINDOW", 200, expect=fd.SLVERR)
    session.write("MARK_SHIFT", 3, expect=fd.SLVERR)
    session.write("CTRL", fd.CTRL_COUNTER_CLEAR, expect=fd.SLVERR)
    session.write("CTRL", fd.CTRL_RUN | fd.CTRL_COUNTER_CLEAR, expect=fd.SLVERR)
    session.write("CTRL", fd.CTRL_RUN | fd.CTRL_FLUSH, expect=fd.SLVERR)
    session.read_counter(fd.input_counter(0, "SINGLES"))
    session.read("STICKY")
    session.flush()

    session.comment("taken once the block is empty")
    session.write("WINDOW", 200, expect=fd.OKAY)
    session.write("CTRL", fd.CTRL_COUNTER_CLEAR, expect=fd.OKAY)
    session.read_counter(fd.input_counter(0, "SINGLES"))
    session.read("CTRL")
    session.write("STICKY", 0x1F)
    session.read("STICKY")
    identity(session)
    s.single(0, 1000, *crystal(0, 1))
    s.single(1, 1100, *crystal(1, 1))
    s.close(8000)
    session.acquisition([s.take()])
    return session


# -----------------------------------------------------------------------------
# Byte strobes: partial writes of multi-byte fields and of write-one bits
# -----------------------------------------------------------------------------
STROBE_FIELDS = ("JUMP_MAX", "MULT", "ADD", "TOF_RECIP", "DELAY", "WINDOW",
                 "TIMEOUT")
STROBE_SETS = (0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x6, 0x9, 0x5, 0xA, 0x7, 0xE,
               0x0, 0xF)


def build_strobes(session, desc):
    from .cases import identity
    identity(session)

    session.comment("every strobe set on fields of two to four bytes")
    for name in STROBE_FIELDS:
        for strobe in STROBE_SETS:
            data = int(session.rng.integers(0, 1 << 32))
            session.write(name, data, expect=fd.OKAY, strobe=strobe)
            session.read(name)

    session.comment("POLICY value 3 only where byte 0 is written")
    session.write("POLICY", 0x00000302, expect=fd.OKAY, strobe=0x2)
    session.read("POLICY")
    session.write("POLICY", 0x00000003, expect=fd.OKAY, strobe=0xE)
    session.read("POLICY")
    session.write("POLICY", 0xFFFFFF03, expect=fd.SLVERR, strobe=0x1)
    session.read("POLICY")

    session.comment("STICKY cleared only through byte 0")
    session.read("STICKY")
    session.write("STICKY", 0xFFFFFFFF, strobe=0xE)
    session.read("STICKY")
    session.write("STICKY", fd.STICKY_CONFIG_ERROR, strobe=0x1)
    session.read("STICKY")

    session.comment("IRQ_ENABLE kept where its strobe is low")
    session.write("IRQ_ENABLE", 0xFFFFFFFF, expect=fd.OKAY, strobe=0xE)
    session.read("IRQ_ENABLE")
    session.write("IRQ_ENABLE", 0x00000015, expect=fd.OKAY, strobe=0x1)
    session.read("IRQ_ENABLE")
    session.write("IRQ_ENABLE", 0x00000000, expect=fd.OKAY, strobe=0x2)
    session.read("IRQ_ENABLE")
    session.write("IRQ_ENABLE", 0x00000000, expect=fd.OKAY, strobe=0x1)

    session.comment("CTRL bits written as zero without the byte 0 strobe")
    session.configure(dict(BASE_REGS))
    session.write("CTRL", fd.CTRL_RUN, expect=fd.OKAY, strobe=0xE)
    session.read("CTRL")
    session.write("CTRL", fd.CTRL_FLUSH, expect=fd.OKAY, strobe=0x0)
    session.read("CTRL")
    session.read("STATUS")
    session.write("CTRL", fd.CTRL_COUNTER_CLEAR, expect=fd.OKAY, strobe=0x2)
    session.write("CTRL", fd.CTRL_RUN, expect=fd.OKAY)
    session.write("CTRL", 0, expect=fd.OKAY, strobe=0xE)
    session.read("CTRL")
    session.write("CTRL", fd.CTRL_FLUSH | fd.CTRL_COUNTER_CLEAR, expect=fd.OKAY,
                  strobe=0x6)
    session.read("CTRL")
    session.write("CTRL", 0xFFFFFF00, expect=fd.OKAY, strobe=0xF)
    session.read("CTRL")
    session.read("STICKY")

    session.comment("event word fields assembled byte by byte")
    session.write("MULT", 0x00000056, expect=fd.OKAY, strobe=0x1)
    session.write("MULT", 0x00003400, expect=fd.OKAY, strobe=0x2)
    session.write("MULT", 0xFF120000, expect=fd.OKAY, strobe=0x4)
    session.write("ADD", 0x00EF0000, expect=fd.OKAY, strobe=0x4)
    session.write("ADD", 0x0000CDAB, expect=fd.OKAY, strobe=0x3)
    session.write("GATE", 0x00000A05, expect=fd.OKAY, strobe=0x1)
    session.write("TOF_RECIP", 0x00020000, expect=fd.OKAY, strobe=0x4)
    session.write("TOF_RECIP", 0x12340000, expect=fd.OKAY, strobe=0x3)
    for name in ("MULT", "ADD", "GATE", "TOF_RECIP"):
        session.read(name)
    s = Streams(session.inputs)
    s.single(0, 1000, *crystal(0, 1))
    s.single(2, 1040, *crystal(2, 1))
    s.single(1, 3000, *crystal(1, 2))
    s.single(3, 3090, *crystal(3, 2))
    s.close(9000)
    session.acquisition([s.take()])
    expect_counter(session, "PROMPTS", 2)
    return session


# -----------------------------------------------------------------------------
# Reset in mid-stream
# -----------------------------------------------------------------------------
def build_reset(session, desc):
    from .cases import generated_streams, start
    start(session, desc)
    session.comment("reset with singles in flight")
    _, streams, _ = generated_streams(session, desc, singles=4000)
    session.expect()
    session.run()
    session.feed(streams)
    session.wait_cycles(desc.get("reset_after", 1500))
    session.reset(10)
    session.comment("accesses in the first cycle after reset")
    session.read("ID")
    session.write("IRQ_ENABLE", 0x1F, expect=fd.OKAY)
    session.read("IRQ_ENABLE")
    session.write("IRQ_ENABLE", 0, expect=fd.OKAY)
    reset_values(session)
    session.counters()

    session.comment("a fresh acquisition after the reset")
    session.configure(desc.get("registers", {}))
    _, streams, _ = generated_streams(session, desc, singles=3000)
    session.acquisition([streams])
    session.counters()

    session.comment("reset while FLUSH is held by the delayed output")
    _, streams, _ = generated_streams(session, desc, singles=800)
    session.expect()
    session.run()
    session.feed(streams)
    session.wait_fed()
    session.stall(0, 100)
    session.stop()
    session.write("CTRL", fd.CTRL_FLUSH, expect=fd.OKAY)
    session.read("CTRL", fd.CTRL_RUN)
    session.reset(4)
    session.read("CTRL")
    session.read("STICKY")
    session.stall(20, 20)
    session.configure(desc.get("registers", {}))
    _, streams, _ = generated_streams(session, desc, singles=1500)
    session.acquisition([streams])
    return session


# -----------------------------------------------------------------------------
# Time order and resynchronization
# -----------------------------------------------------------------------------
def build_resync(session, desc):
    jump = 10000
    setup(session, desc, dict(POLICY=fd.POLICY_ALL, JUMP_MAX=jump, RESYNC_LENGTH=3))
    inputs = session.inputs
    s = Streams(inputs)

    session.comment("a restarted detector on input 1, a broken run on input 2")
    for k in range(10):
        for n in range(inputs):
            s.single(n, 1000 + 300 * k + 7 * n, *crystal(n, k))
    restart = 40000
    for k in range(6):
        s.single(1, restart + 100 * k, *crystal(1, 20 + k))
    s.single(2, 95000, *crystal(2, 20))
    s.single(2, 4100, *crystal(2, 21))
    s.single(2, 95000, *crystal(2, 22))
    s.single(2, 95100, *crystal(2, 23))
    s.raw(2, fd.single_word(1, 1, 511, 95150) ^ 0x10)
    s.single(2, 95200, *crystal(2, 24))
    s.single(2, 95300, *crystal(2, 25))
    session.comment("an energy reject still moves the time of its input")
    s.single(0, 4200, *crystal(0, 30), energy=100)
    s.single(0, 4200 + jump, *crystal(0, 31))
    s.single(0, 4200 + 2 * jump + 1, *crystal(0, 32))
    s.single(3, 5000, *crystal(3, 30))
    for t in range(12000, 100001, 8000):
        s.tick(3, t)
    for t in range(20000, 100001, 8000):
        s.tick(0, t)
    for t in range(40600, 100001, 8000):
        s.tick(1, t)
    s.close(101000, inputs=[2])
    for n in (0, 1, 3):
        s.tick(n, 101000)
    session.acquisition([s.take()])
    expect_input_counter(session, 1, "RESYNCS", 1)
    expect_input_counter(session, 1, "ORDER", 3)
    expect_input_counter(session, 2, "RESYNCS", 1)
    expect_input_counter(session, 0, "ORDER", 1)
    expect_input_counter(session, 3, "ORDER", 0)

    session.comment("resynchronization off: the jump is never followed")
    session.write("RESYNC_LENGTH", 0, expect=fd.OKAY)
    for n in range(inputs):
        s.single(n, 1000 + 11 * n, *crystal(n, 40))
    for k in range(6):
        s.single(1, restart + 100 * k, *crystal(1, 41 + k))
    s.close(3000, inputs=[0, 2, 3])
    s.tick(1, restart + 1000)
    s.tick(1, 3000)
    session.acquisition([s.take()])
    expect_input_counter(session, 1, "ORDER", 3 + 7)
    return session


# -----------------------------------------------------------------------------
# MARK_SHIFT written while an acquisition is drained
# -----------------------------------------------------------------------------
def build_mark_reseed(session, desc):
    setup(session, desc, dict(POLICY=fd.POLICY_ALL, TIMEOUT=1000, MARK_SHIFT=10))
    inputs = session.inputs
    top = inputs - 1
    s = Streams(inputs)
    session.comment("an acquisition drained by timeouts, every window closed")
    session.expect()
    session.run()
    for k in range(12):
        for n in range(inputs):
            s.single(n, 1500 * k + 40 * n, *crystal(n, k))
    for n in range(inputs):
        s.tick(n, 30000 + n)
    session.feed(s.take())
    session.wait_fed()
    session.idle()
    session.stop()
    session.read("STATUS")

    for shift, start in ((10, 40000), (11, 60000), (12, 80000)):
        session.comment("MARK_SHIFT %d written while the block is empty" % shift)
        session.write("MARK_SHIFT", shift, expect=fd.OKAY)
        session.run()
        s.single(top, start, *crystal(top, 20))
        s.single(top, start + 50, *crystal(top, 21))
        s.single(top, start + 9000, *crystal(top, 22))
        s.tick(top, start + 15000)
        session.feed(s.take())
        session.wait_fed()
        session.stop()
        session.poll("STATUS", fd.STATUS_EMPTY, fd.STATUS_EMPTY, 2000)
        session.read("STATUS")
    session.flush()
    return session


# -----------------------------------------------------------------------------
# FLUSH with one input holding more than it can pass on
# -----------------------------------------------------------------------------
AHEAD_WAIT = 100
AHEAD_SETTLE = 16
AHEAD_DRAIN_TIMEOUT = 1000
AHEAD_RUN_WORDS = 64
AHEAD_RUN_CYCLES = 400


def flush_checked(session):
    """FLUSH, every expected word, FLUSH_DONE and the registers after it."""
    session.write("CTRL", fd.CTRL_FLUSH, expect=fd.OKAY)
    session.expect_done()
    session.poll("STICKY", fd.STICKY_FLUSH_DONE, fd.STICKY_FLUSH_DONE)
    session.model.flush_done()
    session.read("CTRL")
    session.read("STATUS")
    session.read("STICKY")
    session.write("STICKY", fd.STICKY_FLUSH_DONE)


def epoch_checks(session):
    from .cases import check_balance
    check_balance(session)
    for n in range(session.inputs):
        expect_input_counter(session, n, "LATE", 0)
    expect_input_counter(session, 0, "TIMEOUTS", 0)
    session.read("STICKY")
    session.counters()


def ahead_run(rng, start):
    """Singles of one input in groups of one to six or so, some of them in
    the delayed intervals of earlier openers, with a few time words and
    energy rejects."""
    words = []
    t = start
    while len(words) < AHEAD_RUN_WORDS - 1:
        if len(words) % 13 == 12:
            words.append(fd.time_word(t))
        else:
            words.append(fd.single_word(int(rng.integers(0, 128)),
                                        int(rng.integers(0, 1024)),
                                        int(rng.integers(330, 670)), t))
        if rng.uniform() < 0.6:
            t += int(rng.integers(5, 60))
        else:
            t += int(rng.integers(150, 1200))

    # A last single in the energy window keeps its group open until END, so
    # the block is not empty whenever the last word is taken.
    words.append(fd.single_word(5, 500, 500, t))
    return words


def next_epoch(shadow, rest, status=False):
    """RUN again for the words of input 0 not yet taken, then FLUSH."""
    shadow.expect()
    shadow.run()
    shadow.take([rest])
    shadow.idle()
    shadow.wait_fed()
    if status:
        shadow.read("STATUS")
    shadow.stop()
    flush_checked(shadow)


def build_flush_ahead(session, desc):
    from .cases import identity
    identity(session)
    rng = session.rng

    # Five singles, FLUSH
    session.comment("five singles on input 0 and FLUSH, inputs 1 to %d silent"
                    % (session.inputs - 1))
    session.configure(dict(E_LOW=0, E_HIGH=1023, TIMEOUT=0, NEAR_MIN=1))
    five = [fd.single_word(3, 40, 500, 1000 + 10 * k) for k in range(5)]
    session.run()
    session.offer([five])
    session.wait_cycles(desc.get("five_cycles", AHEAD_WAIT))
    session.stop()
    session.wait_cycles(AHEAD_SETTLE)

    # Equal crystals fail NEAR_MIN, so that no split of the five writes an
    # event word and every split leaves the sequence counts alike.
    def five_split(shadow, taken):
        shadow.comment("FLUSH of the %d singles taken" % taken)
        shadow.expect()
        shadow.take([five[:taken]])
        flush_checked(shadow)
        if taken == len(five):
            expect_counter(shadow, "PROMPT_GROUPS", 1)
            expect_counter(shadow, "PROMPT_OVERFLOWS", 1)
        else:
            shadow.comment("the rest after the silent inputs time out")
            shadow.write("TIMEOUT", AHEAD_DRAIN_TIMEOUT, expect=fd.OKAY)
            next_epoch(shadow, five[taken:])
            shadow.write("TIMEOUT", 0, expect=fd.OKAY)
            shadow.write("STICKY", fd.STICKY_TIMEOUT)
        epoch_checks(shadow)
        shadow.write("CTRL", fd.CTRL_COUNTER_CLEAR, expect=fd.OKAY)

    session.split(0, range(0, len(five) + 1), five_split)

    # A run longer than input 0 holds
    session.comment("a run longer than input 0 holds, RUN cleared with words offered")
    session.configure(dict(WINDOW=100, DELAY=1000, E_LOW=350, E_HIGH=650,
                           NEAR_MIN=0, POLICY=fd.POLICY_ALL, MARK_SHIFT=11,
                           TIMEOUT=65536))
    words = ahead_run(rng, 20000)
    session.run()
    session.offer([words])
    session.wait_cycles(desc.get("run_cycles", AHEAD_RUN_CYCLES))
    session.stop()
    session.wait_cycles(AHEAD_SETTLE)

    # The words left are taken once RUN is set again, and the silent inputs
    # time out in that epoch only, because the timers hold while RUN is zero.
    def run_split(shadow, taken):
        shadow.comment("FLUSH of the %d words taken" % taken)
        shadow.expect()
        shadow.take([words[:taken]])
        flush_checked(shadow)
        shadow.comment("the %d words left as the next epoch" % (len(words) - taken))
        next_epoch(shadow, words[taken:], status=True)
        epoch_checks(shadow)

    session.split(0, range(1, len(words)), run_split, join=False)
    session.finish()
    return session
