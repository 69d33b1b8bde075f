import itertools
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiReadBus, AxiSlaveRead

PAGE = 4096
CTX_PER_CAR = 4
NUM_JSLOT = 2
BURST_BEATS = 16
RD_OUTSTANDING = 16
CAUSE_NONE, CAUSE_DEADLINE, CAUSE_WINDOW, CAUSE_BUS, CAUSE_DISABLE = range(5)
WATCHDOG_CYCLES = 40_000  # per test, about five times the longest (8,535 cycles, large build)


class Build:
    def __init__(self, dut):
        self.num_car = len(dut.win_commit_i)
        self.num_ctx = self.num_car * CTX_PER_CAR
        self.dw = len(dut.axi_rdata)
        self.beat_bytes = self.dw // 8
        self.row_bits = len(dut.hwr_data_o)
        self.row_bytes = self.row_bits // 8
        self.layers = 1 << len(dut.hwr_row_o)
        self.sub_bytes = self.row_bytes * self.layers
        self.burst_bytes = BURST_BEATS * self.beat_bytes
        self.page_w = len(dut.cfg_win_base_i) // self.num_car
        self.addr_w = len(dut.axi_araddr)


def region(car, jslot):
    """Base of the H data of one job; each job owns 16 MiB."""
    return (car + 1) * 0x10_0000_0000 // 16 + jslot * 0x100_0000


def exp_region(car, jslot):
    return region(car, jslot) + 0x80_0000


class Memory:
    """Sparse memory with random contents, latency and injected errors."""

    def __init__(self, clk, seed):
        self.clk = clk
        self.rng = random.Random(seed)
        self.pages = {}
        self.error_beats = set()
        self.hold_beats = {}  # beat address -> cycles the beat is held back
        self.delay_chance = 0.05
        self.delay_max = 12

    def page(self, number):
        if number not in self.pages:
            self.pages[number] = bytes(self.rng.getrandbits(8) for _ in range(PAGE))
        return self.pages[number]

    def peek(self, address, length):
        out = bytearray()
        while length:
            offset = address % PAGE
            take = min(length, PAGE - offset)
            out += self.page(address // PAGE)[offset:offset + take]
            address += take
            length -= take
        return bytes(out)

    async def read(self, address, length):
        hold = self.hold_beats.pop(address, 0)
        if hold:
            await ClockCycles(self.clk, hold)
        if self.rng.random() < self.delay_chance:
            await ClockCycles(self.clk, self.rng.randint(1, self.delay_max))
        if address in self.error_beats:
            raise ValueError("injected error")
        return self.peek(address, length)


class Job:
    def __init__(self, build, car, jslot):
        self.car = car
        self.jslot = jslot
        self.h_base = region(car, jslot)
        self.exp_base = exp_region(car, jslot)
        self.win_base = region(car, jslot) // PAGE
        self.win_limit = (region(car, jslot) + 0x100_0000) // PAGE
        self.aborted = False
        self.cause = CAUSE_NONE
        self.abort_cycle = None


class Fill:
    def __init__(self, ctx, car, jslot, sub):
        self.ctx = ctx
        self.car = car
        self.jslot = jslot
        self.sub = sub
        self.rows = {}
        self.done = None


class Env:
    def __init__(self, dut, seed):
        self.dut = dut
        self.b = Build(dut)
        self.rng = random.Random(seed)
        self.mem = Memory(dut.clk_i, seed + 1)
        self.jobs = {(c, j): Job(self.b, c, j) for c in range(self.b.num_car) for j in range(NUM_JSLOT)}
        self.cfg_win = [(0, (1 << self.b.page_w) - 1) for _ in range(self.b.num_car)]
        self.cycle = 0
        self.errors = []
        self.fill_queue = []
        self.active = {}
        self.finished = []
        self.outstanding = []  # (car, jslot, sub, commit_count) in issue order
        self.max_outstanding = 0
        self.ar_log = []
        self.err_window = [0] * self.b.num_car
        self.err_bus = [0] * self.b.num_car
        self.commit_gen = [0] * self.b.num_car
        self.commit_cycle = [0] * self.b.num_car
        self.quiet_low = [0] * self.b.num_car
        self.in_reset = True
        self.ar_hold = False
        self.release_cycle = 0
        self.rd_bus_next = set()  # jobs whose read failure bits are due in the next cycle
        self.rd_bus_log = []  # (cycle, car, jslot) of each expected bus bit
        self.rd_window_log = []  # (cycle, car, jslot) of each window bit
        self.r_error_log = []  # (cycle, car, jslot) of each R transfer with an error response
        self.r_last_log = []  # (cycle, car, jslot, sub, exp) of each finished burst

    # SET-UP
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
        dut.rst_ni.value = 0
        dut.fill_valid_i.value = 0
        dut.fill_ctx_i.value = 0
        dut.fill_car_i.value = 0
        dut.fill_jslot_i.value = 0
        dut.fill_sub_i.value = 0
        dut.win_commit_i.value = 0
        dut.axi_arready.value = 0
        dut.axi_rvalid.value = 0
        self.drive_tables()
        bus = AxiReadBus.from_prefix(dut, "axi")
        self.axi = AxiSlaveRead(bus, dut.clk_i, dut.rst_ni, target=self.mem, reset_active_level=False)
        self.axi.ar_channel.queue_occupancy_limit = 64
        self.axi.ar_channel.set_pause_generator(self.pause(0.2))
        self.axi.r_channel.set_pause_generator(self.pause(0.15))
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.fill_driver())
        await ClockCycles(dut.clk_i, 4)
        await self.check_reset_outputs()
        dut.rst_ni.value = 1
        self.in_reset = False
        self.release_cycle = self.cycle
        await RisingEdge(dut.clk_i)

    def pause(self, chance):
        rng = random.Random(self.rng.getrandbits(32))
        while True:
            yield self.ar_hold or rng.random() < chance

    def drive_tables(self):
        b = self.b
        aborted = cause = h_base = exp_base = win_base = win_limit = 0
        for (car, jslot), job in self.jobs.items():
            n = car * NUM_JSLOT + jslot
            aborted |= int(job.aborted) << n
            cause |= job.cause << (3 * n)
            h_base |= job.h_base << (b.addr_w * n)
            exp_base |= job.exp_base << (b.addr_w * n)
            win_base |= job.win_base << (b.page_w * n)
            win_limit |= job.win_limit << (b.page_w * n)
        self.dut.job_aborted_i.value = aborted
        self.dut.job_cause_i.value = cause
        self.dut.job_h_base_i.value = h_base
        self.dut.job_exp_base_i.value = exp_base
        self.dut.job_win_base_i.value = win_base
        self.dut.job_win_limit_i.value = win_limit
        base = limit = 0
        for car, (lo, hi) in enumerate(self.cfg_win):
            base |= lo << (b.page_w * car)
            limit |= hi << (b.page_w * car)
        self.dut.cfg_win_base_i.value = base
        self.dut.cfg_win_limit_i.value = limit

    async def check_reset_outputs(self):
        await ReadOnly()
        dut = self.dut
        for name in ("axi_arvalid", "axi_rready", "fill_ready_o", "fill_done_valid_o", "hwr_valid_o"):
            if int(getattr(dut, name).value) != 0:
                self.errors.append(f"{name} high in reset")
        await RisingEdge(dut.clk_i)

    # OWNER OF AN ADDRESS
    def owner(self, address):
        for (car, jslot), job in self.jobs.items():
            if job.h_base <= address < job.h_base + 0x80_0000:
                return car, jslot, (address - job.h_base) // self.b.sub_bytes, False
            if job.exp_base <= address < job.exp_base + 128:
                return car, jslot, address - job.exp_base, True
        return None

    def window(self, car, jslot):
        job = self.jobs[(car, jslot)]
        lo = max(job.win_base, self.cfg_win[car][0]) * PAGE
        hi = min(job.win_limit, self.cfg_win[car][1]) * PAGE
        return lo, hi

    # MONITOR
    async def monitor(self):
        dut = self.dut
        b = self.b
        prev_windows = None
        ar_was_valid = False
        ar_was_taken = False
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            self.cycle += 1
            if self.cycle > WATCHDOG_CYCLES:
                raise AssertionError("cycle watchdog expired")
            if int(dut.rst_ni.value) == 0:
                prev_windows = None
                ar_was_valid = False
                ar_was_taken = False
                self.outstanding.clear()
                self.rd_bus_next = set()
                if int(dut.rd_fail_window_o.value) or int(dut.rd_fail_bus_o.value):
                    self.errors.append("read failure bit high in reset")
                continue
            windows = {key: self.window(*key) for key in self.jobs}

            # read address
            arvalid = int(dut.axi_arvalid.value)
            if arvalid and (not ar_was_valid or ar_was_taken):
                address = int(dut.axi_araddr.value)
                length = int(dut.axi_arlen.value) + 1
                nbytes = length * b.beat_bytes
                own = self.owner(address)
                if own is None:
                    self.errors.append(f"burst at {address:#x} outside every job")
                else:
                    lo, hi = (prev_windows or windows)[own[:2]]
                    if not (lo <= address and address + nbytes <= hi):
                        self.errors.append(f"burst at {address:#x} outside window [{lo:#x}, {hi:#x})")
                    job = self.jobs[own[:2]]
                    if job.aborted and self.cycle > job.abort_cycle + 1:
                        self.errors.append(f"burst at {address:#x} of an aborted job")
                    expected_len = 1 if own[3] else BURST_BEATS
                    if length != expected_len:
                        self.errors.append(f"burst at {address:#x} has {length} beats")
                if (address % PAGE) + nbytes > PAGE:
                    self.errors.append(f"burst at {address:#x} crosses 4 KiB")
                if address % b.beat_bytes:
                    self.errors.append(f"burst at {address:#x} not beat aligned")
                fields = {"axi_arid": 0, "axi_arsize": (b.beat_bytes - 1).bit_length(), "axi_arburst": 1,
                          "axi_arlock": 0, "axi_arcache": 3, "axi_arprot": 0}
                for name, value in fields.items():
                    if int(getattr(dut, name).value) != value:
                        self.errors.append(f"{name} is {int(getattr(dut, name).value)}")
            ar_taken = arvalid and int(dut.axi_arready.value)
            if ar_taken:
                own = self.owner(int(dut.axi_araddr.value))
                if own is not None:
                    self.outstanding.append((own[0], own[1], own[2], own[3], self.commit_gen[own[0]]))
                self.ar_log.append((self.cycle, own))
                self.max_outstanding = max(self.max_outstanding, len(self.outstanding))
                if len(self.outstanding) > RD_OUTSTANDING:
                    self.errors.append(f"{len(self.outstanding)} bursts outstanding")
            ar_was_valid = bool(arvalid)
            ar_was_taken = bool(ar_taken)
            prev_windows = windows

            # read data
            if self.cycle > self.release_cycle + 2 and not int(dut.axi_rready.value):
                self.errors.append("RREADY low out of reset")
            self.check_read_failures()
            if int(dut.axi_rvalid.value) and int(dut.axi_rready.value) and int(dut.axi_rresp.value) \
                    and self.outstanding:
                key = self.outstanding[0][:2]
                self.rd_bus_next.add(key)
                self.r_error_log.append((self.cycle, *key))
            if int(dut.axi_rvalid.value) and int(dut.axi_rready.value) and int(dut.axi_rlast.value):
                if self.outstanding:
                    self.r_last_log.append((self.cycle, *self.outstanding.pop(0)[:4]))
                else:
                    self.errors.append("read data without a burst")

            # window quiescence: a burst older than the last commit keeps quiet low
            quiet = int(dut.quiet_o.value)
            for car in range(b.num_car):
                # quiet_o answers a commit from the cycle after its pulse
                older = any(o[0] == car and o[4] < self.commit_gen[car] for o in self.outstanding)
                if older and self.cycle > self.commit_cycle[car] and (quiet >> car) & 1:
                    self.errors.append(f"carrier {car} quiet with an older burst outstanding")
                if not (quiet >> car) & 1:
                    self.quiet_low[car] += 1

            # row writes
            if int(dut.hwr_valid_o.value):
                ctx = int(dut.hwr_ctx_o.value)
                row = int(dut.hwr_row_o.value)
                if int(dut.hwr_car_o.value) != ctx // CTX_PER_CAR:
                    self.errors.append(f"row write to context {ctx} names carrier {int(dut.hwr_car_o.value)}")
                fill = self.active.get(ctx)
                if fill is None:
                    self.errors.append(f"row write to idle context {ctx}")
                else:
                    if row in fill.rows:
                        self.errors.append(f"row {row} of context {ctx} written twice")
                    fill.rows[row] = int(dut.hwr_data_o.value)

            # fill done
            if int(dut.fill_done_valid_o.value):
                ctx = int(dut.fill_done_ctx_o.value)
                fill = self.active.pop(ctx, None)
                if fill is None:
                    self.errors.append(f"fill done for idle context {ctx}")
                else:
                    exp = int(dut.fill_done_exp_o.value)
                    fill.done = (int(dut.fill_done_cause_o.value), exp - 256 if exp > 127 else exp, self.cycle)
                    if self.in_flight(fill):
                        self.errors.append(f"fill done for context {ctx} with reads in flight")
                    self.finished.append(fill)

            # errors and idle
            for car in range(b.num_car):
                self.err_window[car] += (int(dut.err_window_o.value) >> car) & 1
                self.err_bus[car] += (int(dut.err_bus_o.value) >> car) & 1
                busy = any(f.car == car for f in self.active.values())
                if (int(dut.idle_o.value) >> car) & 1 and busy:
                    self.errors.append(f"carrier {car} idle with a fill open")
            if int(dut.err_other_o.value):
                self.errors.append("unexpected error pulse")

    def check_read_failures(self):
        """Bus bits follow the R transfers of the cycle before, one per job with an error beat.
        A window bit comes with its carrier's ERROR.window pulse, for one job of the carrier."""
        dut = self.dut
        window = int(dut.rd_fail_window_o.value)
        bus = int(dut.rd_fail_bus_o.value)
        expected = 0
        for car, jslot in self.rd_bus_next:
            expected |= 1 << (car * NUM_JSLOT + jslot)
            self.rd_bus_log.append((self.cycle, car, jslot))
        self.rd_bus_next = set()
        if bus != expected:
            self.errors.append(f"cycle {self.cycle}: read bus bits {bus:#x}, expected {expected:#x}")
        err_window = int(dut.err_window_o.value)
        for car in range(self.b.num_car):
            bits = (window >> (car * NUM_JSLOT)) & ((1 << NUM_JSLOT) - 1)
            if (err_window >> car) & 1:
                if bin(bits).count("1") != 1:
                    self.errors.append(f"cycle {self.cycle}: carrier {car} window error, job bits {bits:#x}")
            elif bits:
                self.errors.append(f"cycle {self.cycle}: carrier {car} job window bits {bits:#x} without error")
            for jslot in range(NUM_JSLOT):
                if (bits >> jslot) & 1:
                    self.rd_window_log.append((self.cycle, car, jslot))

    def check_window_bits(self, fills):
        """Each fill that ended with cause window raised its job's window bit once, before its report."""
        for key in self.jobs:
            failed = sorted(f.done[2] for f in fills if (f.car, f.jslot) == key and f.done
                            and f.done[0] == CAUSE_WINDOW)
            bits = sorted(cycle for cycle, car, jslot in self.rd_window_log if (car, jslot) == key)
            if len(bits) != len(failed):
                self.errors.append(f"job {key}: {len(bits)} read window bits, {len(failed)} window failures")
            elif any(bit >= done for bit, done in zip(bits, failed)):
                self.errors.append(f"job {key}: read window bit at {bits} not before the reports at {failed}")

    def in_flight(self, fill):
        """A fill's H bursts are known by address; an exponent beat is shared by several
        subbands, so it counts only when more are outstanding than other open fills can own."""
        key = (fill.car, fill.jslot)
        if any(o[:2] == key and not o[3] and o[2] == fill.sub for o in self.outstanding):
            return True
        beat = lambda sub: (self.jobs[key].exp_base + sub) // self.b.beat_bytes
        exp_reads = sum(1 for o in self.outstanding
                        if o[:2] == key and o[3] and self.jobs[key].exp_base // self.b.beat_bytes
                        + o[2] // self.b.beat_bytes == beat(fill.sub))
        sharers = sum(1 for f in self.active.values()
                      if (f.car, f.jslot) == key and beat(f.sub) == beat(fill.sub))
        return exp_reads > sharers

    # FILL REQUESTS
    async def fill_driver(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            if self.in_reset or int(dut.rst_ni.value) == 0:
                dut.fill_valid_i.value = 0
                continue
            if int(dut.fill_valid_i.value) and int(dut.fill_ready_o.value):
                fill = self.fill_queue.pop(0)
                self.active[fill.ctx] = fill
            if self.fill_queue:
                fill = self.fill_queue[0]
                dut.fill_valid_i.value = 1
                dut.fill_ctx_i.value = fill.ctx
                dut.fill_car_i.value = fill.car
                dut.fill_jslot_i.value = fill.jslot
                dut.fill_sub_i.value = fill.sub
            else:
                dut.fill_valid_i.value = 0

    def request(self, ctx, jslot, sub):
        fill = Fill(ctx, ctx // CTX_PER_CAR, jslot, sub)
        self.fill_queue.append(fill)
        return fill

    def busy(self, ctx):
        return ctx in self.active or any(f.ctx == ctx for f in self.fill_queue)

    async def wait_idle(self, limit=50_000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if not self.fill_queue and not self.active and not self.outstanding:
                return
        raise AssertionError("fills did not finish")

    def abort(self, car, jslot, cause):
        job = self.jobs[(car, jslot)]
        job.aborted = True
        job.cause = cause
        job.abort_cycle = self.cycle
        self.drive_tables()

    def commit_window(self, car, lo, hi):
        self.cfg_win[car] = (lo, hi)
        self.commit_gen[car] += 1
        self.commit_cycle[car] = self.cycle + 1
        self.drive_tables()

    # CHECKS AGAINST MEMORY
    def expected_rows(self, fill):
        job = self.jobs[(fill.car, fill.jslot)]
        base = job.h_base + fill.sub * self.b.sub_bytes
        return {row: int.from_bytes(self.mem.peek(base + row * self.b.row_bytes, self.b.row_bytes), "little")
                for row in range(self.b.layers)}

    def expected_exp(self, fill):
        job = self.jobs[(fill.car, fill.jslot)]
        value = self.mem.peek(job.exp_base + fill.sub, 1)[0]
        return value - 256 if value > 127 else value

    def check_clean(self, fill):
        cause, exp, _ = fill.done
        if cause != CAUSE_NONE:
            self.errors.append(f"context {fill.ctx} sub {fill.sub}: cause {cause}, expected none")
            return
        if fill.rows != self.expected_rows(fill):
            missing = set(range(self.b.layers)) - set(fill.rows)
            self.errors.append(f"context {fill.ctx} sub {fill.sub}: rows differ (missing {sorted(missing)})")
        if exp != self.expected_exp(fill):
            self.errors.append(f"context {fill.ctx} sub {fill.sub}: exponent {exp}, expected {self.expected_exp(fill)}")

    def finish(self):
        if self.fill_queue or self.active:
            self.errors.append(f"{len(self.fill_queue) + len(self.active)} fills never finished")
        if self.errors:
            for line in self.errors[:20]:
                self.dut._log.error(line)
            raise AssertionError(f"{len(self.errors)} errors, first: {self.errors[0]}")


async def stream(env, cars, subs, jslot_of=lambda sub: 0):
    """Keep every context of the given carriers busy until all subbands are fetched."""
    pending = {car: list(subs) for car in cars}
    fills = []
    while any(pending.values()):
        for car in cars:
            for local in range(CTX_PER_CAR):
                ctx = car * CTX_PER_CAR + local
                if pending[car] and not env.busy(ctx):
                    sub = pending[car].pop(0)
                    fills.append(env.request(ctx, jslot_of(sub), sub))
        await RisingEdge(env.dut.clk_i)
    await env.wait_idle()
    return fills


@cocotb.test()
async def fills_of_all_carriers(dut):
    """Every carrier streams subbands of both job slots; rows and exponents match memory."""
    env = Env(dut, seed=11)
    await env.start()
    cars = list(range(env.b.num_car))
    fills = await stream(env, cars, range(12), jslot_of=lambda sub: sub % 2)
    for fill in fills:
        env.check_clean(fill)
    quiet = int(dut.quiet_o.value)
    idle = int(dut.idle_o.value)
    all_ones = (1 << env.b.num_car) - 1
    if quiet != all_ones or idle != all_ones:
        env.errors.append(f"at rest quiet {quiet:#x} idle {idle:#x}")
    if env.max_outstanding != RD_OUTSTANDING:
        env.errors.append(f"at most {env.max_outstanding} bursts outstanding, expected {RD_OUTSTANDING}")
    if any(env.err_window) or any(env.err_bus):
        env.errors.append("error pulse on clean traffic")
    dut._log.info("%d fills, %d bursts, %d outstanding at most", len(fills), len(env.ar_log),
                  env.max_outstanding)
    env.finish()


@cocotb.test()
async def carriers_share_the_bus(dut):
    """With every carrier backlogged, no carrier issues two bursts while another waits."""
    env = Env(dut, seed=12)
    env.mem.delay_chance = 0.0
    await env.start()
    cars = list(range(env.b.num_car))
    env.ar_hold = True
    for car in cars:
        for local in range(CTX_PER_CAR):
            env.request(car * CTX_PER_CAR + local, 0, local)
    while env.fill_queue:
        await RisingEdge(dut.clk_i)
    env.ar_hold = False
    await env.wait_idle()
    owners = [own[0] for _, own in env.ar_log if own is not None]
    window = env.b.num_car
    per_carrier = CTX_PER_CAR * (env.b.sub_bytes // env.b.burst_bytes + 1)
    # The first two bursts were chosen before every fill had been taken.
    busy_until = window * (per_carrier - 2)
    for start in range(2, busy_until - window):
        seen = set(owners[start:start + window])
        if len(seen) != window:
            env.errors.append(f"bursts {start}..{start + window - 1} come from carriers {sorted(seen)}")
            break
    env.finish()


@cocotb.test()
async def window_failures(dut):
    """Bursts outside the job window or the current window are never issued and end the fill."""
    env = Env(dut, seed=13)
    await env.start()
    b = env.b
    # Carrier 0: job window ends before subband 3's H; carrier 1: exponent table outside.
    job0 = env.jobs[(0, 0)]
    job0.win_limit = (job0.h_base + 3 * b.sub_bytes) // PAGE + (1 if b.sub_bytes < PAGE else 0)
    last_ok = (job0.win_limit * PAGE - job0.h_base) // b.sub_bytes
    job0.exp_base = job0.h_base - 128
    job0.win_base = job0.exp_base // PAGE
    job1 = env.jobs[(1, 0)]
    job1.exp_base = job1.h_base - PAGE
    env.drive_tables()
    fills = await stream(env, [0, 1], range(last_ok + 2))
    for fill in fills:
        if fill.car == 0:
            expected = CAUSE_NONE if fill.sub < last_ok else CAUSE_WINDOW
        else:
            expected = CAUSE_WINDOW
        if fill.done[0] != expected:
            env.errors.append(f"carrier {fill.car} sub {fill.sub}: cause {fill.done[0]}, expected {expected}")
        elif expected == CAUSE_NONE:
            env.check_clean(fill)
    failed = [sum(1 for f in fills if f.car == car and f.done[0] == CAUSE_WINDOW) for car in (0, 1)]
    if env.err_window[0] != failed[0] or env.err_window[1] != failed[1]:
        env.errors.append(f"window error pulses {env.err_window[:2]}, failed fills {failed}")

    # Carrier 2 (or 0 in a two-carrier build): the current window shrinks mid-fill.
    car = 2 % b.num_car
    env.jobs[(car, 1)] = Job(b, car, 1)
    job = env.jobs[(car, 1)]
    env.drive_tables()
    env.axi.ar_channel.set_pause_generator(env.pause(0.9))
    quiet_low_before = env.quiet_low[car]
    fill = env.request(car * CTX_PER_CAR, 1, PAGE // b.sub_bytes)
    while len(fill.rows) < 2:
        await RisingEdge(dut.clk_i)
    # The new window leaves out the page of the subband being read.
    env.commit_window(car, job.win_base, job.win_base + 1)
    dut.win_commit_i.value = 1 << car
    await RisingEdge(dut.clk_i)
    dut.win_commit_i.value = 0
    await env.wait_idle()
    if fill.done[0] != CAUSE_WINDOW:
        env.errors.append(f"shrunk window: cause {fill.done[0]}, expected window")
    if env.quiet_low[car] == quiet_low_before:
        env.errors.append("quiet never dropped after a commit with reads in flight")
    if not (int(dut.quiet_o.value) >> car) & 1:
        env.errors.append("not quiet after the window's reads finished")
    env.check_window_bits(fills + [fill])
    env.finish()


@cocotb.test()
async def error_responses(dut):
    """A SLVERR beat ends its fill with cause bus; other fills are untouched."""
    env = Env(dut, seed=14)
    await env.start()
    b = env.b
    # Carrier 0 gets one bad H beat in subband 1; carrier 1 a bad beat of its exponent table,
    # which every one of its fills reads.
    bad_h = env.jobs[(0, 0)].h_base + 1 * b.sub_bytes + 5 * b.beat_bytes
    bad_exp = env.jobs[(1, 0)].exp_base
    env.mem.error_beats = {bad_h, bad_exp}
    cars = list(range(b.num_car))
    fills = await stream(env, cars, range(4))
    for fill in fills:
        bad = (fill.car == 0 and fill.sub == 1) or fill.car == 1
        if bad:
            if fill.done[0] != CAUSE_BUS:
                env.errors.append(f"car {fill.car} sub {fill.sub}: cause {fill.done[0]}, expected bus")
        else:
            env.check_clean(fill)
    if env.err_bus[0] != 1 or env.err_bus[1] != 4 or any(env.err_bus[2:]):
        env.errors.append(f"bus error pulses {env.err_bus}")
    env.finish()


@cocotb.test()
async def abort_mid_fill(dut):
    """An aborted job issues no further bursts, drains and reports the job's cause."""
    env = Env(dut, seed=15)
    env.mem.delay_chance = 0.2
    await env.start()
    b = env.b
    cars = list(range(b.num_car))
    fills = [env.request(car * CTX_PER_CAR + local, 0, local) for car in cars for local in range(CTX_PER_CAR)]
    target = [f for f in fills if f.car == 0]
    while sum(len(f.rows) for f in target) < 3:
        await RisingEdge(dut.clk_i)
    env.abort(0, 0, CAUSE_DEADLINE)
    await env.wait_idle()
    for fill in fills:
        if fill.car == 0:
            done_before = fill.done[2] <= env.jobs[(0, 0)].abort_cycle + 1
            expected = CAUSE_NONE if done_before else CAUSE_DEADLINE
            if fill.done[0] != expected:
                env.errors.append(f"aborted sub {fill.sub}: cause {fill.done[0]}, expected {expected}")
        else:
            env.check_clean(fill)
    if not any(f.done[0] == CAUSE_DEADLINE for f in target):
        env.errors.append("no fill saw the abort")
    env.finish()


@cocotb.test()
async def reset_mid_traffic(dut):
    """A reset with reads in flight leaves every output low, and fills work after it."""
    env = Env(dut, seed=16)
    await env.start()
    cars = list(range(env.b.num_car))
    for car in cars:
        for local in range(CTX_PER_CAR):
            env.request(car * CTX_PER_CAR + local, 0, local)
    while len(env.outstanding) < 8:
        await RisingEdge(dut.clk_i)
    env.in_reset = True
    dut.rst_ni.value = 0
    dut.fill_valid_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    await env.check_reset_outputs()
    env.fill_queue.clear()
    env.active.clear()
    dut.rst_ni.value = 1
    env.in_reset = False
    env.release_cycle = env.cycle
    fills = await stream(env, cars, range(4, 8))
    for fill in fills:
        env.check_clean(fill)
    env.finish()


@cocotb.test()
async def ready_only_while_offered(dut):
    """The memory raises ARREADY only while a burst is offered, as a subordinate may."""
    env = Env(dut, seed=18)
    await env.start()

    def follow_valid():
        while True:
            yield not int(dut.axi_arvalid.value)

    env.axi.ar_channel.set_pause_generator(follow_valid())
    fills = await stream(env, [0, env.b.num_car - 1], range(6))
    for fill in fills:
        env.check_clean(fill)
    env.finish()


async def abort_on_read_failure(env, key, cause):
    """Stand in for the job slots: abort the job in the cycle after its read failure bit."""
    while True:
        await RisingEdge(env.dut.clk_i)
        log = env.rd_window_log if cause == CAUSE_WINDOW else env.rd_bus_log
        if any((car, jslot) == key for _, car, jslot in log):
            env.abort(*key, cause)
            return


@cocotb.test()
async def read_error_bit_before_burst_ends(dut):
    """An error on the first beat of a burst raises its job's bus bit in the next cycle, while
    the rest of the burst is held back; the job, aborted from that bit, issues nothing more."""
    env = Env(dut, seed=19)
    env.mem.delay_chance = 0.0
    await env.start()
    b = env.b
    key = (0, 1)
    job = env.jobs[key]
    first = job.h_base + 2 * b.sub_bytes
    env.mem.error_beats = {first}
    env.mem.hold_beats = {first + b.beat_bytes: 800}
    cocotb.start_soon(abort_on_read_failure(env, key, CAUSE_BUS))
    bad = env.request(0, 1, 2)
    later = env.request(1, 1, 3)  # same job, another context
    clean = [env.request(2, 0, 0)]
    if b.num_car > 1:
        clean.append(env.request(CTX_PER_CAR, 1, 2))
    await env.wait_idle()

    errors = env.r_error_log
    if len(errors) != 1 or errors[0][1:] != key:
        env.errors.append(f"error transfers {errors}, expected one of job {key}")
    else:
        transfer = errors[0][0]
        bits = [cycle for cycle, car, jslot in env.rd_bus_log if (car, jslot) == key]
        if bits != [transfer + 1]:
            env.errors.append(f"bus bit of job {key} at {bits}, R error transfer at {transfer}")
        ends = [cycle for cycle, car, jslot, sub, exp in env.r_last_log
                if (car, jslot, sub, exp) == (*key, 2, False)]
        if not ends or bits and bits[0] >= ends[0]:
            env.errors.append(f"bus bit at {bits}, first burst of the failing fill ended at {ends[:1]}")
        elif ends[0] - bits[0] < 700:
            env.errors.append(f"rest of the burst came {ends[0] - bits[0]} cycles after the bit, not held back")
    if bad.done[0] != CAUSE_BUS:
        env.errors.append(f"failing fill: cause {bad.done[0]}, expected bus")
    if later.done[0] != CAUSE_BUS:
        env.errors.append(f"other fill of the aborted job: cause {later.done[0]}, expected bus")
    for fill in clean:
        env.check_clean(fill)
    env.finish()


@cocotb.test()
async def read_window_bit_with_bursts_outstanding(dut):
    """A read burst that fails the window check raises its job's window bit while the fill's
    earlier bursts are still outstanding; the job, aborted from that bit, issues nothing more."""
    env = Env(dut, seed=20)
    env.mem.delay_chance = 0.0
    await env.start()
    b = env.b
    key = (b.num_car - 1, 0)
    job = env.jobs[key]
    job.exp_base = job.h_base - PAGE  # the exponent read, last of the fill, is outside
    env.drive_tables()
    first = job.h_base + b.sub_bytes
    env.mem.hold_beats = {first: 300}
    cocotb.start_soon(abort_on_read_failure(env, key, CAUSE_WINDOW))
    base_ctx = key[0] * CTX_PER_CAR
    bad = env.request(base_ctx, 0, 1)
    later = env.request(base_ctx + 1, 0, 2)
    await env.wait_idle()

    bits = [cycle for cycle, car, jslot in env.rd_window_log if (car, jslot) == key]
    ends = [cycle for cycle, car, jslot, sub, exp in env.r_last_log if (car, jslot, sub) == (*key, 1)]
    if len(bits) != 1:
        env.errors.append(f"window bits of job {key} at {bits}, expected one")
    elif not ends or bits[0] >= ends[0]:
        env.errors.append(f"window bit at {bits[0]}, first burst of the fill ended at {ends[:1]}")
    if bad.done[0] != CAUSE_WINDOW or later.done[0] != CAUSE_WINDOW:
        env.errors.append(f"causes {bad.done[0]} and {later.done[0]}, expected window")
    if any(entry[1:] != key for entry in env.rd_window_log):
        env.errors.append(f"window bits of other jobs: {env.rd_window_log}")
    env.finish()


@cocotb.test()
async def read_failures_of_two_jobs_in_one_cycle(dut):
    """Window failures of one job meet error beats of another job in the same cycle, of the
    same carrier and of another carrier, and both jobs' bits are high together."""
    env = Env(dut, seed=21)
    env.mem.delay_chance = 0.0
    await env.start()
    env.axi.r_channel.set_pause_generator(itertools.repeat(False))
    b = env.b
    streaming = (0, 0)
    for window_key in ((0, 1), (1, 1)):
        job = env.jobs[window_key]
        job.win_limit = job.win_base  # empty window, so the first H burst fails
    env.drive_tables()
    stream_job = env.jobs[streaming]
    fills = []
    for sub, window_key in enumerate(((0, 1), (1, 1))):
        first = stream_job.h_base + sub * b.sub_bytes
        env.mem.error_beats = {first + beat * b.beat_bytes for beat in range(b.sub_bytes // b.beat_bytes)}
        # Hold the first beat until every burst of the fill is issued, so the error beats
        # come back to back.
        env.mem.hold_beats = {first: 80}
        errors_before = len(env.r_error_log)
        streamer = env.request(0, 0, sub)
        fills.append(streamer)
        while len(env.r_error_log) == errors_before:
            await RisingEdge(dut.clk_i)
        car, jslot = window_key
        contexts = [car * CTX_PER_CAR + local for local in range(CTX_PER_CAR) if car * CTX_PER_CAR + local != 0]
        turn = 0
        while streamer.done is None:
            ctx = contexts[turn % len(contexts)]
            if not any(env.busy(c) for c in contexts):
                fills.append(env.request(ctx, jslot, turn))
                turn += 1
            await RisingEdge(dut.clk_i)
        await env.wait_idle()
        bus_cycles = {cycle for cycle, c, j in env.rd_bus_log if (c, j) == streaming}
        met = [cycle for cycle, c, j in env.rd_window_log if (c, j) == window_key and cycle in bus_cycles]
        dut._log.info("job %s: %d window failures, %d of them with a bus bit of job %s", window_key,
                      turn, len(met), streaming)
        if not met:
            env.errors.append(f"no window bit of job {window_key} met a bus bit of job {streaming}")
    for fill in fills:
        expected = CAUSE_BUS if (fill.car, fill.jslot) == streaming else CAUSE_WINDOW
        if fill.done[0] != expected:
            env.errors.append(f"job {fill.car, fill.jslot} sub {fill.sub}: cause {fill.done[0]}, expected {expected}")
    env.check_window_bits(fills)
    env.finish()
