"""Port models of the array, reciprocal unit and scratchpad for unit tests."""

import math
from collections import deque


def clog2(value):
    return (value - 1).bit_length() if value > 1 else 0


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def rnd_shift(value, shift):
    """Round value * 2^-shift to nearest, ties away from zero (shift >= 0)."""
    if shift <= 0:
        return value << -shift
    half = 1 << (shift - 1)
    if value >= 0:
        return (value + half) >> shift
    return -((-value + half) >> shift)


class Build:
    """Sizes of the build, read from the harness."""

    def __init__(self, dut):
        self.K = int(dut.LAYERS.value)
        self.L = int(dut.LANES.value)
        self.M = int(dut.ANTENNAS.value)
        self.C = int(dut.CARRIERS.value)
        self.ctx_count = int(dut.CONTEXTS.value)
        self.car_w = clog2(self.C) if self.C > 1 else 1
        self.ctx_w = clog2(self.ctx_count)
        self.layer_w = clog2(self.K)
        self.segs = self.M // self.L
        self.cols_per_group = self.L // self.K
        self.groups = self.K // self.cols_per_group
        self.s_cycles = self.K * self.K // self.cols_per_group
        self.p_cycles = self.K * self.K * self.segs
        self.name = "large" if self.K == 16 else "small"


class Fields:
    """Packed struct with fields listed most significant first."""

    def __init__(self, *fields):
        self.fields = list(fields)
        self.width = sum(width for _, width in fields)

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


def pack_cplx(values, width):
    """Packed array of {im, re} entries, element 0 in the low bits."""
    mask = (1 << width) - 1
    word = 0
    for index, value in enumerate(values):
        entry = (int(value.real) & mask) | ((int(value.imag) & mask) << width)
        word |= entry << (2 * width * index)
    return word


def unpack_cplx(word, count, width):
    out = []
    for index in range(count):
        entry = word >> (2 * width * index)
        out.append(complex(to_signed(entry, width), to_signed(entry >> width, width)))
    return out


def unpack_cplx_int(word, count, width):
    out = []
    for index in range(count):
        entry = word >> (2 * width * index)
        out.append((to_signed(entry, width), to_signed(entry >> width, width)))
    return out


def layouts(build):
    sb = Fields(("car", build.car_w), ("jslot", 1), ("ctx", build.ctx_w), ("sub", 7), ("age", 8))
    return {
        "sb": sb,
        "s_row": Fields(("sb", sb.width), ("terms", 3), ("row", build.layer_w), ("last", 1),
                        ("data", build.K * 36)),
        "issue": Fields(("mode", 1), ("first", 1), ("last", 1), ("shift", 4), ("tag", 8),
                        ("a", build.L * 36), ("b", build.L * 36)),
        "lane": Fields(("tag", 8), ("sums", build.L * 112)),
        "rcp_req": Fields(("op", 1), ("mant", 19), ("exp", 10), ("tag", 8)),
        "rcp_resp": Fields(("err", 1), ("mant", 18), ("exp", 10), ("tag", 8)),
        "aux": Fields(("we", 1), ("car", build.car_w), ("ctx", build.ctx_w),
                      ("word", build.layer_w), ("data", build.K * 36)),
    }


class ArrayModel:
    """One client's view of the array: grant, lane-mode issue and lane results.

    Products are exact integers, so lane sums match what the array computes."""

    def __init__(self, build, rng, pass_cycles, latency=7, ready_prob=0.85):
        self.build = build
        self.rng = rng
        self.fmt = layouts(build)
        self.pass_cycles = pass_cycles
        self.latency = latency
        self.ready_prob = ready_prob
        self.gnt = 0
        self.issue_ready = 0
        self.lane_valid = 0
        self.lane_word = 0
        self.active = False
        self.tail = False
        self.grant_wait = 0
        self.count = 0
        self.acc = [0j] * build.L
        self.in_flight = deque()
        self.holding = None
        self.passes = []
        self.issue_log = []
        self.results_taken = 0
        self.cycle = 0

    def on_edge(self, out):
        self.cycle += 1
        if out["issue_valid"]:
            assert self.gnt, "issue_valid without the pass grant"
        fire = out["issue_valid"] and self.issue_ready
        if out["pass_done"]:
            assert fire, "pass_done without an issue transfer"
        if fire:
            issue = self.fmt["issue"].unpack(out["issue"])
            assert issue["mode"] == 1, "array client issued in tree mode"
            a = unpack_cplx(issue["a"], self.build.L, 18)
            b = unpack_cplx(issue["b"], self.build.L, 18)
            if issue["first"]:
                self.acc = [0j] * self.build.L
            shift = issue["shift"]
            self.acc = [acc + (x * y) * (1 << shift) for acc, x, y in zip(self.acc, a, b)]
            self.issue_log.append(issue)
            self.count += 1
            if issue["last"]:
                self.in_flight.append((self.cycle + self.latency, issue["tag"], list(self.acc)))
            if out["pass_done"]:
                assert self.count == self.pass_cycles, \
                    f"pass of {self.count} issue cycles, expected {self.pass_cycles}"
                self.passes.append(self.count)
                self.active = False
                self.tail = True
                self.count = 0
        if self.lane_valid and out["lane_ready"]:
            self.holding = None
            self.results_taken += 1
        if self.holding is None and self.in_flight and self.in_flight[0][0] <= self.cycle:
            _, tag, sums = self.in_flight.popleft()
            for value in sums:
                assert abs(value.real) < 2**55 and abs(value.imag) < 2**55, "lane sum overflow"
            self.holding = (tag, sums)

    def drive(self, out):
        if self.tail:
            self.tail = False
            self.gnt = 1
        elif self.active:
            self.gnt = 1
        else:
            self.gnt = 0
            if out["pass_req"]:
                if self.grant_wait == 0:
                    self.grant_wait = 1 + self.rng.randrange(3)
                self.grant_wait -= 1
                if self.grant_wait == 0:
                    self.active = True
                    self.count = 0
        self.issue_ready = int(self.rng.random() < self.ready_prob)
        self.lane_valid = int(self.holding is not None)
        if self.holding is not None:
            tag, sums = self.holding
            self.lane_word = self.fmt["lane"].pack(tag=tag, sums=pack_cplx(sums, 56))


def recip_value(op, mant, exp):
    """Reference reciprocal: 18-bit mantissa in [2^17, 2^18) and exponent."""
    if mant <= 0:
        return 1, (1 << 18) - 1, (1 << 9) - 1
    x = math.ldexp(mant, exp)
    y = 1.0 / x if op == 0 else 1.0 / math.sqrt(x)
    frac, e2 = math.frexp(y)
    ym = round(frac * 2**18)
    ye = e2 - 18
    if ym == 1 << 18:
        ym >>= 1
        ye += 1
    return 0, ym, ye


class RecipModel:
    """Fixed-latency reciprocal port; mantissas may be off by one LSB (2^-17)."""

    def __init__(self, build, rng, latency=5, ready_prob=0.8, jitter=True):
        self.fmt = layouts(build)
        self.rng = rng
        self.latency = latency
        self.ready_prob = ready_prob
        self.jitter = jitter
        self.ready = 0
        self.resp_valid = 0
        self.resp_word = 0
        self.pending = deque()
        self.cycle = 0
        self.requests = []

    def on_edge(self, out):
        self.cycle += 1
        if out["rcp_valid"] and self.ready:
            req = self.fmt["rcp_req"].unpack(out["rcp"])
            mant = to_signed(req["mant"], 19)
            exp = to_signed(req["exp"], 10)
            err, ym, ye = recip_value(req["op"], mant, exp)
            if not err and self.jitter:
                ym = min(max(ym + self.rng.choice((-1, 0, 1)), 1 << 17), (1 << 18) - 1)
            self.requests.append((req["op"], mant, exp, req["tag"]))
            self.pending.append((self.cycle + self.latency, err, ym, ye, req["tag"]))

    def drive(self):
        self.ready = int(self.rng.random() < self.ready_prob)
        self.resp_valid = 0
        if self.pending and self.pending[0][0] <= self.cycle + 1:
            _, err, ym, ye, tag = self.pending.popleft()
            self.resp_valid = 1
            self.resp_word = self.fmt["rcp_resp"].pack(err=err, mant=ym, exp=ye, tag=tag)
