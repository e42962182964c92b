# =============================================================================
# test_numerics.py : float operations against exact rationals
# =============================================================================
import math
import random
from fractions import Fraction

from ao_model import numerics as fp


def exact(a):
    return Fraction(0) if a.m == 0 else Fraction(a.m) * Fraction(2) ** a.e


def random_float(rng):
    return fp.norm(rng.randrange(1, 1 << 40)) if rng.random() > 0.05 else fp.ZERO


def test_tables():
    assert fp.LTAB[0] == 65536 and fp.ILTAB[0] == 65536
    assert fp.LTAB[64] == round(65536 * math.sqrt(3))
    assert fp.ILTAB[64] == round(65536 / math.sqrt(3))
    assert fp.SEED[0] == 1016 and fp.SEED[63] == 514
    for k in range(65):
        assert abs(fp.LTAB[k] - 65536 * math.sqrt(1 + k / 32)) <= 0.5
        assert abs(fp.ILTAB[k] - 65536 / math.sqrt(1 + k / 32)) <= 0.5


def test_norm_is_exact_or_truncated():
    rng = random.Random(1)
    for _ in range(2000):
        x = rng.randrange(0, 1 << rng.randrange(1, 60))
        a = fp.norm(x)
        if x == 0:
            assert a.m == 0
            continue
        assert 1 << 24 <= a.m < 1 << 25
        assert exact(a) <= x < exact(a) + Fraction(2) ** max(a.e, 0)


def test_mul_add_truncate_towards_zero():
    rng = random.Random(2)
    for _ in range(2000):
        a, b = random_float(rng), random_float(rng)
        product = fp.mul(a, b)
        total = fp.add(a, b)
        for result, reference in ((product, exact(a) * exact(b)),
                                  (total, exact(a) + exact(b))):
            if reference == 0:
                assert result.m == 0
                continue
            assert 1 << 24 <= result.m < 1 << 25
            assert exact(result) <= reference
            assert (reference - exact(result)) / reference < Fraction(1, 1 << 23)


def test_less_is_exact():
    rng = random.Random(3)
    for _ in range(2000):
        a, b = random_float(rng), random_float(rng)
        assert fp.less(a, b) == (exact(a) < exact(b))
    assert fp.less(fp.ZERO, fp.norm(1))
    assert not fp.less(fp.norm(1), fp.ZERO)


def test_recip_accuracy():
    rng = random.Random(4)
    worst = Fraction(0)
    for _ in range(5000):
        a = fp.norm(rng.randrange(1, 1 << 48))
        r = fp.recip(a)
        error = abs(exact(r) * exact(a) - 1)
        worst = max(worst, error)
    assert worst < Fraction(1, 1 << 21)


def test_mulfix_floor():
    a = fp.norm(3)
    assert fp.mulfix(5, a, 0) == 15
    half = fp.Float(1 << 24, -25)
    assert fp.mulfix(-3, half, 0) == -2
    assert fp.mulfix(3, half, 0) == 1
