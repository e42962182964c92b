# =============================================================================
# test_sorter_model.py : sorter screen, merge, windows and pairs
# =============================================================================
import pytest

from ao_model import words as wd
from ao_model.sorter import fields as fd
from ao_model.sorter.model import ModelError, Sorter


def bitwise_crc(value, top, bottom):
    crc = 0xFF
    for bit in range(top, bottom - 1, -1):
        feedback = ((crc >> 7) & 1) ^ ((value >> bit) & 1)
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= 0x07
    return crc


def single(ring, index, energy, time):
    return fd.single_word(ring, index, energy, time)


def tick(time):
    return fd.time_word(time)


def running(**regs):
    model = Sorter()
    for name, value in regs.items():
        assert model.write(fd.REG[name], value) == fd.OKAY
    assert model.write(fd.REG["CTRL"], fd.CTRL_RUN) == fd.OKAY
    return model


def finish(model):
    model.write(fd.REG["CTRL"], 0)
    assert model.write(fd.REG["CTRL"], fd.CTRL_FLUSH) == fd.OKAY
    model.flush_done()


def event_fields(word):
    return (wd.field(word, wd.RING_A), wd.field(word, wd.INDEX_A),
            wd.field(word, wd.RING_B), wd.field(word, wd.INDEX_B),
            wd.signed(wd.field(word, wd.TOF), 10))


# -----------------------------------------------------------------------------
# Words
# -----------------------------------------------------------------------------
def test_single_crc_is_the_kernel_crc_over_bits_63_to_8():
    for word in (0, (1 << 64) - 1, 0x0123456789ABCDEF, 1 << 63, 1 << 8):
        assert fd.single_crc(word) == bitwise_crc(word, 63, 8)


def test_event_crc_matches_the_kernel_word_crc():
    word = wd.event_word(3, 100, 5, 900, -7, 1 << 20, 12, 2)
    assert fd.seal_event(word, 17) == wd.with_seq(word, 17)


def test_signed_time_difference_wraps():
    assert fd.d27(5, fd.TIME_MOD - 5) == 10
    assert fd.d27(fd.TIME_MOD - 5, 5) == -10
    assert fd.d27(fd.TIME_HALF, 0) == -fd.TIME_HALF


# -----------------------------------------------------------------------------
# Screen
# -----------------------------------------------------------------------------
def test_screen_classes_in_order():
    model = running(RING_COUNT=100, CRYSTALS_PER_RING=1000)
    bad_crc = single(1, 1, 511, 10) ^ (1 << 30)
    reserved = fd.single_word(120, 1, 511, 10, kind=2)
    out_of_range = single(100, 1, 0, 10)
    words = [single(1, 1, 511, 1000), bad_crc, reserved, out_of_range,
             single(1, 2, 511, 900), single(1, 3, 100, 1001), tick(1002)]
    for word in words:
        model.screen(0, word)
    counts = {name: model.counters[fd.input_counter(0, name)]
              for name in fd.INPUT_COUNTERS}
    assert counts["CRC"] == counts["KIND"] == counts["RANGE"] == 1
    assert counts["ORDER"] == counts["ENERGY"] == 1
    assert counts["SINGLES"] == counts["TIME_WORDS"] == 1
    assert model.ports[0].time == 1002


def test_resync_after_a_run_of_order_failures():
    model = running(RESYNC_LENGTH=3, JUMP_MAX=1000)
    model.screen(0, single(1, 1, 511, 100))
    for k in range(3):
        assert model.screen(0, single(1, 1, 511, 50000 + k)) is None
    assert model.counters[fd.input_counter(0, "RESYNCS")] == 1
    assert model.ports[0].time == 50002
    assert model.screen(0, single(1, 1, 511, 50003)) is not None


def test_rejected_words_neither_extend_nor_end_a_run():
    model = running(RESYNC_LENGTH=2, JUMP_MAX=1000)
    model.screen(0, single(1, 1, 511, 100))
    model.screen(0, single(1, 1, 511, 9000))
    model.screen(0, single(1, 1, 511, 100) ^ 1)
    model.screen(0, single(1, 1, 511, 9001))
    assert model.counters[fd.input_counter(0, "RESYNCS")] == 1


# -----------------------------------------------------------------------------
# Merge and windows
# -----------------------------------------------------------------------------
def test_equal_times_merge_in_input_order_whatever_the_feed_split():
    orders = []
    for split in (False, True):
        model = running(POLICY=fd.POLICY_ALL)
        a = [single(0, 10 * n, 500 + n, 1000) for n in range(4)]
        if split:
            model.feed([[tick(1000)], [a[1]], [a[2]], [a[3]]])
            model.feed([[a[0], tick(2000)], [tick(2000)], [tick(2000)],
                        [tick(2000)]])
        else:
            model.feed([[a[0], tick(2000)], [a[1], tick(2000)],
                        [a[2], tick(2000)], [a[3], tick(2000)]])
        finish(model)
        orders.append(model.prompt_out)
    assert orders[0] == orders[1]
    assert len(orders[0]) == 6
    assert event_fields(orders[0][0])[:4] == (0, 0, 0, 10)


def test_window_edge_joins_and_one_past_closes():
    model = running(WINDOW=100, DELAY=1000)
    model.feed([[single(0, 0, 511, 5000), single(0, 1, 511, 5100),
                 single(0, 2, 511, 5201), single(0, 3, 511, 5301),
                 tick(9000)]] + [[tick(9000)]] * 3)
    finish(model)
    assert model.counters[fd.GC["PROMPT_GROUPS"]] == 2
    assert model.counters[fd.GC["PROMPTS"]] == 2


def test_delayed_interval_ends_are_partners():
    model = running(WINDOW=100, DELAY=1000)
    stream = [single(0, 0, 511, 0), single(0, 500, 511, 999),
              single(0, 501, 511, 1000), single(0, 600, 511, 1101),
              single(0, 700, 511, 2201), single(0, 800, 511, 2302),
              tick(9000)]
    model.feed([stream] + [[tick(9000)]] * 3)
    finish(model)
    # Openers 0, 999, 1101, 2201 and 2302; 1000 is the first partner of 0
    # and 2201 the last of 1101, while 999 is one short of the interval.
    assert model.counters[fd.GC["DELAYED_GROUPS"]] == 5
    assert [event_fields(w)[:4] for w in model.delayed_out] == \
        [(0, 0, 0, 501), (0, 600, 0, 700)]


def test_tof_bin_rounds_half_up_and_is_positive_towards_b():
    model = running(TOF_RECIP=0x8000, WINDOW=100, DELAY=1000)
    model.feed([[single(0, 5, 511, 1001), tick(5000)],
                [single(0, 300, 511, 1000), tick(5000)],
                [tick(5000)], [tick(5000)]])
    finish(model)
    # A = (0, 5) later by 1 unit, dt = +1, bin = floor((0x8000 + 0x8000) / 2^16)
    assert event_fields(model.prompt_out[0]) == (0, 5, 0, 300, 1)


def test_energy_policy_takes_the_two_best_earliest_on_ties():
    model = running(POLICY=fd.POLICY_ENERGY, WINDOW=100, DELAY=1000)
    model.feed([[single(0, 10, 500, 1000), single(0, 11, 520, 1001),
                 single(0, 12, 520, 1002), single(0, 13, 400, 1003),
                 tick(5000)]] + [[tick(5000)]] * 3)
    finish(model)
    assert [event_fields(w)[:4] for w in model.prompt_out] == [(0, 11, 0, 12)]
    assert model.counters[fd.GC["PROMPT_MULT_PAIRED"]] == 1


def test_quiet_input_resumes_late_after_idle():
    model = running(TIMEOUT=100, WINDOW=100, DELAY=1000)
    model.feed([[single(0, 1, 511, 100)], [single(0, 300, 511, 200), tick(900)],
                [tick(1000)], [tick(1100)]])
    assert model.idle() == [0, 1, 2]
    model.feed([[single(0, 2, 511, 150), single(0, 3, 511, 2000)], [], [], []])
    assert model.counters[fd.input_counter(0, "LATE")] == 1
    with pytest.raises(ModelError):
        model.feed([[], [single(0, 4, 511, 3000)], [tick(3000)], []])
    finish(model)


def test_refused_writes():
    model = Sorter()
    assert model.write(fd.REG["POLICY"], 3) == fd.SLVERR
    assert model.sticky & fd.STICKY_CONFIG_ERROR
    assert model.write(fd.REG["CTRL"], fd.CTRL_RUN | fd.CTRL_FLUSH) == fd.SLVERR
    assert model.write(fd.REG["DELAY"], 301) == fd.OKAY
    assert model.write(fd.REG["CTRL"], fd.CTRL_RUN) == fd.SLVERR
    assert model.write(fd.REG["DELAY"], 30 * 301) == fd.OKAY
    assert model.write(fd.REG["CTRL"], fd.CTRL_RUN) == fd.OKAY
    assert model.write(fd.REG["WINDOW"], 10) == fd.SLVERR
    assert model.read(0x01C) == (fd.SLVERR, 0)
    assert model.read(0x400 + 8 * 64) == (fd.SLVERR, 0)
    assert model.write(0x400, 5) == fd.OKAY


def test_byte_strobes():
    model = Sorter()
    assert model.write(fd.REG["JUMP_MAX"], 0xFFAABBCC, strobe=0x2) == fd.OKAY
    assert model.reg["JUMP_MAX"] == 0x10BB00
    assert model.write(fd.REG["JUMP_MAX"], 0xFFAABBCC, strobe=0x8) == fd.OKAY
    assert model.reg["JUMP_MAX"] == 0x310BB00
    assert model.write(fd.REG["POLICY"], 3, strobe=0xE) == fd.OKAY
    assert model.reg["POLICY"] == 0
    model.sticky = fd.STICKY_FLUSH_DONE
    assert model.write(fd.REG["STICKY"], 0xFF, strobe=0x2) == fd.OKAY
    assert model.sticky == fd.STICKY_FLUSH_DONE
    assert model.write(fd.REG["DELAY"], 1000) == fd.OKAY
    assert model.write(fd.REG["CTRL"], fd.CTRL_RUN, strobe=0xE) == fd.OKAY
    assert not model.run
    assert model.write(fd.REG["CTRL"], fd.CTRL_RUN) == fd.OKAY
    assert model.write(fd.REG["CTRL"], fd.CTRL_FLUSH, strobe=0x0) == fd.OKAY
    assert model.run and not model.flush_pending


def test_counter_high_word_latch():
    model = Sorter()
    model.deposit(3, 0x1_FFFF_FFFF)
    assert model.read(0x400 + 24) == (fd.OKAY, 0xFFFFFFFF)
    model.counters[3] += 1
    assert model.read(0x400 + 28) == (fd.OKAY, 1)
    assert model.read(0x400 + 24) == (fd.OKAY, 0)
    assert model.read(0x400 + 28) == (fd.OKAY, 2)


def test_address_bits_1_0_are_ignored():
    model = Sorter()
    assert model.read(0x002) == (fd.OKAY, fd.ID_VALUE)
    assert model.write(0x023, 0x55) == fd.OKAY
    assert model.reg["WINDOW"] == 0x55
    assert model.read(0x01D) == (fd.SLVERR, 0)
