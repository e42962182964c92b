# =============================================================================
# transaction.py : bit-accurate transaction model of the kernel
# =============================================================================
from collections import namedtuple

from . import numerics as fp
from . import words as wd

# -----------------------------------------------------------------------------
# Codes
# -----------------------------------------------------------------------------
IDLE, RUN, DRAIN, SWEEP, CLEAR = 0, 1, 2, 3, 4

OKAY = "okay"
SLVERR = "slverr"

ACC_MAX = (1 << 32) - 1
VOXEL_MAX = 65535
COUNTER_MAX = (1 << 32) - 1
WEIGHT_ONE = 1 << 24
TOF_VALUE_MASK = (1 << 25) - 1
CLIP_LIMIT = 1 << 26

COUNTERS = [
    "WORDS_RECEIVED", "EVENTS_ACCEPTED", "REJECT_CRC", "REJECT_STALE",
    "REJECT_FORMAT", "REJECT_CRYSTAL", "REJECT_TOF", "REJECT_NEAR",
    "REJECT_GATE", "WORDS_LOST", "SUBSET_MARKERS", "TIME_MARKS",
    "EMPTY_RANGE", "RATIO_CLAMPS", "ACC_SATURATED", "UPDATE_SATURATIONS",
    "FRAME_ERRORS", "EMPTY_SUBSETS", "SWEEPS", "SUBSET_ERRORS", "RESYNCS",
]
CNT = {name: n for n, name in enumerate(COUNTERS)}

STICKY_BITS = {
    "SWEEP_DONE": 0, "ACC_SAT": 1, "UPDATE_SAT": 2, "FRAME_ERR": 3,
    "SUBSET_ERR": 4, "CLEAR_DONE": 5, "EMPTY_SUBSET": 6,
}

# -----------------------------------------------------------------------------
# Register map: offset -> (name, field mask, reset value, idle only)
# -----------------------------------------------------------------------------
CTRL = 0x10
STATUS = 0x14
STICKY = 0x18
IRQ_ENABLE = 0x1C
CONFIG = {
    0x20: ("RING_COUNT", 0xFF, 128),
    0x24: ("CRYSTALS_PER_RING", 0x7FF, 1024),
    0x28: ("NEAR_MIN", 0x3FF, 1),
    0x2C: ("TOF_LIMIT", 0x1FF, 511),
    0x30: ("GATE_MASK", 0xFFFF, 0xFFFF),
    0x34: ("RESYNC_LENGTH", 0xFF, 8),
    0x38: ("SUBSET_NEXT", 0xFFFF, 0),
    0x3C: ("SUBSET_COUNT", 0xFFFF, 1),
    0x40: ("OPTIONS", 0x1, 1),
    0x44: ("TOF_BIN", 0xFFFFFF, 0),
    0x48: ("TOF_WINDOW", 0xFFFFFF, 0),
    0x4C: ("TOF_SCALE", 0xFFFFFF, 0),
    0x50: ("IMG_FRAC", 0x1F, 0),
    0x54: ("ACC_FRAC", 0x3F, 0),
    0x58: ("UPDATE_SHIFT", 0x3F, 0),
    0x5C: ("FLOOR", 0xFFFFFF, 1),
    0x60: ("SENS_SCALE", 0xFFFFFFFF, 0),
}
REG = {name: offset for offset, (name, _, _) in CONFIG.items()}
REG.update(ID=0x0, VERSION=0x4, HW_SIZE=0x8, HW_UNITS=0xC, CTRL=CTRL,
           STATUS=STATUS, STICKY=STICKY, IRQ_ENABLE=IRQ_ENABLE,
           TIME_LO=0x70, TIME_HI=0x74)
COUNTER_BASE = 0x100
TOF_TABLE = 0x1000
INRING_TABLE = 0x2000
RING_TABLE = 0x4000
IMAGE_BASE = 0x000000
ACC_BASE = 0x800000

Record = namedtuple("Record", "axis start steps pv pw sv sw targ tstep length "
                    "mult add inv_length")


def _limit(name, value):
    if name == "RING_COUNT":
        return min(max(value, 1), 128)
    if name == "CRYSTALS_PER_RING":
        return min(max(value, 1), 1024)
    if name in ("NEAR_MIN", "RESYNC_LENGTH", "FLOOR"):
        return max(value, 1)
    return value


class ModelError(Exception):
    pass


class Model:
    def __init__(self, size, lanes=None, sens=False):
        self.size = size
        self.lanes = size.lanes if lanes is None else lanes
        self.sens = sens
        self.image = [0] * size.nvox
        self.acc = [0] * size.nvox
        self.tof_words = [None] * 128
        self.inring = [[None, None] for _ in range(1024)]
        self.ring = [None] * 128
        self.invsens_queue = []
        self.outputs = []
        self.trace = []
        self.reset()

    # -------------------------------------------------------------------------
    # Reset and registers
    # -------------------------------------------------------------------------
    def reset(self):
        self.reg = {name: _limit(name, reset)
                    for _, (name, _, reset) in CONFIG.items()}
        self.ctrl_run = 0
        self.irq_enable = 0
        self.sticky = 0
        self.state = IDLE
        self.acc_dirty = False
        self.counters = [0] * len(COUNTERS)
        self.time = 0
        self.expected = 0
        self.seeded = False
        self.stale_length = 0
        self.stale_last = 0
        self.flush_pending = False
        self.clear_acc_pending = False

    def count(self, name, amount=1):
        n = CNT[name]
        self.counters[n] = min(self.counters[n] + amount, COUNTER_MAX)

    def set_sticky(self, name):
        self.sticky |= 1 << STICKY_BITS[name]

    def hw_size(self):
        return (self.size.nx & 0xFF) | ((self.size.ny & 0xFF) << 8) | \
            ((self.size.nz & 0xFF) << 16)

    def hw_units(self):
        return self.lanes | (self.size.banks << 8) | \
            (self.size.ram_latency << 16) | ((1 if self.sens else 0) << 24)

    def status(self):
        return self.state | ((1 if self.flush_pending else 0) << 5) | \
            ((1 if self.seeded else 0) << 6) | \
            ((1 if self.acc_dirty else 0) << 7)

    def read_reg(self, addr):
        addr &= 0xFFFC
        if addr == 0x0:
            return OKAY, 0x414F534D
        if addr == 0x4:
            return OKAY, 0x00010001
        if addr == 0x8:
            return OKAY, self.hw_size()
        if addr == 0xC:
            return OKAY, self.hw_units()
        if addr == CTRL:
            return OKAY, self.ctrl_run | ((1 if self.flush_pending else 0) << 4)
        if addr == STATUS:
            return OKAY, self.status()
        if addr == STICKY:
            return OKAY, self.sticky
        if addr == IRQ_ENABLE:
            return OKAY, self.irq_enable
        if addr in CONFIG:
            return OKAY, self.reg[CONFIG[addr][0]]
        if addr == 0x70:
            return OKAY, self.time & 0xFFFFFFFF
        if addr == 0x74:
            return OKAY, (self.time >> 32) & 0xFFFF
        if COUNTER_BASE <= addr < COUNTER_BASE + 4 * len(COUNTERS):
            return OKAY, self.counters[(addr - COUNTER_BASE) // 4]
        if self._table_slot(addr) is not None:
            return OKAY, 0
        return SLVERR, 0

    def _table_slot(self, addr):
        if TOF_TABLE <= addr < TOF_TABLE + 4 * 128:
            return ("tof", (addr - TOF_TABLE) // 4)
        if INRING_TABLE <= addr < INRING_TABLE + 8 * 1024:
            return ("inring", (addr - INRING_TABLE) // 8,
                    ((addr - INRING_TABLE) // 4) & 1)
        if RING_TABLE <= addr < RING_TABLE + 4 * 128:
            return ("ring", (addr - RING_TABLE) // 4)
        return None

    @staticmethod
    def _read_only(addr):
        return addr in (0x0, 0x4, 0x8, 0xC, STATUS, 0x70, 0x74) or \
            COUNTER_BASE <= addr < COUNTER_BASE + 4 * len(COUNTERS)

    def write_reg(self, addr, data, strobe=0xF):
        addr &= 0xFFFC
        mask = sum(0xFF << (8 * b) for b in range(4) if strobe >> b & 1)
        if addr == CTRL:
            data &= mask
            self.ctrl_run = (self.ctrl_run & ~mask & 1) | (data & 1)
            if data & 4:
                self.counters = [0] * len(COUNTERS)
            if data & 8:
                self.seeded = False
                self.stale_length = 0
            if data & 16:
                self.flush_pending = True
            if data & 2:
                self.clear_acc_pending = True
            return OKAY
        if addr == STICKY:
            self.sticky &= ~(data & mask)
            return OKAY
        if addr == IRQ_ENABLE:
            self.irq_enable = ((self.irq_enable & ~mask) | (data & mask)) & 0x7F
            return OKAY
        if addr in CONFIG:
            if self.state != IDLE:
                return SLVERR
            name, field_mask, _ = CONFIG[addr]
            old = self.reg[name]
            value = ((old & ~mask) | (data & mask)) & field_mask
            self.reg[name] = _limit(name, value)
            return OKAY
        if self._read_only(addr):
            return OKAY
        slot = self._table_slot(addr)
        if slot is not None:
            if self.state != IDLE:
                return SLVERR
            if strobe != 0xF:
                raise ModelError("partial table writes are not modelled")
            if slot[0] == "tof":
                self.tof_words[slot[1]] = data
            elif slot[0] == "inring":
                self.inring[slot[1]][slot[2]] = wd.signed(data, 26)
            else:
                self.ring[slot[1]] = wd.signed(data, 26)
            return OKAY
        return SLVERR

    # -------------------------------------------------------------------------
    # Commands (the model completes each at once)
    # -------------------------------------------------------------------------
    def command_idle(self):
        """Serve what IDLE serves: CLEAR_ACC, then FLUSH, then RUN."""
        if self.state != IDLE:
            return
        if self.clear_acc_pending:
            self.clear_acc_pending = False
            self.clear()
        if self.flush_pending:
            self.flush()
        if self.ctrl_run:
            self.state = RUN

    def clear(self):
        self.acc = [0] * self.size.nvox
        self.acc_dirty = False
        self.set_sticky("CLEAR_DONE")

    def flush(self):
        while True:
            if not self.invsens_queue:
                raise ModelError("flush without a tlast beat queued")
            _, last = self.invsens_queue.pop(0)
            if last:
                break
        self.flush_pending = False

    def stop(self):
        """CTRL.RUN cleared with no marker taken: drain and go to IDLE."""
        self.ctrl_run = 0
        if self.state == RUN:
            self.state = IDLE

    # -------------------------------------------------------------------------
    # Host memory port
    # -------------------------------------------------------------------------
    def window(self, beat):
        """Window and beat offset of a beat address, or None outside both.
        The sens build has no image window."""
        if not self.sens and beat < self.size.nvox // 16:
            return "image", beat
        offset = beat - (ACC_BASE >> 5)
        if 0 <= offset < self.size.nvox // 8:
            return "acc", offset
        return None

    def mem_write(self, addr, beats):
        if self.state != IDLE:
            return SLVERR
        error = False
        for k, beat in enumerate(beats):
            place = self.window((addr >> 5) + k)
            if place is None:
                error = True
            elif place[0] == "image":
                for j, value in enumerate(wd.unpack_beat(beat, 16, 16)):
                    self.image[16 * place[1] + j] = value
            else:
                for j, value in enumerate(wd.unpack_beat(beat, 32, 8)):
                    self.acc[8 * place[1] + j] = value
                    if value:
                        self.acc_dirty = True
        return SLVERR if error else OKAY

    def mem_read(self, addr, count):
        """Response and data of every beat of a read burst."""
        image = self.image_beats()
        acc = self.acc_beats()
        answers = []
        for k in range(count):
            place = None if self.state != IDLE else \
                self.window((addr >> 5) + k)
            if place is None:
                answers.append((SLVERR, 0))
            elif place[0] == "image":
                answers.append((OKAY, image[place[1]]))
            else:
                answers.append((OKAY, acc[place[1]]))
        return answers

    def image_beats(self):
        return wd.voxel_beats(self.image, 16)

    def acc_beats(self):
        return wd.voxel_beats(self.acc, 32)

    # -------------------------------------------------------------------------
    # Screen
    # -------------------------------------------------------------------------
    def taking(self):
        return self.state == RUN and self.ctrl_run

    def screen(self, word):
        """Return the class of a word: a reject name, 'event', 'subset' or
        'time'. Updates the sequence state and the screen counters."""
        self.count("WORDS_RECEIVED")
        if not wd.crc_ok(word):
            if self.seeded:
                self.expected = (self.expected + 1) & 0xFF
            self.count("REJECT_CRC")
            return "CRC"
        seq = wd.field(word, wd.SEQ)
        if not self.seeded:
            self._in_order(seq)
            self.seeded = True
        else:
            distance = (seq - self.expected) & 0xFF
            if distance < 128:
                self.count("WORDS_LOST", distance)
                self._in_order(seq)
            else:
                if self.stale_length and seq == (self.stale_last + 1) & 0xFF:
                    length = self.stale_length + 1
                else:
                    length = 1
                if length > self.reg["RESYNC_LENGTH"]:
                    self._in_order(seq)
                    self.count("RESYNCS")
                else:
                    self.stale_length = length
                    self.stale_last = seq
                    self.count("REJECT_STALE")
                    return "STALE"

        kind = wd.field(word, wd.KIND)
        if kind == wd.KIND_MARKER:
            code = wd.field(word, wd.CODE)
            if code == wd.MARK_SUBSET_END:
                self.count("SUBSET_MARKERS")
                return "subset"
            if code == wd.MARK_TIME:
                self.count("TIME_MARKS")
                self.time = wd.field(word, wd.TIME)
                return "time"
            self.count("REJECT_FORMAT")
            return "FORMAT"
        if kind != wd.KIND_EVENT:
            self.count("REJECT_FORMAT")
            return "FORMAT"

        ring_a = wd.field(word, wd.RING_A)
        ring_b = wd.field(word, wd.RING_B)
        index_a = wd.field(word, wd.INDEX_A)
        index_b = wd.field(word, wd.INDEX_B)
        crystals = self.reg["CRYSTALS_PER_RING"]
        rings = self.reg["RING_COUNT"]
        if ring_a >= rings or ring_b >= rings or index_a >= crystals or \
                index_b >= crystals:
            self.count("REJECT_CRYSTAL")
            return "CRYSTAL"
        tof = wd.signed(wd.field(word, wd.TOF), 10)
        if not self.sens and abs(tof) > self.reg["TOF_LIMIT"]:
            self.count("REJECT_TOF")
            return "TOF"
        apart = abs(index_a - index_b)
        if min(apart, crystals - apart) < self.reg["NEAR_MIN"]:
            self.count("REJECT_NEAR")
            return "NEAR"
        gate = wd.field(word, wd.GATE)
        if not (self.reg["GATE_MASK"] >> gate) & 1:
            self.count("REJECT_GATE")
            return "GATE"
        self.count("EVENTS_ACCEPTED")
        return "event"

    def _in_order(self, seq):
        self.expected = (seq + 1) & 0xFF
        self.stale_length = 0

    # -------------------------------------------------------------------------
    # LOR setup
    # -------------------------------------------------------------------------
    def tof_enabled(self):
        return not self.sens and (self.reg["OPTIONS"] & 1) == 1

    def endpoint(self, ring, index):
        x, y = self.inring[index]
        z = self.ring[ring]
        if x is None or y is None or z is None:
            raise ModelError("table entry used before it was written")
        return x, y, z

    def axis_of(self, dx, dy, dz):
        if abs(dx) >= abs(dy) and abs(dx) >= abs(dz):
            return 0
        if abs(dy) >= abs(dz):
            return 1
        return 2

    def renamed_sizes(self, axis):
        s = self.size
        return ((s.nx, s.ny, s.nz), (s.ny, s.nx, s.nz), (s.nz, s.nx, s.ny))[axis]

    @staticmethod
    def rename(axis, point):
        x, y, z = point
        return ((x, y, z), (y, x, z), (z, x, y))[axis]

    @staticmethod
    def clip_distance(offset, ratio):
        """Distance along u to a bound plane, Q.14, saturated."""
        r = fp.mulfix(offset, ratio, 0)
        return min(max(r, -CLIP_LIMIT), CLIP_LIMIT - 1)

    def setup(self, ring_a, index_a, ring_b, index_b, tof, mult, add):
        a = self.endpoint(ring_a, index_a)
        b = self.endpoint(ring_b, index_b)
        axis = self.axis_of(b[0] - a[0], b[1] - a[1], b[2] - a[2])
        ua, va, wa = self.rename(axis, a)
        ub, vb, wb = self.rename(axis, b)
        nu, nv, nw = self.renamed_sizes(axis)
        du, dv, dw = ub - ua, vb - va, wb - wa
        span = abs(du)
        neg = du < 0
        if span == 0:
            return None
        r_span = fp.recip(fp.norm(span))
        # slopes: estimate, residual and one correction, Q.40
        slopes = []
        for dc in (dv, dw):
            dn = -dc if neg else dc
            first = fp.mulfix(dn, r_span, 40)
            residual = (dn << 40) - first * span
            slopes.append((first, first + fp.mulfix(residual, r_span, 0)))
        (sv0, sv40), (sw0, sw40) = slopes
        sv = (sv40 + (1 << 7)) >> 8
        sw = (sw40 + (1 << 7)) >> 8

        q = min(((sv0 >> 16) ** 2 + (sw0 >> 16) ** 2) >> 34, 32767)
        k = q >> 9
        f = q & 511
        seed = fp.LTAB[k] + (((fp.LTAB[k + 1] - fp.LTAB[k]) * f) >> 9)
        inv_length = fp.ILTAB[k] + (((fp.ILTAB[k + 1] - fp.ILTAB[k]) * f) >> 9)
        square = (1 << 32) + ((sv * sv + sw * sw) >> 32)
        fine = (seed << 14) + (((square - seed * seed) * inv_length) >> 19)
        length = (fine + (1 << 13)) >> 14

        lo = 0
        hi = nu - 1
        one = 1 << 14
        for ca, dc, n in ((va, dv, nv), (wa, dw, nw)):
            if dc == 0:
                if ca <= -one or ca >= n * one:
                    return None
                continue
            ratio = fp.mul(fp.norm(span), fp.recip(fp.norm(abs(dc))))
            crossings = []
            for bound in (-1, n):
                r = self.clip_distance(bound * one - ca, ratio)
                if (du < 0) != (dc < 0):
                    r = -r
                crossings.append(ua + r)
            lo = max(lo, (min(crossings) >> 14) - 1)
            hi = min(hi, (max(crossings) >> 14) + 1)

        tof_en = self.tof_enabled()
        if tof_en:
            center = tof * self.reg["TOF_BIN"]
            mid2 = ua + ub
            center_u = ((-center if neg else center) * inv_length) >> 16
            half = (self.reg["TOF_WINDOW"] * inv_length) >> 16
            middle = (mid2 << 1) + center_u
            lo = max(lo, ((middle - half) >> 16) - 1)
            hi = min(hi, ((middle + half) >> 16) + 1)

        if lo > hi:
            return None
        start = lo
        offset_u = (start << 14) - ua
        pv = (va << 18) + ((offset_u * sv40) >> 22) + (1 << 7)
        pw = (wa << 18) + ((offset_u * sw40) >> 22) + (1 << 7)
        if tof_en:
            offset = (mid2 - (start << 15)) if neg else ((start << 15) - mid2)
            s0 = (offset * fine) >> 15
            targ = (((s0 - (center << 14)) * self.reg["TOF_SCALE"]) +
                    (1 << 21)) >> 22
            tstep = (((-fine if neg else fine) * self.reg["TOF_SCALE"]) +
                     (1 << 21)) >> 22
        else:
            targ = 0
            tstep = 0
        return Record(axis, start, hi - lo + 1, pv, pw, sv, sw, targ, tstep,
                      length, mult, add, inv_length)

    # -------------------------------------------------------------------------
    # Steps and weights
    # -------------------------------------------------------------------------
    def table_value(self, index):
        if index == 128:
            return 0
        word = self.tof_words[index]
        if word is None:
            raise ModelError("TOF table entry used before it was written")
        return word & TOF_VALUE_MASK

    def tof_weight(self, arg):
        magnitude = abs(arg)
        if magnitude >= 128 << 24:
            return 0
        j = magnitude >> 24
        g = (magnitude >> 4) & 0xFFFFF
        value = self.table_value(j)
        chord = self.table_value(j + 1) - value
        weight = value + ((chord * g + (1 << 19)) >> 20)
        return min(max(weight, 0), WEIGHT_ONE)

    def corners(self, rec):
        """List of (linear voxel index, corner weight W) of every used corner."""
        nu, nv, nw = self.renamed_sizes(rec.axis)
        nx, ny = self.size.nx, self.size.ny
        tof_en = self.tof_enabled()
        used = []
        for n in range(rec.steps):
            plane = rec.start + n
            pv = rec.pv + n * rec.sv
            pw = rec.pw + n * rec.sw
            iv = pv >> 32
            fv = (pv >> 8) & 0xFFFFFF
            iw = pw >> 32
            fw = (pw >> 8) & 0xFFFFFF
            t = self.tof_weight(rec.targ + n * rec.tstep) if tof_en \
                else WEIGHT_ONE
            cv = (1 << 24) - fv
            cw = (1 << 24) - fw
            near = (cw * t + (1 << 15)) >> 16
            far = (fw * t + (1 << 15)) >> 16
            for ov, ow, av, aw in ((0, 0, cv, near), (1, 0, fv, near),
                                   (0, 1, cv, far), (1, 1, fv, far)):
                v = iv + ov
                w = iw + ow
                if not (0 <= v < nv and 0 <= w < nw):
                    continue
                weight = (av * aw + (1 << 31)) >> 32
                if weight == 0:
                    continue
                if rec.axis == 0:
                    x, y, z = plane, v, w
                elif rec.axis == 1:
                    x, y, z = v, plane, w
                else:
                    x, y, z = v, w, plane
                used.append((x + nx * (y + ny * z), weight))
        return used

    # -------------------------------------------------------------------------
    # Ratio, scale and increments
    # -------------------------------------------------------------------------
    def scale(self, rec, fsum):
        """Return (M, s, clamped) for a forward sum."""
        fml = fp.norm(rec.mult * rec.length)
        if self.sens:
            sc = fp.scale_exp(fml, self.reg["ACC_FRAC"] - 60)
            clamped = False
        else:
            expected = fp.scale_exp(fp.mul(fml, fp.norm(fsum)),
                                    -40 - self.reg["IMG_FRAC"])
            expected = fp.add(expected, fp.norm(rec.add))
            floor = fp.norm(self.reg["FLOOR"])
            clamped = fp.less(expected, floor)
            if clamped:
                expected = floor
            sc = fp.scale_exp(fp.mul(fml, fp.recip(expected)),
                              self.reg["ACC_FRAC"] - 40)
        if sc.m == 0:
            return 0, 0, clamped
        if -sc.e < 0:
            return (1 << 25) - 1, 0, clamped
        if -sc.e > 63:
            return 0, 0, clamped
        return sc.m, -sc.e, clamped

    @staticmethod
    def increment(weight, mant, shift):
        product = weight * mant
        inc = product if shift == 0 else (product + (1 << (shift - 1))) >> shift
        return min(inc, ACC_MAX)

    def accumulate(self, voxel, inc):
        old = self.acc[voxel]
        new = min(old + inc, ACC_MAX)
        self.acc[voxel] = new
        self.acc_dirty = True
        if old < ACC_MAX and new == ACC_MAX:
            self.count("ACC_SATURATED")
            self.set_sticky("ACC_SAT")

    def project(self, word):
        """Set up, project forward and back one accepted event."""
        rec = self.setup(wd.field(word, wd.RING_A), wd.field(word, wd.INDEX_A),
                         wd.field(word, wd.RING_B), wd.field(word, wd.INDEX_B),
                         wd.signed(wd.field(word, wd.TOF), 10),
                         wd.field(word, wd.MULT), wd.field(word, wd.ADD))
        if rec is None:
            self.count("EMPTY_RANGE")
            self.trace.append(None)
            return None
        used = self.corners(rec)
        fsum = 0 if self.sens else sum(self.image[v] * w for v, w in used)
        assert fsum < 1 << 48
        mant, shift, clamped = self.scale(rec, fsum)
        if clamped:
            self.count("RATIO_CLAMPS")
        for voxel, weight in used:
            inc = self.increment(weight, mant, shift)
            if inc:
                self.accumulate(voxel, inc)
        info = dict(record=rec, fsum=fsum, mant=mant, shift=shift,
                    clamped=clamped)
        self.trace.append(info)
        return info

    # -------------------------------------------------------------------------
    # Sweeps
    # -------------------------------------------------------------------------
    def sweep(self):
        beats_in_frame = self.size.nvox // 16
        dirty = self.acc_dirty
        frame_error = False
        ended = False
        image = list(self.image)
        saturations = 0
        if self.sens:
            image = [self.sens_voxel(a) for a in self.acc]
        else:
            for k in range(beats_in_frame):
                if ended:
                    continue
                if not self.invsens_queue:
                    raise ModelError("sweep without enough inverse sensitivity")
                beat, last = self.invsens_queue.pop(0)
                if last and k < beats_in_frame - 1:
                    ended = True
                    frame_error = True
                if not last and k == beats_in_frame - 1:
                    frame_error = True
                if not dirty:
                    continue
                for j, inv in enumerate(wd.unpack_beat(beat, 16, 16)):
                    v = 16 * k + j
                    new, saturated = self.update_voxel(self.image[v],
                                                       self.acc[v], inv)
                    image[v] = new
                    saturations += saturated
        if not self.sens and not dirty:
            self.count("EMPTY_SUBSETS")
            self.set_sticky("EMPTY_SUBSET")
        if saturations:
            self.count("UPDATE_SATURATIONS", saturations)
            self.set_sticky("UPDATE_SAT")
        self.image = image
        self.acc = [0] * self.size.nvox
        self.acc_dirty = False
        self.outputs.append(wd.frame_beats(image))
        self.count("SWEEPS")
        self.set_sticky("SWEEP_DONE")
        self.reg["SUBSET_NEXT"] = self.next_subset(self.reg["SUBSET_NEXT"])
        if frame_error:
            self.count("FRAME_ERRORS")
            self.set_sticky("FRAME_ERR")
            self.ctrl_run = 0
        self.state = RUN if self.ctrl_run else IDLE

    def next_subset(self, index):
        """Index after a sweep. An index at or above SUBSET_COUNT climbs on
        and wraps only after 65535."""
        count = self.reg["SUBSET_COUNT"] or 65536
        index += 1
        return 0 if index in (count, 65536) else index

    def update_voxel(self, x, acc, inv):
        if inv == 0:
            return 0, 0
        product = x * acc * inv
        shift = self.reg["UPDATE_SHIFT"]
        new = product if shift == 0 else (product + (1 << (shift - 1))) >> shift
        if new > VOXEL_MAX:
            return VOXEL_MAX, 1
        return new, 0

    def sens_voxel(self, acc):
        if acc == 0:
            return 0
        r = fp.mul(fp.norm(self.reg["SENS_SCALE"]), fp.recip(fp.norm(acc)))
        if r.m == 0:
            return 0
        if r.e >= 0:
            return VOXEL_MAX
        if -r.e > 63:
            return 0
        return min((r.m + (1 << (-r.e - 1))) >> (-r.e), VOXEL_MAX)

    def subset_error(self):
        self.clear()
        self.count("SUBSET_ERRORS")
        self.set_sticky("SUBSET_ERR")
        self.ctrl_run = 0
        self.state = IDLE

    # -------------------------------------------------------------------------
    # Event stream
    # -------------------------------------------------------------------------
    def take(self, word):
        if not self.taking():
            raise ModelError("word offered while the screen does not take")
        result = self.screen(word)
        if result == "event":
            self.project(word)
        elif result == "subset":
            if wd.field(word, wd.SUBSET) == self.reg["SUBSET_NEXT"]:
                self.sweep()
            else:
                self.subset_error()
        return result
