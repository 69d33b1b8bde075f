import math

import numpy as np

RECIP_W = 18
EXP_W = 10
EXP_MAX = (1 << (EXP_W - 1)) - 1
EXP_MIN = -(1 << (EXP_W - 1))
OP_INV = 0
OP_RSQRT = 1

INDEX_BITS = 6
SEED_BITS = 10


def _seed_tables():
    count = 1 << INDEX_BITS
    lo = 1.0 + np.arange(count) / count
    hi = 1.0 + (np.arange(count) + 1) / count
    scale = float(1 << SEED_BITS)
    inv = np.floor(2.0 / (lo + hi) * scale + 0.5)
    even = np.floor(2.0 / (np.sqrt(lo) + np.sqrt(hi)) * scale + 0.5)
    odd = np.floor(2.0 / (np.sqrt(2 * lo) + np.sqrt(2 * hi)) * scale + 0.5)
    return inv.astype(np.int64), even.astype(np.int64), odd.astype(np.int64)


SEED_INV, SEED_EVEN, SEED_ODD = _seed_tables()


def mantissa_core(norm, op, odd):
    """Newton-Raphson on normalized mantissas; returns y2 with 26 fraction bits."""
    norm = np.asarray(norm, dtype=np.int64)
    index = (norm >> (RECIP_W - 1 - INDEX_BITS)) & ((1 << INDEX_BITS) - 1)
    if op == OP_INV:
        seed = SEED_INV[index]
        g = norm
    elif odd:
        seed = SEED_ODD[index]
        g = norm << 1
    else:
        seed = SEED_EVEN[index]
        g = norm

    # first iteration, y0 with 10 fraction bits
    p1 = (g * seed) >> 8
    e1 = p1 * seed if op == OP_RSQRT else p1 << 10
    d1 = (e1 - (1 << 29)) >> 10
    c1 = seed * d1
    y1 = (seed << 7) - (c1 >> (13 if op == OP_RSQRT else 12))

    # second iteration, y1 with 17 fraction bits
    p2 = (g * y1) >> 8
    e2 = p2 * y1 if op == OP_RSQRT else p2 << 17
    d2 = (e2 - (1 << 43)) >> 13
    c2 = y1 * d2
    y2 = (y1 << 9) - (c2 >> (22 if op == OP_RSQRT else 21))
    ranges = {"d1": d1, "y1": y1, "d2": d2, "y2": y2}
    return y2, ranges


def finish(y2, op, scale_exp):
    """Rounds y2 to the output mantissa and forms the exponent; works on arrays."""
    rounded = (y2 + (1 << 7)) >> 8
    carry = rounded >> RECIP_W
    mant = np.where(carry == 1, 1 << (RECIP_W - 1), rounded)
    result_exp = (-(scale_exp >> 1) if op == OP_RSQRT else -scale_exp) - RECIP_W + carry
    return mant, result_exp


def recip(op, mant, exp):
    """Bit-exact result (err, mant, exp) of one request."""
    if mant <= 0:
        return 1, (1 << RECIP_W) - 1, EXP_MAX
    lz = RECIP_W - mant.bit_length()
    norm = mant << lz
    scale_exp = exp - lz + RECIP_W - 1
    y2, _ = mantissa_core(np.array([norm]), op, scale_exp & 1)
    out_mant, result_exp = finish(y2, op, scale_exp)
    if int(result_exp[0]) < EXP_MIN:
        return 1, 1 << (RECIP_W - 1), EXP_MIN
    return 0, int(out_mant[0]), int(result_exp[0])


def exact(op, mant, exp):
    x = math.ldexp(mant, exp)
    return 1.0 / x if op == OP_INV else 1.0 / math.sqrt(x)
