"""Unit tests of bzf_chol: factors and inverse against float64, singular rule, range, cycles."""

import random
import re
from collections import deque

import cocotb
import numpy as np
import scipy.linalg
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

MANT_W = 18
RECIP_W = 18
RECIP_EXP_W = 10
DIAG_LIMIT = (1 << 17) - 1
SINGULAR_LOW = 2.0**-17  # float64 pivot ratios between these may go either way
SINGULAR_HIGH = 2.0**-15
ACCURACY = 2.0**-14  # relative infinity-norm error of X for condition numbers up to 100
CYCLE_LIMIT = 3000  # accept to done, 16 x 16
THROUGHPUT_TARGET = 560  # sustained cycles per subband, large build
WATCHDOG_CYCLES = 4000  # per subband
PIVOT_FRAC = 30  # d_j in Q1.30 of A' 2^-17
L_FRAC = 22  # L in Q10.22
PROBE_W = 32
SLOTS = 2
RANGE_REGULAR = 2.0**22  # X over the largest 1/p_j: below, never clipped
RANGE_SINGULAR = 2.0**25  # at or above, always reported singular


def clog2(value):
    return (value - 1).bit_length() if value > 1 else 0


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class Fields:
    """Packed struct with fields listed most significant first."""

    def __init__(self, *fields):
        self.fields = list(fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        out = {}
        for name, width in reversed(self.fields):
            out[name] = word & ((1 << width) - 1)
            word >>= width
        return out


class Build:
    def __init__(self, dut):
        self.K = int(dut.LAYERS.value)
        self.C = int(dut.CARRIERS.value)
        self.ctx_count = int(dut.CONTEXTS.value)
        car_w = clog2(self.C) if self.C > 1 else 1
        ctx_w = clog2(self.ctx_count)
        layer_w = clog2(self.K)
        self.row_w = 2 * MANT_W * self.K
        self.sb = Fields(("car", car_w), ("jslot", 1), ("ctx", ctx_w), ("sub", 7), ("age", 8))
        self.aux = Fields(("we", 1), ("car", car_w), ("ctx", ctx_w), ("word", layer_w),
                          ("data", self.row_w))
        self.rcp_req = Fields(("op", 1), ("mant", RECIP_W + 1), ("exp", RECIP_EXP_W), ("tag", 8))
        self.rcp_resp = Fields(("err", 1), ("mant", RECIP_W), ("exp", RECIP_EXP_W), ("tag", 8))
        self.name = "large" if self.K == 16 else "small"
        self.sb_w = car_w + 1 + ctx_w + 7 + 8

    def car_of(self, ctx):
        return ctx // 4


def probe_value(handle):
    """A probe as an integer, with bits never written (unknown) read as zero."""
    return int(re.sub("[^01]", "0", str(handle.value)), 2)


def pack_row(values):
    mask = (1 << MANT_W) - 1
    word = 0
    for index, value in enumerate(values):
        entry = (int(value.real) & mask) | ((int(value.imag) & mask) << MANT_W)
        word |= entry << (2 * MANT_W * index)
    return word


def unpack_row(word, count):
    out = []
    for index in range(count):
        entry = word >> (2 * MANT_W * index)
        out.append(complex(to_signed(entry, MANT_W), to_signed(entry >> MANT_W, MANT_W)))
    return out


# STIMULUS
def to_aprime(matrix, rng):
    """Unit-diagonal Hermitian matrix scaled to diagonals in [2^15, 2^17) and rounded to A'."""
    k = matrix.shape[0]
    scale = np.sqrt(np.array([2.0 ** rng.uniform(15.2, 16.95) for _ in range(k)]))
    scaled = matrix * np.outer(scale, scale)
    out = np.zeros((k, k), dtype=complex)
    for i in range(k):
        for j in range(i, k):
            re = int(np.clip(np.round(scaled[i, j].real), -DIAG_LIMIT, DIAG_LIMIT))
            im = 0 if i == j else int(np.clip(np.round(scaled[i, j].imag), -DIAG_LIMIT, DIAG_LIMIT))
            out[i, j] = complex(re, im)
            out[j, i] = complex(re, -im)
    return out


def unit_diagonal(matrix):
    d = np.sqrt(np.real(np.diag(matrix)))
    return matrix / np.outer(d, d)


def hpd_matrix(k, cond, rng):
    """A' with a condition number near cond and never above it (from 4 up)."""
    nrng = np.random.default_rng(rng.randrange(1 << 30))
    q, _ = np.linalg.qr(nrng.standard_normal((k, k)) + 1j * nrng.standard_normal((k, k)))
    spread = cond
    for _ in range(40):
        values = np.geomspace(1.0, 1.0 / spread, k)
        matrix = to_aprime(unit_diagonal((q * values) @ q.conj().T), rng)
        actual = np.linalg.cond(matrix)
        if cond < 4 or 0.7 * cond <= actual <= cond:
            return matrix
        spread = max(1.0, spread * (0.85 * cond / actual) ** 0.7)
    raise AssertionError(f"no stimulus with condition number near {cond}")


def rank_deficient_matrix(k, rank, rng):
    nrng = np.random.default_rng(rng.randrange(1 << 30))
    h = nrng.standard_normal((k, rank)) + 1j * nrng.standard_normal((k, rank))
    return to_aprime(unit_diagonal(h @ h.conj().T), rng)


def pivot_ratio_matrix(k, index, ratio, rng):
    """A' whose pivot at index has the ratio p / A_ii before rounding."""
    nrng = np.random.default_rng(rng.randrange(1 << 30))
    lower = np.eye(k, dtype=complex)
    for i in range(k):
        for j in range(i):
            lower[i, j] = 0.3 * complex(nrng.standard_normal(), nrng.standard_normal())
    pivots = np.array([rng.uniform(0.5, 1.0) for _ in range(k)])
    rest = np.sum(np.abs(lower[index, :index]) ** 2 * pivots[:index])
    pivots[index] = ratio * rest / (1.0 - ratio)
    return to_aprime(unit_diagonal((lower * pivots) @ lower.conj().T), rng)


def lowest_ratio(matrix):
    pivots = ldl_pivots(matrix)
    return min(pivot / matrix[k, k].real for k, pivot in enumerate(pivots))


def window_ratio_matrix(k, index, low, high, rng):
    """A' whose lowest float64 pivot ratio, after rounding, lies in [low, high]."""
    for _ in range(5000):
        ratio = 2.0 ** rng.uniform(np.log2(low), np.log2(high))
        matrix = pivot_ratio_matrix(k, index, ratio, rng)
        if low <= lowest_ratio(matrix) <= high:
            return matrix
    raise AssertionError(f"no stimulus with a pivot ratio in [{low:.3g}, {high:.3g}]")


def zero_diagonal_matrix(k, index, rng):
    matrix = hpd_matrix(k, 10.0, rng)
    matrix[index, :] = 0
    matrix[:, index] = 0
    return matrix


# REFERENCE
def ldl_pivots(matrix):
    """Pivots of an unpivoted LDL^H in float64, stopping after the first non-positive one."""
    size = matrix.shape[0]
    lower = np.eye(size, dtype=np.complex128)
    pivots = []
    for k in range(size):
        pivot = (matrix[k, k] - np.sum(np.abs(lower[k, :k]) ** 2 * np.array(pivots[:k]))).real
        pivots.append(pivot)
        if pivot <= 0:
            break
        for i in range(k + 1, size):
            lower[i, k] = (matrix[i, k] - np.sum(lower[i, :k] * lower[k, :k].conj() *
                                                 np.array(pivots[:k]))) / pivot
    return pivots


def ldl_reference(matrix):
    """Unpivoted LDL^H of a = A' 2^-17 in float64, checked against SciPy where SciPy does not pivot."""
    a = matrix / 2.0**17
    size = a.shape[0]
    lower = np.eye(size, dtype=np.complex128)
    pivots = np.zeros(size)
    for k in range(size):
        pivots[k] = (a[k, k] - np.sum(np.abs(lower[k, :k])**2 * pivots[:k])).real
        for i in range(k + 1, size):
            lower[i, k] = (a[i, k] - np.sum(lower[i, :k] * lower[k, :k].conj() * pivots[:k])) / \
                pivots[k]
    rebuilt = (lower * pivots) @ lower.conj().T
    assert np.max(np.abs(rebuilt - a)) <= 1e-12, "float64 LDL^H does not rebuild A'"
    lu, block, perm = scipy.linalg.ldl(a, lower=True, hermitian=True)
    if np.array_equal(perm, np.arange(size)) and np.allclose(block, np.diag(np.diag(block))):
        assert np.allclose(lu, lower, rtol=1e-9, atol=1e-12), "LDL^H differs from SciPy"
        assert np.allclose(np.diag(block).real, pivots, rtol=1e-9), "pivots differ from SciPy"
    return lower, pivots


def range_ratio(matrix, lower=None, pivots=None):
    """Largest real or imaginary part of A'^-1 over the largest 1/p_j, from float64 factors."""
    if lower is None:
        lower, pivots = ldl_reference(matrix)
    inverse_lower = scipy.linalg.solve_triangular(lower, np.eye(lower.shape[0]), lower=True,
                                                  unit_diagonal=True)
    x = (inverse_lower.conj().T / pivots) @ inverse_lower
    peak = max(np.abs(x.real).max(), np.abs(x.imag).max())
    return peak * pivots.min()


def check_factors(matrix, factors, x_out):
    """D, L and X against float64 within the figures of the interface specification."""
    hw_pivots, hw_lower = factors
    k = matrix.shape[0]
    a = matrix / 2.0**17
    lower, pivots = ldl_reference(matrix)
    smallest = np.linalg.eigvalsh(a).min()
    backward = k * 2.0**-22
    norm_bound = k * backward
    rebuilt = (hw_lower * hw_pivots) @ hw_lower.conj().T
    worst_backward = np.max(np.abs(rebuilt - a))
    assert worst_backward <= backward, f"L D L^H off A' by 2^{np.log2(worst_backward):.2f}"
    pivot_error = np.abs(hw_pivots - pivots)
    pivot_bound = 2 * norm_bound * pivots / smallest
    assert np.all(pivot_error <= pivot_bound), \
        f"pivot error {np.max(pivot_error / pivot_bound):.3g} of its bound"
    lower_error = np.abs(hw_lower - lower)
    row_bound = 2 * norm_bound * (1 + np.sqrt(np.real(np.diag(a)) / smallest)) / smallest + 2.0**-23
    assert np.all(lower_error <= row_bound[:, None]), \
        f"L error {np.max(lower_error / row_bound[:, None]):.3g} of its bound"
    x = np.linalg.inv(a)
    peak = np.max(np.abs(x))
    scale = 2.0**np.round(np.log2(np.real(np.vdot(x_out, x)) / np.real(np.vdot(x_out, x_out))))
    x_error = np.max(np.abs(x_out * scale - x))
    x_bound = 2 * norm_bound / smallest**2 + (k * 2.0**-22 + 2.0**-17) * peak
    assert x_error <= x_bound, f"X error {x_error / x_bound:.3g} of its bound"
    return worst_backward, np.max(pivot_error / pivots), np.max(lower_error), x_error / peak


def expected_singular(matrix):
    """True, False, or None where the pivot ratio lies in the band that may go either way."""
    lowest = np.inf
    for k, pivot in enumerate(ldl_pivots(matrix)):
        diag = matrix[k, k].real
        if diag <= 0 or pivot <= 0:
            return True
        lowest = min(lowest, pivot / diag)
    if lowest < SINGULAR_LOW:
        return True
    if lowest > SINGULAR_HIGH:
        return False
    return None


def accuracy_bound(cond):
    """2^-14 up to condition 100, then growing with the condition number."""
    return ACCURACY * max(1.0, cond / 100.0)


# PORT MODELS
class Bench:
    """Aux memory with random grants, reciprocal port with a fixed latency, subband source."""

    def __init__(self, dut, build, seed, latency, grant_prob=0.7, ready_prob=0.8):
        self.dut = dut
        self.build = build
        self.rng = random.Random(seed)
        self.latency = latency
        self.grant_prob = grant_prob
        self.ready_prob = ready_prob
        self.memory = {}
        self.writes = {}
        self.cycle = 0
        self.queue = deque()
        self.current = None
        self.accepted = {}
        self.done = []
        self.read_reply = None
        self.pending = deque()
        self.in_flight = 0
        self.max_in_flight = 0
        self.recip_errors = []
        self.requests = 0
        self.error_requests = set()  # reciprocal requests answered with an error
        self.factors = {}

    def load(self, ctx, matrix):
        self.memory[ctx] = [[matrix[j, i] for i in range(self.build.K)]
                            for j in range(self.build.K)]
        self.writes[ctx] = [0] * self.build.K

    def offer(self, ctx, sub):
        self.queue.append((ctx, sub))

    def recip(self, mant, exp):
        self.requests += 1
        if mant <= 0 or self.requests in self.error_requests:
            return 1, (1 << RECIP_W) - 1, (1 << (RECIP_EXP_W - 1)) - 1
        y = 1.0 / (mant * 2.0**exp)
        e = int(np.floor(np.log2(y))) - (RECIP_W - 1)
        m = int(round(y / 2.0**e))
        if m >= 1 << RECIP_W:
            m >>= 1
            e += 1
        m = min(max(m + self.rng.choice((-2, -1, 0, 1, 2)), 1 << (RECIP_W - 1)),
                (1 << RECIP_W) - 1)
        self.recip_errors.append(abs(m * 2.0**e * mant * 2.0**exp - 1.0))
        return 0, m, e

    async def run(self):
        dut = self.dut
        build = self.build
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            aux_req = int(dut.aux_req_o.value)
            aux = build.aux.unpack(int(dut.aux_o.value)) if aux_req else None
            rcp_valid = int(dut.rcp_valid_o.value)
            rcp = build.rcp_req.unpack(int(dut.rcp_o.value)) if rcp_valid else None
            c_ready = int(dut.c_ready_o.value)
            if int(dut.done_valid_o.value):
                sb = build.sb.unpack(int(dut.done_o.value))
                self.done.append((sb["ctx"], sb["sub"], int(dut.done_singular_o.value),
                                  self.cycle))
                self.factors[(sb["ctx"], sb["sub"])] = self.probe_factors(sb)
                self.in_flight -= 1
                assert self.in_flight >= 0, "done pulse without an accepted subband"

            # aux port
            if self.read_reply is not None:
                dut.aux_rvalid_i.value = 1
                dut.aux_rdata_i.value = pack_row(self.read_reply)
                self.read_reply = None
            else:
                dut.aux_rvalid_i.value = 0
            grant = int(aux_req and self.rng.random() < self.grant_prob)
            dut.aux_gnt_i.value = grant
            if grant:
                ctx = aux["ctx"]
                assert aux["car"] == build.car_of(ctx), "aux request names another carrier"
                if aux["we"]:
                    self.memory[ctx][aux["word"]] = unpack_row(aux["data"], build.K)
                    self.writes[ctx][aux["word"]] += 1
                else:
                    self.read_reply = list(self.memory[ctx][aux["word"]])

            # reciprocal port
            ready = int(self.rng.random() < self.ready_prob)
            dut.rcp_ready_i.value = ready
            if rcp_valid and ready:
                assert rcp["op"] == 0, "exact path asks only for 1/x"
                err, m, e = self.recip(to_signed(rcp["mant"], RECIP_W + 1),
                                       to_signed(rcp["exp"], RECIP_EXP_W))
                self.pending.append((self.cycle + self.latency, err, m, e, rcp["tag"]))
            if self.pending and self.pending[0][0] <= self.cycle:
                _, err, m, e, tag = self.pending.popleft()
                dut.rcp_resp_valid_i.value = 1
                dut.rcp_resp_i.value = build.rcp_resp.pack(err=err, mant=m, exp=e, tag=tag)
            else:
                dut.rcp_resp_valid_i.value = 0

            # subband source, the transfer happens at the coming edge
            if self.current is None and self.queue:
                self.current = self.queue.popleft()
            if self.current is not None:
                ctx, sub = self.current
                dut.c_valid_i.value = 1
                dut.c_sb_i.value = build.sb.pack(car=build.car_of(ctx), jslot=sub & 1, ctx=ctx,
                                                 sub=sub, age=sub)
                if c_ready:
                    self.accepted[self.current] = self.cycle
                    self.in_flight += 1
                    self.max_in_flight = max(self.max_in_flight, self.in_flight)
                    self.current = None
            else:
                dut.c_valid_i.value = 0

    def probe_factors(self, sb):
        """Pivots and L of the slot that holds the subband, from the harness probes."""
        dut = self.dut
        k = self.build.K
        sb_mask = (1 << self.build.sb_w) - 1
        for slot in range(SLOTS):
            held = self.build.sb.unpack((probe_value(dut.probe_sb) >> (slot * self.build.sb_w)) &
                                        sb_mask)
            if (held["ctx"], held["sub"]) != (sb["ctx"], sb["sub"]):
                continue
            pivot_word = probe_value(dut.probe_pivot) >> (slot * k * PROBE_W)
            re_word = probe_value(dut.probe_l_re) >> (slot * k * k * PROBE_W)
            im_word = probe_value(dut.probe_l_im) >> (slot * k * k * PROBE_W)
            pivots = np.array([to_signed(pivot_word >> (j * PROBE_W), PROBE_W)
                               for j in range(k)]) / 2.0**PIVOT_FRAC
            lower = np.eye(k, dtype=complex)
            for i in range(k):
                for j in range(i):
                    index = (i * k + j) * PROBE_W
                    lower[i, j] = complex(to_signed(re_word >> index, PROBE_W),
                                          to_signed(im_word >> index, PROBE_W)) / 2.0**L_FRAC
            return pivots, lower
        raise AssertionError(f"no slot holds subband {sb['sub']} at its done pulse")

    def result(self, ctx):
        k = self.build.K
        words = self.memory[ctx]
        return np.array([[words[col][row] for col in range(k)] for row in range(k)])


async def start(dut, seed, latency):
    build = Build(dut)
    cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
    dut.rst_ni.value = 0
    for name in ("c_valid_i", "c_sb_i", "aux_gnt_i", "aux_rvalid_i", "aux_rdata_i",
                 "rcp_ready_i", "rcp_resp_valid_i", "rcp_resp_i"):
        getattr(dut, name).value = 0
    for _ in range(4):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    bench = Bench(dut, build, seed, latency)
    cocotb.start_soon(bench.run())
    return build, bench


async def wait_done(bench, count, budget):
    start_cycle = bench.cycle
    while len(bench.done) < count:
        await RisingEdge(bench.dut.clk_i)
        assert bench.cycle - start_cycle <= budget, \
            f"watchdog: {len(bench.done)} of {count} subbands done after {budget} cycles"


def check_inverse(x, matrix, bound):
    """Relative infinity-norm error of X against float64, after the common scale."""
    parts = np.concatenate([np.abs(x.real).ravel(), np.abs(x.imag).ravel()])
    peak = parts.max()
    assert (1 << 16) <= peak <= DIAG_LIMIT, f"X block scale not normalized, peak {peak}"
    reference = np.linalg.inv(matrix)
    scale = np.real(np.vdot(x, reference)) / np.real(np.vdot(x, x))
    assert scale > 0, "X has the wrong sign"
    error = np.linalg.norm(x * scale - reference, np.inf) / np.linalg.norm(reference, np.inf)
    assert error <= bound, f"relative error {error:.3g} above {bound:.3g}"
    return error


def written_inverse(bench, ctx):
    k = bench.build.K
    assert bench.writes[ctx] == [1] * k, f"X words written {bench.writes[ctx]}"
    return bench.result(ctx)


async def run_set(dut, matrices, seed, latency):
    """Runs the matrices one at a time and returns the results, singular flags and cycles."""
    build, bench = await start(dut, seed, latency)
    results = []
    flags = []
    cycles = []
    for index, matrix in enumerate(matrices):
        ctx = index % build.ctx_count
        bench.load(ctx, matrix)
        bench.offer(ctx, index)
        await wait_done(bench, index + 1, WATCHDOG_CYCLES)
        done_ctx, done_sub, singular, done_cycle = bench.done[-1]
        assert (done_ctx, done_sub) == (ctx, index), "done names another subband"
        flags.append(singular)
        cycles.append(done_cycle - bench.accepted[(ctx, index)])
        if singular:
            assert bench.writes[ctx] == [0] * build.K, "X written for a singular subband"
        results.append(None if singular else written_inverse(bench, ctx))
    return build, bench, results, flags, cycles


@cocotb.test()
async def test_conditioned(dut):
    """Condition numbers 1 to 100: accuracy 2^-14, never singular, at most 3,000 cycles."""
    rng = random.Random(11)
    k = int(dut.LAYERS.value)
    conds = [1.0, 10.0, 30.0, 100.0, 100.0] * 4
    matrices = [hpd_matrix(k, cond, rng) for cond in conds]
    build, bench, results, flags, cycles = await run_set(dut, matrices, seed=12, latency=14)
    worst = 0.0
    figures = np.zeros(4)
    for index, matrix in enumerate(matrices):
        assert flags[index] == 0, f"subband {index} marked singular"
        cond = np.linalg.cond(matrix)
        worst = max(worst, check_inverse(results[index], matrix, accuracy_bound(cond)))
        factors = bench.factors[(index % build.ctx_count, index)]
        figures = np.maximum(figures, check_factors(matrix, factors, results[index]))
    assert max(cycles) <= CYCLE_LIMIT, f"{max(cycles)} cycles from accept to done"
    dut._log.info("%s build: worst error 2^%.2f, cycles %d to %d, recip error up to 2^%.2f",
                  build.name, np.log2(worst), min(cycles), max(cycles),
                  np.log2(max(bench.recip_errors)))
    dut._log.info("worst L D L^H - A' 2^%.2f, pivot relative 2^%.2f, L 2^%.2f, X relative 2^%.2f",
                  *np.log2(figures))


@cocotb.test()
async def test_ill_conditioned(dut):
    """Condition numbers 10^3 and 10^4 against the bound that grows with the condition."""
    rng = random.Random(21)
    k = int(dut.LAYERS.value)
    conds = [1e3, 3e3, 1e4] * 3
    matrices = [hpd_matrix(k, cond, rng) for cond in conds]
    build, bench, results, flags, cycles = await run_set(dut, matrices, seed=22, latency=9)
    for index, matrix in enumerate(matrices):
        expected = expected_singular(matrix)
        assert expected is not True, "stimulus is singular by the rule"
        if flags[index]:
            assert expected is None, f"subband {index} marked singular"
            continue
        cond = np.linalg.cond(matrix)
        error = check_inverse(results[index], matrix, accuracy_bound(cond))
        figures = check_factors(matrix, bench.factors[(index % build.ctx_count, index)],
                                results[index])
        dut._log.info("cond %.3g: error 2^%.2f, pivot relative 2^%.2f, L 2^%.2f", cond,
                      np.log2(error), np.log2(figures[1]), np.log2(figures[2]))
    assert max(cycles) <= CYCLE_LIMIT


@cocotb.test()
async def test_singular(dut):
    """Rank-deficient A' and zero diagonals follow the singular rule."""
    rng = random.Random(31)
    k = int(dut.LAYERS.value)
    matrices = [rank_deficient_matrix(k, rank, rng) for rank in (k - 1, k - 1, k // 2, 1)]
    matrices += [zero_diagonal_matrix(k, index, rng) for index in (0, k // 2, k - 1)]
    matrices += [hpd_matrix(k, 10.0, rng)]
    build, bench, results, flags, cycles = await run_set(dut, matrices, seed=32, latency=17)
    decided = 0
    for index, matrix in enumerate(matrices):
        expected = expected_singular(matrix)
        dut._log.info("subband %d: expected %s, flagged %d", index, expected, flags[index])
        if expected is None:
            continue
        decided += 1
        assert bool(flags[index]) == expected, f"subband {index}: singular flag {flags[index]}"
        if not expected:
            check_inverse(results[index], matrix, ACCURACY)
    assert decided >= 6, "too few subbands with a decided outcome"
    assert max(cycles) <= CYCLE_LIMIT


@cocotb.test()
async def test_threshold(dut):
    """Pivot ratios just outside the band 2^-17 to 2^-15 follow the singular rule."""
    rng = random.Random(61)
    k = int(dut.LAYERS.value)
    windows = [(2.0**-19, 2.0**-17.1), (2.0**-14.9, 2.0**-13.5), (2.0**-16.2, 2.0**-15.8)]
    cases = [(index, window) for index in (k // 2, k - 1) for window in windows]
    matrices = [window_ratio_matrix(k, index, low, high, rng) for index, (low, high) in cases]
    build, bench, results, flags, cycles = await run_set(dut, matrices, seed=62, latency=15)
    decided = 0
    for number, matrix in enumerate(matrices):
        expected = expected_singular(matrix)
        dut._log.info("index %d ratio 2^%.2f: expected %s, flagged %d", cases[number][0],
                      np.log2(lowest_ratio(matrix)), expected, flags[number])
        if expected is None:
            continue
        decided += 1
        assert bool(flags[number]) == expected, f"case {number}: singular flag {flags[number]}"
        if not expected:
            check_inverse(results[number], matrix, accuracy_bound(np.linalg.cond(matrix)))
    assert decided == 4, f"{decided} cases with a decided outcome"
    assert max(cycles) <= CYCLE_LIMIT


@cocotb.test()
async def test_back_to_back(dut):
    """Regular and singular subbands back to back on every context with two in flight."""
    rng = random.Random(41)
    k = int(dut.LAYERS.value)
    build, bench = await start(dut, 42, 15)
    count = 8
    matrices = []
    for index in range(count):
        if index % 3 == 2:
            matrices.append(rank_deficient_matrix(k, k // 2, rng))
        else:
            matrices.append(hpd_matrix(k, rng.choice((1.0, 10.0, 100.0)), rng))
    for index, matrix in enumerate(matrices):
        bench.load(index, matrix)
        bench.offer(index, index)
    await wait_done(bench, count, WATCHDOG_CYCLES * count)
    assert sorted((ctx, sub) for ctx, sub, _, _ in bench.done) == [(i, i) for i in range(count)]
    for ctx, sub, singular, _ in bench.done:
        expected = expected_singular(matrices[sub])
        assert expected is not None, "stimulus in the band that may go either way"
        assert bool(singular) == expected, f"subband {sub}: singular flag {singular}"
        if not expected:
            check_inverse(written_inverse(bench, ctx), matrices[sub],
                          accuracy_bound(np.linalg.cond(matrices[sub])))
    latencies = [done_cycle - bench.accepted[(ctx, sub)] for ctx, sub, _, done_cycle in bench.done]
    assert max(latencies) <= CYCLE_LIMIT, f"{max(latencies)} cycles from accept to done"
    assert bench.max_in_flight == 2, f"at most {bench.max_in_flight} subband in flight"
    dut._log.info("%s build: latency %d to %d cycles with singular subbands mixed in",
                  build.name, min(latencies), max(latencies))


@cocotb.test()
async def test_two_in_flight(dut):
    """Two subbands in flight and the sustained rate of the large build."""
    rng = random.Random(51)
    k = int(dut.LAYERS.value)
    build, bench = await start(dut, 52, 15)
    count = 8
    for index in range(count):
        bench.load(index, hpd_matrix(k, 10.0, rng))
        bench.offer(index, index)
    await wait_done(bench, count, WATCHDOG_CYCLES * count)
    period = (bench.done[-1][3] - bench.done[0][3]) / (count - 1)
    dut._log.info("%s build: %.1f cycles per subband, at most %d in flight", build.name, period,
                  bench.max_in_flight)
    assert bench.max_in_flight == 2, f"at most {bench.max_in_flight} subband in flight"
    if build.K == 16:
        assert period <= THROUGHPUT_TARGET, f"{period:.1f} cycles per subband"


@cocotb.test()
async def test_steady_rate(dut):
    """Cycles per subband in steady state, over whole periods of each slot."""
    rng = random.Random(151)
    k = int(dut.LAYERS.value)
    build, bench = await start(dut, 152, 15)
    count = build.ctx_count
    for index in range(count):
        bench.load(index, hpd_matrix(k, 10.0, rng))
        bench.offer(index, index)
    await wait_done(bench, count, WATCHDOG_CYCLES * count)
    # The slots take subbands in turn, so each group of SLOTS dones holds one
    # of every slot, whatever their phase. test_two_in_flight's span from the
    # first to the last done gains where the slots finish close together.
    done = [cycle for _, _, _, cycle in bench.done]
    first = np.mean(done[SLOTS:2 * SLOTS])
    last = np.mean(done[-SLOTS:])
    period = (last - first) / (count - 2 * SLOTS)
    latencies = [cycle - bench.accepted[(ctx, sub)] for ctx, sub, _, cycle in bench.done]
    dut._log.info("%s build: %.1f cycles per subband in steady state, %d to %d from start to "
                  "done", build.name, period, min(latencies), max(latencies))
    assert max(latencies) <= CYCLE_LIMIT, f"{max(latencies)} cycles from accept to done"
    if build.K == 16:
        assert period <= THROUGHPUT_TARGET, f"{period:.1f} cycles per subband in steady state"


def growth_matrix(k, c, rest):
    """Exact integer A' = L D L^H with a bidiagonal L whose inverse grows as c^n."""
    lower = np.eye(k, dtype=complex)
    lower[1, 0] = -1
    for i in range(2, k):
        lower[i, i - 1] = -c
    pivots = np.array([40000.0] + [float(rest)] * (k - 1))
    matrix = np.round((lower * pivots) @ lower.conj().T)
    diagonal = np.real(np.diag(matrix))
    assert np.all(diagonal >= 1 << 15) and np.all(diagonal <= DIAG_LIMIT), "diagonal out of range"
    assert np.max(np.abs(matrix.real)) <= DIAG_LIMIT and np.max(np.abs(matrix.imag)) <= DIAG_LIMIT
    return matrix


@cocotb.test()
async def test_range(dut):
    """Condition numbers up to 10^6, inverses that do and do not fit X, pivots at the limit."""
    rng = random.Random(71)
    k = int(dut.LAYERS.value)
    matrices = [hpd_matrix(k, cond, rng) for cond in (1e5, 3e5, 1e6, 1e6)]
    assert all(expected_singular(matrix) is not True for matrix in matrices), "singular stimulus"
    fitting = (3, 4000) if k == 8 else (1 + 1j, 16000)
    matrices += [growth_matrix(k, *fitting), growth_matrix(k, 128, 4)]
    matrices += [window_ratio_matrix(k, k - 1, 2.0**-14.9, 2.0**-14.5, rng),
                 window_ratio_matrix(k, k - 1, 2.0**-17.5, 2.0**-17.1, rng)]
    build, bench, results, flags, cycles = await run_set(dut, matrices, seed=72, latency=13)
    clipped = 0
    for index, matrix in enumerate(matrices):
        expected = expected_singular(matrix)
        ratio = range_ratio(matrix) if expected is not True else 0.0
        if expected is False and ratio >= RANGE_SINGULAR:
            expected = True
            clipped += 1
        elif expected is False and ratio >= RANGE_REGULAR:
            expected = None
        cond = np.linalg.cond(matrix)
        dut._log.info("subband %d: cond %.3g, X range 2^%.1f, expected %s, flagged %d", index,
                      cond, np.log2(max(ratio, 1.0)), expected, flags[index])
        if expected is None:
            continue
        assert bool(flags[index]) == expected, f"subband {index}: singular flag {flags[index]}"
        if not expected:
            check_inverse(results[index], matrix, accuracy_bound(cond))
            check_factors(matrix, bench.factors[(index % build.ctx_count, index)], results[index])
    assert clipped == 1, f"{clipped} stimuli beyond the range of X"
    assert max(cycles) <= CYCLE_LIMIT


@cocotb.test()
async def test_recip_error(dut):
    """An error answer of the reciprocal unit makes the subband singular and writes no X."""
    rng = random.Random(81)
    k = int(dut.LAYERS.value)
    build, bench = await start(dut, 82, 16)
    matrices = [hpd_matrix(k, 10.0, rng) for _ in range(3)]
    # One request per pivot: the first pivot of subband 0 and a middle one of subband 2.
    bench.error_requests = {1, 1 + k + k // 2}
    flags = []
    for index, matrix in enumerate(matrices):
        bench.load(index, matrix)
        bench.offer(index, index)
        await wait_done(bench, index + 1, WATCHDOG_CYCLES)
        flags.append(bench.done[-1][2])
    assert bench.requests == 1 + k + k // 2, f"{bench.requests} reciprocal requests"
    assert flags == [1, 0, 1], f"singular flags {flags}"
    assert bench.writes[0] == [0] * k and bench.writes[2] == [0] * k, "X written after an error"
    check_inverse(written_inverse(bench, 1), matrices[1], ACCURACY)
