# =============================================================================
# fields.py : pose word, registers and counter map of the motion corrector
# =============================================================================
from .. import words as wd
from ..sorter import fields as sf

# -----------------------------------------------------------------------------
# Pose word fields (msb, lsb)
# -----------------------------------------------------------------------------
P_KIND = (255, 254)
P_QW = (237, 214)
P_QX = (213, 190)
P_QY = (189, 166)
P_QZ = (165, 142)
P_TX = (141, 116)
P_TY = (115, 90)
P_TZ = (89, 64)
P_TIME = (63, 16)
P_SEQ = (15, 8)
P_CRC = (7, 0)

QUAT_FIELDS = (P_QW, P_QX, P_QY, P_QZ)
TRANS_FIELDS = (P_TX, P_TY, P_TZ)
QUAT_W = 24
TRANS_W = 26

KIND_POSE = 0

TIME_MASK = (1 << 48) - 1
COUNTER_MAX = (1 << 48) - 1


def d48(a, b):
    """Signed 48-bit difference a - b."""
    diff = (a - b) & TIME_MASK
    return diff - (1 << 48) if diff >> 47 else diff


# -----------------------------------------------------------------------------
# Pose word CRC-8 over bits 255:8, and packing
# -----------------------------------------------------------------------------
def pose_crc(word):
    return sf.crc8_bytes(word >> 8, 31)


def pose_crc_ok(word):
    return pose_crc(word) == wd.field(word, P_CRC)


def seal_pose(word, seq):
    word = wd.put(word, P_SEQ, seq & 0xFF)
    return wd.put(word, P_CRC, pose_crc(word))


def pose_word(quaternion, translation, time, kind=KIND_POSE):
    """Pose word without sequence count and CRC."""
    word = wd.put(0, P_KIND, kind)
    for bits, value in zip(QUAT_FIELDS, quaternion):
        word = wd.put(word, bits, value)
    for bits, value in zip(TRANS_FIELDS, translation):
        word = wd.put(word, bits, value)
    return wd.put(word, P_TIME, time & TIME_MASK)


def unpack_pose(word):
    quaternion = [wd.signed(wd.field(word, bits), QUAT_W) for bits in QUAT_FIELDS]
    translation = [wd.signed(wd.field(word, bits), TRANS_W) for bits in TRANS_FIELDS]
    return (wd.field(word, P_KIND), quaternion, translation,
            wd.field(word, P_TIME), wd.field(word, P_SEQ))


def seal_event(word, seq):
    return sf.seal_event(word, seq)


def event_crc_ok(word):
    return sf.event_crc(word) == wd.field(word, wd.CRC)


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
OKAY = 0
SLVERR = 2

ID_VALUE = 0x414F4D43
VERSION_VALUE = 0x00010002
POSE_DEPTH = 8
FIFO_DEPTH = 128
LATENCY = 96
HW_CONFIG_VALUE = POSE_DEPTH | (FIFO_DEPTH << 8) | (LATENCY << 20)

REG = dict(ID=0x000, VERSION=0x004, HW_CONFIG=0x008, CTRL=0x00C, STATUS=0x010,
           STICKY=0x014, IRQ_ENABLE=0x018)

# name: (offset, width, reset)
CONFIG = {
    "RADIUS":            (0x020, 25, 400 << 16),
    "FOV_RADIUS":        (0x024, 25, 360 << 16),
    "CRYSTALS_PER_RING": (0x028, 11, 1024),
    "RING_COUNT":        (0x02C, 8, 128),
    "RING_PITCH":        (0x030, 19, 4 << 16),
    "RING_PITCH_RECIP":  (0x034, 29, 1 << 26),
    "PHI0":              (0x038, 32, 0),
    "ANGLE_STEP":        (0x03C, 32, 1 << 22),
    "TOF_BIN_WIDTH":     (0x040, 22, 2 << 16),
    "TOF_BIN_RECIP":     (0x044, 29, 1 << 27),
    "TOF_LIMIT":         (0x048, 9, 511),
    "RESYNC_LENGTH":     (0x04C, 8, 8),
    "POSE_WAIT":         (0x050, 24, 4096),
    "NORM_TOL":          (0x054, 24, 1 << 16),
}
for _name, (_offset, _width, _reset) in CONFIG.items():
    REG[_name] = _offset
CONFIG_BY_OFFSET = {offset: name for name, (offset, _, _) in CONFIG.items()}

# Read-only views of the last mark and the pose in force
POSE_REGS = ["MARK_TIME_LO", "MARK_TIME_HI", "POSE_TIME_LO", "POSE_TIME_HI",
             "POSE_W", "POSE_X", "POSE_Y", "POSE_Z", "POSE_TX", "POSE_TY",
             "POSE_TZ"]
for _k, _name in enumerate(POSE_REGS):
    REG[_name] = 0x080 + 4 * _k

CTRL_RUN = 1
CTRL_COUNTER_CLEAR = 2
CTRL_RESYNC = 4
CTRL_POSE_CLEAR = 8

STATUS_IDLE = 1
STATUS_WAITING = 2
STATUS_BANK = 4
STATUS_EVENT_SEEDED = 8
STATUS_POSE_SEEDED = 16
STATUS_LEVEL_LSB = 8

STICKY_EVENT_ERROR = 1
STICKY_POSE_ERROR = 2
STICKY_POSE_LATE = 4
STICKY_SATURATED = 8
STICKY_CONFIG_ERROR = 16
STICKY_MASK = 0x1F

# -----------------------------------------------------------------------------
# Counters
# -----------------------------------------------------------------------------
COUNTER_BASE = 0x400
COUNTERS = ["WORDS_RECEIVED", "EVENTS_WRITTEN", "MARKERS_WRITTEN", "CRC",
            "STALE", "FORMAT", "CRYSTAL", "MISS", "AXIAL", "TOF", "WORDS_LOST",
            "RESYNCS", "TIME_MARKS", "POSES_RECEIVED", "POSES_ACCEPTED",
            "POSE_CRC", "POSE_FORMAT", "POSE_ORDER", "POSE_NORM", "POSES_LOST",
            "POSES_APPLIED", "POSE_LATE"]
C = {name: k for k, name in enumerate(COUNTERS)}
COUNTER_END = len(COUNTERS)

EVENT_FATES = ["EVENTS_WRITTEN", "MARKERS_WRITTEN", "CRC", "STALE", "FORMAT",
               "CRYSTAL", "MISS", "AXIAL", "TOF"]
POSE_FATES = ["POSES_ACCEPTED", "POSE_CRC", "POSE_FORMAT", "POSE_ORDER",
              "POSE_NORM"]
EVENT_ERRORS = ("CRC", "STALE", "FORMAT", "CRYSTAL")
POSE_ERRORS = ("POSE_CRC", "POSE_FORMAT", "POSE_ORDER", "POSE_NORM")


def balance_errors(counters):
    """Differences of the two counter balances, both zero when they hold."""
    words = counters[C["WORDS_RECEIVED"]] - sum(counters[C[n]] for n in EVENT_FATES)
    poses = counters[C["POSES_RECEIVED"]] - sum(counters[C[n]] for n in POSE_FATES)
    return words, poses
