# =============================================================================
# test_sorter_tree.py : node rules of the merge against the model's order
# =============================================================================
from collections import deque

import numpy as np
import pytest

from ao_model.sorter import fields as fd
from ao_model.sorter.model import E_INPUT, E_TIME, Sorter


class Node:
    """Two-way node with the rules of the merge, on 27-bit times."""

    def __init__(self, low, high):
        self.sides = (low, high)
        self.fifo = (deque(), deque())
        self.last = [None, None]
        self.out = deque()

    def key_less(self, a, b):
        step = fd.d27(a[0], b[0])
        return step < 0 or (step == 0 and a[1] < b[1])

    def step(self):
        low, high = self.fifo
        if low and high:
            side = 0 if self.key_less(low[0], high[0]) else 1
        elif low and self.last[1] is not None and fd.d27(low[0][0], self.last[1]) <= 0:
            side = 0
        elif high and self.last[0] is not None and fd.d27(high[0][0], self.last[0]) < 0:
            side = 1
        else:
            return False
        element = self.fifo[side].popleft()
        self.last[side] = element[0]
        self.out.append(element)
        return True


def tree_merge(streams, rng, rate):
    """Elements of every input through a tree of nodes, each input
    delivering on random cycles. Returns what the root emitted."""
    count = len(streams)
    pending = [deque(s) for s in streams]
    leaves = [Node(2 * k, 2 * k + 1) for k in range(count // 2)]
    levels = [leaves]
    while len(levels[-1]) > 1:
        below = levels[-1]
        levels.append([Node(None, None) for _ in range(len(below) // 2)])
    emitted = []
    idle = 0
    while idle < 50:
        moved = False
        for n in range(count):
            if pending[n] and rng.uniform() < rate:
                leaves[n // 2].fifo[n % 2].append(pending[n].popleft())
                moved = True
        for depth in range(len(levels) - 1, -1, -1):
            for k, node in enumerate(levels[depth]):
                if node.step():
                    moved = True
                    if depth + 1 < len(levels):
                        levels[depth + 1][k // 2].fifo[k % 2].append(node.out.popleft())
                    else:
                        emitted.append(node.out.popleft())
        idle = 0 if moved or any(pending) else idle + 1
    return emitted


def random_streams(rng, inputs, count, start):
    streams = []
    for n in range(inputs):
        times = np.sort(rng.integers(0, 400, count)) + start
        streams.append([(int(t) & fd.TIME_MASK, n) for t in times])
    return streams


def model_order(streams):
    model = Sorter(len(streams))
    model.write(fd.REG["CTRL"], fd.CTRL_RUN)
    seen = []
    model._emit = lambda element: seen.append((element[E_TIME], element[E_INPUT]))
    words = [[fd.time_word(t) for t, _ in s] for s in streams]
    model.feed(words)
    return seen


@pytest.mark.parametrize("inputs", [2, 4, 8])
@pytest.mark.parametrize("start", [0, fd.TIME_MOD - 200])
def test_tree_emits_the_model_order_whatever_the_arrival_cycles(inputs, start):
    rng = np.random.default_rng(inputs + start)
    for trial in range(20):
        streams = random_streams(rng, inputs, 30, start)
        expected = model_order(streams)
        for rate in (0.2, 0.7, 1.0):
            assert tree_merge(streams, rng, rate) == expected
