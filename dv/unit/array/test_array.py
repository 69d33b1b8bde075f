import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from array_model import (ACC_BITS, LANE, MANT_BITS, SHIFT_BITS, TAG_BITS, TREE, ArrayModel, Op,
                         oldest_requester, wrap)

CLOCK_NS = 2.5
MANT_MIN = -(1 << (MANT_BITS - 1))
MANT_MAX = (1 << (MANT_BITS - 1)) - 1
CONTROL_BITS = 1 + 1 + 1 + SHIFT_BITS + TAG_BITS
# Documented result latencies: lane mode 7 cycles, tree mode 8 + log2(lanes).
LANE_LATENCY = 7


def tree_latency(lanes):
    return 8 + lanes.bit_length() - 1


@dataclass
class Pass:
    age: int
    ops: list
    release: int = 0


def signed_field(value, low, bits):
    return wrap(value >> low, bits)


class Bench:
    """Drives the three clients and checks every output against the model."""

    def __init__(self, dut, rng, valid_prob=1.0, ready_hold=0.0, ready_release=1.0):
        self.dut = dut
        self.rng = rng
        self.clients = len(dut.pass_req_i)
        self.issue_bits = len(dut.issue_i) // self.clients
        self.lanes = (self.issue_bits - CONTROL_BITS) // (4 * MANT_BITS)
        assert self.issue_bits == CONTROL_BITS + 4 * MANT_BITS * self.lanes
        assert len(dut.lane_o) == TAG_BITS + 2 * ACC_BITS * self.lanes
        self.model = ArrayModel(self.lanes)
        self.valid_prob = valid_prob
        self.ready_hold = ready_hold  # chance that a lane_ready goes low
        self.ready_release = ready_release  # chance that a low lane_ready rises
        self.lane_ready = [True] * self.clients
        self.cycle = 0
        self.pending = [deque() for _ in range(self.clients)]
        self.current = [None] * self.clients  # [Pass, next op index]
        self.valid = [False] * self.clients
        self.expected_tree = deque()
        self.expected_lane = deque()
        self.tree_latencies = set()
        self.lane_latencies = set()
        self.fire_cycles = []
        self.results = 0
        self.ready_low_cycles = 0
        self.stall_cycles = 0
        self.switches = 0
        self.contests = 0  # boundaries with more than one requester
        self.ties = 0  # ... where another requester had the winner's age
        self.wrapped = 0  # ... where the winner's age was the larger number
        self.prev_gnt = 0
        self.prev_boundary = True
        self.prev_winner = None
        self.lane_shown = False
        self.written = {}
        self.skid = None  # issue taken at the port and held before the lanes

    # STIMULUS
    def add_pass(self, client, age, ops, release=0):
        self.pending[client].append(Pass(age & 0xFF, ops, release))

    def busy(self):
        return (any(self.pending) or any(c is not None for c in self.current)
                or self.skid is not None or self.expected_tree or self.expected_lane)

    def pack_lanes(self, values):
        packed = 0
        for re, im in reversed(values):
            packed = (packed << (2 * MANT_BITS)) | ((im & 0x3FFFF) << MANT_BITS) | (re & 0x3FFFF)
        return packed

    def pack_issue(self, op):
        word = op.mode
        word = (word << 1) | int(op.first)
        word = (word << 1) | int(op.last)
        word = (word << SHIFT_BITS) | op.shift
        word = (word << TAG_BITS) | op.tag
        word = (word << (2 * MANT_BITS * self.lanes)) | self.pack_lanes(op.a)
        word = (word << (2 * MANT_BITS * self.lanes)) | self.pack_lanes(op.b)
        return word

    def write(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    # CHECKS
    def error(self, text):
        raise AssertionError(f"cycle {self.cycle}: {text}")

    def check_tree(self):
        valid = int(self.dut.tree_valid_o.value)
        if not valid:
            return
        if valid & (valid - 1):
            self.error(f"tree_valid_o {valid:03b} is not one-hot")
        if not self.expected_tree:
            self.error("tree result without a tree last")
        expected = self.expected_tree.popleft()
        word = self.dut.tree_o.value.to_unsigned()
        got = (signed_field(word, 0, ACC_BITS), signed_field(word, ACC_BITS, ACC_BITS))
        tag = (word >> (2 * ACC_BITS)) & 0xFF
        client = valid.bit_length() - 1
        if (client, tag, got) != (expected.client, expected.tag, expected.sums[0]):
            self.error(f"tree result client {client} tag {tag} sum {got}, expected client "
                       f"{expected.client} tag {expected.tag} sum {expected.sums[0]}")
        self.tree_latencies.add(self.cycle - expected.last_cycle)
        self.results += 1

    def check_lane(self):
        valid = int(self.dut.lane_valid_o.value)
        for client in range(self.clients):
            if self.lane_ready[client]:
                if self.rng.random() < self.ready_hold:
                    self.lane_ready[client] = False
            elif self.rng.random() < self.ready_release:
                self.lane_ready[client] = True
        if not valid:
            if self.lane_shown:
                self.error("lane_valid_o dropped before lane_ready")
            return
        if valid & (valid - 1):
            self.error(f"lane_valid_o {valid:03b} is not one-hot")
        client = valid.bit_length() - 1
        taken = self.lane_ready[client]
        if not self.lane_shown or taken:
            if not self.expected_lane:
                self.error("lane result without a lane last")
            expected = self.expected_lane[0]
            word = self.dut.lane_o.value.to_unsigned()
            sums = [(signed_field(word, 2 * ACC_BITS * lane, ACC_BITS),
                     signed_field(word, 2 * ACC_BITS * lane + ACC_BITS, ACC_BITS))
                    for lane in range(self.lanes)]
            tag = (word >> (2 * ACC_BITS * self.lanes)) & 0xFF
            if (client, tag) != (expected.client, expected.tag) or sums != expected.sums:
                wrong = [lane for lane in range(self.lanes) if sums[lane] != expected.sums[lane]]
                self.error(f"lane result client {client} tag {tag}, expected client "
                           f"{expected.client} tag {expected.tag}, wrong lanes {wrong[:8]}")
            if not self.lane_shown:
                self.lane_latencies.add(self.cycle - expected.last_cycle)
        self.lane_shown = True
        if taken:
            self.expected_lane.popleft()
            self.lane_shown = False
            self.results += 1
        else:
            self.ready_low_cycles += 1

    def check_grant(self, gnt):
        if self.prev_boundary:
            expected = 0 if self.prev_winner is None else 1 << self.prev_winner
        else:
            expected = self.prev_gnt
        if gnt != expected:
            self.error(f"pass_gnt_o {gnt:03b}, expected {expected:03b}")

    # ONE CYCLE
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        gnt = int(dut.pass_gnt_o.value)
        self.check_grant(gnt)
        self.check_tree()
        self.check_lane()

        requests, ages = [], []
        valid_bits = done_bits = 0
        issue_word = self.written.get("issue_i", 0)
        for client in range(self.clients):
            held = self.skid is not None and self.skid[0] == client
            if (gnt >> client) & 1 and self.current[client] is None and not held:
                if not self.pending[client]:
                    self.error(f"client {client} granted without a pass")
                self.current[client] = [self.pending[client].popleft(), 0]
            head = self.pending[client][0] if self.pending[client] else None
            requests.append(head is not None and head.release <= self.cycle)
            ages.append(head.age if head is not None else 0)
            if self.current[client] is not None:
                work, index = self.current[client]
                if not self.valid[client]:
                    self.valid[client] = self.rng.random() < self.valid_prob
                if self.valid[client]:
                    valid_bits |= 1 << client
                    if index == len(work.ops) - 1:
                        done_bits |= 1 << client
                    mask = ((1 << self.issue_bits) - 1) << (client * self.issue_bits)
                    issue_word = (issue_word & ~mask) | (
                        self.pack_issue(work.ops[index]) << (client * self.issue_bits))
        self.write("pass_req_i", sum(int(r) << c for c, r in enumerate(requests)))
        self.write("pass_age_i", sum(a << (8 * c) for c, a in enumerate(ages)))
        self.write("issue_valid_i", valid_bits)
        self.write("pass_done_i", done_bits)
        self.write("issue_i", issue_word)
        self.write("lane_ready_i", sum(int(r) << c for c, r in enumerate(self.lane_ready)))

        # The ready is registered and is low only while the skid register holds a lane-mode
        # last that found the holding register taken. A held issue enters the lanes later, and
        # issue_fire_o marks the cycle in which an issue enters the lanes.
        await ReadOnly()
        ready = int(dut.issue_ready_o.value)
        owner = gnt.bit_length() - 1 if gnt else None
        lane_issue = int(dut.issue_fire_o.value)
        if bool(ready) == (self.skid is not None):
            self.error(f"issue_ready_o {ready} with {'a' if self.skid else 'no'} held issue")
        boundary = gnt == 0
        entered = None
        if self.skid is not None:
            self.stall_cycles += 1
            if lane_issue:
                entered, self.skid = self.skid, None
        elif owner is not None and self.valid[owner]:
            work, index = self.current[owner]
            op = work.ops[index]
            taken = (owner, op, index == len(work.ops) - 1)
            self.valid[owner] = False
            self.current[owner][1] += 1
            if taken[2]:
                self.current[owner] = None
            if lane_issue:
                entered = taken
            elif op.mode == LANE and op.last:
                self.skid = taken
            else:
                self.error("an issue that is not a lane-mode last was held back")
        elif lane_issue:
            self.error("issue_fire_o without an issue")
        if entered is not None:
            client, op, final = entered
            result = self.model.issue(client, op, self.cycle)
            if result is not None:
                (self.expected_tree if op.mode == TREE else self.expected_lane).append(result)
            self.fire_cycles.append(self.cycle)
            if final:
                boundary = True
        self.prev_winner = oldest_requester(requests, ages) if boundary else None
        if boundary and sum(requests) > 1:
            others = [ages[c] for c in range(self.clients)
                      if requests[c] and c != self.prev_winner]
            self.contests += 1
            self.ties += ages[self.prev_winner] in others
            self.wrapped += any(ages[self.prev_winner] > age for age in others)
        if boundary and self.prev_winner is not None and gnt and self.prev_winner != owner:
            self.switches += 1
        self.prev_boundary = boundary
        self.prev_gnt = gnt

    async def run(self, max_cycles):
        while self.busy():
            if self.cycle >= max_cycles:
                raise AssertionError(f"watchdog: work left after {max_cycles} cycles")
            await self.step()
        # quiet tail: no result may appear without a last
        for _ in range(tree_latency(self.lanes) + 4):
            await self.step()


# STIMULUS
def random_mant(rng):
    pick = rng.random()
    if pick < 0.15:
        return MANT_MIN
    if pick < 0.30:
        return MANT_MAX
    if pick < 0.35:
        return 0
    if pick < 0.45:
        return rng.randint(-8, 8)
    return rng.randint(MANT_MIN, MANT_MAX)


def random_operands(rng, lanes, extreme=False):
    if extreme:
        value = rng.choice([MANT_MIN, MANT_MAX])
        return [(value, rng.choice([MANT_MIN, MANT_MAX])) for _ in range(lanes)]
    return [(random_mant(rng), random_mant(rng)) for _ in range(lanes)]


def make_ops(rng, lanes, mode, lengths, extreme_prob=0.1):
    ops = []
    for length in lengths:
        extreme = rng.random() < extreme_prob
        for index in range(length):
            ops.append(Op(mode=mode, first=index == 0, last=index == length - 1,
                          shift=rng.randrange(1 << SHIFT_BITS), tag=rng.randrange(1 << TAG_BITS),
                          a=random_operands(rng, lanes, extreme),
                          b=random_operands(rng, lanes, extreme)))
    return ops


async def start(dut):
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    for name in ("pass_req_i", "pass_age_i", "pass_done_i", "issue_valid_i", "issue_i",
                 "lane_ready_i"):
        getattr(dut, name).value = 0
    dut.rst_ni.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


def report(dut, bench, name):
    dut._log.info("%s: %d lanes, %d cycles, %d issues, %d results, %d pass switches, "
                  "tree latency %s, lane latency %s, %d cycles with a lane result held, "
                  "%d cycles with an issue held back",
                  name, bench.lanes, bench.cycle, len(bench.fire_cycles), bench.results,
                  bench.switches, sorted(bench.tree_latencies), sorted(bench.lane_latencies),
                  bench.ready_low_cycles, bench.stall_cycles)


def check_latencies(bench):
    assert bench.tree_latencies <= {tree_latency(bench.lanes)}, bench.tree_latencies
    assert bench.lane_latencies <= {LANE_LATENCY}, bench.lane_latencies


# TESTS
@cocotb.test()
async def test_tree_mode(dut):
    """Tree-mode passes of one to four beats per result from all three clients."""
    await start(dut)
    rng = random.Random(11)
    bench = Bench(dut, rng, valid_prob=0.8)
    age = 0
    for _ in range(40):
        client = rng.randrange(3)
        lengths = [rng.randint(1, 4) for _ in range(rng.randint(1, 10))]
        bench.add_pass(client, age, make_ops(rng, bench.lanes, TREE, lengths),
                       release=rng.randrange(1000))
        age += 1
    await bench.run(10000)
    report(dut, bench, "tree")
    check_latencies(bench)
    assert bench.tree_latencies and not bench.lane_latencies


@cocotb.test()
async def test_lane_mode(dut):
    """Lane-mode groups with shifts 0..15 under random lane_ready backpressure."""
    await start(dut)
    rng = random.Random(22)
    bench = Bench(dut, rng, valid_prob=0.9, ready_hold=0.3, ready_release=0.4)
    age = 0
    for _ in range(40):
        client = rng.randrange(3)
        lengths = [rng.randint(1, 20) for _ in range(rng.randint(1, 6))]
        bench.add_pass(client, age, make_ops(rng, bench.lanes, LANE, lengths),
                       release=rng.randrange(1000))
        age += 1
    await bench.run(20000)
    report(dut, bench, "lane")
    check_latencies(bench)
    assert bench.lane_latencies and bench.ready_low_cycles > 0 and bench.stall_cycles > 0


@cocotb.test()
async def test_accumulator_wrap(dut):
    """Long groups of extreme operands at shift 15 that carry past 56 bits."""
    await start(dut)
    rng = random.Random(33)
    bench = Bench(dut, rng)
    for client, mode in ((0, TREE), (1, LANE), (2, LANE)):
        lengths = [rng.randint(40, 70) for _ in range(2)]
        ops = make_ops(rng, bench.lanes, mode, lengths, extreme_prob=1.0)
        for op in ops:
            op.shift = 15
            op.a = [(MANT_MIN, MANT_MIN)] * bench.lanes
            op.b = [(MANT_MIN, MANT_MIN if client != 2 else MANT_MAX)] * bench.lanes
        bench.add_pass(client, client, ops)
    await bench.run(2000)
    report(dut, bench, "wrap")
    check_latencies(bench)
    assert bench.results == 6


@cocotb.test()
async def test_mixed_random(dut):
    """Three clients with random passes, modes, ages, gaps and lane backpressure."""
    await start(dut)
    rng = random.Random(44)
    bench = Bench(dut, rng, valid_prob=0.85, ready_hold=0.15, ready_release=0.5)
    # Passes are released roughly in age order, as subbands are, so that the
    # ages that meet at a boundary stay well within half the age range.
    age = 240
    for index in range(400):
        client = rng.randrange(3)
        mode = rng.choice([TREE, LANE])
        if mode == TREE:
            lengths = [rng.randint(1, 2) for _ in range(rng.randint(1, 12))]
        else:
            lengths = [rng.randint(1, 16) for _ in range(rng.randint(1, 4))]
        if rng.random() < 0.3:
            age -= 1  # same age as the previous pass, to exercise ties
        bench.add_pass(client, age, make_ops(rng, bench.lanes, mode, lengths),
                       release=40 * index + rng.randrange(300))
        age += rng.randint(1, 3)
    await bench.run(60000)
    report(dut, bench, "mixed")
    check_latencies(bench)
    assert bench.switches > 50 and bench.stall_cycles > 0


@cocotb.test()
async def test_back_to_back(dut):
    """Passes queued by all clients issue with no idle cycle between them."""
    await start(dut)
    rng = random.Random(55)
    bench = Bench(dut, rng)
    age = 100
    for _ in range(3):
        for client in range(3):
            if client == 0:
                lengths = [rng.choice([1, 2])] * 10
                mode = TREE
            else:
                lengths = [rng.choice([8, 16])] * 3
                mode = LANE
            bench.add_pass(client, age, make_ops(rng, bench.lanes, mode, lengths))
            age += 1
    await bench.run(3000)
    report(dut, bench, "back to back")
    check_latencies(bench)
    first, last = bench.fire_cycles[0], bench.fire_cycles[-1]
    gaps = (last - first + 1) - len(bench.fire_cycles)
    dut._log.info("back to back: issues from cycle %d to %d, %d idle cycles, first issue %d "
                  "cycles after the first request", first, last, gaps, first - 1)
    assert gaps == 0, f"{gaps} idle issue cycles between queued passes"
    assert bench.stall_cycles == 0
    assert bench.switches >= 8


@cocotb.test()
async def test_arbitration_ages(dut):
    """One-beat passes re-arbitrated every cycle, with ties and wrapped ages."""
    await start(dut)
    rng = random.Random(66)
    bench = Bench(dut, rng)
    # Successive bases stay less than half the age range apart, so some
    # requester is always the oldest.
    for base in range(0, 480, 60):
        for client in range(3):
            for step in range(4):
                age = base + rng.choice([0, 0, 1, 2, 5, 20]) + step
                bench.add_pass(client, age, make_ops(rng, bench.lanes, TREE, [1]))
    await bench.run(2000)
    report(dut, bench, "arbitration")
    dut._log.info("arbitration: %d contested boundaries, %d with a tie, %d decided across the "
                  "age wrap", bench.contests, bench.ties, bench.wrapped)
    check_latencies(bench)
    assert bench.switches > 20 and bench.ties > 0 and bench.wrapped > 0


@cocotb.test()
async def test_reset_midstream(dut):
    """Reset with results in flight, then fresh traffic."""
    await start(dut)
    rng = random.Random(77)
    bench = Bench(dut, rng, ready_hold=0.5, ready_release=0.2)
    for client in range(3):
        mode = TREE if client == 0 else LANE
        bench.add_pass(client, client, make_ops(rng, bench.lanes, mode, [4] * 8))
    for _ in range(40):
        await bench.step()
    assert bench.results > 0 and bench.busy()

    await FallingEdge(dut.clk_i)
    await Timer(0.3, unit="ns")
    dut.rst_ni.value = 0
    for name in ("pass_req_i", "issue_valid_i", "pass_done_i"):
        getattr(dut, name).value = 0
    for _ in range(3):
        await ReadOnly()
        outputs = {name: int(getattr(dut, name).value) for name in
                   ("pass_gnt_o", "issue_ready_o", "issue_fire_o", "tree_valid_o",
                    "lane_valid_o")}
        assert not any(outputs.values()), f"outputs active in reset: {outputs}"
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    bench = Bench(dut, rng, ready_hold=0.2, ready_release=0.5)
    for client in range(3):
        mode = LANE if client == 0 else TREE
        bench.add_pass(client, 10 + client, make_ops(rng, bench.lanes, mode, [3] * 4))
    await bench.run(1000)
    report(dut, bench, "after reset")
    check_latencies(bench)
    assert bench.results == 12
