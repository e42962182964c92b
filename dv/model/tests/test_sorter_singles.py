# =============================================================================
# test_sorter_singles.py : singles generator, link faults and model speed
# =============================================================================
import time

import numpy as np

from ao_model.sorter import fields as fd
from ao_model.sorter import singles as sg
from ao_model.sorter.model import Sorter


def unpack(stream):
    return [fd.unpack_single(word) for word in stream]


def test_streams_are_time_ordered_by_sector_with_a_common_end():
    rng = np.random.default_rng(3)
    record, streams, end = sg.acquisition(rng, singles=6000, heartbeat=2000,
                                          rate=40e6)
    assert len(streams) == 4
    total = 0
    for n, stream in enumerate(streams):
        fields = unpack(stream)
        times = [f[4] for f in fields]
        assert all(fd.d27(b, a) >= 0 for a, b in zip(times, times[1:]))
        assert fields[-1][0] == fd.KIND_TIME and times[-1] == end & fd.TIME_MASK
        singles = [f for f in fields if f[0] == fd.KIND_SINGLE]
        assert all(f[2] * 4 // 1024 == n for f in singles)
        assert any(f[0] == fd.KIND_TIME for f in fields[:-1])
        gaps = [b - a for a, b in zip(times, times[1:])]
        assert max(gaps) <= 2000
        total += len(singles)
    assert total == len(record["time"])


def test_rate_energy_and_pair_timing():
    rng = np.random.default_rng(4)
    record = sg.generate(rng, singles=40000)
    span_s = (record["time"][-1] - record["time"][0]) * sg.PS_PER_UNIT * 1e-12
    assert abs(len(record["time"]) / span_s / 150e6 - 1.0) < 0.05
    energy = record["energy"]
    peak = np.histogram(energy, bins=np.arange(0, 1025, 32))
    assert 480 <= peak[1][np.argmax(peak[0])] <= 520
    ids = record["annihilation"]
    order = np.argsort(ids, kind="stable")
    same = ids[order][1:] == ids[order][:-1]
    same &= ids[order][1:] >= 0
    dt = (record["time"][order][1:] - record["time"][order][:-1])[same]
    assert len(dt) > 1000
    # photons of one annihilation within 4.7 ns of each other
    assert np.all(np.abs(dt) < 301)


def test_every_injected_word_is_rejected_in_its_class_and_changes_nothing():
    rng = np.random.default_rng(5)
    regs = dict(Sorter().reg)
    regs["RING_COUNT"] = 120
    _, streams, _ = sg.acquisition(rng, singles=3000, ring_count=120,
                                   energy_window=(regs["E_LOW"], regs["E_HIGH"]))
    clean = Sorter()
    faulted = Sorter()
    injected = []
    for model in (clean, faulted):
        model.write(fd.REG["RING_COUNT"], 120)
        model.write(fd.REG["POLICY"], fd.POLICY_ENERGY)
        model.write(fd.REG["CTRL"], fd.CTRL_RUN)
    for stream in streams:
        words, counts = sg.inject(rng, stream, 0.05, regs)
        injected.append((words, counts))
    clean.feed(streams)
    faulted.feed([words for words, _ in injected])
    for model in (clean, faulted):
        model.write(fd.REG["CTRL"], 0)
        model.write(fd.REG["CTRL"], fd.CTRL_FLUSH)
    assert faulted.prompt_out == clean.prompt_out
    assert faulted.delayed_out == clean.delayed_out
    for n, (_, counts) in enumerate(injected):
        for kind, count in counts.items():
            assert count >= 0.05 * clean.counters[fd.input_counter(n, "SINGLES")]
            assert faulted.counters[fd.input_counter(n, kind)] == count
            assert clean.counters[fd.input_counter(n, kind)] == 0
        assert faulted.counters[fd.input_counter(n, "RESYNCS")] == 0
    assert faulted.counters[fd.GLOBAL_BASE:] == clean.counters[fd.GLOBAL_BASE:]


def test_two_hundred_thousand_singles_well_under_a_minute():
    started = time.time()
    rng = np.random.default_rng(6)
    _, streams, _ = sg.acquisition(rng, singles=200000)
    model = Sorter()
    model.write(fd.REG["POLICY"], fd.POLICY_ALL)
    model.write(fd.REG["MARK_SHIFT"], 16)
    model.write(fd.REG["CTRL"], fd.CTRL_RUN)
    model.feed(streams)
    model.write(fd.REG["CTRL"], 0)
    model.write(fd.REG["CTRL"], fd.CTRL_FLUSH)
    assert model.counters[fd.GC["WINDOW_SINGLES"]] > 150000
    assert time.time() - started < 40.0
