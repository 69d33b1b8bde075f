"""Unit tests of bzf_prod: W bit for bit against the arithmetic model, against NumPy float64,
layer power, rounding ties and beat layout."""

import math
import random
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "neu"))
from unit_models import ArrayModel, Build, Fields, RecipModel, layouts, pack_cplx, \
    recip_value, to_signed  # noqa: E402
from prod_model import column_weights, cut, floor_shift, output_exponent, prod_model, \
    rnd  # noqa: E402

POWER_TOL = 2.0**-10  # relative layer power, interface verification figure
# 16-bit rounding of a column of power P >= 2^(2 e_out - 2) moves its unit vector
# by at most sqrt(M) * 2^-0.5 LSB / 2^14 LSB, below 2^-11 for M = 64.
DIRECTION_TOL = 2.0**-10
WATCHDOG_CYCLES = 6000  # per subband
RESULT_WEIGHTS, RESULT_SINGULAR = 1, 2
RCP_RSQRT = 1
TARGET_TAG = 0x80
NBANK = 6  # column banks, the tag of a column's request
SUM_BITS_LOW = 17  # lane sums below 2^17 to 2^21, segment exponents 0 to 3
SCALE_EXP_BITS = 13
RESTART_WATCHDOG = 3000  # cycles per subband


class ProdEnv:
    def __init__(self, dut, seed, jitter=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.build = b = Build(dut)
        self.dw = int(dut.DATA_WIDTH.value)
        self.fmt = layouts(b)
        sb = self.fmt["sb"]
        info = Fields(("result", 2), ("path", 1), ("terms", 3), ("cause", 3), ("ratio", 16),
                      ("e_out", 8))
        self.info_fmt = info
        self.p_fmt = Fields(("sb", sb.width), ("zero", 1), ("tshift", b.K * 7),
                            ("info", info.width))
        self.w_fmt = Fields(("sb", sb.width), ("last", 1), ("info", info.width), ("data", self.dw))
        self.addr_fmt = Fields(("car", b.car_w), ("ctx", b.ctx_w), ("row", b.layer_w))
        self.array = ArrayModel(b, self.rng, b.p_cycles)
        self.recip = RecipModel(b, self.rng, jitter=jitter)
        self.recip_log = []  # (request, response) of the current subband, in request order
        self.recip_seen = 0
        self.h = None
        self.x = None
        self.sb = None
        self.p_queue = []
        self.p_valid = 0
        self.hrd_gnt = 0
        self.hrd_pending = None
        self.aux_gnt = 0
        self.aux_pending = None
        self.w_ready = 0
        self.wr_space = 1
        self.space_hold = 0
        self.beats = []
        self.done = []
        self.reads_after_done = 0
        self.cycle = 0

    async def reset(self, target_mant, target_exp):
        dut = self.dut
        for name in ("p_valid_i", "p_i", "pass_gnt_i", "issue_ready_i", "lane_valid_i", "lane_i",
                     "hrd_gnt_i", "hrd_rvalid_i", "hrd_rdata_i", "aux_gnt_i", "aux_rvalid_i",
                     "aux_rdata_i", "rcp_ready_i", "rcp_resp_valid_i", "rcp_resp_i",
                     "wr_space_i", "w_ready_i", "col_start_i", "col_run_i", "col_lane_valid_i",
                     "col_lane_i", "col_scale_valid_i", "col_scale_bank_i", "col_scale_zero_i",
                     "col_scale_mant_i", "col_scale_exp_i", "col_beat_ready_i"):
            getattr(dut, name).value = 0
        self.set_target(target_mant, target_exp)
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
        for _ in range(3):
            await RisingEdge(dut.clk_i)
            for name in ("p_ready_o", "lane_ready_o", "w_valid_o", "pass_req_o", "hrd_req_o"):
                assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        dut.rst_ni.value = 1

    def set_target(self, mant, exp):
        self.dut.target_mant_i.value = mant
        self.dut.target_exp_i.value = exp & 0xFF

    def sample(self):
        dut = self.dut
        out = {name: int(getattr(dut, name + "_o").value) for name in (
            "p_ready", "pass_req", "pass_done", "issue_valid", "lane_ready", "hrd_req", "aux_req",
            "rcp_valid", "w_valid", "done_valid")}
        out["issue"] = int(dut.issue_o.value) if out["issue_valid"] else 0
        out["hrd_addr"] = int(dut.hrd_addr_o.value) if out["hrd_req"] else 0
        out["aux"] = int(dut.aux_o.value) if out["aux_req"] else 0
        out["rcp"] = int(dut.rcp_o.value) if out["rcp_valid"] else 0
        out["w"] = int(dut.w_o.value) if out["w_valid"] else 0
        out["done"] = int(dut.done_o.value) if out["done_valid"] else 0
        return out

    async def step(self):
        await RisingEdge(self.dut.clk_i)
        self.cycle += 1
        out = self.sample()
        b = self.build
        if out["pass_req"]:
            assert self.wr_space, "pass requested while the writer has no room"
        if self.p_valid and out["p_ready"]:
            self.p_queue.pop(0)
        if self.done and (out["hrd_req"] or out["aux_req"]) and self.done[-1][1] == self.sb:
            self.reads_after_done += 1
        hrd_data = None
        if out["hrd_req"] and self.hrd_gnt:
            addr = self.addr_fmt.unpack(out["hrd_addr"])
            assert addr["car"] == self.sb["car"] and addr["ctx"] == self.sb["ctx"]
            hrd_data = pack_cplx(self.h[addr["row"]], 16)
        aux_data = None
        if out["aux_req"] and self.aux_gnt:
            aux = self.fmt["aux"].unpack(out["aux"])
            assert aux["we"] == 0 and aux["car"] == self.sb["car"] and aux["ctx"] == self.sb["ctx"]
            aux_data = pack_cplx([self.x[i][aux["word"]] for i in range(b.K)], 18)
        if out["w_valid"] and self.w_ready:
            self.beats.append(self.w_fmt.unpack(out["w"]))
        if out["done_valid"]:
            self.done.append((self.cycle, self.fmt["sb"].unpack(out["done"])))
        self.array.on_edge(out)
        self.recip.on_edge(out)
        if len(self.recip.requests) > self.recip_seen:
            self.recip_seen = len(self.recip.requests)
            self.recip_log.append((self.recip.requests[-1], self.recip.pending[-1]))

        dut = self.dut
        rng = self.rng
        self.array.drive(out)
        self.recip.drive()
        self.p_valid = int(bool(self.p_queue))
        dut.p_valid_i.value = self.p_valid
        if self.p_valid:
            dut.p_i.value = self.p_queue[0]
        dut.hrd_rvalid_i.value = int(hrd_data is not None)
        if hrd_data is not None:
            dut.hrd_rdata_i.value = hrd_data
        dut.aux_rvalid_i.value = int(aux_data is not None)
        if aux_data is not None:
            dut.aux_rdata_i.value = aux_data
        self.hrd_gnt = int(rng.random() < 0.85)
        self.aux_gnt = int(rng.random() < 0.6)
        dut.hrd_gnt_i.value = self.hrd_gnt
        dut.aux_gnt_i.value = self.aux_gnt
        self.w_ready = int(rng.random() < 0.8)
        dut.w_ready_i.value = self.w_ready
        if self.space_hold == 0:
            self.wr_space = int(rng.random() < 0.7)
            self.space_hold = rng.randrange(1, 30)
        self.space_hold -= 1
        dut.wr_space_i.value = self.wr_space
        dut.pass_gnt_i.value = self.array.gnt
        dut.issue_ready_i.value = self.array.issue_ready
        dut.lane_valid_i.value = self.array.lane_valid
        if self.array.lane_valid:
            dut.lane_i.value = self.array.lane_word
        dut.rcp_ready_i.value = self.recip.ready
        dut.rcp_resp_valid_i.value = self.recip.resp_valid
        if self.recip.resp_valid:
            dut.rcp_resp_i.value = self.recip.resp_word

    async def run_subband(self, h, x, tshift, zero, sb, info):
        b = self.build
        self.h, self.x, self.sb = h, x, sb
        self.recip_log = []
        beats_before = len(self.beats)
        done_before = len(self.done)
        passes_before = len(self.array.passes)
        self.reads_after_done = 0
        self.p_queue.append(self.p_fmt.pack(
            sb=self.fmt["sb"].pack(**sb), zero=int(zero),
            tshift=sum((t & 0x7F) << (7 * i) for i, t in enumerate(tshift)),
            info=self.info_fmt.pack(**info)))
        sub_beats = b.M * b.K * 4 * 8 // self.dw
        for _ in range(WATCHDOG_CYCLES):
            await self.step()
            if len(self.beats) - beats_before >= sub_beats and len(self.done) > done_before:
                break
        else:
            raise AssertionError(f"watchdog: subband not finished in {WATCHDOG_CYCLES} cycles")
        for _ in range(20):
            await self.step()
        beats = self.beats[beats_before:]
        assert len(beats) == sub_beats, f"{len(beats)} beats, expected {sub_beats}"
        assert [bt["last"] for bt in beats] == [0] * (sub_beats - 1) + [1]
        for beat in beats:
            assert self.fmt["sb"].unpack(beat["sb"]) == sb
        assert len(self.done) == done_before + 1 and self.done[-1][1] == sb
        assert self.reads_after_done == 0, "reads of the context after the done pulse"
        passes = self.array.passes[passes_before:]
        assert passes == ([] if zero else [b.p_cycles]), f"array passes {passes}"
        return beats

    def logged_recip(self):
        """Replays this subband's reciprocal traffic to the model, checking each request."""
        log = list(self.recip_log)
        columns = [0]

        def recip(mant, exp):
            assert log, "the model asked for more reciprocals than the design"
            (op, got_mant, got_exp, tag), (_, err, ym, ye, _) = log.pop(0)
            expected_tag = TARGET_TAG if columns[0] == 0 else (columns[0] - 1) % NBANK
            assert op == RCP_RSQRT and tag == expected_tag, f"request {columns[0]}: op {op} tag {tag}"
            assert (got_mant, got_exp) == (mant, exp), \
                f"request {columns[0]}: mant, exp {got_mant}, {got_exp} != model {mant}, {exp}"
            columns[0] += 1
            return err, ym, ye

        return recip, log

    def check_exact(self, beats, h, x, tshift, target, sum_round=None):
        """Every mantissa and every power request equal to the model's."""
        b = self.build
        recip, log = self.logged_recip()
        model = prod_model(h, x, tshift, b.L, target, recip) if sum_round is None else \
            prod_model(h, x, tshift, b.L, target, recip, sum_round)
        assert not log, f"{len(log)} reciprocal requests that the model does not make"
        w = self.unpack_w(beats)
        for m in range(b.M):
            for k in range(b.K):
                assert w[m, k] == model.weights[m][k], \
                    f"W[{m}][{k}] = {w[m, k]}, model {model.weights[m][k]}"
        return model

    def unpack_w(self, beats):
        b = self.build
        per_beat = self.dw // 32
        w = np.zeros((b.M, b.K), dtype=complex)
        for index, beat in enumerate(beats):
            layer, first = divmod(index * per_beat, b.M)
            for e in range(per_beat):
                entry = beat["data"] >> (32 * e)
                w[first + e, layer] = complex(to_signed(entry, 16), to_signed(entry >> 16, 16))
        return w


def random_sb(rng, build):
    car = rng.randrange(build.C)
    return {"car": car, "jslot": rng.randrange(2), "ctx": 4 * car + rng.randrange(4),
            "sub": rng.randrange(69), "age": rng.randrange(256)}


def random_case(rng, build, zero_columns=()):
    k, m = build.K, build.M
    h_scale = rng.choice((2**15 - 1, 2**12, 2**8))
    h = [[complex(rng.randint(-h_scale, h_scale), rng.randint(-h_scale, h_scale))
          for _ in range(m)] for _ in range(k)]
    x_scale = rng.choice((2**17 - 1, 2**14, 2**9))
    x = [[complex(rng.randint(-x_scale, x_scale), rng.randint(-x_scale, x_scale))
          for _ in range(k)] for _ in range(k)]
    for col in zero_columns:
        for i in range(k):
            x[i][col] = 0j
    base = rng.randint(-20, 40)
    tshift = [base + rng.randint(0, 15) for _ in range(k)]
    return h, x, tshift


def reference_w(h, x, tshift):
    h_arr = np.array(h, dtype=complex)
    x_arr = np.array(x, dtype=complex)
    scale = np.array([2.0 ** -t for t in tshift])
    return h_arr.conj().T @ (scale[:, None] * x_arr)


def column_errors(env, beats, h, x, tshift, target, zero_columns=()):
    """Layer power and direction of every column of W against float64; the worst of each."""
    e_out = output_exponent(*target)
    w_hw = env.unpack_w(beats) * 2.0 ** (e_out - 15)
    w_ref = reference_w(h, x, tshift)
    power = target[0] * 2.0 ** target[1]
    worst_power = 0.0
    worst_direction = 0.0
    for col in range(env.build.K):
        ref_norm = np.linalg.norm(w_ref[:, col])
        hw_norm = np.linalg.norm(w_hw[:, col])
        if col in zero_columns or ref_norm == 0:
            assert hw_norm == 0, f"column {col} of zero power is not zero"
            continue
        power_error = abs(hw_norm**2 - power) / power
        direction = np.linalg.norm(w_hw[:, col] / hw_norm - w_ref[:, col] / ref_norm)
        worst_power = max(worst_power, power_error)
        worst_direction = max(worst_direction, direction)
        assert power_error <= POWER_TOL, f"column {col}: power error {power_error:.3e}"
        assert direction <= DIRECTION_TOL, f"column {col}: direction error {direction:.3e}"
    return worst_power, worst_direction


async def check_subbands(dut, seed, count, targets, zero_columns=()):
    env = ProdEnv(dut, seed)
    rng = env.rng
    b = env.build
    mant, exp = targets[0]
    await env.reset(mant, exp)
    worst_power = 0.0
    worst_direction = 0.0
    for index in range(count):
        mant, exp = targets[index % len(targets)]
        env.set_target(mant, exp)
        h, x, tshift = random_case(rng, b, zero_columns)
        sb = random_sb(rng, b)
        info = {"path": rng.randrange(2), "terms": rng.choice((0, 2, 3, 4)),
                "ratio": rng.randrange(1 << 16), "result": 3, "cause": 5, "e_out": 0x55}
        beats = await env.run_subband(h, x, tshift, False, sb, info)
        e_out = output_exponent(mant, exp)
        env.check_exact(beats, h, x, tshift, (mant, exp))
        got = env.info_fmt.unpack(beats[-1]["info"])
        assert got["result"] == RESULT_WEIGHTS and got["cause"] == 0
        assert (got["path"], got["terms"], got["ratio"]) == (info["path"], info["terms"],
                                                            info["ratio"])
        assert to_signed(got["e_out"], 8) == e_out, f"e_out {to_signed(got['e_out'], 8)} != {e_out}"
        power_error, direction = column_errors(env, beats, h, x, tshift, (mant, exp),
                                               zero_columns)
        worst_power = max(worst_power, power_error)
        worst_direction = max(worst_direction, direction)
    dut._log.info(f"{b.name}: {count} subbands, worst power error {worst_power:.3e}, "
                  f"worst direction error {worst_direction:.3e}")
    return env


@cocotb.test()
async def test_weights_against_float64(dut):
    """Random H, X and shifts; power, direction, e_out, info and beat layout."""
    targets = [(1, 0), (40000, -30), (3, 7), (65535, 20), (12345, -5), (4096, -12)]
    await check_subbands(dut, seed=21, count=12, targets=targets)


@cocotb.test()
async def test_zero_power_columns(dut):
    """Columns of X that are all zero give zero weights."""
    await check_subbands(dut, seed=22, count=3, targets=[(50000, -3)], zero_columns=(0, 5))


@cocotb.test()
async def test_singular_zero_beats(dut):
    """zero = 1: no array pass, SUB_BEATS zero beats with result SINGULAR."""
    env = ProdEnv(dut, seed=23)
    await env.reset(2000, -9)
    b = env.build
    for _ in range(3):
        sb = random_sb(env.rng, b)
        info = {"path": 1, "terms": 0, "ratio": 0x1234, "result": 1, "cause": 2}
        beats = await env.run_subband(None, None, [0] * b.K, True, sb, info)
        assert all(beat["data"] == 0 for beat in beats)
        got = env.info_fmt.unpack(beats[-1]["info"])
        assert got["result"] == RESULT_SINGULAR and got["cause"] == 0
        assert to_signed(got["e_out"], 8) == output_exponent(2000, -9)
        assert (got["path"], got["ratio"]) == (1, 0x1234)


def tie_column(rng, lanes, big, ties, near, total):
    """Lane sums of one segment whose rounded values (sum // 2 away from zero, the segment
    exponent being 1) have squares adding up to total: big sets the exponent, each tie t
    comes from the odd sum 2t - 1 (or its negative), near values from exact even sums, and
    the rest is filled greedily with exact values."""
    values = [big] + [abs(t) for t in ties] + near
    rest = total - sum(v * v for v in values)
    fill = []
    while rest > 0:
        root = math.isqrt(rest)
        fill.append(root)
        rest -= root * root
    sums = [2 * big] + [(2 * t - 1) if t > 0 else (2 * t + 1) for t in ties] + \
        [2 * v for v in near] + [2 * v * rng.choice((1, -1)) for v in fill]
    assert len(sums) <= 2 * lanes, "column needs more entries than a segment holds"
    sums += [0] * (2 * lanes - len(sums))
    return [complex(sums[2 * m], sums[2 * m + 1]) for m in range(lanes)]


def off_tie_column(lanes, big, centres):
    """Lane sums of one segment with exponent 2: each centre c gives the tie 4c - 2 and the
    sums one above and one below it."""
    sums = [4 * big]
    for c in centres:
        sums += [4 * c - 2, 4 * c - 1, 4 * c - 3, -(4 * c - 2), -(4 * c - 1), -(4 * c - 3)]
    assert len(sums) <= 2 * lanes
    sums += [0] * (2 * lanes - len(sums))
    return [complex(sums[2 * m], sums[2 * m + 1]) for m in range(lanes)]


def realize(h, x, rows, weight, column, sums):
    """H rows (rows[0], rows[1]) and X entries so that the lane sums of column are sums:
    sum = conj(H0) * weight + conj(H1)."""
    first, second = rows
    x[first][column] = complex(weight, 0)
    x[second][column] = complex(1, 0)
    for m, value in enumerate(sums):
        re, im = int(value.real), -int(value.imag)  # conj(H) * w carries -Im(H)
        high_re, high_im = round(re / weight), round(im / weight)
        h[first][m] = complex(high_re, high_im)
        h[second][m] = complex(re - weight * high_re, im - weight * high_im)


@cocotb.test()
async def test_rounding_ties(dut):
    """Lane sums and outputs exactly on a rounding tie and one step off it, bit for bit."""
    env = ProdEnv(dut, seed=24, jitter=False)
    b = env.build
    rng = env.rng
    target = (1, 0)  # P = 1, e_out = 0
    await env.reset(*target)
    h, x, _ = random_case(rng, b)
    for i in range(4):
        for col in range(b.K):
            x[i][col] = 0j
    for col in (0, 1):
        for i in range(b.K):
            x[i][col] = 0j
    for m in range(b.M):
        for i in range(4):
            h[i][m] = 0j

    # Column 0: squares add up to 2^36 at exponent 1, so the column scale is exactly 1/8
    # and a rounded sum of 8j + 4 lands on an output tie as well.
    ties = [4, 12, 8 * 1000 + 4, -(8 * 77 + 4), -(8 * 4000 + 4), 8 * 9999 + 4]
    near = [8 * 500 + 3, 8 * 500 + 5, 8 * 12345 + 3]
    sums = tie_column(rng, b.L, 3 * 2**16, ties, near, 2**36)
    realize(h, x, (0, 1), 16, 0, sums)

    # Column 1: exponent 2, ties and their neighbours one step either side.
    sums = off_tie_column(b.L, 3 * 2**16, [5, 1001, 30000, 77777])
    realize(h, x, (2, 3), 32, 1, sums)

    tshift = [3] * b.K
    sb = random_sb(rng, b)
    info = {"path": 0, "terms": 3, "ratio": 0x0800, "result": 1, "cause": 0}
    beats = await env.run_subband(h, x, tshift, False, sb, info)
    model = env.check_exact(beats, h, x, tshift, target)
    assert model.requests[0] == (2**17, 21), f"column 0 power {model.requests[0]} is not 2^38"
    assert model.sum_ties >= 2 * 4 + len(ties), f"only {model.sum_ties} lane sum ties"
    assert model.output_ties >= 3, f"only {model.output_ties} output ties"

    # The same traffic under the old floor of the lane sums gives other weights.
    recip, _ = env.logged_recip()
    floor_model = prod_model(h, x, tshift, b.L, target,
                             lambda mant, exp: recip_value_exact(mant, exp), floor_shift)
    w = env.unpack_w(beats)
    differ = sum(w[m, k] != floor_model.weights[m][k] for m in range(b.M) for k in range(b.K))
    dut._log.info(f"{b.name}: {model.sum_ties} lane sum ties, {model.output_ties} output ties, "
                  f"{differ} mantissas that floor would change")
    assert differ > 0, "no mantissa depends on the lane sum rounding"


def recip_value_exact(mant, exp):
    return recip_value(1, mant, exp)


class StallEnv(ProdEnv):
    """ProdEnv whose writer and reciprocal unit can be held off for a number of cycles."""

    def __init__(self, dut, seed, jitter=True):
        super().__init__(dut, seed, jitter)
        self.w_hold = 0
        self.rcp_hold = 0
        self.lane_wait = 0
        self.longest_lane_wait = 0
        self.taken_in_hold = 0

    async def step(self):
        lane_valid = self.array.lane_valid
        await super().step()
        if lane_valid and not int(self.dut.lane_ready_o.value):
            self.lane_wait += 1
            self.longest_lane_wait = max(self.longest_lane_wait, self.lane_wait)
        else:
            self.lane_wait = 0
        if self.w_hold or self.rcp_hold:
            self.taken_in_hold = self.array.results_taken
        if self.w_hold:
            self.w_hold -= 1
            self.w_ready = 0
            self.dut.w_ready_i.value = 0
        if self.rcp_hold:
            self.rcp_hold -= 1
            self.recip.ready = 0
            self.dut.rcp_ready_i.value = 0


async def stalled_subband(env, target, w_hold=0, rcp_hold=0):
    b = env.build
    h, x, tshift = random_case(env.rng, b)
    sb = random_sb(env.rng, b)
    info = {"path": 0, "terms": 3, "ratio": 0x0C00, "result": 1, "cause": 0}
    env.w_hold, env.rcp_hold = w_hold, rcp_hold
    env.longest_lane_wait = 0
    taken_before = env.array.results_taken
    beats = await env.run_subband(h, x, tshift, False, sb, info)
    assert env.w_hold == 0 and env.rcp_hold == 0, "the subband finished inside its stall"
    env.check_exact(beats, h, x, tshift, target)
    column_errors(env, beats, h, x, tshift, target)
    return env.taken_in_hold - taken_before


@cocotb.test()
async def test_writer_stall_fills_banks(dut):
    """W beats held off from dispatch until every column bank is full and lane results wait."""
    env = StallEnv(dut, seed=25)
    b = env.build
    target = (30000, -4)
    await env.reset(*target)
    for hold in (900, 1400):
        taken = await stalled_subband(env, target, w_hold=hold)
        dut._log.info(f"{b.name}: {taken} of {b.K * b.segs} lane results taken while the "
                      f"writer held off for {hold} cycles, longest lane wait "
                      f"{env.longest_lane_wait} cycles")
        assert taken < b.K * b.segs, "every lane result was taken with the writer held off"
        assert env.longest_lane_wait >= 200, \
            f"lane results waited at most {env.longest_lane_wait} cycles"


@cocotb.test()
async def test_recip_stall_holds_power(dut):
    """The reciprocal unit refuses requests from dispatch, then answers late."""
    env = StallEnv(dut, seed=26)
    b = env.build
    target = (4321, 9)
    await env.reset(*target)
    taken = await stalled_subband(env, target, rcp_hold=900)
    dut._log.info(f"{b.name}: {taken} of {b.K * b.segs} lane results taken while the "
                  f"reciprocal unit refused requests")
    assert taken >= 3 * b.segs, "fewer than three columns were captured during the stall"

    # A reciprocal latency far above the unit's own, so sqrt(P) is formed late.
    env.recip.latency = 400
    await stalled_subband(env, target)
    env.recip.latency = 5
    await stalled_subband(env, target, w_hold=300, rcp_hold=300)


@cocotb.test()
async def test_largest_column_scale(dut):
    """Both factors of a column scale at their largest: sqrt(P) from P = 65535 and a column
    power just above 2^38, whose reciprocal square root has the mantissa 2^18 - 1."""
    env = ProdEnv(dut, seed=27, jitter=False)
    b = env.build
    rng = env.rng
    target = (65535, 0)
    await env.reset(*target)
    h, x, _ = random_case(rng, b)
    for i in range(2):
        for col in range(b.K):
            x[i][col] = 0j
    for i in range(b.K):
        x[i][0] = 0j
    for m in range(b.M):
        for i in range(2):
            h[i][m] = 0j

    # Rounded sums at exponent 1 whose squares add up to 2^36 + 2^19 give the request
    # (2^17 + 1) * 2^21.
    sums = tie_column(rng, b.L, 3 * 2**16, [], [], 2**36 + 2**19)
    realize(h, x, (0, 1), 16, 0, sums)

    tshift = [2] * b.K
    sb = random_sb(rng, b)
    info = {"path": 0, "terms": 2, "ratio": 0x0400, "result": 1, "cause": 0}
    beats = await env.run_subband(h, x, tshift, False, sb, info)
    responses = [response for _, response in env.recip_log]
    model = env.check_exact(beats, h, x, tshift, target)
    assert model.requests[0] == (2**17 + 1, 21), f"column 0 request {model.requests[0]}"
    _, _, target_mant, _, _ = responses[0]
    _, _, column_mant, _, _ = responses[1]
    sqrt_mant, _ = cut(target[0] * target_mant)
    assert (sqrt_mant, column_mant) == (2**18 - 2, 2**18 - 1), \
        f"sqrt(P) mantissa {sqrt_mant}, column mantissa {column_mant}"
    dut._log.info(f"{b.name}: column 0 scale from {sqrt_mant} * {column_mant}, "
                  f"rounded {rnd(sqrt_mant * column_mant, 18)}")


class StalledWriterEnv(ProdEnv):
    """Holds w_ready low from each accept for a few cycles, then pauses at random, and checks
    that a beat offered while not ready is offered again unchanged."""

    def __init__(self, dut, seed, hold):
        super().__init__(dut, seed)
        self.hold = hold
        self.stall = 0
        self.offered = None
        self.held_cycles = 0

    def sample(self):
        out = super().sample()
        if self.offered is not None:
            assert out["w_valid"], f"cycle {self.cycle}: W valid dropped before ready"
            if out["w"] != self.offered:
                was, now = self.w_fmt.unpack(self.offered), self.w_fmt.unpack(out["w"])
                changed = [name for name in ("sb", "last", "info", "data")
                           if was[name] != now[name]]
                raise AssertionError(f"cycle {self.cycle}: W beat changed while not ready: "
                                     f"{changed}")
            self.held_cycles += 1
        self.offered = out["w"] if out["w_valid"] and not self.w_ready else None
        if self.p_valid and out["p_ready"]:
            self.stall = self.hold
        return out

    async def step(self):
        await super().step()
        if self.stall > 0:
            self.stall -= 1
            self.w_ready = 0
        else:
            self.w_ready = int(self.rng.random() < 0.5)
        self.dut.w_ready_i.value = self.w_ready


@cocotb.test()
async def test_w_held_under_stall(dut):
    """Zero and weight subbands behind a stalled writer: every W field held while not ready,
    and the record fields of the last beat those of the subband's own target."""
    env = StalledWriterEnv(dut, seed=24, hold=8)
    rng = env.rng
    b = env.build
    targets = [(2000, -9), (1, 0), (65535, 20), (40000, -30), (3, 7)]
    await env.reset(*targets[0])
    for index, zero in enumerate((True, True, False, True, False, True, True)):
        mant, exp = targets[index % len(targets)]
        env.set_target(mant, exp)
        sb = random_sb(rng, b)
        info = {"path": rng.randrange(2), "terms": rng.choice((0, 2, 3, 4)),
                "ratio": rng.randrange(1 << 16), "result": 3, "cause": 5, "e_out": 0x55}
        if zero:
            beats = await env.run_subband(None, None, [0] * b.K, True, sb, info)
            assert all(beat["data"] == 0 for beat in beats)
        else:
            h, x, tshift = random_case(rng, b)
            beats = await env.run_subband(h, x, tshift, False, sb, info)
            env.check_exact(beats, h, x, tshift, (mant, exp))
        got = env.info_fmt.unpack(beats[-1]["info"])
        assert got["result"] == (RESULT_SINGULAR if zero else RESULT_WEIGHTS) and got["cause"] == 0
        assert (got["path"], got["terms"], got["ratio"]) == (info["path"], info["terms"],
                                                            info["ratio"])
        assert to_signed(got["e_out"], 8) == output_exponent(mant, exp), \
            f"subband {index}: e_out {to_signed(got['e_out'], 8)} != {output_exponent(mant, exp)}"
    assert env.held_cycles >= 7 * env.hold, f"only {env.held_cycles} cycles with a beat held"
    dut._log.info(f"{b.name}: {env.held_cycles} cycles with a W beat held")


class ColumnEnv:
    """The bare column unit of the harness, driven at the falling edge: a lane result source,
    the column scales of the power pipeline and a W beat sink. The unit's lane ready and
    its outputs come from registers, so a handshake is known when the inputs are set."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.build = Build(dut)
        self.banks = int(dut.COLUMN_BANKS.value)
        self.dw = int(dut.DATA_WIDTH.value)
        self.lane_fmt = layouts(self.build)["lane"]
        self.cycle = 0
        self.queue = []  # lane words still to offer
        self.offered = None
        self.taken = []  # (cycle, word) of every lane handshake
        self.start_at = None
        self.offer_at = None
        self.offer_words = []
        self.scales = {}  # column: (mant, exp, zero), written once the column is captured
        self.scaled = 0
        self.beats = []

    def result(self, column, segment):
        """Random lane sums of one column and segment, and its lane word."""
        top = 1 << (SUM_BITS_LOW + self.rng.randrange(5))
        sums = [(self.rng.randrange(-top, top), self.rng.randrange(-top, top))
                for _ in range(self.build.L)]
        word = self.lane_fmt.pack(tag=(segment << 5) | column,
                                  sums=pack_cplx([complex(re, im) for re, im in sums], 56))
        return word, sums

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        cycle = self.cycle
        start = cycle == self.start_at
        dut.col_start_i.value = int(start)
        if start:
            self.scaled = 0
        if cycle == self.offer_at:
            self.queue = list(self.offer_words)

        # cap_col_o still counts the old subband in the cycle of start_i
        scale_valid = 0
        after_start = self.start_at is not None and cycle > self.start_at
        if after_start and self.scaled in self.scales and \
                int(dut.col_cap_col_o.value) > self.scaled:
            mant, exp, zero = self.scales[self.scaled]
            dut.col_scale_bank_i.value = self.scaled % self.banks
            dut.col_scale_mant_i.value = mant
            dut.col_scale_exp_i.value = exp & ((1 << SCALE_EXP_BITS) - 1)
            dut.col_scale_zero_i.value = int(zero)
            scale_valid = 1
            self.scaled += 1
        dut.col_scale_valid_i.value = scale_valid

        if self.offered is None and self.queue:
            self.offered = self.queue.pop(0)
        dut.col_lane_valid_i.value = int(self.offered is not None)
        if self.offered is not None:
            dut.col_lane_i.value = self.offered
            if int(dut.col_lane_ready_o.value):
                self.taken.append((cycle, self.offered))
                self.offered = None

        beat_ready = int(self.rng.random() < 0.7)
        dut.col_beat_ready_i.value = beat_ready
        if beat_ready and int(dut.col_beat_valid_o.value):
            self.beats.append((int(dut.col_beat_data_o.value), int(dut.col_beat_last_o.value)))


async def restart_case(env, gap, delay):
    """Subband A has one column and one segment taken, its last take gap cycles before
    start_i of subband B, and B's first lane result is offered from delay cycles after
    start_i. Returns the cycle of B's first take, counted from start_i."""
    b = env.build
    rng = env.rng
    dut = env.dut

    # subband A, no column scales
    env.scales = {}
    env.start_at = env.cycle + 1
    env.offer_at = env.cycle + 2
    old_words = [env.result(k, s)[0] for k in range(2) for s in range(b.segs)][:b.segs + 1]
    env.offer_words = old_words
    taken_before = len(env.taken)
    for _ in range(RESTART_WATCHDOG):
        await env.step()
        if len(env.taken) == taken_before + len(old_words):
            break
    else:
        raise AssertionError(f"gap {gap}, delay {delay}: subband A not taken")
    last_old = env.taken[-1][0]

    # subband B
    new = [[env.result(k, s) for s in range(b.segs)] for k in range(b.K)]
    words = [word for column in new for word, _ in column]
    zero_column = rng.randrange(b.K)
    scales = {k: (rng.randrange(1 << 17, 1 << 18), -rng.randrange(24, 28), k == zero_column)
              for k in range(b.K)}
    start = last_old + gap
    env.start_at = start
    env.offer_at = start + delay
    env.offer_words = words
    while env.cycle < start:
        await env.step()
    env.scales = scales
    beats_before = len(env.beats)
    sub_beats = b.K * b.M * 32 // env.dw
    for _ in range(RESTART_WATCHDOG):
        await env.step()
        if len(env.beats) - beats_before >= sub_beats:
            break
    else:
        raise AssertionError(f"gap {gap}, delay {delay}: {len(env.beats) - beats_before} of "
                             f"{sub_beats} beats and cap_col_o {int(dut.col_cap_col_o.value)} "
                             f"after {RESTART_WATCHDOG} cycles")

    taken_old = [word for cycle, word in env.taken[taken_before:] if cycle < start]
    taken_new = [(cycle, word) for cycle, word in env.taken[taken_before:] if cycle >= start]
    assert taken_old == old_words, f"gap {gap}, delay {delay}: A's takes {len(taken_old)}"
    assert [word for _, word in taken_new] == words, \
        f"gap {gap}, delay {delay}: the results taken from start_i on are not B's in order"
    assert int(dut.col_cap_col_o.value) == b.K, \
        f"gap {gap}, delay {delay}: cap_col_o {int(dut.col_cap_col_o.value)}"

    beats = env.beats[beats_before:]
    assert [last for _, last in beats] == [0] * (sub_beats - 1) + [1], "beat_last_o misplaced"
    got = []
    for data, _ in beats:
        got += [complex(to_signed(data >> (32 * e), 16), to_signed(data >> (32 * e + 16), 16))
                for e in range(env.dw // 32)]
    for k in range(b.K):
        mant, exp, zero = scales[k]
        expected = column_weights([sums for _, sums in new[k]], mant, exp, zero)
        for m in range(b.M):
            assert got[k * b.M + m] == expected[m], \
                f"gap {gap}, delay {delay}: W[{m}][{k}] = {got[k * b.M + m]}, model {expected[m]}"
    return taken_new[0][0] - start


@cocotb.test()
async def test_column_restart(dut):
    """The bare column unit restarted by start_i one, two and three cycles after the last
    take of the subband before, with the new subband's first lane result offered in the
    cycle of start_i and in each of the two after it (in the large build also from one and
    two cycles before it, held across start_i). Every W mantissa of the new subband against
    the model."""
    env = ColumnEnv(dut, seed=28)
    b = env.build
    for name in ("p_valid_i", "p_i", "pass_gnt_i", "issue_ready_i", "lane_valid_i", "lane_i",
                 "hrd_gnt_i", "hrd_rvalid_i", "aux_gnt_i", "aux_rvalid_i", "rcp_ready_i",
                 "rcp_resp_valid_i", "wr_space_i", "w_ready_i", "target_mant_i", "target_exp_i",
                 "col_start_i", "col_lane_valid_i", "col_scale_valid_i", "col_beat_ready_i"):
        getattr(dut, name).value = 0
    dut.col_run_i.value = 1
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
    for _ in range(3):
        await RisingEdge(dut.clk_i)
        assert int(dut.col_lane_ready_o.value) == 0, "lane ready high in reset"
    dut.rst_ni.value = 1

    delays = (0, 1, 2) if b.name == "small" else (-2, -1, 0, 1, 2)
    first_take = {}
    for gap in (1, 2, 3):
        for delay in delays:
            if gap + delay >= 1:
                first_take[(gap, delay)] = await restart_case(env, gap, delay)
    dut._log.info(f"{b.name}: first take of the new subband in cycles from start_i, by "
                  f"(gap, delay): {first_take}")
    assert any(wait == 0 for wait in first_take.values()), \
        "no case took a lane result in the cycle of start_i"
