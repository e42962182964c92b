# =============================================================================
# numerics.py : float operations and constant tables of the setup
# =============================================================================
from collections import namedtuple
from math import isqrt

MANT_BITS = 25
MANT_TOP = 1 << (MANT_BITS - 1)

Float = namedtuple("Float", "m e")
ZERO = Float(0, 0)


# -----------------------------------------------------------------------------
# Constant tables, round half up
# -----------------------------------------------------------------------------
def _round_sqrt(numerator, denominator):
    # floor(sqrt(n / d) + 1/2) = (floor(2 sqrt(n / d)) + 1) // 2
    return (isqrt((4 * numerator) // denominator) + 1) // 2


LTAB = [_round_sqrt((1 << 32) * (32 + k), 32) for k in range(65)]
ILTAB = [_round_sqrt((1 << 32) * 32, 32 + k) for k in range(65)]
SEED = [((1 << 18) + (129 + 2 * k)) // (2 * (129 + 2 * k)) for k in range(64)]


def msb(value):
    return value.bit_length() - 1


def shift(value, amount):
    return value << amount if amount >= 0 else value >> (-amount)


# -----------------------------------------------------------------------------
# Operations
# -----------------------------------------------------------------------------
def norm(value):
    assert value >= 0
    if value == 0:
        return ZERO
    top = msb(value)
    if top >= 24:
        return Float(value >> (top - 24), top - 24)
    return Float(value << (24 - top), top - 24)


def mul(a, b):
    if a.m == 0 or b.m == 0:
        return ZERO
    product = a.m * b.m
    if product >= 1 << 49:
        return Float(product >> 25, a.e + b.e + 25)
    return Float(product >> 24, a.e + b.e + 24)


def add(a, b):
    if a.m == 0:
        return b
    if b.m == 0:
        return a
    if a.e < b.e:
        a, b = b, a
    distance = a.e - b.e
    total = a.m + (b.m >> distance if distance < 25 else 0)
    if total >= 1 << 25:
        return Float(total >> 1, a.e + 1)
    return Float(total, a.e)


def less(a, b):
    if a.m == 0:
        return b.m != 0
    if b.m == 0:
        return False
    base = min(a.e, b.e)
    return (a.m << (a.e - base)) < (b.m << (b.e - base))


def recip(a):
    assert a.m != 0
    y = SEED[(a.m >> 18) & 63] << 16
    for _ in range(2):
        t = (a.m * y) >> 24
        c = (1 << 27) - t
        y = (y * c) >> 26
    r = norm(y)
    return Float(r.m, r.e - 50 - a.e)


def mulfix(x, a, frac):
    if a.m == 0:
        return 0
    amount = a.e + frac
    if amount >= 0:
        return (x * a.m) << amount
    return (x * a.m) >> (-amount)


def scale_exp(a, delta):
    return a if a.m == 0 else Float(a.m, a.e + delta)


def value(a):
    """Exact real value as a float (test helper)."""
    return 0.0 if a.m == 0 else a.m * 2.0 ** a.e
