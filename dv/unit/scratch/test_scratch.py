import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

CTX_PER_CAR = 4
HRD_CLIENTS = 2
AUX_CLIENTS = 4
WATCHDOG_CYCLES = 100_000


class Build:
    def __init__(self, dut):
        self.car_w = len(dut.hwr_car_i)
        self.ctx_w = len(dut.hwr_ctx_i)
        self.num_ctx = 1 << self.ctx_w
        self.num_car = self.num_ctx // CTX_PER_CAR
        self.layers = 1 << len(dut.hwr_row_i)
        self.row_bits = len(dut.hwr_data_i)
        self.aux_bits = len(dut.aux_rdata_o)


def pack(values, width):
    out = 0
    for index, value in enumerate(values):
        out |= value << (index * width)
    return out


class Env:
    """Drives every client of the scratchpad and checks it against a dictionary model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.b = Build(dut)
        self.rng = random.Random(seed)
        self.h = {}
        self.aux = {}
        self.errors = []
        self.cycle = 0
        self.hwr_queue = []
        self.hrd_queue = [[] for _ in range(HRD_CLIENTS)]
        self.aux_queue = [[] for _ in range(AUX_CLIENTS)]
        self.hrd_expect = [None] * HRD_CLIENTS
        self.aux_expect = [None] * AUX_CLIENTS
        self.hrd_reads = [0] * HRD_CLIENTS
        self.aux_done = [0] * AUX_CLIENTS
        self.aux_wait = [0] * AUX_CLIENTS
        self.max_aux_wait = 0
        self.write_blocks = 0
        self.prev = (0, 0, 0)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
        dut.rst_ni.value = 0
        for name in ("hwr_valid_i", "hwr_car_i", "hwr_ctx_i", "hwr_row_i", "hwr_data_i", "hrd_req_i",
                     "hrd_car_i", "hrd_ctx_i", "hrd_row_i", "aux_req_i", "aux_we_i", "aux_car_i",
                     "aux_ctx_i", "aux_word_i", "aux_data_i"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk_i, 3)
        await ReadOnly()
        for name in ("hrd_gnt_o", "hrd_rvalid_o", "aux_gnt_o", "aux_rvalid_o"):
            if int(getattr(dut, name).value) != 0:
                self.errors.append(f"{name} high in reset")
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.run())

    def random_ctx(self):
        ctx = self.rng.randrange(self.b.num_ctx)
        return ctx // CTX_PER_CAR, ctx

    async def run(self):
        """Drive each cycle's requests, held until granted, then check its outcome."""
        dut = self.dut
        b = self.b
        while True:
            await RisingEdge(dut.clk_i)
            self.drive()
            await ReadOnly()
            self.cycle += 1
            if self.cycle > WATCHDOG_CYCLES:
                raise AssertionError("cycle watchdog expired")
            hwr_valid = int(dut.hwr_valid_i.value)
            hrd_req = int(dut.hrd_req_i.value)
            hrd_gnt = int(dut.hrd_gnt_o.value)
            aux_req = int(dut.aux_req_i.value)
            aux_gnt = int(dut.aux_gnt_o.value)
            hrd_rvalid = int(dut.hrd_rvalid_o.value)
            aux_rvalid = int(dut.aux_rvalid_o.value)

            # read data of the previous cycle's grants
            for client in range(HRD_CLIENTS):
                expect = self.hrd_expect[client]
                if bool((hrd_rvalid >> client) & 1) != (expect is not None):
                    self.errors.append(f"cycle {self.cycle}: H rvalid {client} is {(hrd_rvalid >> client) & 1}")
                elif expect is not None and int(dut.hrd_rdata_o.value) != expect:
                    self.errors.append(f"cycle {self.cycle}: H read of client {client} returned wrong data")
            for client in range(AUX_CLIENTS):
                expect = self.aux_expect[client]
                if bool((aux_rvalid >> client) & 1) != (expect is not None):
                    self.errors.append(f"cycle {self.cycle}: aux rvalid {client} is {(aux_rvalid >> client) & 1}")
                elif expect is not None and int(dut.aux_rdata_o.value) != expect:
                    self.errors.append(f"cycle {self.cycle}: aux read of client {client} returned wrong data")
            self.hrd_expect = [None] * HRD_CLIENTS
            self.aux_expect = [None] * AUX_CLIENTS

            # Grants come from registers: each is picked from the previous cycle's requests, so
            # a grant can meet no request and is then unused. A request is taken where it meets
            # its grant.
            prev_hwr, prev_hrd_req, prev_aux_req = self.prev

            # H port: a row write offered in a cycle takes the port in the next one, and the
            # grant of that next cycle is withheld. Otherwise the lowest requesting client of the
            # previous cycle is granted.
            if prev_hwr:
                if hrd_gnt:
                    self.errors.append(f"cycle {self.cycle}: H read granted beside a row write")
                if hrd_req:
                    self.write_blocks += 1
            elif hrd_gnt != (prev_hrd_req & -prev_hrd_req):
                self.errors.append(f"cycle {self.cycle}: H grant {hrd_gnt:#x} after requests {prev_hrd_req:#x}")
            for client in range(HRD_CLIENTS):
                if (hrd_gnt >> client) & 1 and (hrd_req >> client) & 1:
                    ctx, row = self.hrd_queue[client].pop(0)
                    self.hrd_expect[client] = self.h.get((ctx, row))
                    if self.hrd_expect[client] is None:
                        self.errors.append("test read an unwritten row")
                    self.hrd_reads[client] += 1
            if hwr_valid:
                key = (int(dut.hwr_ctx_i.value), int(dut.hwr_row_i.value))
                self.h[key] = int(dut.hwr_data_i.value)
                self.hwr_queue.pop(0)

            # aux port: one grant among the previous cycle's requests, round robin
            if aux_gnt & (aux_gnt - 1) or aux_gnt & ~prev_aux_req:
                self.errors.append(f"cycle {self.cycle}: aux grant {aux_gnt:#x} after requests {prev_aux_req:#x}")
            for client in range(AUX_CLIENTS):
                if (aux_req >> client) & 1:
                    if (aux_gnt >> client) & 1:
                        self.max_aux_wait = max(self.max_aux_wait, self.aux_wait[client])
                        self.aux_wait[client] = 0
                        we, ctx, word, data = self.aux_queue[client].pop(0)
                        if we:
                            self.aux[(ctx, word)] = data
                        else:
                            self.aux_expect[client] = self.aux.get((ctx, word))
                            if self.aux_expect[client] is None:
                                self.errors.append("test read an unwritten aux word")
                        self.aux_done[client] += 1
                    else:
                        self.aux_wait[client] += 1
            self.prev = (hwr_valid, hrd_req, aux_req)

    def drive(self):
        dut = self.dut
        b = self.b
        if self.hwr_queue:
            ctx, row, data = self.hwr_queue[0]
            dut.hwr_valid_i.value = 1
            dut.hwr_car_i.value = ctx // CTX_PER_CAR
            dut.hwr_ctx_i.value = ctx
            dut.hwr_row_i.value = row
            dut.hwr_data_i.value = data
        else:
            dut.hwr_valid_i.value = 0
        req = 0
        cars, ctxs, rows = [], [], []
        for client in range(HRD_CLIENTS):
            queue = self.hrd_queue[client]
            ctx, row = queue[0] if queue else (0, 0)
            req |= int(bool(queue)) << client
            cars.append(ctx // CTX_PER_CAR)
            ctxs.append(ctx)
            rows.append(row)
        dut.hrd_req_i.value = req
        dut.hrd_car_i.value = pack(cars, b.car_w)
        dut.hrd_ctx_i.value = pack(ctxs, b.ctx_w)
        dut.hrd_row_i.value = pack(rows, len(dut.hwr_row_i))
        req = 0
        wes, cars, ctxs, words, datas = [], [], [], [], []
        for client in range(AUX_CLIENTS):
            queue = self.aux_queue[client]
            we, ctx, word, data = queue[0] if queue else (0, 0, 0, 0)
            req |= int(bool(queue)) << client
            wes.append(we)
            cars.append(ctx // CTX_PER_CAR)
            ctxs.append(ctx)
            words.append(word)
            datas.append(data)
        dut.aux_req_i.value = req
        dut.aux_we_i.value = pack(wes, 1)
        dut.aux_car_i.value = pack(cars, b.car_w)
        dut.aux_ctx_i.value = pack(ctxs, b.ctx_w)
        dut.aux_word_i.value = pack(words, len(dut.hwr_row_i))
        dut.aux_data_i.value = pack(datas, b.aux_bits)

    def busy(self):
        return self.hwr_queue or any(self.hrd_queue) or any(self.aux_queue) or \
            any(e is not None for e in self.hrd_expect + self.aux_expect)

    async def drain(self, limit=20_000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if not self.busy():
                await ClockCycles(self.dut.clk_i, 2)
                return
        raise AssertionError("requests were never served")

    def finish(self):
        if self.errors:
            for line in self.errors[:20]:
                self.dut._log.error(line)
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")


@cocotb.test()
async def write_and_read_back(dut):
    """Every H row and aux word of every context is written and read back."""
    env = Env(dut, seed=21)
    await env.start()
    b = env.b
    for ctx in range(b.num_ctx):
        for row in range(b.layers):
            env.hwr_queue.append((ctx, row, env.rng.getrandbits(b.row_bits)))
    for ctx in range(b.num_ctx):
        client = ctx % AUX_CLIENTS
        for word in range(b.layers):
            env.aux_queue[client].append((1, ctx, word, env.rng.getrandbits(b.aux_bits)))
    await env.drain()
    for ctx in range(b.num_ctx):
        for row in range(b.layers):
            env.hrd_queue[(ctx + row) % HRD_CLIENTS].append((ctx, row))
            env.aux_queue[(ctx + row) % AUX_CLIENTS].append((0, ctx, row, 0))
    await env.drain()
    words = b.num_ctx * b.layers
    if sum(env.hrd_reads) != words or sum(env.aux_done) != 2 * words:
        env.errors.append(f"reads served: H {env.hrd_reads}, aux {env.aux_done}")
    env.finish()


@cocotb.test()
async def contention(dut):
    """Row writes, both H readers and all aux clients compete at random."""
    env = Env(dut, seed=22)
    await env.start()
    b = env.b
    for ctx in range(b.num_ctx):
        for row in range(b.layers):
            env.hwr_queue.append((ctx, row, env.rng.getrandbits(b.row_bits)))
            env.aux_queue[0].append((1, ctx, row, env.rng.getrandbits(b.aux_bits)))
    await env.drain()
    rng = env.rng
    for _ in range(3000):
        await RisingEdge(dut.clk_i)
        if rng.random() < 0.15:
            _, ctx = env.random_ctx()
            env.hwr_queue.append((ctx, rng.randrange(b.layers), rng.getrandbits(b.row_bits)))
        for client in range(HRD_CLIENTS):
            if len(env.hrd_queue[client]) < 2 and rng.random() < 0.6:
                _, ctx = env.random_ctx()
                env.hrd_queue[client].append((ctx, rng.randrange(b.layers)))
        for client in range(AUX_CLIENTS):
            if len(env.aux_queue[client]) < 2 and rng.random() < 0.5:
                _, ctx = env.random_ctx()
                we = int(rng.random() < 0.4)
                env.aux_queue[client].append((we, ctx, rng.randrange(b.layers), rng.getrandbits(b.aux_bits)))
    await env.drain()
    if env.write_blocks == 0 or min(env.hrd_reads) == 0 or min(env.aux_done) == 0:
        env.errors.append(f"weak traffic: blocks {env.write_blocks}, H {env.hrd_reads}, aux {env.aux_done}")
    if env.max_aux_wait > AUX_CLIENTS:
        env.errors.append(f"an aux client waited {env.max_aux_wait} cycles")
    dut._log.info("H reads %s, aux accesses %s, reads held by writes %d, longest aux wait %d",
                  env.hrd_reads, env.aux_done, env.write_blocks, env.max_aux_wait)
    env.finish()
