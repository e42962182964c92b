# =============================================================================
# fields.py : sorter single word, CRC-8, registers and counter map
# =============================================================================
from .. import words as wd

# -----------------------------------------------------------------------------
# Single word fields (msb, lsb)
# -----------------------------------------------------------------------------
KIND = (63, 62)
RING = (61, 55)
INDEX = (54, 45)
ENERGY = (44, 35)
TIME = (34, 8)
CRC = (7, 0)

KIND_SINGLE = 0
KIND_TIME = 1

TIME_BITS = 27
TIME_MOD = 1 << TIME_BITS
TIME_MASK = TIME_MOD - 1
TIME_HALF = 1 << (TIME_BITS - 1)
TIME48_MASK = (1 << 48) - 1

COUNTER_MAX = (1 << 48) - 1


def d27(a, b):
    """Signed 27-bit difference a - b."""
    diff = (a - b) & TIME_MASK
    return diff - TIME_MOD if diff >= TIME_HALF else diff


# -----------------------------------------------------------------------------
# CRC-8 over bits 63:8 (and 127:8 for output words), byte-wise table
# -----------------------------------------------------------------------------
def _table():
    table = []
    for byte in range(256):
        crc = byte
        for _ in range(8):
            crc = ((crc << 1) ^ wd.CRC_POLY) & 0xFF if crc & 0x80 else (crc << 1) & 0xFF
        table.append(crc)
    return table


CRC_TABLE = _table()


def crc8_bytes(value, count):
    """CRC-8 of the count bytes of value, most significant byte first."""
    crc = wd.CRC_INIT
    for shift in range(8 * (count - 1), -1, -8):
        crc = CRC_TABLE[crc ^ ((value >> shift) & 0xFF)]
    return crc


def single_crc(word):
    return crc8_bytes(word >> 8, 7)


def seal_single(word):
    return (word & ~0xFF) | single_crc(word)


def single_crc_ok(word):
    return single_crc(word) == (word & 0xFF)


def event_crc(word):
    return crc8_bytes(word >> 8, 15)


def seal_event(word, seq):
    word = wd.put(word, wd.SEQ, seq & 0xFF)
    return (word & ~0xFF) | event_crc(word)


def single_word(ring, index, energy, time, kind=KIND_SINGLE):
    word = (kind << 62) | ((ring & 0x7F) << 55) | ((index & 0x3FF) << 45) \
        | ((energy & 0x3FF) << 35) | ((time & TIME_MASK) << 8)
    return seal_single(word)


def time_word(time):
    return single_word(0, 0, 0, time, kind=KIND_TIME)


def unpack_single(word):
    return (word >> 62, (word >> 55) & 0x7F, (word >> 45) & 0x3FF,
            (word >> 35) & 0x3FF, (word >> 8) & TIME_MASK)


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
OKAY = 0
SLVERR = 2

ID_VALUE = 0x414F5343
VERSION_VALUE = 0x00010001

REG = dict(ID=0x000, VERSION=0x004, HW_CONFIG=0x008, CTRL=0x00C, STATUS=0x010,
           STICKY=0x014, IRQ_ENABLE=0x018)

# name: (offset, width, reset)
CONFIG = {
    "WINDOW":            (0x020, 16, 301),
    "DELAY":             (0x024, 20, 6400),
    "E_LOW":             (0x028, 10, 350),
    "E_HIGH":            (0x02C, 10, 650),
    "RING_COUNT":        (0x030, 8, 128),
    "CRYSTALS_PER_RING": (0x034, 11, 1024),
    "NEAR_MIN":          (0x038, 10, 0),
    "RING_DIFF_MAX":     (0x03C, 7, 127),
    "POLICY":            (0x040, 2, 0),
    "TOF_RECIP":         (0x044, 20, 0x10000),
    "MULT":              (0x048, 24, 0x100000),
    "ADD":               (0x04C, 24, 0),
    "GATE":              (0x050, 4, 0),
    "MARK_SHIFT":        (0x054, 5, 0),
    "TIMEOUT":           (0x058, 24, 65536),
    "JUMP_MAX":          (0x05C, 26, 0x100000),
    "RESYNC_LENGTH":     (0x060, 8, 4),
}
for _name, (_offset, _width, _reset) in CONFIG.items():
    REG[_name] = _offset
CONFIG_BY_OFFSET = {offset: name for name, (offset, _, _) in CONFIG.items()}

CTRL_RUN = 1
CTRL_FLUSH = 2
CTRL_COUNTER_CLEAR = 4

STATUS_EMPTY = 1
STATUS_FLUSHING = 2
STATUS_QUIET_LSB = 8

STICKY_FLUSH_DONE = 1
STICKY_TIMEOUT = 2
STICKY_LATE = 4
STICKY_SATURATED = 8
STICKY_CONFIG_ERROR = 16

POLICY_DISCARD = 0
POLICY_ALL = 1
POLICY_ENERGY = 2

# -----------------------------------------------------------------------------
# Counters
# -----------------------------------------------------------------------------
COUNTER_BASE = 0x400
INPUT_STRIDE = 16
GLOBAL_BASE = 128

INPUT_COUNTERS = ["SINGLES", "TIME_WORDS", "CRC", "KIND", "RANGE", "ORDER",
                  "ENERGY", "TIMEOUTS", "RESYNCS", "LATE"]
IC = {name: c for c, name in enumerate(INPUT_COUNTERS)}

GLOBAL_COUNTERS = [
    "PROMPT_GROUPS", "PROMPT_LONE", "PROMPT_MULT_DISCARD", "PROMPT_MULT_PAIRED",
    "PROMPT_OVERFLOWS", "PROMPT_GEOMETRY", "PROMPT_TOF", "PROMPTS",
    "DELAYED_GROUPS", "DELAYED_LONE", "DELAYED_MULT_DISCARD",
    "DELAYED_MULT_PAIRED", "DELAYED_OVERFLOWS", "DELAYED_GEOMETRY",
    "DELAYED_TOF", "DELAYEDS", "TIME_MARKS", "WINDOW_SINGLES"]
GC = {name: GLOBAL_BASE + g for g, name in enumerate(GLOBAL_COUNTERS)}
COUNTER_END = GLOBAL_BASE + len(GLOBAL_COUNTERS)

# Outcome counters of a group block, prompt at +0 and delayed at +8
BLOCK = dict(GROUPS=0, LONE=1, MULT_DISCARD=2, MULT_PAIRED=3, OVERFLOWS=4,
             GEOMETRY=5, TOF=6, WORDS=7)
PROMPT_BLOCK = GLOBAL_BASE
DELAYED_BLOCK = GLOBAL_BASE + 8


def input_counter(n, name):
    return INPUT_STRIDE * n + IC[name]


def counter_mapped(k, inputs):
    if k < GLOBAL_BASE:
        return k // INPUT_STRIDE < inputs and k % INPUT_STRIDE < len(INPUT_COUNTERS)
    return k < COUNTER_END


def mapped_counters(inputs):
    return [k for k in range(COUNTER_END) if counter_mapped(k, inputs)]


def counter_name(k):
    if k < GLOBAL_BASE:
        return "IN%d_%s" % (k // INPUT_STRIDE, INPUT_COUNTERS[k % INPUT_STRIDE])
    return GLOBAL_COUNTERS[k - GLOBAL_BASE]
