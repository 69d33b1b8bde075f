from fractions import Fraction

SIG_MAX = (1 << 47) - 1
MANT_MAX = (1 << 17) - 1
RATIO_MAX = 0xFFFF
PATH_SERIES = 0
PATH_EXACT = 1


def rnd_scale(value, shift):
    """rnd(value * 2^-shift), ties away from zero."""
    if shift <= 0:
        return value << -shift
    magnitude = (abs(value) + (1 << (shift - 1))) >> shift
    return -magnitude if value < 0 else magnitude


def saturate(value, limit):
    return max(-limit, min(limit, value))


def align_sigma(mant, sexp, h_exp):
    return min(rnd_scale(mant, -(sexp + 30 - 2 * h_exp)), SIG_MAX)


def gram(rows):
    """Exact G_ij = sum_m H_im conj(H_jm) for rows of (re, im) integer pairs."""
    size = len(rows)
    result = [[(0, 0)] * size for _ in range(size)]
    for i in range(size):
        for j in range(size):
            real = 0
            imag = 0
            for (ar, ai), (br, bi) in zip(rows[i], rows[j]):
                real += ar * br + ai * bi
                imag += ai * br - ar * bi
            result[i][j] = (real, imag)
    return result


def equilibrate(rows, sig):
    """Returns (A', t) with A' as a list of rows of (re, im)."""
    g_mat = gram(rows)
    size = len(rows)
    diag = [g_mat[i][i][0] + sig for i in range(size)]
    unshift = [-((17 - d.bit_length()) // 2) for d in diag]
    top = max(unshift)
    tshift = [max(u, top - 15) for u in unshift]
    norm = []
    for i in range(size):
        row = []
        for j in range(size):
            real, imag = g_mat[i][j]
            if i == j:
                real += sig
            scale = tshift[i] + tshift[j]
            row.append((saturate(rnd_scale(real, scale), MANT_MAX),
                        saturate(rnd_scale(imag, scale), MANT_MAX)))
        norm.append(row)
    return norm, tshift


def row_terms(norm, tshift):
    """rowsum_i and diag_i of every row."""
    size = len(norm)
    t_min = min(tshift)
    sums = []
    diags = []
    for i in range(size):
        total = 0
        for j in range(size):
            if j != i:
                total += (abs(norm[i][j][0]) + abs(norm[i][j][1])) << (tshift[j] - t_min)
        sums.append(total)
        diags.append(norm[i][i][0] << (tshift[i] - t_min))
    return sums, diags


def choose_path(norm, tshift, thresholds):
    """(path, terms) by the first row of the table that holds."""
    sums, diags = row_terms(norm, tshift)

    def at_least(num, den):
        return any(d <= 0 or s * den >= num * d for s, d in zip(sums, diags))

    if at_least(1, 1):
        return PATH_EXACT, 0
    for terms, threshold in zip((2, 3, 4), thresholds):
        if not at_least(threshold, 1 << 16):
            return PATH_SERIES, terms
    return PATH_EXACT, 0


def exact_ratio(norm, tshift):
    """Largest rowsum_i / diag_i, or None when a row has diag_i <= 0."""
    sums, diags = row_terms(norm, tshift)
    if any(d <= 0 for d in diags):
        return None
    return max(Fraction(s, d) for s, d in zip(sums, diags))


def ratio_in_tolerance(reported, ratio):
    """The reported UQ4.12 r against the exact ratio (2 LSB plus 2^-11 relative)."""
    if ratio is None:
        return reported == RATIO_MAX
    slack = Fraction(2, 4096) + ratio / 2048
    low = (ratio - slack) * 4096
    high = (ratio + slack) * 4096
    if low >= RATIO_MAX:
        return reported == RATIO_MAX
    return low <= reported <= min(high, RATIO_MAX)


def reciprocal(mant, exp):
    """1/x for x = mant * 2^exp as (err, mant, exp) with the mantissa in [2^17, 2^18)."""
    if mant <= 0:
        return 1, (1 << 18) - 1, 511
    value = Fraction(1, mant) / Fraction(2) ** exp
    scale = value.numerator.bit_length() - value.denominator.bit_length() - 18
    while value / Fraction(2) ** scale >= (1 << 18):
        scale += 1
    while value / Fraction(2) ** scale < (1 << 17):
        scale -= 1
    result = round(value / Fraction(2) ** scale)
    if result == 1 << 18:
        result = 1 << 17
        scale += 1
    return 0, result, scale
