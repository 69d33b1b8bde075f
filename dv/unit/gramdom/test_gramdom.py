import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import gramdom_model as model

TREE_LATENCY = 4
RCP_LATENCY = 6
WATCHDOG_CYCLES = 4000
JSLOTS = 2
THR_W = 17


def to_signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def field(word, index, width):
    return (word >> (index * width)) & ((1 << width) - 1)


def clog2(value):
    return max(1, (value - 1).bit_length())


class Build:
    def __init__(self, dut):
        self.ants = int(dut.num_ant_o.value)
        self.layers = int(dut.num_layer_o.value)
        self.cars = int(dut.num_car_o.value)
        self.lanes = int(dut.num_lane_o.value)
        self.segs = self.ants // self.lanes
        self.pairs = self.layers * (self.layers + 1) // 2
        self.car_w = clog2(self.cars)
        self.ctx_w = clog2(4 * self.cars)
        self.layer_w = clog2(self.layers)

    def pack_sb(self, sb):
        word = sb["car"]
        word = (word << 1) | sb["jslot"]
        word = (word << self.ctx_w) | sb["ctx"]
        word = (word << 7) | sb["sub"]
        return (word << 8) | sb["age"]

    def unpack_sb(self, word):
        age = word & 0xFF
        sub = (word >> 8) & 0x7F
        ctx = (word >> 15) & ((1 << self.ctx_w) - 1)
        jslot = (word >> (15 + self.ctx_w)) & 1
        car = word >> (16 + self.ctx_w)
        return {"car": car, "jslot": jslot, "ctx": ctx, "sub": sub, "age": age}

    def unpack_krow(self, word):
        return [(to_signed(field(word, 2 * j, 18), 18), to_signed(field(word, 2 * j + 1, 18), 18))
                for j in range(self.layers)]

    def unpack_tvec(self, word):
        return [to_signed(field(word, j, 7), 7) for j in range(self.layers)]


class Subband:
    def __init__(self, rows, h_exp, car, jslot, ctx, sub, age):
        self.rows = rows
        self.h_exp = h_exp
        self.sb = {"car": car, "jslot": jslot, "ctx": ctx, "sub": sub, "age": age}


class Bench:
    def __init__(self, dut, seed, stall=0.25):
        self.dut = dut
        self.rng = random.Random(seed)
        self.stall = stall
        self.build = Build(dut)
        self.jobs = {}
        self.scratch = {}
        self.pending = deque()
        self.expected = deque()
        self.a_rows = []
        self.s_rows = []
        self.aux_rows = []
        self.decisions = []
        self.read_return = None
        self.tree_queue = deque()
        self.rcp_queue = deque()
        self.pass_gnt = False
        self.pass_wait = 0
        self.pass_close = False
        self.issue_count = 0
        self.accumulator = (0, 0)
        self.first_issue = 0
        self.pass_spans = []
        self.accept_cycles = []
        self.decision_cycles = []
        self.cycle = 0
        self.errors = []

    # JOB PARAMETERS
    def set_job(self, car, jslot, sig_mant, sig_exp, thr):
        self.jobs[(car, jslot)] = (sig_mant, sig_exp, thr)

    def drive_jobs(self):
        mant = exp = t1 = t2 = t3 = 0
        for (car, jslot), (sig_mant, sig_exp, thr) in self.jobs.items():
            slot = car * JSLOTS + jslot
            mant |= sig_mant << (16 * slot)
            exp |= (sig_exp & 0xFF) << (8 * slot)
            t1 |= thr[0] << (THR_W * slot)
            t2 |= thr[1] << (THR_W * slot)
            t3 |= thr[2] << (THR_W * slot)
        self.dut.sigma2_mant_i.value = mant
        self.dut.sigma2_exp_i.value = exp
        self.dut.thr1_i.value = t1
        self.dut.thr2_i.value = t2
        self.dut.thr3_i.value = t3

    def add(self, subband):
        build = self.build
        sig_mant, sig_exp, thr = self.jobs[(subband.sb["car"], subband.sb["jslot"])]
        sig = model.align_sigma(sig_mant, sig_exp, subband.h_exp)
        norm, tshift = model.equilibrate(subband.rows, sig)
        path, terms = model.choose_path(norm, tshift, thr)
        ratio = model.exact_ratio(norm, tshift)
        assert len(subband.rows) == build.layers
        self.pending.append(subband)
        self.expected.append((subband, norm, tshift, path, terms, ratio))

    # RESET
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
        dut.rst_ni.value = 0
        for name in ("g_valid_i", "g_sb_i", "g_exp_i", "pass_gnt_i", "issue_ready_i",
                     "tree_valid_i", "tree_tag_i", "tree_re_i", "tree_im_i", "hrd_gnt_i",
                     "hrd_rvalid_i", "hrd_rdata_i", "rcp_ready_i", "rcp_resp_valid_i",
                     "rcp_resp_err_i", "rcp_resp_mant_i", "rcp_resp_exp_i", "rcp_resp_tag_i",
                     "s_ready_i", "aux_gnt_i"):
            getattr(dut, name).value = 0
        self.drive_jobs()
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def chance(self):
        return self.rng.random() >= self.stall

    # ONE CYCLE OF EVERY PORT MODEL
    def drive(self, current):
        dut = self.dut
        build = self.build

        # admission
        if current is not None:
            dut.g_valid_i.value = 1
            dut.g_sb_i.value = build.pack_sb(current.sb)
            dut.g_exp_i.value = current.h_exp & 0xFF
        else:
            dut.g_valid_i.value = 0

        # scratchpad: data one cycle after the grant
        dut.hrd_gnt_i.value = int(self.chance())
        if self.read_return is not None:
            dut.hrd_rvalid_i.value = 1
            dut.hrd_rdata_i.value = self.read_return
            self.read_return = None
        else:
            dut.hrd_rvalid_i.value = 0

        # array
        if self.pass_close:
            self.pass_gnt = False
            self.pass_close = False
        dut.pass_gnt_i.value = int(self.pass_gnt)
        dut.issue_ready_i.value = int(self.chance())
        if self.tree_queue and self.tree_queue[0][0] <= self.cycle:
            _, tag, real, imag = self.tree_queue.popleft()
            dut.tree_valid_i.value = 1
            dut.tree_tag_i.value = tag
            dut.tree_re_i.value = real & ((1 << 56) - 1)
            dut.tree_im_i.value = imag & ((1 << 56) - 1)
        else:
            dut.tree_valid_i.value = 0

        # reciprocal unit
        dut.rcp_ready_i.value = int(self.chance())
        if self.rcp_queue and self.rcp_queue[0][0] <= self.cycle:
            _, tag, err, mant, exp = self.rcp_queue.popleft()
            dut.rcp_resp_valid_i.value = 1
            dut.rcp_resp_tag_i.value = tag
            dut.rcp_resp_err_i.value = err
            dut.rcp_resp_mant_i.value = mant
            dut.rcp_resp_exp_i.value = exp & 0x3FF
        else:
            dut.rcp_resp_valid_i.value = 0

        dut.s_ready_i.value = int(self.chance())
        dut.aux_gnt_i.value = int(self.chance())

    def sample(self, current):
        dut = self.dut
        build = self.build
        accepted = bool(dut.g_valid_i.value) and bool(dut.g_ready_o.value)
        if accepted:
            self.accept_cycles.append(self.cycle)
            self.scratch[(current.sb["car"], current.sb["ctx"])] = current.rows

        # scratchpad read
        if int(dut.hrd_req_o.value) and int(dut.hrd_gnt_i.value):
            addr = int(dut.hrd_addr_o.value)
            row = addr & ((1 << build.layer_w) - 1)
            ctx = (addr >> build.layer_w) & ((1 << build.ctx_w) - 1)
            car = addr >> (build.layer_w + build.ctx_w)
            word = 0
            for ant, (real, imag) in enumerate(self.scratch[(car, ctx)][row]):
                word |= ((real & 0xFFFF) | ((imag & 0xFFFF) << 16)) << (32 * ant)
            self.read_return = word

        # array grant and issue
        if int(dut.pass_req_o.value) and not self.pass_gnt:
            if self.pass_wait == 0:
                self.pass_wait = self.rng.randint(1, 6)
            self.pass_wait -= 1
            if self.pass_wait == 0:
                self.pass_gnt = True
        if int(dut.issue_valid_o.value):
            if not self.pass_gnt:
                self.errors.append(f"cycle {self.cycle}: issue without grant")
        if int(dut.issue_valid_o.value) and int(dut.issue_ready_i.value):
            self.array_issue()
        elif int(dut.pass_done_o.value):
            self.errors.append(f"cycle {self.cycle}: pass_done without an issue transfer")

        # reciprocal requests
        if int(dut.rcp_valid_o.value) and int(dut.rcp_ready_i.value):
            if int(dut.rcp_op_o.value) != 0:
                self.errors.append(f"cycle {self.cycle}: reciprocal request is not RCP_INV")
            mant = to_signed(int(dut.rcp_mant_o.value), 19)
            exp = to_signed(int(dut.rcp_exp_o.value), 10)
            err, r_mant, r_exp = model.reciprocal(mant, exp)
            if not err:
                r_mant += self.rng.choice((-1, 0, 1))
                r_mant = max(1 << 17, min((1 << 18) - 1, r_mant))
            self.rcp_queue.append((self.cycle + RCP_LATENCY, int(dut.rcp_tag_o.value), err,
                                   r_mant, r_exp))

        # monitors
        if int(dut.a_valid_o.value) and int(dut.a_ready_o.value):
            self.a_rows.append((build.unpack_sb(int(dut.a_sb_o.value)),
                                build.unpack_tvec(int(dut.a_tshift_o.value)),
                                int(dut.a_row_o.value), int(dut.a_last_o.value),
                                build.unpack_krow(int(dut.a_data_o.value))))
        if int(dut.s_valid_o.value) and int(dut.s_ready_i.value):
            self.s_rows.append((build.unpack_sb(int(dut.s_sb_o.value)), int(dut.s_terms_o.value),
                                int(dut.s_row_o.value), int(dut.s_last_o.value),
                                build.unpack_krow(int(dut.s_data_o.value))))
        if int(dut.aux_req_o.value) and int(dut.aux_gnt_i.value):
            self.aux_rows.append((int(dut.aux_we_o.value), int(dut.aux_car_o.value),
                                  int(dut.aux_ctx_o.value), int(dut.aux_word_o.value),
                                  build.unpack_krow(int(dut.aux_data_o.value))))
        if int(dut.dec_valid_o.value):
            self.decision_cycles.append(self.cycle)
            self.decisions.append((build.unpack_sb(int(dut.dec_sb_o.value)),
                                   int(dut.dec_path_o.value), int(dut.dec_terms_o.value),
                                   int(dut.dec_ratio_o.value),
                                   build.unpack_tvec(int(dut.dec_tshift_o.value))))
            self.check_subband()
        return accepted

    def array_issue(self):
        dut = self.dut
        build = self.build
        if int(dut.issue_mode_o.value) != 0 or int(dut.issue_shift_o.value) != 0:
            self.errors.append(f"cycle {self.cycle}: Gram issue not in tree mode with shift 0")
        word_a = int(dut.issue_a_o.value)
        word_b = int(dut.issue_b_o.value)
        if int(dut.issue_first_o.value):
            self.accumulator = (0, 0)
        real, imag = self.accumulator
        for lane in range(build.lanes):
            ar = to_signed(field(word_a, 2 * lane, 18), 18)
            ai = to_signed(field(word_a, 2 * lane + 1, 18), 18)
            br = to_signed(field(word_b, 2 * lane, 18), 18)
            bi = to_signed(field(word_b, 2 * lane + 1, 18), 18)
            real += ar * br - ai * bi
            imag += ar * bi + ai * br
        self.accumulator = (real, imag)
        if self.issue_count == 0:
            self.first_issue = self.cycle
        self.issue_count += 1
        last_issue = self.issue_count == build.pairs * build.segs
        if last_issue:
            self.pass_spans.append(self.cycle - self.first_issue + 1)
        if bool(int(dut.pass_done_o.value)) != last_issue:
            self.errors.append(f"cycle {self.cycle}: pass_done at issue {self.issue_count}")
        if last_issue:
            self.issue_count = 0
            self.pass_close = True
        if int(dut.issue_last_o.value):
            self.tree_queue.append((self.cycle + TREE_LATENCY, int(dut.issue_tag_o.value),
                                    real, imag))

    # CHECKS
    def check_subband(self):
        build = self.build
        subband, norm, tshift, path, terms, ratio = self.expected.popleft()
        sb = subband.sb
        where = f"sub {sb['sub']} car {sb['car']} jslot {sb['jslot']}"
        rows = self.a_rows[:build.layers]
        del self.a_rows[:build.layers]
        if len(rows) != build.layers:
            self.errors.append(f"{where}: {len(rows)} A' rows")
            return
        for index, (got_sb, got_t, got_row, got_last, got_data) in enumerate(rows):
            if got_sb != sb or got_row != index or got_last != (index == build.layers - 1):
                self.errors.append(f"{where}: A' row {index} header {got_sb} {got_row} {got_last}")
            if got_t != tshift:
                self.errors.append(f"{where}: tshift {got_t} expected {tshift}")
            if got_data != norm[index]:
                self.errors.append(f"{where}: A' row {index} {got_data} expected {norm[index]}")
        got_sb, got_path, got_terms, got_ratio, got_t = self.decisions.pop(0)
        if got_sb != sb or got_t != tshift:
            self.errors.append(f"{where}: decision header {got_sb} {got_t}")
        if (got_path, got_terms) != (path, terms):
            self.errors.append(f"{where}: path {got_path} terms {got_terms}, "
                               f"expected {path} {terms}")
        if not model.ratio_in_tolerance(got_ratio, ratio):
            shown = "none" if ratio is None else float(ratio)
            self.errors.append(f"{where}: ratio 0x{got_ratio:04x} against exact {shown}")
        if path == model.PATH_SERIES:
            sent = self.s_rows[:build.layers]
            del self.s_rows[:build.layers]
            for index, (s_sb, s_terms, s_row, s_last, s_data) in enumerate(sent):
                if (s_sb, s_terms, s_row, s_last) != (sb, terms, index,
                                                      int(index == build.layers - 1)):
                    self.errors.append(f"{where}: series row {index} header")
                if s_data != norm[index]:
                    self.errors.append(f"{where}: series row {index} data")
            if len(sent) != build.layers or self.aux_rows:
                self.errors.append(f"{where}: {len(sent)} series rows, {len(self.aux_rows)} aux")
        else:
            sent = self.aux_rows[:build.layers]
            del self.aux_rows[:build.layers]
            for index, (we, car, ctx, word, data) in enumerate(sent):
                if (we, car, ctx, word) != (1, sb["car"], sb["ctx"], index):
                    self.errors.append(f"{where}: aux write {index} header")
                if data != norm[index]:
                    self.errors.append(f"{where}: aux write {index} data")
            if len(sent) != build.layers or self.s_rows:
                self.errors.append(f"{where}: {len(sent)} aux writes, {len(self.s_rows)} series")
        self.dut._log.info(f"{where}: path {got_path} terms {got_terms} ratio "
                           f"{got_ratio / 4096:.4f} t {tshift}")

    async def run(self):
        dut = self.dut
        current = None
        count = len(self.pending)
        while self.expected:
            await FallingEdge(dut.clk_i)
            if current is None and self.pending:
                current = self.pending.popleft()
            self.drive(current)
            await ReadOnly()
            if self.sample(current):
                current = None
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES * count, "cycle watchdog expired"
        await FallingEdge(dut.clk_i)
        self.drive(None)
        for message in self.errors[:20]:
            dut._log.error(message)
        assert not self.errors, f"{len(self.errors)} mismatches"
        assert not self.tree_queue and not self.rcp_queue


# CHANNELS
def random_rows(rng, build, scales):
    rows = []
    for scale in scales:
        limit = max(0, min(32767, int(scale)))
        rows.append([(rng.randint(-limit, limit), rng.randint(-limit, limit))
                     for _ in range(build.ants)])
    return rows


def dominant_rows(rng, build):
    """Near-orthogonal rows of unequal power, so that r lands below 1 with unequal t_i."""
    base = hadamard(build.ants)
    picks = rng.sample(range(build.ants), build.layers)
    noise = rng.choice((0.01, 0.03, 0.06))
    rows = []
    for pick in picks:
        scale = rng.choice((30000, 20000, 12000, 6000))
        row = []
        for sign in base[pick]:
            real = scale * (sign + rng.gauss(0, noise))
            imag = scale * rng.gauss(0, noise)
            row.append((max(-32768, min(32767, round(real))), max(-32768, min(32767, round(imag)))))
        rows.append(row)
    return rows


def squares_to(target, count):
    """count entries (re, im) whose squared magnitudes add up to target exactly."""
    parts = []
    rest = target
    for _ in range(2 * count):
        root = min(32767, int(rest ** 0.5))
        while root * root > rest:
            root -= 1
        parts.append(root)
        rest -= root * root
    assert rest == 0
    return [(parts[2 * k], parts[2 * k + 1]) for k in range(count)]


def random_thresholds(rng):
    values = sorted(rng.randint(0, (1 << THR_W) - 1) for _ in range(3))
    return tuple(values)


def token(bench, rng, index):
    build = bench.build
    car = rng.randrange(build.cars)
    return dict(car=car, jslot=rng.randrange(JSLOTS), ctx=4 * car + rng.randrange(4),
                sub=index % 69, age=rng.randrange(256))


def new_subband(bench, rows, h_exp, tok):
    return Subband(rows, h_exp, tok["car"], tok["jslot"], tok["ctx"], tok["sub"], tok["age"])


def setup_jobs(bench, rng, sigmas, thresholds=None):
    build = bench.build
    for car in range(build.cars):
        for jslot in range(JSLOTS):
            sig_mant, sig_exp = rng.choice(sigmas)
            thr = thresholds if thresholds is not None else random_thresholds(rng)
            bench.set_job(car, jslot, sig_mant, sig_exp, thr)


@cocotb.test()
async def test_random_subbands(dut):
    """Random channels, exponents over the full range, random sigma^2 and thresholds."""
    bench = Bench(dut, seed=11)
    rng = random.Random(101)
    setup_jobs(bench, rng, [(0, 0), (rng.randrange(1 << 16), rng.randint(-40, 10)),
                            (rng.randrange(1 << 16), rng.randint(-128, 127))])
    spreads = [(20000, 40000, 60000), (40000, 70000, 100000), (60000, 90000, 120000),
               (30000, 50000, 110000)]
    for car in range(bench.build.cars):
        sig_mant, sig_exp, _ = bench.jobs[(car, 0)]
        bench.jobs[(car, 0)] = (sig_mant, sig_exp, spreads[car % len(spreads)])
    bench.jobs[(0, 1)] = (0x1234, -20, (40000, 20000, 60000))  # thresholds out of order
    await bench.start()
    build = bench.build
    for index in range(10):
        scales = [rng.choice((32767, 8000, 300, 40)) for _ in range(build.layers)]
        h_exp = rng.choice((-128, 127, 0, rng.randint(-128, 127)))
        bench.add(new_subband(bench, random_rows(rng, build, scales), h_exp,
                              token(bench, rng, index)))
    for index in range(10, 22):
        bench.add(new_subband(bench, dominant_rows(rng, build), rng.randint(-20, 20),
                              token(bench, rng, index)))
    paths = {(entry[3], entry[4]) for entry in bench.expected}
    assert {(0, 2), (0, 3), (0, 4), (1, 0)} <= paths, f"paths reached {paths}"
    await bench.run()


@cocotb.test()
async def test_sigma_extremes(dut):
    """sigma^2 zero with rank-deficient H, saturating, vanishing and rounding at a tie."""
    bench = Bench(dut, seed=12)
    rng = random.Random(102)
    build = bench.build
    await bench.start()
    cases = [
        ((0, 0), 0, "zero sigma, repeated row"),
        ((0xFFFF, 127), -128, "sigma saturates at 2^47 - 1"),
        ((0xFFFF, -128), 127, "sigma rounds to zero"),
        ((0x0003, -31), 0, "sigma 1.5 rounds to 2"),
        ((0x8001, -14), -1, "sigma alignment exact"),
    ]
    aligned = [model.align_sigma(mant, sexp, h_exp) for (mant, sexp), h_exp, _ in cases]
    assert aligned[:4] == [0, model.SIG_MAX, 0, 2]
    for index, ((mant, sexp), h_exp, _) in enumerate(cases):
        car = index % build.cars
        bench.set_job(car, 0, mant, sexp, (30000, 50000, 70000))
    bench.drive_jobs()
    for index, ((mant, sexp), h_exp, _) in enumerate(cases):
        car = index % build.cars
        bench.set_job(car, 0, mant, sexp, (30000, 50000, 70000))
        bench.drive_jobs()
        rows = random_rows(rng, build, [20000] * build.layers)
        if index == 0:
            rows[1] = list(rows[0])
        tok = dict(car=car, jslot=0, ctx=4 * car + 1, sub=index, age=index)
        bench.add(new_subband(bench, rows, h_exp, tok))
        await bench.run()


@cocotb.test()
async def test_saturated_inputs(dut):
    """Full-scale entries at both exponent extremes."""
    bench = Bench(dut, seed=13)
    rng = random.Random(103)
    build = bench.build
    setup_jobs(bench, rng, [(0, 0), (0xFFFF, 127)], thresholds=(20000, 40000, 60000))
    await bench.start()
    for index, h_exp in enumerate((-128, 127, -128, 127)):
        rows = [[(rng.choice((32767, -32768)), rng.choice((32767, -32768)))
                 for _ in range(build.ants)] for _ in range(build.layers)]
        if index >= 2:
            rows = [[(-32768, -32768)] * build.ants for _ in range(build.layers)]
            rows[0] = [(32767, -32768)] * build.ants
        bench.add(new_subband(bench, rows, h_exp, token(bench, rng, index)))

    await bench.run()

    # A_00 = 2^27 - 1 rounds to 2^17 and row 1 = -row 0, so A'_00 and A'_01 saturate.
    rows = random_rows(rng, build, [1000] * build.layers)
    rows[0] = squares_to((1 << 27) - 1, build.ants)
    rows[1] = [(-real, -imag) for real, imag in rows[0]]
    bench.jobs[(0, 0)] = (0, 0, (20000, 40000, 60000))
    bench.drive_jobs()
    bench.add(new_subband(bench, rows, 5, dict(car=0, jslot=0, ctx=2, sub=9, age=9)))
    norm = bench.expected[-1][1]
    assert norm[0][0][0] == model.MANT_MAX and norm[0][1][0] == -model.MANT_MAX
    await bench.run()


@cocotb.test()
async def test_equilibration_clamp(dut):
    """A row 40 dB weaker, a row clamped at u_max - 15 and an all-zero row with sigma^2 zero."""
    bench = Bench(dut, seed=14)
    rng = random.Random(104)
    build = bench.build
    setup_jobs(bench, rng, [(0, 0)], thresholds=(60000, 90000, 120000))
    await bench.start()
    for index in range(4):
        scales = [30000] * build.layers
        scales[1] = 300
        if index >= 2:
            scales[3] = 0
        rows = random_rows(rng, build, scales)
        if index >= 1:
            rows[2] = [(1, 0)] + [(0, 0)] * (build.ants - 1)
        if index == 3:
            rows = [[(0, 0)] * build.ants for _ in range(build.layers)]
        bench.add(new_subband(bench, rows, rng.randint(-128, 127), token(bench, rng, index)))
        norm, tshift = bench.expected[-1][1:3]
        if index in (1, 2):
            assert tshift[2] == max(tshift) - 15, "weak row not clamped"
        if index == 2:
            assert norm[3][3][0] == 0 and bench.expected[-1][5] is None

    # Rows of one entry 2^(u_max - 6) and 2^(u_max - 7) sit at u_max - 14 and u_max - 15.
    rows = random_rows(rng, build, [30000] * build.layers)
    top = max(-((17 - sum(a * a + b * b for a, b in row).bit_length()) // 2) for row in rows)
    for row, power in ((4, top - 6), (5, top - 7)):
        rows[row] = [(1 << power, 0)] + [(0, 0)] * (build.ants - 1)
    bench.add(new_subband(bench, rows, 0, token(bench, rng, 4)))
    tshift = bench.expected[-1][2]
    assert (tshift[4], tshift[5]) == (top - 14, top - 15), f"{tshift} with u_max {top}"
    await bench.run()


def hadamard(size):
    matrix = [[1]]
    while len(matrix) < size:
        matrix = [row + row for row in matrix] + [row + [-x for x in row] for row in matrix]
    return matrix


def flipped_rows(build, flips):
    """Hadamard rows of +-2^13 with entries of row 0 negated, so A'_ii is a power of two."""
    base = hadamard(build.ants)[:build.layers]
    rows = []
    for index, signs in enumerate(base):
        entries = [(8192 * sign, 0) for sign in signs]
        if index == 0:
            for ant in flips:
                entries[ant] = (-entries[ant][0], 0)
        rows.append(entries)
    return rows


@cocotb.test()
async def test_threshold_boundaries(dut):
    """r exactly at T1, T2 and T3 and exactly at 1, each side of every boundary."""
    bench = Bench(dut, seed=15)
    build = bench.build
    rows = flipped_rows(build, [5])
    norm, tshift = model.equilibrate(rows, 0)
    sums, diags = model.row_terms(norm, tshift)
    top = max(range(build.layers), key=lambda i: sums[i] * 65536 // diags[i])
    assert (sums[top] << 16) % diags[top] == 0
    at = (sums[top] << 16) // diags[top]
    assert 0 < at < 1 << 16

    # Row 0 at exactly r = 1: four flips in one column class, and sigma^2 lifts A'_00 to rowsum_0.
    unity = flipped_rows(build, [0, build.layers, 2 * build.layers, 3 * build.layers])
    u_norm, u_t = model.equilibrate(unity, 0)
    u_sums, _ = model.row_terms(u_norm, u_t)
    lift = (u_sums[0] - u_norm[0][0][0]) << (2 * u_t[0])
    zeros = (lift & -lift).bit_length() - 1
    sigma_at = (lift >> zeros, zeros - 30)
    below = ((lift >> 16) + 1, 16 - 30)
    for sigma, want_equal in ((sigma_at, True), (below, False)):
        check_norm, check_t = model.equilibrate(unity, model.align_sigma(sigma[0], sigma[1], 0))
        check_sums, check_diags = model.row_terms(check_norm, check_t)
        assert (check_sums[0] == check_diags[0]) == want_equal
        assert check_sums[0] <= check_diags[0]

    big = (1 << THR_W) - 1
    cases = [
        (rows, (0, 0), (at, big, big), (model.PATH_SERIES, 3)),
        (rows, (0, 0), (at + 1, big, big), (model.PATH_SERIES, 2)),
        (rows, (0, 0), (at - 1, at, big), (model.PATH_SERIES, 4)),
        (rows, (0, 0), (at - 1, at + 1, big), (model.PATH_SERIES, 3)),
        (rows, (0, 0), (at - 2, at - 1, at), (model.PATH_EXACT, 0)),
        (rows, (0, 0), (at - 2, at - 1, at + 1), (model.PATH_SERIES, 4)),
        (unity, sigma_at, (big, big, big), (model.PATH_EXACT, 0)),
        (unity, below, (big, big, big), (model.PATH_SERIES, 2)),
    ]
    await bench.start()
    for index, (channel, sigma, thr, want) in enumerate(cases):
        car = index % build.cars
        bench.set_job(car, index % JSLOTS, sigma[0], sigma[1], thr)
        bench.drive_jobs()
        tok = dict(car=car, jslot=index % JSLOTS, ctx=4 * car, sub=index, age=index)
        bench.add(new_subband(bench, channel, 0, tok))
        assert bench.expected[-1][3:5] == want, f"case {index} model gives {bench.expected[-1][3:5]}"
        await bench.run()


@cocotb.test()
async def test_issue_rate(dut):
    """Without stalls the Gram pass issues one operand set per cycle, G_CYCLES in all."""
    bench = Bench(dut, seed=16, stall=0.0)
    rng = random.Random(106)
    build = bench.build
    setup_jobs(bench, rng, [(0x4000, -10)])
    await bench.start()
    for index in range(4):
        bench.add(new_subband(bench, random_rows(rng, build, [20000] * build.layers), 0,
                              token(bench, rng, index)))
    await bench.run()
    g_cycles = build.pairs * build.segs
    assert bench.pass_spans == [g_cycles] * 4, f"pass spans {bench.pass_spans}, want {g_cycles}"
    spans = [done - start for start, done in zip(bench.accept_cycles, bench.decision_cycles)]
    dut._log.info(f"issue cycles per pass {g_cycles}, admission to decision {spans}")


class RequestBench(Bench):
    """Bench that also holds gram to the array's request rule at its ports.

    The array grants at a pass boundary and the grant holds until the owner's
    pass_done, so a request claims one whole pass that gram can issue. A
    request is legal only for an accepted subband whose pass has not been
    granted yet, and never while gram holds the array.
    """

    def __init__(self, dut, seed, stall=0.25):
        super().__init__(dut, seed, stall)
        self.owed = 0
        self.holding = False
        self.grants = 0
        self.bad_requests = 0

    def sample(self, current):
        dut = self.dut
        request = bool(int(dut.pass_req_o.value))
        granted = bool(int(dut.pass_gnt_i.value))
        if request and self.owed == 0:
            self.bad_requests += 1
            self.errors.append(f"cycle {self.cycle}: array request with no pass to issue")
        elif request and self.holding:
            self.bad_requests += 1
            self.errors.append(f"cycle {self.cycle}: array request while gram holds a pass")
        if request and granted and not self.holding:
            self.owed -= 1
            self.holding = True
            self.grants += 1
        if (int(dut.pass_done_o.value) and int(dut.issue_valid_o.value)
                and int(dut.issue_ready_i.value)):
            self.holding = False
        accepted = super().sample(current)
        if accepted:
            self.owed += 1
        return accepted

    async def idle(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            self.drive(None)
            await ReadOnly()
            self.sample(None)
            self.cycle += 1
        for message in self.errors[:20]:
            self.dut._log.error(message)
        assert not self.errors, f"{len(self.errors)} errors"


@cocotb.test()
async def test_request_needs_pass(dut):
    """Gram requests the array only for an accepted pass, over idle gaps and back-to-back."""
    bench = RequestBench(dut, seed=17)
    rng = random.Random(107)
    build = bench.build
    setup_jobs(bench, rng, [(0x4000, -10), (0, 0)])
    await bench.start()
    await bench.idle(40)

    count = 0
    for batch in (1, 1, 3, 1, 4):
        for _ in range(batch):
            rows = random_rows(rng, build, [rng.choice((20000, 3000)) for _ in range(build.layers)])
            bench.add(new_subband(bench, rows, rng.randint(-8, 8), token(bench, rng, count)))
            count += 1
        await bench.run()
        await bench.idle(rng.randint(5, 30))

    assert bench.grants == count, f"{bench.grants} grants for {count} subbands"
    assert bench.owed == 0 and not bench.holding
    dut._log.info(f"{count} subbands, {bench.grants} grants, {bench.bad_requests} bad requests")
