from dataclasses import dataclass, field
from fractions import Fraction

import numpy as np

SIGMA_LIMIT = (1 << 47) - 1
NORM_LIMIT = (1 << 17) - 1
MANT_LIMIT = 32767
R_CODE_MAX = 0xFFFF
SINGULAR_LOW = 2.0 ** -17
SINGULAR_HIGH = 2.0 ** -15
EXACT_ACCURACY = 2.0 ** -8              # exact path with sigma^2, condition of A up to 100
EXACT_CONDITION_LIMIT = 100.0

PATH_SERIES = 0
PATH_EXACT = 1

RESULT_NONE = 0
RESULT_WEIGHTS = 1
RESULT_SINGULAR = 2
RESULT_STALE = 3


# INTEGER RULES

def rnd_shift(value, shift):
    """Round value * 2^-shift to nearest, ties away from zero."""
    value = int(value)
    if shift <= 0:
        return value << -shift
    half = 1 << (shift - 1)
    if value >= 0:
        return (value + half) >> shift
    return -((-value + half) >> shift)


def saturate(value, limit):
    return max(-limit, min(limit, value))


def ceil_half(value):
    return -((-value) // 2)


def signed8(value):
    value &= 0xFF
    return value - 256 if value & 0x80 else value


def gram(h_re, h_im):
    """Exact Gram G = H H^H of integer mantissas, as (real, imag) int64 arrays."""
    h_re = np.asarray(h_re, dtype=np.int64)
    h_im = np.asarray(h_im, dtype=np.int64)
    g_re = h_re @ h_re.T + h_im @ h_im.T
    g_im = h_im @ h_re.T - h_re @ h_im.T
    return g_re, g_im


def align_sigma(mant, sexp, exponent):
    sig = rnd_shift(mant, -(sexp + 30 - 2 * exponent))
    return min(sig, SIGMA_LIMIT)


def equilibrate(a_re, a_im):
    """Shifts t_i and the normalized matrix A' (Python ints) of A."""
    size = len(a_re)
    diag = [int(a_re[i][i]) for i in range(size)]
    u = [ceil_half(d.bit_length() - 17) for d in diag]
    u_max = max(u)
    t = [max(ui, u_max - 15) for ui in u]
    n_re = [[0] * size for _ in range(size)]
    n_im = [[0] * size for _ in range(size)]
    for i in range(size):
        for j in range(size):
            shift = t[i] + t[j]
            n_re[i][j] = saturate(rnd_shift(int(a_re[i][j]), shift), NORM_LIMIT)
            n_im[i][j] = saturate(rnd_shift(int(a_im[i][j]), shift), NORM_LIMIT)
    return t, n_re, n_im


def dominance(n_re, n_im, t):
    size = len(t)
    t_min = min(t)
    rowsum = []
    diag = []
    for i in range(size):
        total = 0
        for j in range(size):
            if j != i:
                total += (abs(n_re[i][j]) + abs(n_im[i][j])) << (t[j] - t_min)
        rowsum.append(total)
        diag.append(n_re[i][i] << (t[i] - t_min))
    return rowsum, diag


def ratio_at_least(rowsum, diag, threshold):
    """True when some row has rowsum * 2^16 >= T * diag (T in UQ1.16)."""
    return any(d <= 0 or (s << 16) >= threshold * d for s, d in zip(rowsum, diag))


def ratio_at_least_one(rowsum, diag):
    return any(d <= 0 or s >= d for s, d in zip(rowsum, diag))


def choose_path(rowsum, diag, thresholds):
    t1, t2, t3 = thresholds
    if ratio_at_least_one(rowsum, diag):
        return PATH_EXACT, 0
    for terms, threshold in ((2, t1), (3, t2), (4, t3)):
        if not ratio_at_least(rowsum, diag, threshold):
            return PATH_SERIES, terms
    return PATH_EXACT, 0


def ratio_exact(rowsum, diag):
    """Largest rowsum_i / diag_i as a Fraction, or None when unbounded."""
    if any(d <= 0 for d in diag):
        return None
    return max(Fraction(s, d) for s, d in zip(rowsum, diag))


def r_code_ok(code, ratio):
    """Reported UQ4.12 r against the exact ratio, with the stated tolerance."""
    if ratio is None:
        return code == R_CODE_MAX
    exact = float(ratio) * 4096.0
    tolerance = 2.0 + float(ratio) * 2.0
    expected = min(exact, float(R_CODE_MAX))
    if exact + tolerance >= R_CODE_MAX and code == R_CODE_MAX:
        return True
    return abs(code - expected) <= tolerance


def output_exponent(mant, texp):
    if mant == 0:
        return -128
    bits = mant.bit_length()
    log_ceil = texp + (bits - 1 if mant & (mant - 1) == 0 else bits)
    return max(-128, min(127, ceil_half(log_ceil)))


def target_power(mant, texp):
    return float(mant) * 2.0 ** texp


def threshold_code(value):
    """UQ1.16 code of a float ratio, truncated."""
    return max(0, min((1 << 17) - 1, int(value * 65536.0)))


# SUBBAND ANALYSIS

@dataclass
class Subband:
    h_re: np.ndarray
    h_im: np.ndarray
    exponent: int
    sig: int = 0
    a_re: np.ndarray = None
    a_im: np.ndarray = None
    shifts: list = field(default_factory=list)
    n_re: list = None
    n_im: list = None
    rowsum: list = None
    diag: list = None
    ratio: Fraction = None
    path: int = PATH_SERIES
    terms: int = 0

    @property
    def h0(self):
        return self.h_re.astype(np.float64) + 1j * self.h_im.astype(np.float64)

    @property
    def a_float(self):
        return self.a_re.astype(np.float64) + 1j * self.a_im.astype(np.float64)

    @property
    def norm_float(self):
        return np.array(self.n_re, dtype=np.float64) + 1j * np.array(self.n_im, dtype=np.float64)

    @property
    def ratio_float(self):
        return float("inf") if self.ratio is None else float(self.ratio)


def analyse(h_re, h_im, exponent, sigma2, thresholds):
    """Integer front end of one subband: Gram, sigma^2, equilibration, path."""
    sub = Subband(h_re=np.asarray(h_re, dtype=np.int64), h_im=np.asarray(h_im, dtype=np.int64),
                  exponent=exponent)
    g_re, g_im = gram(sub.h_re, sub.h_im)
    sub.sig = align_sigma(sigma2[0], sigma2[1], exponent)
    sub.a_re = g_re + sub.sig * np.eye(len(g_re), dtype=np.int64)
    sub.a_im = g_im
    sub.shifts, sub.n_re, sub.n_im = equilibrate(sub.a_re.tolist(), sub.a_im.tolist())
    sub.rowsum, sub.diag = dominance(sub.n_re, sub.n_im, sub.shifts)
    sub.ratio = ratio_exact(sub.rowsum, sub.diag)
    sub.path, sub.terms = choose_path(sub.rowsum, sub.diag, thresholds)
    return sub


# FLOAT REFERENCE

def series_steps(norm, terms, step_round=None):
    """Horner steps X_0 = D^-1, X_j = D^-1 - D^-1 E X_(j-1) up to X_N, each passed through step_round."""
    d_inv = np.diag(1.0 / np.diag(norm).real)
    off = norm - np.diag(np.diag(norm))
    steps = [d_inv.astype(np.complex128)]
    for _ in range(terms):
        step = d_inv - d_inv @ off @ steps[-1]
        steps.append(step if step_round is None else step_round(step))
    return steps


def series_inverse(norm, terms):
    """Truncated series sum_{n=0..N} (-D^-1 E)^n D^-1 by Horner steps."""
    return series_steps(norm, terms)[-1]


def truncation_bound(ratio, terms):
    return ratio ** (terms + 1) / (1.0 - ratio)


def normalize_columns(w, power):
    norms = np.sqrt(np.sum(np.abs(w) ** 2, axis=0))
    scale = np.where(norms > 0, np.sqrt(power) / np.where(norms > 0, norms, 1.0), 0.0)
    return w * scale[np.newaxis, :], scale


def reference_weights(sub, power):
    """Float64 W = H0^H A^-1 with every column at power P."""
    inverse = np.linalg.inv(sub.a_float)
    w, _ = normalize_columns(sub.h0.conj().T @ inverse, power)
    return w


def series_weights(sub, power):
    """Float64 weights of the truncated series, before output rounding."""
    scale = np.diag(2.0 ** -np.array(sub.shifts, dtype=np.float64))
    inverse = scale @ series_inverse(sub.norm_float, sub.terms) @ scale
    w, _ = normalize_columns(sub.h0.conj().T @ inverse, power)
    return w


def quantize_weights(w, e_out):
    scale = 2.0 ** (15 - e_out)
    re = np.array([[saturate(rnd_float(x * scale), MANT_LIMIT) for x in row] for row in w.real])
    im = np.array([[saturate(rnd_float(x * scale), MANT_LIMIT) for x in row] for row in w.imag])
    return re, im


def rnd_float(value):
    return int(np.sign(value) * np.floor(abs(value) + 0.5))


def weights_value(w_re, w_im, e_out):
    return (np.asarray(w_re, dtype=np.float64) + 1j * np.asarray(w_im, dtype=np.float64)) * 2.0 ** (e_out - 15)


def series_accuracy(sub, w_hw, power):
    """||X_hw - X_ref||_inf / ||X_ref||_inf of the verification figures."""
    h0 = sub.h0
    x_hw = np.linalg.solve(h0 @ h0.conj().T, h0 @ w_hw)
    inverse = np.linalg.inv(sub.a_float)
    _, scale = normalize_columns(h0.conj().T @ inverse, power)
    x_ref = inverse * scale[np.newaxis, :]
    return inf_norm(x_hw - x_ref) / inf_norm(x_ref)


def output_rounding_bound(sub, power, e_out, w_re=None, w_im=None):
    """Largest relative infinity-norm error that rounding W to the output format brings into the
    X that series_accuracy recovers, for this subband's H0, A and layer power.

    Every part is within half an LSB of its unrounded value. Given the mantissas, a part at the
    saturation limit is allowed a whole LSB, because a normalized entry can reach 2^15 LSB.
    """
    h0 = sub.h0
    recovery = np.linalg.solve(h0 @ h0.conj().T, h0)
    lsb = 2.0 ** (e_out - 15)
    shape = (h0.shape[1], h0.shape[0])
    re_part = np.full(shape, 0.5)
    im_part = np.full(shape, 0.5)
    if w_re is not None:
        re_part[np.abs(np.asarray(w_re)) >= MANT_LIMIT] = 1.0
        im_part[np.abs(np.asarray(w_im)) >= MANT_LIMIT] = 1.0
    entry = lsb * np.hypot(re_part, im_part)
    inverse = np.linalg.inv(sub.a_float)
    _, scale = normalize_columns(h0.conj().T @ inverse, power)
    return inf_norm(np.abs(recovery) @ entry) / inf_norm(inverse * scale[np.newaxis, :])


# SERIES INVERSE AT THE SERIES UNIT
# The series unit writes each column of X' = A'^-1 as 18-bit mantissas under a block exponent of
# its own, and the exponent does not leave the unit (the layer normalization absorbs it).

BLOCK_MANT_LIMIT = (1 << 17) - 1


def block_mantissas(x, limit=BLOCK_MANT_LIMIT):
    """Each column as mantissas within +-limit and the power of two that scales it there."""
    mantissas = np.zeros_like(x, dtype=np.complex128)
    exponents = np.zeros(x.shape[1], dtype=int)
    for k in range(x.shape[1]):
        peak = max(np.max(np.abs(x[:, k].real)), np.max(np.abs(x[:, k].imag)))
        if peak == 0:
            continue
        exponents[k] = int(np.floor(np.log2(limit / peak)))
        column = x[:, k] * 2.0 ** exponents[k]
        mantissas[:, k] = [complex(saturate(rnd_float(v.real), limit), saturate(rnd_float(v.imag), limit))
                           for v in column]
    return mantissas, exponents


def block_round(x, limit=BLOCK_MANT_LIMIT):
    """Each column rounded to mantissas within +-limit under one power-of-two exponent."""
    mantissas, exponents = block_mantissas(x, limit)
    return mantissas * 2.0 ** -exponents[np.newaxis, :]


def column_fits(x, reference):
    """log2 of each column's least-squares fit to reference, or None where the fit is not positive."""
    fits = []
    for k in range(x.shape[1]):
        power = np.vdot(x[:, k], x[:, k]).real
        fit = np.vdot(x[:, k], reference[:, k]).real / power if power > 0 else 0.0
        fits.append(np.log2(fit) if fit > 0 else None)
    return fits


def fit_columns(x, reference):
    """x with each column times the power of two nearest its least-squares fit to reference.

    Returns the scaled matrix and, per column, how far the fit lies from that power of two in
    log2 (0 when the column differs from the reference only by its exponent). A column whose
    fit is not positive is returned as zeros with an offset of infinity.
    """
    x = np.asarray(x)
    out = np.zeros_like(x, dtype=np.complex128)
    offsets = np.full(x.shape[1], np.inf)
    for k, fit in enumerate(column_fits(x, reference)):
        if fit is not None:
            offsets[k] = fit - round(fit)
            out[:, k] = x[:, k] * 2.0 ** round(fit)
    return out, offsets


def probe_inverse(sub, columns):
    """Series-unit output on the scale of A^-1, and the float64 inverse of A.

    columns is the K x K matrix of complex mantissas with column k as the unit wrote it. The row
    shifts of the equilibration are undone, and the column's own scale (its block exponent and
    2^-t_k) is the power of two nearest the fit, which is exact for a column within about a third
    of its reference.
    """
    scale = 2.0 ** -np.array(sub.shifts, dtype=np.float64)
    reference = np.linalg.inv(sub.a_float)
    x_hw, offsets = fit_columns(scale[:, np.newaxis] * np.asarray(columns), reference)
    return x_hw, reference, offsets


def relative_error(x, reference):
    return inf_norm(x - reference) / inf_norm(reference)


def probe_accuracy(sub, columns):
    """||X_hw - A^-1||_inf / ||A^-1||_inf of the series unit's output."""
    x_hw, reference, offsets = probe_inverse(sub, columns)
    if np.isinf(offsets).any():
        return float("inf")
    return relative_error(x_hw, reference)


def lsb_offsets(mantissas, reference):
    """Mantissas less the nearest rounding of reference in their own column LSB, as complex integers.

    The LSB of a column is the power of two nearest its least-squares fit to reference.
    """
    mantissas = np.asarray(mantissas)
    out = np.full(mantissas.shape, np.nan, dtype=np.complex128)
    for k, fit in enumerate(column_fits(mantissas, reference)):
        if fit is not None:
            ideal = reference[:, k] * 2.0 ** -round(fit)
            out[:, k] = mantissas[:, k] - np.array([complex(rnd_float(v.real), rnd_float(v.imag)) for v in ideal])
    return out


def step_report(sub, captured):
    """Step-by-step comparison of the unit's X'_j with the series on A'.

    captured maps j to the K x K mantissas of X'_j seen in the unit. For every captured step it
    gives the error against the float64 step (the accumulated error), against the steps rounded to
    the stated format, and the error of that step alone, taken from the unit's own X'_(j-1) (from
    the exact D^-1 for the first step), with its mantissas less the nearest rounding of that step.
    """
    norm = sub.norm_float
    exact = series_steps(norm, sub.terms)
    rounded = series_steps(norm, sub.terms, block_round)
    d_inv = np.diag(1.0 / np.diag(norm).real)
    off = norm - np.diag(np.diag(norm))
    rows = []
    previous = (0, exact[0])
    for j in sorted(captured):
        seen, _ = fit_columns(np.asarray(captured[j]), exact[j])
        local = offsets = None
        if previous[0] == j - 1:
            alone = d_inv - d_inv @ off @ previous[1]
            local = relative_error(fit_columns(np.asarray(captured[j]), alone)[0], alone)
            offsets = lsb_offsets(captured[j], alone)
        rows.append(dict(step=j, float_error=relative_error(seen, exact[j]),
                         format_error=relative_error(fit_columns(np.asarray(captured[j]), rounded[j])[0], rounded[j]),
                         format_floor=relative_error(rounded[j], exact[j]), local_error=local, lsb_offsets=offsets))
        previous = (j, seen)
    return rows


def sigma_in_mantissas(sigma2, exponent):
    """Unrounded sigma^2 on the integer scale of the Gram of the mantissas."""
    return float(sigma2[0]) * 2.0 ** (sigma2[1] + 30 - 2 * exponent)


def regularized_condition(sub, sigma2):
    h0 = sub.h0
    a = h0 @ h0.conj().T + sigma_in_mantissas(sigma2, sub.exponent) * np.eye(h0.shape[0])
    return float(np.linalg.cond(a))


def regularized_accuracy(sub, w_hw, power, sigma2):
    """Worst column of W against float64 H0^H (H0 H0^H + sigma^2 I)^-1, relative infinity norm."""
    h0 = sub.h0
    a = h0 @ h0.conj().T + sigma_in_mantissas(sigma2, sub.exponent) * np.eye(h0.shape[0])
    w_ref, _ = normalize_columns(h0.conj().T @ np.linalg.inv(a), power)
    errors = np.max(np.abs(w_hw - w_ref), axis=0) / np.max(np.abs(w_ref), axis=0)
    return float(np.max(errors))


def inf_norm(matrix):
    return float(np.max(np.sum(np.abs(matrix), axis=1)))


def leakage_db(h0, w):
    """Worst inter-layer leakage of H W, largest off-diagonal over diagonal power per column."""
    effective = np.abs(h0 @ w) ** 2
    worst = -np.inf
    for k in range(effective.shape[1]):
        diag = effective[k, k]
        off = np.delete(effective[:, k], k).max() if effective.shape[0] > 1 else 0.0
        if diag <= 0:
            return np.inf
        worst = max(worst, 10.0 * np.log10(max(off, 1e-300) / diag))
    return worst


def column_power_error(w, power):
    powers = np.sum(np.abs(w) ** 2, axis=0)
    return float(np.max(np.abs(powers - power) / power))


def gram_condition(h0):
    singular = np.linalg.svd(h0, compute_uv=False)
    return float((singular[0] / singular[-1]) ** 2) if singular[-1] > 0 else float("inf")


# EXACT PATH PIVOTS

def ldl_pivots(matrix):
    """Pivots of an unpivoted LDL^H, stopping after the first non-positive one."""
    size = matrix.shape[0]
    lower = np.eye(size, dtype=np.complex128)
    pivots = np.zeros(size)
    for k in range(size):
        pivots[k] = (matrix[k, k] - np.sum(np.abs(lower[k, :k]) ** 2 * pivots[:k])).real
        if pivots[k] <= 0:
            return pivots[:k + 1]
        for i in range(k + 1, size):
            lower[i, k] = (matrix[i, k] - np.sum(lower[i, :k] * lower[k, :k].conj() * pivots[:k])) / pivots[k]
    return pivots


def singular_class(sub):
    """RESULT_WEIGHTS, RESULT_SINGULAR or None where either outcome is allowed."""
    norm = sub.norm_float
    pivots = ldl_pivots(norm)
    lowest = np.inf
    for k, pivot in enumerate(pivots):
        diag = norm[k, k].real
        if diag <= 0 or pivot <= 0:
            return RESULT_SINGULAR
        lowest = min(lowest, pivot / diag)
        if lowest < SINGULAR_LOW:
            return RESULT_SINGULAR
    if lowest > SINGULAR_HIGH:
        return RESULT_WEIGHTS
    return None


# SERIES LIMIT AT THE SERIES UNIT
# Every series subband, column by column, against a limit from the format of X (doc/verification.rst,
# Hard limit at the series unit).

RECIP_ERROR = 2.0 ** -17                # one LSB of an 18-bit D^-1 mantissa
BLOCK_PEAK_MIN = 2.0 ** 16 - 2.0 ** 5   # smallest largest part of an X column
HIGHER_ORDER = 2.0


def vector_norm(matrix):
    """Largest modulus of each column."""
    return np.max(np.abs(matrix), axis=0)


def series_limits(sub):
    """Per column k, the limit on ||x_k - A^-1 e_k||_inf / ||A^-1 e_k||_inf at the series unit.

    Truncation on the 18-bit A' as the unit sees it, the exact effect of rounding A to A', and
    twice the first-order effect of the D^-1 rounding and of the block rounding of each step.
    """
    t = np.array(sub.shifts, dtype=np.float64)
    scale = np.diag(2.0 ** -t)
    norm = sub.norm_float
    reference = np.linalg.inv(sub.a_float)
    rounded = scale @ np.linalg.inv(norm) @ scale
    ratio = sub.ratio_float
    steps = [scale @ step @ scale for step in series_steps(norm, sub.terms)]
    weight = 2.0 ** (t - t.min())
    rounding = np.zeros(len(t))
    for j, step in enumerate(steps):
        term = RECIP_ERROR * vector_norm(step)
        if j > 0:
            term += np.max(weight[:, np.newaxis] * np.abs(step), axis=0) / (np.sqrt(2.0) * BLOCK_PEAK_MIN)
        rounding += ratio ** (sub.terms - j) * term
    reference_norm = vector_norm(reference)
    truncation = truncation_bound(ratio, sub.terms) * vector_norm(rounded)
    return (truncation + vector_norm(rounded - reference) + HIGHER_ORDER * rounding) / reference_norm


def series_column_errors(sub, columns):
    """Per column k, ||x_k - A^-1 e_k||_inf / ||A^-1 e_k||_inf of the series unit's output."""
    x_hw, reference, offsets = probe_inverse(sub, columns)
    errors = vector_norm(x_hw - reference) / vector_norm(reference)
    errors[np.isinf(offsets)] = np.inf
    return errors


# PRODUCT AT THE PORTS
# The weights of a series subband from the X' mantissas that the series unit wrote, by the
# steps of the product (architecture notes, Product) and the reciprocal unit (architecture
# notes, Reciprocal unit). Every dropped bit rounds to nearest, ties away from zero.

PRODUCT_MANT_BITS = 18
RSQRT_INDEX_BITS = 6
RSQRT_SEED_BITS = 10


def rsqrt_seed(index, odd):
    """round(2^10 x 2 / (sqrt(a) + sqrt(b))) for the interval [a, b) of g."""
    low = (1.0 + index / 64.0) * (2.0 if odd else 1.0)
    high = (1.0 + (index + 1) / 64.0) * (2.0 if odd else 1.0)
    return int(np.floor(2.0 / (np.sqrt(low) + np.sqrt(high)) * 2 ** RSQRT_SEED_BITS + 0.5))


RSQRT_SEEDS = [[rsqrt_seed(index, odd) for index in range(1 << RSQRT_INDEX_BITS)] for odd in (0, 1)]


def reciprocal_sqrt(mant, exp):
    """1/sqrt(mant * 2^exp) as (error, mantissa, exponent), mantissa in [2^17, 2^18)."""
    if mant <= 0:
        return True, 0, 0
    length = mant.bit_length()
    norm = mant << (PRODUCT_MANT_BITS - length)
    power = exp + length - 1
    odd = power & 1
    g = norm << odd
    seed = RSQRT_SEEDS[odd][norm >> (PRODUCT_MANT_BITS - 1 - RSQRT_INDEX_BITS) & 63]

    # step 1: g y0 to 19 fraction bits, d to 19, y1 to 17
    gy = g * seed >> 8
    d = (gy * seed - (1 << 29)) >> 10
    y1 = (seed << 7) - (seed * d >> 13)

    # step 2: g y1 to 26 fraction bits, d to 30, y2 to 26
    gy = g * y1 >> 8
    d = (gy * y1 - (1 << 43)) >> 13
    y2 = (y1 << 9) - (y1 * d >> 22)

    result = (y2 + (1 << 7)) >> 8
    carry = result >> PRODUCT_MANT_BITS
    if carry:
        result = 1 << (PRODUCT_MANT_BITS - 1)
    return False, result, -(power >> 1) - PRODUCT_MANT_BITS + carry


def cut_mantissa(value):
    """Non-negative value as a rounded 18-bit mantissa and the exponent dropped."""
    drop = max(0, value.bit_length() - PRODUCT_MANT_BITS)
    mant = rnd_shift(value, drop)
    if mant == 1 << PRODUCT_MANT_BITS:
        mant >>= 1
        drop += 1
    return mant, drop


def rnd_shift_array(values, shift):
    """rnd_shift over an int64 array."""
    if shift <= 0:
        return values << -shift
    if shift > 62:
        return np.array([rnd_shift(int(value), shift) for value in values], dtype=np.int64)
    half = 1 << (shift - 1)
    magnitude = (np.abs(values) + half) >> shift
    return np.where(values < 0, -magnitude, magnitude)


def signed_length(values):
    """Bit length of the magnitude of each two's-complement value (of ~v for a negative v)."""
    magnitude = np.where(values < 0, -values - 1, values)
    largest = int(np.max(magnitude)) if magnitude.size else 0
    return largest.bit_length()


def product_weights(h_re, h_im, columns, shifts, lanes, target):
    """W mantissas (M x K, real and imaginary) of H^H X from the X' mantissas of a series subband.

    columns is the K x K matrix of complex X' mantissas as the series unit wrote them, shifts
    the equilibration shifts t_i, lanes the array lanes L and target the TARGET (mant, exp).
    """
    h_re = np.asarray(h_re, dtype=np.int64)
    h_im = np.asarray(h_im, dtype=np.int64)
    x_re = np.asarray(np.real(columns)).astype(np.int64)
    x_im = np.asarray(np.imag(columns)).astype(np.int64)
    layers, antennas = h_re.shape
    e_out = output_exponent(*target)
    w_re = np.zeros((antennas, layers), dtype=np.int64)
    w_im = np.zeros((antennas, layers), dtype=np.int64)

    # sqrt(P) = P / sqrt(P)
    target_error, target_mant, target_exp = reciprocal_sqrt(target[0], target[1])
    if target_error:
        return w_re, w_im
    root_mant, root_drop = cut_mantissa(target[0] * target_mant)
    root_exp = target[1] + target_exp + root_drop

    # lane sums of conj(H) X with the rows of X' taken to one scale
    row_scale = np.left_shift(np.int64(1), max(shifts) - np.array(shifts, dtype=np.int64))
    sums_re = h_re.T @ (x_re * row_scale[:, np.newaxis]) + h_im.T @ (x_im * row_scale[:, np.newaxis])
    sums_im = h_re.T @ (x_im * row_scale[:, np.newaxis]) - h_im.T @ (x_re * row_scale[:, np.newaxis])

    for k in range(layers):
        # capture, segment by segment
        rounded_re, rounded_im, exponents, powers = [], [], [], []
        for start in range(0, antennas, lanes):
            part_re = sums_re[start:start + lanes, k]
            part_im = sums_im[start:start + lanes, k]
            exponent = max(0, max(signed_length(part_re), signed_length(part_im)) - PRODUCT_MANT_BITS)
            v_re = rnd_shift_array(part_re, exponent)
            v_im = rnd_shift_array(part_im, exponent)
            rounded_re.append(v_re)
            rounded_im.append(v_im)
            exponents.append(exponent)
            powers.append(int(np.sum(v_re * v_re + v_im * v_im)))

        # column power and its reciprocal square root
        column_exp = max(exponents)
        power = sum(rnd_shift(p, 2 * (column_exp - e)) for p, e in zip(powers, exponents))
        power_mant, power_drop = cut_mantissa(power)
        error, inverse_mant, inverse_exp = reciprocal_sqrt(power_mant, power_drop + 2 * column_exp)
        if error:
            continue

        # column scale sqrt(P) / sqrt(power)
        scale_mant = rnd_shift(inverse_mant * root_mant, PRODUCT_MANT_BITS)
        scale_exp = inverse_exp + root_exp + PRODUCT_MANT_BITS
        if scale_mant == 1 << PRODUCT_MANT_BITS:
            scale_mant >>= 1
            scale_exp += 1

        # output
        for segment, start in enumerate(range(0, antennas, lanes)):
            shift = -(scale_exp + exponents[segment] + 15 - e_out)
            for values, out in ((rounded_re[segment], w_re), (rounded_im[segment], w_im)):
                out[start:start + lanes, k] = np.clip(rnd_shift_array(values * scale_mant, shift),
                                                      -MANT_LIMIT, MANT_LIMIT)
    return w_re, w_im
