# =============================================================================
# test_sorter_merge.py : sorter merge order, timeouts, flush and time marks
# =============================================================================
from ao_model import words as wd
from ao_model.sorter import fields as fd
from ao_model.sorter.model import Sorter


def single(ring, index, energy, time):
    return fd.single_word(ring, index, energy, time)


def tick(time):
    return fd.time_word(time)


def running(**regs):
    model = Sorter()
    base = dict(WINDOW=100, DELAY=1000)
    base.update(regs)
    for name, value in base.items():
        assert model.write(fd.REG[name], value) == fd.OKAY
    assert model.write(fd.REG["CTRL"], fd.CTRL_RUN) == fd.OKAY
    return model


def finish(model):
    model.write(fd.REG["CTRL"], 0)
    assert model.write(fd.REG["CTRL"], fd.CTRL_FLUSH) == fd.OKAY
    model.flush_done()


def reached(model):
    return model.counters[fd.GC["WINDOW_SINGLES"]]


# -----------------------------------------------------------------------------
# Merge
# -----------------------------------------------------------------------------
def test_higher_index_waits_on_an_equal_time_of_a_lower_index():
    model = running()
    model.feed([[tick(1000)], [single(0, 1, 511, 1000)], [tick(5000)], [tick(5000)]])
    assert reached(model) == 0
    model.feed([[single(0, 2, 511, 1000)], [], [], []])
    assert reached(model) == 1


def test_lower_index_passes_an_equal_time_of_a_higher_index():
    model = running()
    model.feed([[single(0, 1, 511, 1000)], [tick(1000)], [tick(1000)], [tick(1000)]])
    assert reached(model) == 1


def test_an_input_that_has_sent_nothing_blocks():
    model = running()
    model.feed([[single(0, 1, 511, 10)], [tick(900)], [tick(900)], []])
    assert reached(model) == 0
    model.feed([[], [], [], [tick(9)]])
    assert reached(model) == 0
    model.feed([[], [], [], [tick(10)]])
    assert reached(model) == 1


def test_idle_marks_all_but_the_latest_input_and_drains():
    model = running(TIMEOUT=50)
    model.feed([[single(0, 1, 511, 100), tick(400)], [tick(300)],
                [single(0, 500, 511, 250), tick(700)], [tick(600)]])
    assert sorted(model.idle()) == [0, 1, 3]
    assert not model.heap
    assert model.status() >> fd.STATUS_QUIET_LSB == 0b1011
    assert model.sticky & fd.STICKY_TIMEOUT
    assert model.idle() == []


def test_late_time_word_is_dropped_uncounted():
    model = running(TIMEOUT=50)
    model.feed([[tick(100)], [tick(200)], [tick(300)], [tick(400)]])
    model.idle()
    model.feed([[tick(150), single(0, 1, 511, 160), single(0, 2, 511, 500)],
                [], [], []])
    assert model.counters[fd.input_counter(0, "LATE")] == 1
    assert model.counters[fd.input_counter(0, "TIME_WORDS")] == 2
    finish(model)
    assert reached(model) == 1


# -----------------------------------------------------------------------------
# Flush
# -----------------------------------------------------------------------------
def test_flush_closes_both_windows_and_unseeds():
    model = running(POLICY=fd.POLICY_ALL)
    model.feed([[single(0, 1, 511, 40), single(0, 2, 511, 1040)],
                [single(0, 300, 511, 1000)], [single(0, 600, 511, 1050)],
                [tick(1060)]])
    assert model.counters[fd.GC["PROMPT_GROUPS"]] == 1
    assert not model.empty()
    model.write(fd.REG["CTRL"], 0)
    assert model.write(fd.REG["CTRL"], fd.CTRL_COUNTER_CLEAR) == fd.SLVERR
    model.write(fd.REG["CTRL"], fd.CTRL_FLUSH)
    assert model.read(fd.REG["CTRL"]) == (fd.OKAY, fd.CTRL_FLUSH)
    assert model.write(fd.REG["CTRL"], fd.CTRL_RUN) == fd.SLVERR
    model.flush_done()
    assert model.counters[fd.GC["PROMPT_GROUPS"]] == 2
    assert model.counters[fd.GC["PROMPTS"]] == 3
    assert model.counters[fd.GC["DELAYED_GROUPS"]] == 2
    assert model.counters[fd.GC["DELAYEDS"]] == 2
    assert model.empty() and model.status() & fd.STATUS_EMPTY
    assert not any(port.seeded for port in model.ports)
    assert model.sticky & fd.STICKY_FLUSH_DONE


def test_flush_emits_what_one_input_holds_with_the_others_silent():
    for count, timeout in ((4, 0), (5, 0), (6, 65536)):
        model = Sorter()
        for name, value in dict(E_LOW=0, E_HIGH=1023, TIMEOUT=timeout).items():
            assert model.write(fd.REG[name], value) == fd.OKAY
        assert model.write(fd.REG["CTRL"], fd.CTRL_RUN) == fd.OKAY
        model.feed([[single(0, 1, 500, 1000 + 10 * k) for k in range(count)],
                    [], [], []])
        assert reached(model) == 0
        finish(model)
        assert reached(model) == count
        assert model.counters[fd.GC["PROMPT_GROUPS"]] == 1
        assert model.counters[fd.GC["PROMPT_OVERFLOWS"]] == int(count > 4)
        assert model.counters[fd.GC["DELAYED_GROUPS"]] == 1
        assert model.counters[fd.GC["DELAYED_LONE"]] == 1
        assert not model.prompt_out and not model.delayed_out
        assert model.status() == fd.STATUS_EMPTY
        assert model.read(fd.REG["CTRL"]) == (fd.OKAY, 0)
        assert model.sticky == fd.STICKY_FLUSH_DONE


# -----------------------------------------------------------------------------
# Time marks and wrap
# -----------------------------------------------------------------------------
def test_one_mark_per_changed_period_between_groups():
    model = running(MARK_SHIFT=10)
    words = [single(0, 1, 511, 100), single(0, 2, 511, 150),
             single(0, 3, 511, 900), single(0, 4, 511, 5000),
             single(0, 5, 511, 5010), tick(9000)]
    model.feed([words, [tick(9000)], [tick(9000)], [tick(9000)]])
    finish(model)
    kinds = [wd.field(w, wd.KIND) for w in model.prompt_out]
    assert kinds == [0, 1, 0]
    assert wd.field(model.prompt_out[1], wd.TIME) == 4 << 10
    assert model.counters[fd.GC["TIME_MARKS"]] == 1


def test_wrap_count_extends_mark_time():
    model = running(MARK_SHIFT=20)
    top = fd.TIME_MOD
    words = [single(0, 1, 511, top - (1 << 20) - 10), single(0, 2, 511, top - 20),
             single(0, 3, 511, 30), single(0, 4, 511, (1 << 20) + 5), tick(3 << 20)]
    model.feed([words] + [[tick(3 << 20)]] * 3)
    finish(model)
    marks = [wd.field(w, wd.TIME) for w in model.prompt_out
             if wd.field(w, wd.KIND) == 1]
    assert marks == [top - (1 << 20), top + (1 << 20)]
    pair = [w for w in model.prompt_out if wd.field(w, wd.KIND) == 0]
    assert len(pair) == 1
    assert wd.signed(wd.field(pair[0], wd.TOF), 10) == -50


# -----------------------------------------------------------------------------
# Policies
# -----------------------------------------------------------------------------
def delayed_group(policy, energies):
    model = running(POLICY=policy)
    words = [single(0, 1, 511, 0)]
    for k, energy in enumerate(energies):
        words.append(single(0, 100 + k, energy, 1000 + 20 * k))
    words.append(tick(9000))
    model.feed([words] + [[tick(9000)]] * 3)
    finish(model)
    return [wd.field(w, wd.INDEX_B) for w in model.delayed_out], model


def test_delayed_policy_is_judged_on_partners():
    assert delayed_group(fd.POLICY_ENERGY, [520, 540])[0] == [101]
    assert delayed_group(fd.POLICY_ENERGY, [530, 530])[0] == [100]
    assert delayed_group(fd.POLICY_ENERGY, [500, 560, 560])[0] == [101]
    assert delayed_group(fd.POLICY_DISCARD, [520, 540])[0] == []
    assert delayed_group(fd.POLICY_ALL, [520, 540])[0] == [100, 101]
    assert delayed_group(fd.POLICY_ALL, [520])[0] == [100]
    pairs, model = delayed_group(fd.POLICY_ALL, [520, 530, 540, 550])
    assert pairs == []
    assert model.counters[fd.GC["DELAYED_OVERFLOWS"]] == 1


def test_prompt_multiple_at_the_limit_and_past_it():
    for size, paired, overflow in ((4, 1, 0), (5, 0, 1)):
        model = running(POLICY=fd.POLICY_ALL)
        words = [single(0, 10 * k, 511, 100 + k) for k in range(size)]
        model.feed([words + [tick(9000)]] + [[tick(9000)]] * 3)
        finish(model)
        assert model.counters[fd.GC["PROMPT_MULT_PAIRED"]] == paired
        assert model.counters[fd.GC["PROMPT_OVERFLOWS"]] == overflow
        assert model.counters[fd.GC["PROMPTS"]] == 6 * paired
        assert model.counters[fd.GC["WINDOW_SINGLES"]] == size


def test_counter_saturates_and_sets_sticky():
    model = running(POLICY=fd.POLICY_ALL)
    model.deposit(fd.GC["WINDOW_SINGLES"], fd.COUNTER_MAX - 1)
    model.feed([[single(0, 1, 511, 100), single(0, 2, 511, 5000), tick(9000)]]
               + [[tick(9000)]] * 3)
    assert model.counters[fd.GC["WINDOW_SINGLES"]] == fd.COUNTER_MAX
    assert model.sticky & fd.STICKY_SATURATED


def test_mark_shift_write_reseeds_only_with_a_new_value():
    marks = []
    for value in (10, 11):
        model = running(MARK_SHIFT=10, TIMEOUT=50)
        model.feed([[single(0, 1, 511, 100), tick(9000)], [tick(9000)],
                    [tick(9000)], [tick(9100)]])
        model.idle()
        model.write(fd.REG["CTRL"], 0)
        assert model.empty()
        assert model.write(fd.REG["MARK_SHIFT"], value) == fd.OKAY
        model.write(fd.REG["CTRL"], fd.CTRL_RUN)
        model.feed([[], [], [], [single(0, 2, 511, 20000), tick(30000)]])
        finish(model)
        marks.append(model.counters[fd.GC["TIME_MARKS"]])
    assert marks == [1, 0]
