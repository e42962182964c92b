# =============================================================================
# words.py : event word fields, CRC-8 and data file formats
# =============================================================================

# -----------------------------------------------------------------------------
# Word fields (msb, lsb)
# -----------------------------------------------------------------------------
KIND = (127, 126)
RING_A = (125, 119)
INDEX_A = (118, 109)
RING_B = (108, 102)
INDEX_B = (101, 92)
TOF = (91, 82)
MULT = (81, 58)
ADD = (57, 34)
GATE = (33, 30)
SEQ = (15, 8)
CRC = (7, 0)
CODE = (125, 122)
SUBSET = (31, 16)
TIME = (63, 16)

KIND_EVENT = 0
KIND_MARKER = 1
MARK_SUBSET_END = 0
MARK_TIME = 1

CRC_POLY = 0x07
CRC_INIT = 0xFF


def field(word, bits):
    msb, lsb = bits
    return (word >> lsb) & ((1 << (msb - lsb + 1)) - 1)


def put(word, bits, value):
    msb, lsb = bits
    mask = ((1 << (msb - lsb + 1)) - 1) << lsb
    return (word & ~mask) | ((value << lsb) & mask)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# -----------------------------------------------------------------------------
# CRC-8 over bits 127:8
# -----------------------------------------------------------------------------
def crc8(word):
    crc = CRC_INIT
    for bit in range(127, 7, -1):
        feedback = ((crc >> 7) & 1) ^ ((word >> bit) & 1)
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= CRC_POLY
    return crc


def seal(word):
    return put(word, CRC, crc8(word))


def crc_ok(word):
    return crc8(word) == field(word, CRC)


# -----------------------------------------------------------------------------
# Word builders (sequence count and CRC filled by the caller)
# -----------------------------------------------------------------------------
def event_word(ring_a, index_a, ring_b, index_b, tof, mult, add, gate=0,
               kind=KIND_EVENT):
    word = 0
    word = put(word, KIND, kind)
    word = put(word, RING_A, ring_a)
    word = put(word, INDEX_A, index_a)
    word = put(word, RING_B, ring_b)
    word = put(word, INDEX_B, index_b)
    word = put(word, TOF, tof & 0x3FF)
    word = put(word, MULT, mult)
    word = put(word, ADD, add)
    word = put(word, GATE, gate)
    return word


def subset_marker(subset, code=MARK_SUBSET_END, payload=0):
    word = put(payload, KIND, KIND_MARKER)
    word = put(word, CODE, code)
    return put(word, SUBSET, subset)


def time_marker(time, payload=0):
    word = put(payload, KIND, KIND_MARKER)
    word = put(word, CODE, MARK_TIME)
    return put(word, TIME, time)


def with_seq(word, seq):
    return seal(put(word, SEQ, seq & 0xFF))


# -----------------------------------------------------------------------------
# Beats and files
# -----------------------------------------------------------------------------
def pack_beat(values, width):
    beat = 0
    for j, value in enumerate(values):
        beat |= (int(value) & ((1 << width) - 1)) << (width * j)
    return beat


def unpack_beat(beat, width, count):
    mask = (1 << width) - 1
    return [(beat >> (width * j)) & mask for j in range(count)]


def write_words(path, words):
    with open(path, "w") as handle:
        for word in words:
            handle.write("%032x\n" % word)


def write_frame(path, beats):
    with open(path, "w") as handle:
        for beat, last in beats:
            handle.write("%064x %d\n" % (beat, 1 if last else 0))


def write_mem(path, beats):
    with open(path, "w") as handle:
        for beat in beats:
            handle.write("%064x\n" % beat)


def voxel_beats(image, width=16):
    per_beat = 256 // width
    flat = [int(v) for v in image]
    return [pack_beat(flat[k:k + per_beat], width)
            for k in range(0, len(flat), per_beat)]


def frame_beats(image):
    beats = voxel_beats(image)
    return [(beat, k == len(beats) - 1) for k, beat in enumerate(beats)]
