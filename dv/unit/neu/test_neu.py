"""Unit tests of bzf_neu: series accuracy against float64 and the port protocols."""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

from unit_models import ArrayModel, Build, RecipModel, layouts, pack_cplx, rnd_shift, \
    unpack_cplx

THRESHOLDS = (0.25, 0.5, 0.8)  # T1, T2, T3 of the test carrier
BANDS = {2: (0.01, 0.24), 3: (0.26, 0.49), 4: (0.51, 0.78)}
WEAK_DB = 26.0
WATCHDOG_CYCLES = 4000  # per subband
PEAK_HIGH = (1 << 17) - 1  # largest part of an X column (interface, Series path)
PEAK_LOW = (1 << 16) - (1 << 5)


# REFERENCE MODEL
def equilibrate(a_int):
    """A' and the shifts t_i from an exact integer A (interface numeric rules)."""
    k = a_int.shape[0]
    bits = [int(a_int[i, i].real).bit_length() for i in range(k)]
    u = [-(-(b - 17) // 2) for b in bits]
    u_max = max(u)
    t = [max(ui, u_max - 15) for ui in u]
    limit = (1 << 17) - 1
    a_norm = np.zeros((k, k), dtype=complex)
    for i in range(k):
        for j in range(k):
            re = rnd_shift(int(a_int[i, j].real), t[i] + t[j])
            im = rnd_shift(int(a_int[i, j].imag), t[i] + t[j])
            a_norm[i, j] = complex(max(-limit, min(limit, re)), max(-limit, min(limit, im)))
    return a_norm, t


def dominance(a_norm, t):
    k = a_norm.shape[0]
    t_min = min(t)
    ratio = 0.0
    for i in range(k):
        rowsum = sum((abs(a_norm[i, j].real) + abs(a_norm[i, j].imag)) * 2.0 ** (t[j] - t_min)
                     for j in range(k) if j != i)
        ratio = max(ratio, rowsum / (a_norm[i, i].real * 2.0 ** (t[i] - t_min)))
    return ratio


def terms_for(ratio):
    for terms, threshold in zip((2, 3, 4), THRESHOLDS):
        if ratio < threshold:
            return terms
    return None


def make_subband(rng, k, target_ratio, weak):
    """Integer Hermitian A with the given dominance ratio and A_ii near 2^40."""
    diag = np.array([2.0**40 * rng.uniform(0.5, 2.0) for _ in range(k)])
    if weak:
        diag[rng.randrange(k)] /= 10 ** (WEAK_DB / 10)
    coupling = np.zeros((k, k), dtype=complex)
    for i in range(k):
        for j in range(i + 1, k):
            value = complex(rng.gauss(0, 1), rng.gauss(0, 1))
            coupling[i, j] = value
            coupling[j, i] = value.conjugate()
    scaled = coupling * np.sqrt(np.outer(diag, diag))
    rows = [sum(abs(scaled[i, j].real) + abs(scaled[i, j].imag) for j in range(k)) / diag[i]
            for i in range(k)]
    scaled *= target_ratio / max(rows)
    a_int = np.zeros((k, k), dtype=complex)
    for i in range(k):
        a_int[i, i] = round(diag[i])
        for j in range(k):
            if i != j:
                a_int[i, j] = complex(round(scaled[i, j].real), round(scaled[i, j].imag))
    return a_int


def series_error(a_int, t, x_words):
    """Relative infinity-norm error after undoing the equilibration.

    Every column of the output has its own power-of-two scale, which is recovered
    by rounding the least-squares fit to the nearest power of two."""
    k = a_int.shape[0]
    x_ref = np.linalg.inv(a_int.astype(complex))
    x_hw = np.zeros((k, k), dtype=complex)
    row_scale = np.array([2.0 ** -t[i] for i in range(k)])
    for col in range(k):
        column = np.array(x_words[col]) * row_scale
        fit = np.vdot(column, x_ref[:, col]).real / np.vdot(column, column).real
        if fit <= 0:
            return float("inf")
        x_hw[:, col] = column * 2.0 ** round(np.log2(fit))
    err = np.abs(x_hw - x_ref).sum(axis=1).max()
    return err / np.abs(x_ref).sum(axis=1).max()


def column_peaks(x_words):
    """Largest real or imaginary part of each written column, in mantissa units."""
    return [max(max(abs(v.real), abs(v.imag)) for v in column) for column in x_words]


# TESTBENCH
class NeuEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.build = Build(dut)
        self.fmt = layouts(self.build)
        self.array = ArrayModel(self.build, self.rng, self.build.s_cycles)
        self.recip = RecipModel(self.build, self.rng)
        self.rows = []
        self.row_valid = 0
        self.aux_gnt = 0
        self.aux_writes = []
        self.done = []
        self.cycle = 0

    async def reset(self):
        dut = self.dut
        for name in ("s_valid_i", "s_i", "pass_gnt_i", "issue_ready_i", "lane_valid_i",
                     "lane_i", "rcp_ready_i", "rcp_resp_valid_i", "rcp_resp_i", "aux_gnt_i"):
            getattr(dut, name).value = 0
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
        for _ in range(3):
            await RisingEdge(dut.clk_i)
            assert int(dut.s_ready_o.value) == 0 and int(dut.pass_req_o.value) == 0
        dut.rst_ni.value = 1

    def sample(self):
        dut = self.dut
        out = {
            "s_ready": int(dut.s_ready_o.value),
            "pass_req": int(dut.pass_req_o.value),
            "pass_done": int(dut.pass_done_o.value),
            "issue_valid": int(dut.issue_valid_o.value),
            "lane_ready": int(dut.lane_ready_o.value),
            "rcp_valid": int(dut.rcp_valid_o.value),
            "aux_req": int(dut.aux_req_o.value),
            "done_valid": int(dut.done_valid_o.value),
        }
        out["issue"] = int(dut.issue_o.value) if out["issue_valid"] else 0
        out["rcp"] = int(dut.rcp_o.value) if out["rcp_valid"] else 0
        out["aux"] = int(dut.aux_o.value) if out["aux_req"] else 0
        out["done"] = int(dut.done_o.value) if out["done_valid"] else 0
        return out

    async def step(self):
        await RisingEdge(self.dut.clk_i)
        self.cycle += 1
        out = self.sample()
        if self.row_valid and out["s_ready"]:
            self.rows.pop(0)
        if out["aux_req"] and self.aux_gnt:
            self.aux_writes.append(self.fmt["aux"].unpack(out["aux"]))
        if out["done_valid"]:
            self.done.append((self.cycle, self.fmt["sb"].unpack(out["done"])))
        self.array.on_edge(out)
        self.recip.on_edge(out)

        dut = self.dut
        self.array.drive(out)
        self.recip.drive()
        self.row_valid = int(bool(self.rows) and (self.rng.random() < 0.8 or self.row_valid))
        dut.s_valid_i.value = self.row_valid
        if self.row_valid:
            dut.s_i.value = self.rows[0]
        self.aux_gnt = int(out["aux_req"] and self.rng.random() < 0.7)
        dut.aux_gnt_i.value = self.aux_gnt
        dut.pass_gnt_i.value = self.array.gnt
        dut.issue_ready_i.value = self.array.issue_ready
        dut.lane_valid_i.value = self.array.lane_valid
        if self.array.lane_valid:
            dut.lane_i.value = self.array.lane_word
        dut.rcp_ready_i.value = self.recip.ready
        dut.rcp_resp_valid_i.value = self.recip.resp_valid
        if self.recip.resp_valid:
            dut.rcp_resp_i.value = self.recip.resp_word

    def queue_subband(self, a_norm, terms, sb):
        k = self.build.K
        for i in range(k):
            self.rows.append(self.fmt["s_row"].pack(
                sb=self.fmt["sb"].pack(**sb), terms=terms, row=i, last=int(i == k - 1),
                data=pack_cplx(a_norm[i], 18)))

    async def run_subband(self, a_norm, terms, sb):
        k = self.build.K
        writes_before = len(self.aux_writes)
        passes_before = len(self.array.passes)
        self.queue_subband(a_norm, terms, sb)
        done_before = len(self.done)
        for _ in range(WATCHDOG_CYCLES):
            await self.step()
            if len(self.done) > done_before:
                break
        else:
            raise AssertionError(f"watchdog: no done within {WATCHDOG_CYCLES} cycles")
        _, done_sb = self.done[-1]
        assert done_sb == sb, f"done token {done_sb} != {sb}"
        writes = self.aux_writes[writes_before:]
        assert [w["word"] for w in writes] == list(range(k)), "aux words not 0..K-1 in order"
        for write in writes:
            assert write["we"] == 1 and write["car"] == sb["car"] and write["ctx"] == sb["ctx"]
        passes = self.array.passes[passes_before:]
        assert passes == [self.build.s_cycles] * (terms - 1), f"array passes {passes}"
        return [unpack_cplx(w["data"], k, 18) for w in writes]


def random_sb(rng, build):
    car = rng.randrange(build.C)
    return {"car": car, "jslot": rng.randrange(2), "ctx": 4 * car + rng.randrange(4),
            "sub": rng.randrange(69), "age": rng.randrange(256)}


async def accuracy_run(dut, seed, weak, per_band):
    env = NeuEnv(dut, seed)
    await env.reset()
    rng = env.rng
    k = env.build.K
    results = []
    peaks = []
    for terms, (low, high) in BANDS.items():
        made = 0
        while made < per_band:
            a_int = make_subband(rng, k, rng.uniform(low, high), weak)
            a_norm, t = equilibrate(a_int)
            ratio = dominance(a_norm, t)
            if terms_for(ratio) != terms:
                continue
            made += 1
            sb = random_sb(rng, env.build)
            words = await env.run_subband(a_norm, terms, sb)
            peaks += column_peaks(words)
            error = series_error(a_int, t, words)
            bound = ratio ** (terms + 1) / (1 - ratio) + 2.0**-11
            results.append((terms, ratio, error, bound))
    misses = [r for r in results if not r[2] <= r[3]]
    for terms in BANDS:
        band = [r for r in results if r[0] == terms]
        worst = max(band, key=lambda r: r[2] / r[3])
        dut._log.info(f"{env.build.name} N={terms}: {len(band)} subbands, worst error "
                      f"{worst[2]:.3e} against bound {worst[3]:.3e} (r={worst[1]:.3f})")
    for miss in misses:
        dut._log.warning(f"miss: N={miss[0]} r={miss[1]:.4f} error={miss[2]:.3e} "
                         f"bound={miss[3]:.3e}")
    below = [p for p in peaks if p < 1 << 16]
    dut._log.info(f"{env.build.name}: {len(peaks)} columns, largest parts {min(peaks):.0f} to "
                  f"{max(peaks):.0f}, {len(below)} below 2^16")
    assert len(misses) <= 0.01 * len(results), \
        f"{len(misses)} of {len(results)} subbands outside the series bound"
    assert PEAK_LOW <= min(peaks) and max(peaks) <= PEAK_HIGH, \
        f"a column's largest part lies outside [{PEAK_LOW}, {PEAK_HIGH}]"


@cocotb.test()
async def test_series_accuracy(dut):
    """Three term-count bands of dominant random matrices within the series bound."""
    await accuracy_run(dut, seed=11, weak=False, per_band=40)


@cocotb.test()
async def test_series_accuracy_weak_diagonal(dut):
    """One diagonal 26 dB weaker than the rest, in every band."""
    await accuracy_run(dut, seed=12, weak=True, per_band=20)


@cocotb.test()
async def test_back_to_back_and_protocol(dut):
    """Subbands queued back to back; checks tokens, pass lengths and operand layout."""
    env = NeuEnv(dut, seed=13)
    await env.reset()
    rng = env.rng
    build = env.build
    k = build.K
    for _ in range(6):
        terms = rng.choice((2, 3, 4))
        low, high = BANDS[terms]
        while True:
            a_int = make_subband(rng, k, rng.uniform(low, high), False)
            a_norm, t = equilibrate(a_int)
            if terms_for(dominance(a_norm, t)) == terms:
                break
        log_before = len(env.array.issue_log)
        sb = random_sb(rng, build)
        words = await env.run_subband(a_norm, terms, sb)
        issues = env.array.issue_log[log_before:]
        assert len(issues) == (terms - 1) * build.s_cycles
        for index, issue in enumerate(issues):
            row = index % k
            assert issue["first"] == int(row == 0) and issue["last"] == int(row == k - 1)
            assert issue["shift"] == 0
            a = unpack_cplx(issue["a"], build.L, 18)
            for kk in range(build.cols_per_group):
                for i in range(k):
                    expected = 0 if i == row else a_norm[i, row]
                    assert a[kk * k + i] == expected, "a operand is not E[i][l]"
        assert all(abs(v) > 0 for v in (words[c][c] for c in range(k)))
        assert series_error(a_int, t, words) < 0.5
