# =============================================================================
# model.py : motion corrector transaction model
# =============================================================================
from collections import deque

import numpy as np

from .. import words as wd
from . import fields as fd
from . import numerics as nm

IDENTITY_QUATERNION = (1 << nm.QUAT_FRAC, 0, 0, 0)


class ModelError(Exception):
    """The case asked for something the model cannot decide."""


class Pose:
    __slots__ = ("time", "quaternion", "translation", "matrix")

    def __init__(self, time, quaternion, translation):
        self.time = time
        self.quaternion = tuple(quaternion)
        self.translation = tuple(translation)
        self.matrix = nm.quaternion_matrix(*quaternion)


IDENTITY = Pose(0, IDENTITY_QUATERNION, (0, 0, 0))


class Motion:
    def __init__(self):
        self.out = []
        self.reset()

    # -------------------------------------------------------------------------
    # Reset and state
    # -------------------------------------------------------------------------
    def reset(self):
        self.reg = {name: reset for name, (_, _, reset) in fd.CONFIG.items()}
        self.run = False
        self.sticky = 0
        self.irq_enable = 0
        self.counters = [0] * fd.COUNTER_END
        self.latch = None
        self.seq_out = 0
        self.mark_time = 0
        self.pending = deque()
        self._resync()
        self._pose_clear()

    def _resync(self):
        self.expected = 0
        self.seeded = False
        self.stale_run = 0
        self.stale_last = None
        self.pose_expected = 0
        self.pose_seeded = False

    def _pose_clear(self):
        self.queue = deque()
        self.in_force = IDENTITY
        self.bank = 0
        self.last_pose_time = None

    def geometry(self):
        return dict(self.reg)

    # -------------------------------------------------------------------------
    # Counters
    # -------------------------------------------------------------------------
    def count(self, name, amount=1):
        k = fd.C[name]
        before = self.counters[k]
        after = min(before + amount, fd.COUNTER_MAX)
        self.counters[k] = after
        if amount and after == fd.COUNTER_MAX and before != after:
            self.sticky |= fd.STICKY_SATURATED

    def deposit(self, k, value):
        self.counters[k] = value & fd.COUNTER_MAX

    # -------------------------------------------------------------------------
    # Event screen
    # -------------------------------------------------------------------------
    def _sequence(self, word):
        """Sequence rules of the kernel. Returns the class or None."""
        if not fd.event_crc_ok(word):
            if self.seeded:
                self.expected = (self.expected + 1) & 0xFF
            return "CRC"
        seq = wd.field(word, wd.SEQ)
        if not self.seeded:
            self.seeded = True
            self._in_order(seq)
            return None
        gap = (seq - self.expected) & 0xFF
        if gap < 128:
            if gap:
                self.count("WORDS_LOST", gap)
                self.sticky |= fd.STICKY_EVENT_ERROR
            self._in_order(seq)
            return None
        if self.stale_run and self.stale_last is not None and \
                seq == ((self.stale_last + 1) & 0xFF):
            self.stale_run += 1
        else:
            self.stale_run = 1
        self.stale_last = seq
        if self.stale_run > self.reg["RESYNC_LENGTH"]:
            self.count("RESYNCS")
            self._in_order(seq)
            return None
        return "STALE"

    def _in_order(self, seq):
        self.expected = (seq + 1) & 0xFF
        self.stale_run = 0
        self.stale_last = None

    def _classify(self, word):
        reason = self._sequence(word)
        if reason is not None:
            return reason
        kind = wd.field(word, wd.KIND)
        if kind >= 2:
            return "FORMAT"
        if kind == wd.KIND_MARKER:
            return "FORMAT" if wd.field(word, wd.CODE) >= 2 else "MARKER"
        if wd.field(word, wd.RING_A) >= self.reg["RING_COUNT"] or \
                wd.field(word, wd.RING_B) >= self.reg["RING_COUNT"] or \
                wd.field(word, wd.INDEX_A) >= self.reg["CRYSTALS_PER_RING"] or \
                wd.field(word, wd.INDEX_B) >= self.reg["CRYSTALS_PER_RING"]:
            return "CRYSTAL"
        return "EVENT"

    # -------------------------------------------------------------------------
    # Event stream
    # -------------------------------------------------------------------------
    def feed(self, words, late_marks=()):
        """Take words on s_axis_event in order. late_marks holds the positions
        in words of time marks whose wait runs out with the queue empty."""
        if not self.run:
            raise ModelError("event words fed while RUN is zero")
        batch = []
        for position, word in enumerate(words):
            self.count("WORDS_RECEIVED")
            reason = self._classify(word)
            if reason in fd.EVENT_ERRORS:
                self.count(reason)
                self.sticky |= fd.STICKY_EVENT_ERROR
                continue
            if reason == "EVENT":
                batch.append(word)
                continue
            self._correct(batch)
            batch = []
            if wd.field(word, wd.CODE) == wd.MARK_TIME:
                self.count("TIME_MARKS")
                self.mark_time = wd.field(word, wd.TIME)
                self._select(self.mark_time, position in late_marks)
            self._write(word)
            self.count("MARKERS_WRITTEN")
        self._correct(batch)
        self._settle()

    def _write(self, word):
        self.out.append(fd.seal_event(word, self.seq_out))
        self.seq_out = (self.seq_out + 1) & 0xFF

    def _correct(self, batch):
        if not batch:
            return
        fields = {name: np.array([wd.field(w, bits) for w in batch], dtype=np.int64)
                  for name, bits in (("ra", wd.RING_A), ("ka", wd.INDEX_A),
                                     ("rb", wd.RING_B), ("kb", wd.INDEX_B),
                                     ("tof", wd.TOF))}
        tof = np.where(fields["tof"] >= 512, fields["tof"] - 1024, fields["tof"])
        pose = self.in_force
        result = nm.correct(self.geometry(), pose.matrix, pose.translation,
                            fields["ra"], fields["ka"], fields["rb"], fields["kb"],
                            tof)
        for j, word in enumerate(batch):
            if result["miss"][j]:
                self.count("MISS")
            elif result["axial"][j]:
                self.count("AXIAL")
            elif result["tof_drop"][j]:
                self.count("TOF")
            else:
                word = wd.put(word, wd.RING_A, int(result["ring_a"][j]))
                word = wd.put(word, wd.INDEX_A, int(result["index_a"][j]))
                word = wd.put(word, wd.RING_B, int(result["ring_b"][j]))
                word = wd.put(word, wd.INDEX_B, int(result["index_b"][j]))
                word = wd.put(word, wd.TOF, int(result["tof"][j]) & 0x3FF)
                self._write(word)
                self.count("EVENTS_WRITTEN")

    # -------------------------------------------------------------------------
    # Pose stream
    # -------------------------------------------------------------------------
    def pose(self, word):
        """Take one pose word on s_axis_pose."""
        if not self.run:
            raise ModelError("pose word taken while RUN is zero")
        self.count("POSES_RECEIVED")
        if not fd.pose_crc_ok(word):
            if self.pose_seeded:
                self.pose_expected = (self.pose_expected + 1) & 0xFF
            self._pose_reject("POSE_CRC")
            return
        kind, quaternion, translation, time, seq = fd.unpack_pose(word)
        if self.pose_seeded:
            gap = (seq - self.pose_expected) & 0xFF
            if gap:
                self.count("POSES_LOST", gap)
                self.sticky |= fd.STICKY_POSE_ERROR
        self.pose_seeded = True
        self.pose_expected = (seq + 1) & 0xFF
        if kind != fd.KIND_POSE:
            self._pose_reject("POSE_FORMAT")
        elif self.last_pose_time is not None and fd.d48(time, self.last_pose_time) <= 0:
            self._pose_reject("POSE_ORDER")
        elif nm.norm_error(*quaternion) > (self.reg["NORM_TOL"] << 12):
            self._pose_reject("POSE_NORM")
        else:
            self.count("POSES_ACCEPTED")
            self.last_pose_time = time
            self.queue.append(Pose(time, quaternion, translation))

    def _pose_reject(self, name):
        self.count(name)
        self.sticky |= fd.STICKY_POSE_ERROR

    def offer_poses(self, words):
        """Poses offered on the port in the background: taken while the queue
        has room, and at a time mark as far as the mark needs them."""
        self.pending.extend(words)
        self._settle()

    def _pull(self):
        self.pose(self.pending.popleft())

    def _settle(self):
        while self.run and self.pending and len(self.queue) < fd.POSE_DEPTH:
            self._pull()

    def _select(self, time, late):
        """Selection at a time mark. late says that the wait runs out, which
        only the case can know."""
        candidate = None
        while True:
            while self.queue and fd.d48(self.queue[0].time, time) <= 0:
                candidate = self.queue.popleft()
                self._settle()
            if self.queue or not self.pending:
                break
            self._pull()
        waits = not self.queue and self.reg["POSE_WAIT"] > 0
        if waits != bool(late):
            raise ModelError("time mark at %d: the wait %s, the case says %s"
                             % (time, "runs out" if waits else "ends on a later pose",
                                "it runs out" if late else "it does not"))
        if waits:
            self.count("POSE_LATE")
            self.sticky |= fd.STICKY_POSE_LATE
        if candidate is not None:
            self.in_force = candidate
            self.bank ^= 1
            self.count("POSES_APPLIED")

    def pending_count(self):
        return len(self.pending)

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    def status(self):
        value = fd.STATUS_IDLE
        if self.bank:
            value |= fd.STATUS_BANK
        if self.seeded:
            value |= fd.STATUS_EVENT_SEEDED
        if self.pose_seeded:
            value |= fd.STATUS_POSE_SEEDED
        return value | (len(self.queue) << fd.STATUS_LEVEL_LSB)

    def _pose_view(self):
        pose = self.in_force
        regs = [self.mark_time & 0xFFFFFFFF, self.mark_time >> 32,
                pose.time & 0xFFFFFFFF, pose.time >> 32]
        regs += [v & 0xFFFFFFFF for v in pose.quaternion]
        regs += [v & 0xFFFFFFFF for v in pose.translation]
        return dict(zip(fd.POSE_REGS, regs))

    def read(self, addr):
        addr &= 0xFFC
        if addr >= fd.COUNTER_BASE:
            k, high = divmod(addr - fd.COUNTER_BASE, 8)
            if k >= fd.COUNTER_END:
                return fd.SLVERR, 0
            if high:
                source = self.latch[1] if self.latch and self.latch[0] == k \
                    else self.counters[k] >> 32
                return fd.OKAY, source & 0xFFFF
            self.latch = (k, self.counters[k] >> 32)
            return fd.OKAY, self.counters[k] & 0xFFFFFFFF
        if addr == fd.REG["ID"]:
            return fd.OKAY, fd.ID_VALUE
        if addr == fd.REG["VERSION"]:
            return fd.OKAY, fd.VERSION_VALUE
        if addr == fd.REG["HW_CONFIG"]:
            return fd.OKAY, fd.HW_CONFIG_VALUE
        if addr == fd.REG["CTRL"]:
            return fd.OKAY, 1 if self.run else 0
        if addr == fd.REG["STATUS"]:
            return fd.OKAY, self.status()
        if addr == fd.REG["STICKY"]:
            return fd.OKAY, self.sticky
        if addr == fd.REG["IRQ_ENABLE"]:
            return fd.OKAY, self.irq_enable
        if addr in fd.CONFIG_BY_OFFSET:
            return fd.OKAY, self.reg[fd.CONFIG_BY_OFFSET[addr]]
        views = self._pose_view()
        for name, value in views.items():
            if addr == fd.REG[name]:
                return fd.OKAY, value
        return fd.SLVERR, 0

    @staticmethod
    def _merge(old, data, strb):
        mask = 0
        for byte in range(4):
            if strb >> byte & 1:
                mask |= 0xFF << (8 * byte)
        return (old & ~mask) | (data & mask), mask

    def _refuse(self):
        self.sticky |= fd.STICKY_CONFIG_ERROR
        return fd.SLVERR

    def write(self, addr, data, strb=0xF):
        addr &= 0xFFC
        data &= 0xFFFFFFFF
        if addr == fd.REG["CTRL"]:
            value, mask = self._merge(1 if self.run else 0, data, strb)
            commands = data & mask & (fd.CTRL_COUNTER_CLEAR | fd.CTRL_RESYNC
                                      | fd.CTRL_POSE_CLEAR)
            run = bool(value & fd.CTRL_RUN)
            if commands & (fd.CTRL_COUNTER_CLEAR | fd.CTRL_POSE_CLEAR) and (run or self.run):
                return self._refuse()
            if commands & fd.CTRL_COUNTER_CLEAR:
                self.counters = [0] * fd.COUNTER_END
                self.latch = None
            if commands & fd.CTRL_RESYNC:
                self._resync()
            if commands & fd.CTRL_POSE_CLEAR:
                self._pose_clear()
                self.pose_seeded = False
                self.pose_expected = 0
            self.run = run
            self._settle()
            return fd.OKAY
        if addr == fd.REG["STICKY"]:
            clear, _ = self._merge(0, data, strb)
            self.sticky &= ~clear & fd.STICKY_MASK
            return fd.OKAY
        if addr == fd.REG["IRQ_ENABLE"]:
            self.irq_enable, _ = self._merge(self.irq_enable, data, strb)
            self.irq_enable &= fd.STICKY_MASK
            return fd.OKAY
        if addr in fd.CONFIG_BY_OFFSET:
            if self.run:
                return self._refuse()
            name = fd.CONFIG_BY_OFFSET[addr]
            width = fd.CONFIG[name][1]
            value, _ = self._merge(self.reg[name], data, strb)
            self.reg[name] = self._limit(name, value & ((1 << width) - 1))
            return fd.OKAY
        if addr in (fd.REG["ID"], fd.REG["VERSION"], fd.REG["HW_CONFIG"],
                    fd.REG["STATUS"]) or addr in [fd.REG[n] for n in fd.POSE_REGS]:
            return fd.OKAY
        if fd.COUNTER_BASE <= addr < fd.COUNTER_BASE + 8 * fd.COUNTER_END:
            return fd.OKAY
        return self._refuse()

    @staticmethod
    def _limit(name, value):
        if name == "RING_COUNT":
            return min(max(value, 1), 128)
        if name == "CRYSTALS_PER_RING":
            return min(max(value, 1), 1024)
        if name == "RESYNC_LENGTH":
            return max(value, 1)
        return value

    def irq(self):
        return bool(self.sticky & self.irq_enable)
