import numpy as np

from . import numerics as nm

WEAK_USER_DB = 26.0


# FLOAT CHANNELS (K x M, unit average power)

def rayleigh(build, rng):
    shape = (build.layers, build.antennas)
    return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2.0)


def exponential_correlation(size, rho):
    index = np.arange(size)
    return rho ** np.abs(index[:, None] - index[None, :])


def correlated(build, rng, rho_users=0.5, rho_antennas=0.7):
    root_users = np.linalg.cholesky(exponential_correlation(build.layers, rho_users))
    root_antennas = np.linalg.cholesky(exponential_correlation(build.antennas, rho_antennas))
    return root_users @ rayleigh(build, rng) @ root_antennas.T


def steering(antennas, angle):
    return np.exp(1j * np.pi * np.arange(antennas) * np.sin(angle))


def line_of_sight(build, rng, k_factor_db=10.0):
    k_factor = 10.0 ** (k_factor_db / 10.0)
    angles = rng.uniform(-np.pi / 3, np.pi / 3, build.layers)
    direct = np.array([steering(build.antennas, angle) for angle in angles])
    phases = np.exp(2j * np.pi * rng.uniform(size=(build.layers, 1)))
    return (np.sqrt(k_factor / (k_factor + 1)) * phases * direct
            + np.sqrt(1.0 / (k_factor + 1)) * rayleigh(build, rng))


def rank_deficient(build, rng, rank=None):
    rank = build.layers // 2 if rank is None else rank
    left = rayleigh(build, rng)[:, :rank]
    right = (rng.standard_normal((rank, build.antennas))
             + 1j * rng.standard_normal((rank, build.antennas))) / np.sqrt(2.0 * rank)
    return left @ right


def separated_beams(build, rng, spread, gains=None):
    """Users on distinct DFT beams plus a scattered part of relative size spread."""
    beams = rng.choice(build.antennas, build.layers, replace=False)
    index = np.arange(build.antennas)
    base = np.exp(2j * np.pi * np.outer(beams, index) / build.antennas)
    h = base + spread * rayleigh(build, rng)
    if gains is not None:
        h = h * np.asarray(gains)[:, None]
    return h


def weaken_user(h, user=0, db=WEAK_USER_DB):
    h = h.copy()
    h[user] *= 10.0 ** (-db / 20.0)
    return h


# QUANTIZATION

def quantize(h, exponent=None):
    """16-bit mantissas with one exponent, mantissa * 2^(e - 15) ~ h."""
    peak = max(np.max(np.abs(h.real)), np.max(np.abs(h.imag)))
    if exponent is None:
        exponent = 0 if peak == 0 else int(np.ceil(15 + np.log2(peak / nm.MANT_LIMIT)))
        exponent = max(-128, min(127, exponent))
    scale = 2.0 ** (15 - exponent)
    re = np.clip(np.sign(h.real) * np.floor(np.abs(h.real) * scale + 0.5), -32768, 32767).astype(np.int64)
    im = np.clip(np.sign(h.imag) * np.floor(np.abs(h.imag) * scale + 0.5), -32768, 32767).astype(np.int64)
    return re, im, exponent


def saturated(build, rng, exponent):
    """Full-scale mantissas of random sign at a given exponent."""
    shape = (build.layers, build.antennas)
    re = rng.choice([-32768, 32767], size=shape).astype(np.int64)
    im = rng.choice([-32768, 32767], size=shape).astype(np.int64)
    return re, im, exponent


def with_ratio(build, rng, low, high, sigma2=(0, 0), weak=False, attempts=4):
    """Separated-beam channel whose exact ratio r lies in [low, high)."""
    for _ in range(attempts):
        gains = np.ones(build.layers)
        if weak:
            gains[rng.integers(build.layers)] = 10.0 ** (-WEAK_USER_DB / 20.0)
        beams = rng.choice(build.antennas, build.layers, replace=False)
        index = np.arange(build.antennas)
        base = np.exp(2j * np.pi * np.outer(beams, index) / build.antennas)
        scatter = rayleigh(build, rng)
        placed = place_ratio(lambda spread: (base + spread * scatter) * gains[:, None], sigma2, low, high,
                             (0.0, 4.0), 40)
        if placed is not None:
            return placed
    raise ValueError(f"no channel with r in [{low}, {high})")


def with_ratio_sigma(build, rng, make, sigma2, low, high, attempts=4):
    """A channel of the family make, scaled so that with sigma2 its exact ratio r lies in [low, high).

    sigma^2 is fixed in real units, so a weaker channel puts more of the diagonal of A in sigma^2
    and gives a smaller r.
    """
    for _ in range(attempts):
        h = make(build, rng)
        placed = place_ratio(lambda log_gain: h * 2.0 ** log_gain, sigma2, low, high, (-40.0, 40.0), 60)
        if placed is not None:
            return placed
    raise ValueError(f"no channel of {make.__name__} with r in [{low}, {high}) at sigma^2 {sigma2}")


def place_ratio(channel, sigma2, low, high, limits, steps):
    """Quantized channel(x) with r in [low, high), by bisecting x within limits; r must rise with x."""
    lower, upper = limits
    for _ in range(steps):
        middle = 0.5 * (lower + upper)
        re, im, exponent = quantize(channel(middle))
        ratio = nm.analyse(re, im, exponent, sigma2, (0, 0, 0)).ratio_float
        if low <= ratio < high:
            return re, im, exponent
        if ratio < low:
            lower = middle
        else:
            upper = middle
    return None


# POWER-OF-TWO DIAGONAL

def power_of_two_diagonal(build, rng, leak, row_power_log2=29, sig=0):
    """Users on disjoint antenna groups with every Gram diagonal just above 2^n.

    User 0 leaks an entry of size leak onto one antenna of every other user,
    so its row sets r. Each diagonal lies in [2^n, 2^n + 2^(n-16)), which
    equilibration rounds to exactly 2^15, so a threshold can be programmed to
    equal rowsum * 2^16 / diag of the worst row. With sig, the aligned sigma^2
    of exponent 0, the Gram diagonals are placed sig lower so that A's are.
    """
    from math import isqrt
    group = build.antennas // build.layers
    scale = 1 << 13
    slack = 1 << (row_power_log2 - 16)
    re = np.zeros((build.layers, build.antennas), dtype=np.int64)
    im = np.zeros((build.layers, build.antennas), dtype=np.int64)
    for user in range(1, build.layers):
        re[0, user * group] = leak
    for user in range(build.layers):
        own = slice(user * group, (user + 1) * group)
        leakage = int(np.sum(re[user] ** 2) + np.sum(im[user] ** 2))
        for _ in range(1000):
            parts = rng.integers(int(0.7 * scale), int(0.95 * scale), size=2 * group)
            parts *= rng.choice([-1, 1], size=2 * group)
            remainder = (1 << row_power_log2) - sig - leakage - int(np.sum(parts[:-2] ** 2))
            last = int(parts[-1])
            rest = remainder - last * last
            if rest <= 0:
                continue
            first = isqrt(rest - 1) + 1
            if first * first - rest < slack and first <= nm.MANT_LIMIT:
                parts[-2] = first
                break
        else:
            raise ValueError(f"leak {leak} leaves no room for user {user}")
        re[user, own] = parts[:group]
        im[user, own] = parts[group:]
    return re, im, 0
