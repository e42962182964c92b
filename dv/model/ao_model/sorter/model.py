# =============================================================================
# model.py : coincidence sorter transaction model
# =============================================================================
import heapq
from collections import deque

from .. import words as wd
from . import fields as fd

# Element tuple indices
E_U, E_INPUT, E_SEQ, E_KIND, E_RING, E_INDEX, E_ENERGY, E_TIME = range(8)

KIND_SINGLE = 0
KIND_TIME = 1

OPEN = "open"


class ModelError(Exception):
    """The case asked for something whose outcome depends on cycles."""


# -----------------------------------------------------------------------------
# Input screen
# -----------------------------------------------------------------------------
class Input:
    def __init__(self, index):
        self.index = index
        self.unseed()
        self.quiet = False

    def unseed(self):
        self.seeded = False
        self.time = 0
        self.run = 0


# -----------------------------------------------------------------------------
# Groups
# -----------------------------------------------------------------------------
class Group:
    __slots__ = ("opener", "members", "count", "limit")

    def __init__(self, opener, limit):
        self.opener = opener
        self.members = [opener]
        self.count = 1
        self.limit = limit

    def add(self, element):
        self.count += 1
        if len(self.members) < self.limit:
            self.members.append(element)

    @property
    def overflow(self):
        return self.count > self.limit


class Sorter:
    def __init__(self, inputs=4, mult_max=4, opener_depth=32):
        assert inputs in (2, 4, 8)
        assert 2 <= mult_max <= 15
        assert 4 <= opener_depth <= 255
        self.inputs = inputs
        self.mult_max = mult_max
        self.opener_depth = opener_depth
        self.prompt_out = []
        self.delayed_out = []
        self.reset()

    # -------------------------------------------------------------------------
    # Reset and flush
    # -------------------------------------------------------------------------
    def reset(self):
        self.reg = {name: reset for name, (_, _, reset) in fd.CONFIG.items()}
        self.run = False
        self.flush_pending = False
        self.sticky = 0
        self.irq_enable = 0
        self.counters = [0] * fd.COUNTER_END
        self.latch = None
        self.seq = [0, 0]
        self.ports = [Input(n) for n in range(self.inputs)]
        self.mark_seeded = False
        self.mark_shift = 0
        self.mark_index = 0
        self.max_queue = 0
        self._clear_stream()

    def _clear_stream(self):
        self.heap = []
        self.serial = 0
        self.last_key = [None] * self.inputs
        self.last_ut = [None] * self.inputs
        self.emitted = None
        self.first_ut = None
        self.wrap = 0
        self.prev_time = None
        self.group = None
        self.queue = deque()
        self.mark_seeded = False

    def empty(self):
        """Nothing held in the merge, the windows or the opener queue."""
        return not self.heap and self.group is None and not self.queue

    def flush(self):
        """Everything taken goes out, then END closes every window."""
        for port in self.ports:
            port.unseed()
            port.quiet = False
        while self.heap:
            self._emit(heapq.heappop(self.heap)[3])
        if self.group is not None:
            self._close_prompt()
        while self.queue:
            self._close_delayed(self.queue.popleft())
        self._clear_stream()
        self.flush_pending = True

    def flush_done(self):
        """The case has seen FLUSH end."""
        if self.flush_pending:
            self.flush_pending = False
            self.sticky |= fd.STICKY_FLUSH_DONE

    # -------------------------------------------------------------------------
    # Counters
    # -------------------------------------------------------------------------
    def count(self, k, amount=1):
        value = self.counters[k]
        if value < fd.COUNTER_MAX:
            value = min(value + amount, fd.COUNTER_MAX)
            self.counters[k] = value
            if value == fd.COUNTER_MAX:
                self.sticky |= fd.STICKY_SATURATED

    def input_count(self, n, name):
        self.count(fd.INPUT_STRIDE * n + fd.IC[name])

    def deposit(self, k, value):
        self.counters[k] = value & fd.COUNTER_MAX

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    def limit_ok(self):
        window = self.reg["WINDOW"]
        delay = self.reg["DELAY"]
        return window < delay <= (self.opener_depth - 2) * window

    def hw_config(self):
        return self.inputs | (self.mult_max << 4) | (self.opener_depth << 8)

    def status(self):
        value = 0
        if self.empty() and not self.flush_pending:
            value |= fd.STATUS_EMPTY
        if self.flush_pending:
            value |= fd.STATUS_FLUSHING
        for port in self.ports:
            if port.quiet:
                value |= 1 << (fd.STATUS_QUIET_LSB + port.index)
        return value

    def refuse(self):
        self.sticky |= fd.STICKY_CONFIG_ERROR
        return fd.SLVERR

    @staticmethod
    def strobe_mask(strobe):
        """Bit mask of the bytes whose strobe is set."""
        return sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1)

    def write(self, addr, data, strobe=0xF):
        """A byte whose strobe is low keeps its value, and its write-one bits
        are written as zero."""
        addr &= 0xFFC
        mask = self.strobe_mask(strobe)
        data &= mask
        if addr == fd.REG["CTRL"]:
            if not mask & 0xFF:
                data = int(self.run)
            return self._write_ctrl(data)
        if addr == fd.REG["STICKY"]:
            self.sticky &= ~data & 0x1F
            return fd.OKAY
        if addr == fd.REG["IRQ_ENABLE"]:
            self.irq_enable = (self.irq_enable & ~mask | data) & 0x1F
            return fd.OKAY
        if addr in fd.CONFIG_BY_OFFSET:
            name = fd.CONFIG_BY_OFFSET[addr]
            value = (self.reg[name] & ~mask | data) & ((1 << fd.CONFIG[name][1]) - 1)
            if self.run or self.flush_pending or not self.empty():
                return self.refuse()
            if name == "POLICY" and value == 3:
                return self.refuse()
            self.reg[name] = value
            if name == "MARK_SHIFT" and value != self.mark_shift:
                self.mark_seeded = False
            return fd.OKAY
        if addr in (fd.REG["ID"], fd.REG["VERSION"], fd.REG["HW_CONFIG"],
                    fd.REG["STATUS"]):
            return fd.OKAY
        if self._counter_address(addr) is not None:
            return fd.OKAY
        return self.refuse()

    def _write_ctrl(self, data):
        run = bool(data & fd.CTRL_RUN)
        flush = bool(data & fd.CTRL_FLUSH)
        clear = bool(data & fd.CTRL_COUNTER_CLEAR)
        if flush and (run or self.run):
            return self.refuse()
        if clear and (run or self.run or self.flush_pending or not self.empty()):
            return self.refuse()
        if run and (self.flush_pending or (not self.run and not self.limit_ok())):
            return self.refuse()
        self.run = run
        if clear:
            self.counters = [0] * fd.COUNTER_END
            self.latch = None
        if flush:
            self.flush()
        return fd.OKAY

    def _counter_address(self, addr):
        if addr < fd.COUNTER_BASE:
            return None
        k, high = divmod(addr - fd.COUNTER_BASE, 8)
        if not fd.counter_mapped(k, self.inputs):
            return None
        return k, high == 4

    def read(self, addr):
        addr &= 0xFFC
        value = None
        if addr == fd.REG["ID"]:
            value = fd.ID_VALUE
        elif addr == fd.REG["VERSION"]:
            value = fd.VERSION_VALUE
        elif addr == fd.REG["HW_CONFIG"]:
            value = self.hw_config()
        elif addr == fd.REG["CTRL"]:
            value = int(self.run) | (fd.CTRL_FLUSH if self.flush_pending else 0)
        elif addr == fd.REG["STATUS"]:
            value = self.status()
        elif addr == fd.REG["STICKY"]:
            value = self.sticky
        elif addr == fd.REG["IRQ_ENABLE"]:
            value = self.irq_enable
        elif addr in fd.CONFIG_BY_OFFSET:
            value = self.reg[fd.CONFIG_BY_OFFSET[addr]]
        else:
            slot = self._counter_address(addr)
            if slot is None:
                return fd.SLVERR, 0
            k, high = slot
            if high:
                if self.latch is not None and self.latch[0] == k:
                    value = self.latch[1]
                else:
                    value = self.counters[k] >> 32
            else:
                value = self.counters[k] & 0xFFFFFFFF
                self.latch = (k, self.counters[k] >> 32)
        return fd.OKAY, value

    def irq(self):
        return bool(self.sticky & self.irq_enable)

    # -------------------------------------------------------------------------
    # Input screen
    # -------------------------------------------------------------------------
    def screen(self, n, word):
        """Checks of one word taken by input n; the element or None."""
        port = self.ports[n]
        if not fd.single_crc_ok(word):
            self.input_count(n, "CRC")
            return None
        kind = word >> 62
        if kind >= 2:
            self.input_count(n, "KIND")
            return None
        ring = (word >> 55) & 0x7F
        index = (word >> 45) & 0x3FF
        energy = (word >> 35) & 0x3FF
        time = (word >> 8) & fd.TIME_MASK
        reg = self.reg
        if kind == KIND_SINGLE and (ring >= reg["RING_COUNT"]
                                    or index >= reg["CRYSTALS_PER_RING"]):
            self.input_count(n, "RANGE")
            return None
        if port.seeded:
            step = fd.d27(time, port.time)
            if step < 0 or step > reg["JUMP_MAX"]:
                self.input_count(n, "ORDER")
                port.run += 1
                if reg["RESYNC_LENGTH"] and port.run == reg["RESYNC_LENGTH"]:
                    port.time = time
                    port.run = 0
                    self.input_count(n, "RESYNCS")
                return None
        port.seeded = True
        port.time = time
        port.run = 0
        if kind == KIND_SINGLE and (energy < reg["E_LOW"] or energy > reg["E_HIGH"]):
            self.input_count(n, "ENERGY")
            return None
        if kind == KIND_SINGLE:
            self.input_count(n, "SINGLES")
        else:
            self.input_count(n, "TIME_WORDS")
        return (kind, ring, index, energy, time)

    # -------------------------------------------------------------------------
    # Merge
    # -------------------------------------------------------------------------
    def feed(self, streams):
        """One segment: every input takes all its words, then the merge
        emits what it can without any timeout."""
        senders = [n for n, words in enumerate(streams) if words]
        resuming = [n for n in senders if self.ports[n].quiet]
        if resuming and (len(senders) != 1 or self.heap):
            raise ModelError("a quiet input resumes beside other traffic or "
                             "before the merge has drained")
        for n, words in enumerate(streams):
            for word in words:
                screened = self.screen(n, word)
                if screened is not None:
                    self._deliver(n, screened)
        self._advance()

    def _deliver(self, n, screened):
        kind, ring, index, energy, time = screened
        port = self.ports[n]
        if self.last_ut[n] is not None:
            ref_u, ref_t = self.last_ut[n]
        elif self.emitted is not None:
            ref_u, ref_t = self.emitted[0], self.emitted[3]
        elif self.first_ut is not None:
            ref_u, ref_t = self.first_ut
        else:
            ref_u, ref_t = time, time
            self.first_ut = (time, time)
        u = ref_u + fd.d27(time, ref_t)
        self.last_ut[n] = (u, time)
        self.serial += 1
        key = (u, n, self.serial)
        was_quiet = port.quiet
        port.quiet = False
        if self.emitted is not None and key < self.emitted[:3]:
            if not was_quiet and self.last_key[n] is not None \
                    and key < self.last_key[n]:
                raise ModelError("input %d stepped back in time" % n)
            if kind == KIND_SINGLE:
                self.input_count(n, "LATE")
                self.sticky |= fd.STICKY_LATE
            return
        if self.last_key[n] is not None and key < self.last_key[n]:
            raise ModelError("input %d stepped back in time" % n)
        self.last_key[n] = key
        element = (u, n, self.serial, kind, ring, index, energy, time)
        heapq.heappush(self.heap, (u, n, self.serial, element))

    def _bound(self):
        bound = None
        for n, port in enumerate(self.ports):
            if port.quiet:
                continue
            key = self.last_key[n]
            if key is None:
                return None
            if bound is None or key < bound:
                bound = key
        return bound if bound is not None else (float("inf"),)

    def _advance(self):
        bound = self._bound()
        if bound is None:
            return
        heap = self.heap
        while heap and heap[0][:3] <= bound:
            self._emit(heapq.heappop(heap)[3])

    def idle(self):
        """RUN stays one with nothing fed until every input that the merge
        waits on has timed out. Returns the inputs marked quiet."""
        if not self.run:
            raise ModelError("idle with RUN zero")
        if self.reg["TIMEOUT"] == 0:
            raise ModelError("idle with timeouts off")
        marked = []
        while self.heap:
            waiting = None
            for n, port in enumerate(self.ports):
                if port.quiet:
                    continue
                key = self.last_key[n]
                if key is None:
                    waiting = n
                    break
                if waiting is None or key < self.last_key[waiting]:
                    waiting = n
            self.ports[waiting].quiet = True
            self.input_count(waiting, "TIMEOUTS")
            self.sticky |= fd.STICKY_TIMEOUT
            marked.append(waiting)
            self._advance()
        return marked

    # -------------------------------------------------------------------------
    # Windows
    # -------------------------------------------------------------------------
    def _emit(self, element):
        time = element[E_TIME]
        if self.prev_time is not None and time < self.prev_time:
            self.wrap += 1
        self.prev_time = time
        time48 = ((self.wrap << fd.TIME_BITS) | time) & fd.TIME48_MASK
        self.emitted = element
        u = element[E_U]
        single = element[E_KIND] == KIND_SINGLE
        window = self.reg["WINDOW"]

        # prompt window
        if self.group is not None and u - self.group.opener[E_U] > window:
            self._close_prompt()
        if single:
            self.count(fd.GC["WINDOW_SINGLES"])
            if self.group is not None:
                self.group.add(element)
            else:
                self._open(element, time48)

        # delayed window
        delay = self.reg["DELAY"]
        queue = self.queue
        while queue and u - queue[0].opener[E_U] > delay + window:
            self._close_delayed(queue.popleft())
        if single and queue and u - queue[0].opener[E_U] >= delay:
            queue[0].add(element)

    def _open(self, element, time48):
        shift = self.reg["MARK_SHIFT"]
        if shift:
            index = time48 >> shift
            if not self.mark_seeded:
                self.mark_seeded = True
                self.mark_shift = shift
            elif index != self.mark_index:
                self._write_prompt(wd.time_marker((index << shift) & fd.TIME48_MASK))
                self.count(fd.GC["TIME_MARKS"])
            self.mark_index = index
        self.group = Group(element, self.mult_max)
        self.queue.append(Group(element, self.mult_max))
        self.max_queue = max(self.max_queue, len(self.queue))

    def _close_prompt(self):
        group = self.group
        self.group = None
        base = fd.PROMPT_BLOCK
        self.count(base + fd.BLOCK["GROUPS"])
        members = group.members
        if group.overflow:
            self.count(base + fd.BLOCK["OVERFLOWS"])
            return
        if group.count == 1:
            self.count(base + fd.BLOCK["LONE"])
            return
        if group.count == 2:
            pairs = [(0, 1)]
        else:
            policy = self.reg["POLICY"]
            if policy == fd.POLICY_DISCARD:
                self.count(base + fd.BLOCK["MULT_DISCARD"])
                return
            self.count(base + fd.BLOCK["MULT_PAIRED"])
            if policy == fd.POLICY_ALL:
                pairs = [(i, j) for i in range(len(members))
                         for j in range(i + 1, len(members))]
            else:
                first = best_energy(members, range(len(members)))
                second = best_energy(members, [k for k in range(len(members))
                                               if k != first])
                pairs = [(min(first, second), max(first, second))]
        for i, j in pairs:
            self._pair(members[i], members[j], 0, base, self._write_prompt)

    def _close_delayed(self, group):
        base = fd.DELAYED_BLOCK
        self.count(base + fd.BLOCK["GROUPS"])
        opener = group.opener
        partners = group.members[1:]
        found = group.count - 1
        if group.overflow:
            self.count(base + fd.BLOCK["OVERFLOWS"])
            return
        if found == 0:
            self.count(base + fd.BLOCK["LONE"])
            return
        if found == 1:
            chosen = partners
        else:
            policy = self.reg["POLICY"]
            if policy == fd.POLICY_DISCARD:
                self.count(base + fd.BLOCK["MULT_DISCARD"])
                return
            self.count(base + fd.BLOCK["MULT_PAIRED"])
            if policy == fd.POLICY_ALL:
                chosen = partners
            else:
                chosen = [partners[best_energy(partners, range(len(partners)))]]
        for partner in chosen:
            self._pair(opener, partner, self.reg["DELAY"], base,
                       self._write_delayed)

    # -------------------------------------------------------------------------
    # Pairs and words
    # -------------------------------------------------------------------------
    def _pair(self, first, second, delay, base, write):
        """first is the earlier member; second is shifted back by delay."""
        reg = self.reg
        apart = abs(first[E_INDEX] - second[E_INDEX])
        apart = min(apart, reg["CRYSTALS_PER_RING"] - apart)
        if apart < reg["NEAR_MIN"] or \
                abs(first[E_RING] - second[E_RING]) > reg["RING_DIFF_MAX"]:
            self.count(base + fd.BLOCK["GEOMETRY"])
            return
        u_first = first[E_U]
        u_second = second[E_U] - delay
        if (second[E_RING], second[E_INDEX]) < (first[E_RING], first[E_INDEX]):
            a, b, u_a, u_b = second, first, u_second, u_first
        else:
            a, b, u_a, u_b = first, second, u_first, u_second
        dt = u_a - u_b
        tof = (dt * reg["TOF_RECIP"] + (1 << 15)) >> 16
        if tof < -512 or tof > 511:
            self.count(base + fd.BLOCK["TOF"])
            return
        word = wd.event_word(a[E_RING], a[E_INDEX], b[E_RING], b[E_INDEX], tof,
                             reg["MULT"], reg["ADD"], reg["GATE"])
        write(word)
        self.count(base + fd.BLOCK["WORDS"])

    def _write_prompt(self, word):
        self.prompt_out.append(fd.seal_event(word, self.seq[0]))
        self.seq[0] = (self.seq[0] + 1) & 0xFF

    def _write_delayed(self, word):
        self.delayed_out.append(fd.seal_event(word, self.seq[1]))
        self.seq[1] = (self.seq[1] + 1) & 0xFF


def best_energy(members, candidates):
    """Highest energy among candidates, the earliest winning a tie."""
    best = None
    for k in candidates:
        if best is None or members[k][E_ENERGY] > members[best][E_ENERGY]:
            best = k
    return best
