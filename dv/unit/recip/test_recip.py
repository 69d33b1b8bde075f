import math
import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import recip_model as model

CLIENTS = 4
MANT_BITS = model.RECIP_W + 1
TAG_BITS = 8
ACCURACY = 2.0**-16


class Request:
    def __init__(self, op, mant, exp):
        self.op = op
        self.mant = mant
        self.exp = exp
        self.tag = 0
        self.accept_cycle = None
        self.raised_cycle = None
        self.expected = None


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def to_signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


async def start(dut):
    cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
    dut.rst_ni.value = 0
    dut.req_valid_i.value = 0
    dut.req_op_i.value = 0
    dut.req_mant_i.value = 0
    dut.req_exp_i.value = 0
    dut.req_tag_i.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1


class Runner:
    """Drives four request streams and checks every answer against the model."""

    def __init__(self, dut, queues, raise_chance=1.0, seed=1):
        self.dut = dut
        self.queues = [deque(queue) for queue in queues]
        self.raise_chance = raise_chance
        self.random = random.Random(seed)
        self.current = [None] * CLIENTS
        self.in_flight = [deque() for _ in range(CLIENTS)]
        self.next_tag = [0] * CLIENTS
        self.latencies = set()
        self.max_wait = 0
        self.max_error = {model.OP_INV: 0.0, model.OP_RSQRT: 0.0}
        self.checked = 0
        self.errors_seen = 0
        self.last_valid = 0

    def drive(self, cycle):
        for client in range(CLIENTS):
            if self.current[client] is None and self.queues[client]:
                if self.random.random() < self.raise_chance:
                    request = self.queues[client].popleft()
                    request.tag = self.next_tag[client]
                    request.raised_cycle = cycle
                    self.next_tag[client] = (self.next_tag[client] + 1) % (1 << TAG_BITS)
                    self.current[client] = request
        active = [request is not None for request in self.current]
        blank = Request(0, 0, 0)
        payload = [request if request is not None else blank for request in self.current]
        self.dut.req_valid_i.value = pack([int(flag) for flag in active], 1)
        self.dut.req_op_i.value = pack([request.op for request in payload], 1)
        self.dut.req_mant_i.value = pack([request.mant for request in payload], MANT_BITS)
        self.dut.req_exp_i.value = pack([request.exp for request in payload], model.EXP_W)
        self.dut.req_tag_i.value = pack([request.tag for request in payload], TAG_BITS)
        return active

    def sample(self, cycle, active):
        # The ready is registered: it goes to at most one client, which requested in the cycle
        # before, and a request is taken where valid and ready are both high.
        ready = int(self.dut.req_ready_o.value)
        valid_mask = pack([int(flag) for flag in active], 1)
        assert bin(ready).count("1") <= 1, f"cycle {cycle}: ready {ready:04b}"
        assert ready & ~self.last_valid == 0, (
            f"cycle {cycle}: ready {ready:04b} after requests {self.last_valid:04b}")
        self.last_valid = valid_mask
        for client in range(CLIENTS):
            if (ready >> client) & 1 and active[client]:
                request = self.current[client]
                request.accept_cycle = cycle
                self.max_wait = max(self.max_wait, cycle - request.raised_cycle)
                self.in_flight[client].append(request)
                self.current[client] = None

        resp_valid = int(self.dut.resp_valid_o.value)
        assert bin(resp_valid).count("1") <= 1
        for client in range(CLIENTS):
            if (resp_valid >> client) & 1:
                assert self.in_flight[client], f"cycle {cycle}: answer for idle client {client}"
                self.check(cycle, client, self.in_flight[client].popleft())

    def check(self, cycle, client, request):
        dut = self.dut
        got = (int(dut.resp_err_o.value), int(dut.resp_mant_o.value),
               to_signed(int(dut.resp_exp_o.value), model.EXP_W))
        tag = int(dut.resp_tag_o.value)
        assert tag == request.tag, f"client {client}: tag {tag} for {request.tag}"
        expected = request.expected or model.recip(request.op, request.mant, request.exp)
        assert got == expected, (
            f"client {client} op {request.op} mant {request.mant} exp {request.exp}: "
            f"got {got}, model {expected}")
        self.latencies.add(cycle - request.accept_cycle)
        if got[0] == 0:
            value = math.ldexp(got[1], got[2])
            error = abs(value / model.exact(request.op, request.mant, request.exp) - 1.0)
            assert error <= ACCURACY, f"op {request.op} mant {request.mant} exp {request.exp}: {error}"
            self.max_error[request.op] = max(self.max_error[request.op], error)
        else:
            self.errors_seen += 1
        self.checked += 1

    def busy(self):
        return (any(self.queues) or any(request is not None for request in self.current)
                or any(self.in_flight))

    async def run(self, limit):
        cycle = 0
        while self.busy():
            active = self.drive(cycle)
            await ReadOnly()
            self.sample(cycle, active)
            await RisingEdge(self.dut.clk_i)
            cycle += 1
            assert cycle < limit, "cycle watchdog expired"
        self.dut.req_valid_i.value = 0
        assert len(self.latencies) == 1, f"latency not fixed: {sorted(self.latencies)}"
        return cycle


def spread(requests):
    queues = [[] for _ in range(CLIENTS)]
    for index, request in enumerate(requests):
        queues[index % CLIENTS].append(request)
    return queues


def sweep_requests(rng):
    requests = []
    interval = 1 << (model.RECIP_W - 1 - model.INDEX_BITS)
    for op in (model.OP_INV, model.OP_RSQRT):
        for parity in (0, 1):
            for index in range(1 << model.INDEX_BITS):
                low = (1 << (model.RECIP_W - 1)) + index * interval
                picks = [low, low + 1, low + interval // 2, low + interval - 1,
                         rng.randrange(low, low + interval)]
                for norm in picks:
                    # also present the mantissa unnormalized, with the exponent making up for it
                    shift = rng.randrange(0, 6)
                    mant = norm >> shift
                    if mant == 0:
                        mant, shift = norm, 0
                    exp = rng.randrange(-200, 200) * 2 + parity
                    requests.append(Request(op, mant, exp))
    rng.shuffle(requests)
    return requests


def edge_requests():
    requests = []
    top = (1 << model.RECIP_W) - 1
    mants = [1, 2, 3, top, top - 1, 1 << (model.RECIP_W - 1), (1 << (model.RECIP_W - 1)) - 1,
             (1 << (model.RECIP_W - 1)) + 1, 5, 1 << 9]
    exps = [model.EXP_MIN, model.EXP_MIN + 1, -18, -17, -1, 0, 1, 476, 477, 478, 493, 494,
            model.EXP_MAX - 1, model.EXP_MAX]
    for op in (model.OP_INV, model.OP_RSQRT):
        for mant in mants:
            for exp in exps:
                requests.append(Request(op, mant, exp))
        for mant in (0, -1, -2, -(1 << model.RECIP_W), -top):
            for exp in (0, model.EXP_MIN, model.EXP_MAX):
                requests.append(Request(op, mant, exp))
    return requests


@cocotb.test()
async def test_reset_and_first_cycle(dut):
    """No request is taken in reset, and requests held from reset are taken one a cycle from the second cycle."""
    cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
    requests = [[Request(model.OP_INV, 3 << 15, 0)], [Request(model.OP_RSQRT, 3 << 15, -3)],
                [Request(model.OP_INV, -7, 4)], [Request(model.OP_RSQRT, 1, 100)]]
    firsts = [queue[0] for queue in requests]
    dut.rst_ni.value = 0
    dut.req_valid_i.value = (1 << CLIENTS) - 1
    dut.req_op_i.value = pack([request.op for request in firsts], 1)
    dut.req_mant_i.value = pack([request.mant for request in firsts], MANT_BITS)
    dut.req_exp_i.value = pack([request.exp for request in firsts], model.EXP_W)
    dut.req_tag_i.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.req_ready_o.value) == 0, "ready while in reset"
        assert int(dut.resp_valid_o.value) == 0, "answer while in reset"
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    runner = Runner(dut, requests)
    cycles = await runner.run(limit=200)
    assert runner.checked == 4
    assert runner.max_wait == CLIENTS
    dut._log.info("requests held from reset answered after %d cycles, latency %s",
                  cycles, sorted(runner.latencies))


@cocotb.test()
async def test_dense_sweep(dut):
    """Every seed interval of both operations and both exponent parities, four clients contending."""
    await start(dut)
    rng = random.Random(11)
    requests = sweep_requests(rng)
    runner = Runner(dut, spread(requests))
    cycles = await runner.run(limit=20 * len(requests) + 200)
    assert runner.checked == len(requests)
    assert runner.max_wait <= CLIENTS, f"a client waited {runner.max_wait} cycles"
    assert cycles <= len(requests) + 40, f"{len(requests)} requests took {cycles} cycles"
    dut._log.info("build with %s layers: %d requests in %d cycles, latency %s, max error "
                  "1/x %.3e (2^%.2f), 1/sqrt(x) %.3e (2^%.2f)",
                  int(dut.LAYERS.value), len(requests), cycles, sorted(runner.latencies),
                  runner.max_error[0], math.log2(runner.max_error[0]),
                  runner.max_error[1], math.log2(runner.max_error[1]))


@cocotb.test()
async def test_edge_inputs(dut):
    """Extreme mantissas and exponents, zero, negative inputs and the 1/x underflow."""
    await start(dut)
    requests = edge_requests()
    runner = Runner(dut, spread(requests))
    await runner.run(limit=20 * len(requests) + 200)
    assert runner.checked == len(requests)
    expected_errors = sum(model.recip(r.op, r.mant, r.exp)[0] for r in requests)
    assert runner.errors_seen == expected_errors
    assert expected_errors > 30


@cocotb.test()
async def test_sparse_traffic(dut):
    """Requests raised at random cycles, so answers interleave with idle cycles."""
    await start(dut)
    rng = random.Random(23)
    requests = []
    for _ in range(1200):
        op = rng.randrange(2)
        mant = rng.randrange(1, 1 << model.RECIP_W)
        exp = rng.randrange(-300, 300)
        requests.append(Request(op, mant, exp))
    runner = Runner(dut, spread(requests), raise_chance=0.3, seed=5)
    await runner.run(limit=40 * len(requests))
    assert runner.checked == len(requests)


@cocotb.test()
async def test_every_mantissa(dut):
    """Every normalized mantissa of both operations and both exponent parities, against the model."""
    await start(dut)
    norm = np.arange(1 << (model.RECIP_W - 1), 1 << model.RECIP_W, dtype=np.int64)
    requests = []
    for op, parity in ((model.OP_INV, 0), (model.OP_RSQRT, 0), (model.OP_RSQRT, 1)):
        exp = parity - (model.RECIP_W - 1)
        y2, _ = model.mantissa_core(norm, op, parity)
        mants, exps = model.finish(y2, op, exp + model.RECIP_W - 1)
        for value, mant, result_exp in zip(norm.tolist(), mants.tolist(), exps.tolist()):
            request = Request(op, value, exp)
            request.expected = (0, mant, result_exp)
            requests.append(request)
    runner = Runner(dut, spread(requests))
    cycles = await runner.run(limit=len(requests) + 1000)
    assert runner.checked == len(requests)
    dut._log.info("%d requests in %d cycles, max error 1/x 2^%.3f, 1/sqrt(x) 2^%.3f", len(requests),
                  cycles, math.log2(runner.max_error[0]), math.log2(runner.max_error[1]))


@cocotb.test()
async def test_model_accuracy_exhaustive(dut):
    """The algorithm over every normalized mantissa, against float64 1/x and 1/sqrt(x)."""
    norm = np.arange(1 << (model.RECIP_W - 1), 1 << model.RECIP_W, dtype=np.int64)
    worst = {}
    for op, odd in ((model.OP_INV, 0), (model.OP_RSQRT, 0), (model.OP_RSQRT, 1)):
        y2, ranges = model.mantissa_core(norm, op, odd)
        assert np.abs(ranges["d1"]).max() < (1 << 13)
        assert ranges["y1"].min() > 0 and ranges["y1"].max() < (1 << 17)
        assert np.abs(ranges["d2"]).max() < (1 << 17)
        assert ranges["y2"].min() >= (1 << 25) and ranges["y2"].max() <= (1 << 26)
        rounded = (y2 + (1 << 7)) >> 8
        carry = rounded >> model.RECIP_W
        mant = np.where(carry == 1, 1 << (model.RECIP_W - 1), rounded)
        value = mant.astype(np.float64) * np.exp2(carry.astype(np.float64) - model.RECIP_W)
        g = norm.astype(np.float64) * (2.0 if odd else 1.0) / (1 << (model.RECIP_W - 1))
        reference = 1.0 / g if op == model.OP_INV else 1.0 / np.sqrt(g)
        error = np.abs(value / reference - 1.0)
        worst[(op, odd)] = float(error.max())
        assert error.max() <= ACCURACY, f"op {op} odd {odd}: {error.max()}"
    for key, error in worst.items():
        dut._log.info("op %d odd %d: largest relative error %.4e (2^%.3f)",
                      key[0], key[1], error, math.log2(error))
