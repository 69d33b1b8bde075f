"""Bit-exact model of the weight product's arithmetic, written from the steps of the
architecture notes (Product), independent of the RTL."""

from dataclasses import dataclass, field

MANT_BITS = 18  # reciprocal and scale mantissas
SUM_BITS = 18  # magnitude bits kept of a rounded lane sum
OUT_LIMIT = 2**15 - 1


def rnd(value, shift):
    """value * 2^-shift rounded to nearest, ties away from zero."""
    if shift <= 0:
        return value << -shift
    half = 1 << (shift - 1)
    if value >= 0:
        return (value + half) >> shift
    return -((-value + half) >> shift)


def is_tie(value, shift):
    """value * 2^-shift lies exactly half way between two integers."""
    return shift > 0 and value % (1 << shift) == 1 << (shift - 1)


def cut(value):
    """Non-negative value to a rounded MANT_BITS mantissa and the exponent dropped."""
    drop = max(0, value.bit_length() - MANT_BITS)
    mant = rnd(value, drop)
    if mant == 1 << MANT_BITS:
        mant >>= 1
        drop += 1
    return mant, drop


def output_exponent(mant, exp):
    """Smallest e with mant * 2^exp <= 2^(2e), clamped to [-128, 127]."""
    if mant == 0:
        return -128
    e = -200
    while mant * 2.0**exp > 2.0 ** (2 * e):
        e += 1
    return max(-128, min(127, e))


@dataclass
class ProdResult:
    e_out: int
    requests: list = field(default_factory=list)  # (mant, exp) per column, after the target's
    weights: list = field(default_factory=list)  # [m][k] complex mantissas
    sum_ties: int = 0  # lane sums exactly half way at the segment rounding
    output_ties: int = 0  # output mantissas exactly half way


def floor_shift(value, shift):
    """value * 2^-shift rounded toward minus infinity, the rule the product used to have."""
    return value >> shift if shift > 0 else value << -shift


def segment_exponent(part):
    """Exponent that leaves SUM_BITS magnitude bits in the largest sum of a segment."""
    largest = max(max(abs(v) if v >= 0 else abs(v) - 1 for v in pair) for pair in part)
    return max(0, largest.bit_length() - SUM_BITS)


def column_weights(segments, scale_mant, scale_exp, zero=False):
    """W mantissas of one column from its lane sums, a list of (re, im) pairs per segment,
    with the column scale scale_mant * 2^scale_exp applied to the rounded sums."""
    weights = []
    for part in segments:
        e = segment_exponent(part)
        for pair in part:
            out = [max(-OUT_LIMIT, min(OUT_LIMIT, rnd(rnd(v, e) * scale_mant, -(scale_exp + e))))
                   for v in pair]
            weights.append(0j if zero else complex(out[0], out[1]))
    return weights


def prod_model(h, x, tshift, lanes, target, recip, sum_round=rnd):
    """W mantissas for H (K x M), X (K x K) and shifts t_i.

    recip(mant, exp) returns (err, mant, exp) of 1/sqrt(mant * 2^exp). sum_round is the
    rounding of the lane sums, replaced only to show that a test depends on it."""
    layers, antennas = len(h), len(h[0])
    segments = antennas // lanes
    t_mant, t_exp = target
    result = ProdResult(e_out=output_exponent(t_mant, t_exp))
    t_err, t_rmant, t_rexp = recip(t_mant, t_exp)
    sqrt_mant, sqrt_drop = cut(t_mant * t_rmant)
    sqrt_exp = t_exp + t_rexp + sqrt_drop  # sqrt(P) ~ sqrt_mant * 2^sqrt_exp

    t_max = max(tshift)
    weights = [[0j] * layers for _ in range(antennas)]
    for k in range(layers):
        # exact lane sums, then per segment rounding to SUM_BITS magnitude bits
        sums = []
        for m in range(antennas):
            re = im = 0
            for i in range(layers):
                hr, hi = int(h[i][m].real), int(h[i][m].imag)
                xr, xi = int(x[i][k].real), int(x[i][k].imag)
                scale = 1 << (t_max - tshift[i])
                re += (hr * xr + hi * xi) * scale
                im += (hr * xi - hi * xr) * scale
            sums.append((re, im))
        rounded, seg_exp, seg_power = [], [], []
        for s in range(segments):
            part = sums[s * lanes:(s + 1) * lanes]
            e = segment_exponent(part)
            seg_exp.append(e)
            power = 0
            for re, im in part:
                result.sum_ties += is_tie(re, e) + is_tie(im, e)
                vr, vi = sum_round(re, e), sum_round(im, e)
                rounded.append((vr, vi))
                power += vr * vr + vi * vi
            seg_power.append(power)
        e_col = max(seg_exp)
        power = sum(rnd(p, 2 * (e_col - e)) for p, e in zip(seg_power, seg_exp))
        p_mant, p_drop = cut(power)
        p_exp = p_drop + 2 * e_col
        result.requests.append((p_mant, p_exp))
        c_err, c_rmant, c_rexp = recip(p_mant, p_exp)
        scale_mant, scale_exp = rnd(c_rmant * sqrt_mant, MANT_BITS), c_rexp + sqrt_exp + MANT_BITS
        if scale_mant == 1 << MANT_BITS:
            scale_mant, scale_exp = scale_mant >> 1, scale_exp + 1
        # sqrt(P) / sqrt(power) ~ scale_mant * 2^scale_exp
        for m, (vr, vi) in enumerate(rounded):
            e = seg_exp[m // lanes]
            if c_err or t_err:
                weights[m][k] = 0j
                continue
            shift = -(scale_exp + e + 15 - result.e_out)
            out = []
            for v in (vr, vi):
                result.output_ties += is_tie(v * scale_mant, shift)
                out.append(max(-OUT_LIMIT, min(OUT_LIMIT, rnd(v * scale_mant, shift))))
            weights[m][k] = complex(out[0], out[1])
    result.weights = weights
    return result
