# =============================================================================
# test_words.py : CRC-8 and word packing
# =============================================================================
from ao_model import words as wd


def crc_bytes(data):
    crc = 0xFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = ((crc << 1) ^ 0x07) & 0xFF if crc & 0x80 else (crc << 1) & 0xFF
    return crc


def test_crc_matches_bytewise_reference():
    for word in (0, (1 << 128) - 1, 0x0123456789ABCDEF_FEDCBA9876543210,
                 1 << 127, 1 << 8):
        data = (word >> 8).to_bytes(15, "big")
        assert wd.crc8(word) == crc_bytes(data)


def polynomial_remainder(message, bits):
    # init x^bits + M(x) x^8 mod (x^8 + x^2 + x + 1)
    value = (0xFF << bits) ^ (message << 8)
    for bit in range(bits + 7, 7, -1):
        if value >> bit & 1:
            value ^= 0x107 << (bit - 8)
    return value


def test_crc_matches_polynomial_division():
    for word in (0, (1 << 128) - 1, 0xA5 << 100, 0x1234 << 40):
        assert wd.crc8(word) == polynomial_remainder(word >> 8, 120)


def test_all_zero_word_fails():
    assert not wd.crc_ok(0)
    assert wd.crc8(0) != 0


def test_seal_and_single_bit_errors():
    word = wd.with_seq(wd.event_word(3, 100, 5, 900, -7, 1 << 20, 12, 2), 17)
    assert wd.crc_ok(word)
    for bit in range(128):
        assert not wd.crc_ok(word ^ (1 << bit))


def test_fields_round_trip():
    word = wd.event_word(127, 1023, 0, 1, -512, (1 << 24) - 1, 5, 15)
    assert wd.field(word, wd.RING_A) == 127
    assert wd.field(word, wd.INDEX_A) == 1023
    assert wd.field(word, wd.INDEX_B) == 1
    assert wd.signed(wd.field(word, wd.TOF), 10) == -512
    assert wd.field(word, wd.MULT) == (1 << 24) - 1
    assert wd.field(word, wd.GATE) == 15
    marker = wd.time_marker((1 << 48) - 2)
    assert wd.field(marker, wd.KIND) == wd.KIND_MARKER
    assert wd.field(marker, wd.TIME) == (1 << 48) - 2


def test_beat_layout():
    beat = wd.pack_beat(list(range(16)), 16)
    assert beat & 0xFFFF == 0
    assert beat >> 240 == 15
    assert ("%064x" % beat).startswith("000f000e")
