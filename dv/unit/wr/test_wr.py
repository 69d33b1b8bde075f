import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiRamWrite, AxiWriteBus

MEM_SIZE = 1 << 28
REGION = 0x100000
BANK1_OFFSET = 0x50000
STAT_OFFSET = 0xA0000
BANK_W_OFFSET = 4096
BURST = 16
PAGE = 4096
WATCHDOG = 40_000  # per wait, about four times the longest test (10,040 cycles, large build)
FAR_DEADLINE = 800_000

RES_WEIGHTS, RES_SINGULAR, RES_STALE = 1, 2, 3
CAUSE_NONE, CAUSE_DEADLINE, CAUSE_WINDOW, CAUSE_BUS, CAUSE_DISABLE = 0, 1, 2, 3, 4


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def record_bytes(info, sub, tag):
    word0 = (info["result"] | (info["path"] << 2) | (info["terms"] << 3) |
             (info["cause"] << 8) | (info["ratio"] << 16))
    word1 = (info["e_out"] & 0xFF) | (sub << 8) | ((tag & 0xFFFF) << 16)
    return word0.to_bytes(4, "little") + word1.to_bytes(4, "little") + bytes(8)


class ErrorRam(AxiRamWrite):
    """Write memory that answers SLVERR for bursts touching chosen ranges."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.error_ranges = []

    async def _write(self, address, data):
        for low, high in self.error_ranges:
            if low <= address < high:
                raise IOError("injected error response")
        await super()._write(address, data)


def stall_pattern(rng, busy, long_every=0):
    """Random ready pauses, with an occasional long stall."""
    while True:
        if long_every and rng.random() < 1.0 / long_every:
            for _ in range(rng.randint(50, 300)):
                yield True
        yield rng.random() < busy


class Job:
    def __init__(self, car, nsub, deadline, tag):
        base = REGION * (car + 1)
        self.valid = 1
        self.running = 1
        self.aborted = 0
        self.cause = CAUSE_NONE
        self.nsub = nsub
        self.bank0 = base
        self.bank1 = base + BANK1_OFFSET
        self.stat_base = base + STAT_OFFSET
        self.deadline = deadline & 0xFFFFFFFF
        self.tag = tag
        self.win_base = base // PAGE
        self.win_limit = (base + REGION) // PAGE


class Model:
    """Expected writes, results and errors, from the interface rules alone."""

    def __init__(self, env):
        self.env = env
        self.writes = []  # (aligned address, awlen)
        self.bytes = {}  # address -> expected byte
        self.results = []  # (car, jslot, sub, result, cause)
        self.window_errors = {}

    def window(self, car, job):
        cfg_base, cfg_limit = self.env.cfg_window[car]
        low = max(job.win_base, cfg_base) * PAGE
        high = min(job.win_limit, cfg_limit) * PAGE
        return low, high

    def in_window(self, car, job, addr, length):
        low, high = self.window(car, job)
        return length > 0 and addr >= low and addr + length <= high

    def window_error(self, car):
        self.window_errors[car] = self.window_errors.get(car, 0) + 1

    def weights(self, car, jslot, sub, info, beats, bank_sel, issued_bursts=None, stale=None):
        """A subband from the product stage. issued_bursts limits the bursts that went out
        before an abort, and stale gives the abort cause."""
        env = self.env
        job = env.jobs[car][jslot]
        base = job.bank0 if bank_sel else job.bank1
        bursts = env.sub_beats // BURST
        limit = bursts if issued_bursts is None else issued_bursts
        beat_bytes = env.beat_bytes
        for burst in range(limit):
            addr = base + BANK_W_OFFSET + sub * env.sub_bytes + burst * BURST * beat_bytes
            if self.in_window(car, job, addr, BURST * beat_bytes):
                self.writes.append((addr, BURST - 1))
                for beat in range(BURST):
                    data = beats[burst * BURST + beat]
                    for offset in range(beat_bytes):
                        self.bytes[addr + beat * beat_bytes + offset] = (data >> (8 * offset)) & 0xFF
            else:
                self.window_error(car)
        if stale is None:
            addr = base + sub
            if self.in_window(car, job, addr, 1):
                self.writes.append((addr - addr % beat_bytes, 0))
                self.bytes[addr] = info["e_out"] & 0xFF
            else:
                self.window_error(car)
            final = dict(info)
        else:
            final = dict(info, result=RES_STALE, cause=stale)
        self.record(car, jslot, sub, final)

    def record(self, car, jslot, sub, info):
        env = self.env
        job = env.jobs[car][jslot]
        addr = job.stat_base + 16 * sub
        if self.in_window(car, job, addr, 16):
            self.writes.append((addr - addr % env.beat_bytes, 0))
            for offset, value in enumerate(record_bytes(info, sub, job.tag)):
                self.bytes[addr + offset] = value
        else:
            self.window_error(car)
        self.results.append((car, jslot, sub, info["result"], info["cause"]))


class Env:
    def __init__(self, dut, seed, busy=0.2, long_every=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_car = len(dut.bank_sel_o)
        self.beat_bytes = len(dut.m_axi_wdata) // 8
        self.sub_beats = 0
        self.sub_bytes = 0
        self.jobs = [[None, None] for _ in range(self.num_car)]
        self.cfg_window = [((REGION * (c + 1)) // PAGE, (REGION * (c + 2)) // PAGE)
                           for c in range(self.num_car)]
        self.extra_regions = []  # (low, high, carrier) outside the carrier regions
        self.cycle = 0
        self.aw_log = []
        self.res_log = []
        self.end_log = []
        self.err_window = {}
        self.err_bus = {}
        self.flip_log = []
        self.strobe_log = []
        self.violations = []
        self.w_stalls_after_space = 0
        self.model = Model(self)
        logging.getLogger("cocotb.tb_wr.m_axi").setLevel(logging.WARNING)
        self.ram = ErrorRam(AxiWriteBus.from_prefix(dut, "m_axi"), dut.clk_i, dut.rst_ni,
                            reset_active_level=False, size=MEM_SIZE)
        self.ram.aw_channel.set_pause_generator(stall_pattern(self.rng, busy, long_every))
        self.ram.w_channel.set_pause_generator(stall_pattern(self.rng, busy, long_every))
        self.ram.b_channel.set_pause_generator(stall_pattern(self.rng, busy))
        self.aw_hold = False
        self.w_queue = []
        self.rec_queue = []
        self.drivers = []
        self.consumed = [0] * self.num_car

    # SET-UP
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
        for name in ("w_valid_i", "rec_valid_i", "slot_strobe_i", "slot_num_i", "win_commit_i",
                     "w_last_i", "w_data_i"):
            getattr(dut, name).value = 0
        self.apply()
        dut.rst_ni.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            self.check_reset_outputs()
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        self.sub_beats = int(dut.build_sub_beats_o.value)
        self.sub_bytes = self.sub_beats * self.beat_bytes
        cocotb.start_soon(self.monitor())
        self.start_drivers()

    def start_drivers(self):
        self.drivers = [cocotb.start_soon(self.w_driver()), cocotb.start_soon(self.rec_driver())]

    def stop_drivers(self):
        for task in self.drivers:
            task.cancel()
        self.w_queue.clear()
        self.rec_queue.clear()
        self.dut.w_valid_i.value = 0
        self.dut.rec_valid_i.value = 0

    def check_reset_outputs(self):
        dut = self.dut
        for name in ("m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "w_ready_o",
                     "rec_ready_o", "res_valid_o", "job_end_valid_o", "bank_sel_o"):
            assert int(getattr(dut, name).value) == 0, f"{name} active in reset"

    def apply(self):
        dut = self.dut
        slots = [self.jobs[c][j] for c in range(self.num_car) for j in range(2)]

        def field(name, width):
            return pack([getattr(s, name) if s is not None else 0 for s in slots], width)

        dut.job_valid_i.value = field("valid", 1)
        dut.job_running_i.value = field("running", 1)
        dut.job_aborted_i.value = field("aborted", 1)
        dut.job_cause_i.value = field("cause", 3)
        dut.job_nsub_i.value = field("nsub", 7)
        dut.job_stat_base_i.value = field("stat_base", 40)
        dut.job_bank0_i.value = field("bank0", 40)
        dut.job_bank1_i.value = field("bank1", 40)
        dut.job_deadline_i.value = field("deadline", 32)
        dut.job_tag_i.value = field("tag", 32)
        dut.job_win_base_i.value = field("win_base", 28)
        dut.job_win_limit_i.value = field("win_limit", 28)
        dut.cfg_win_base_i.value = pack([w[0] for w in self.cfg_window], 28)
        dut.cfg_win_limit_i.value = pack([w[1] for w in self.cfg_window], 28)

    # DRIVERS
    async def w_driver(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            if not self.w_queue:
                continue
            # A subband starts only when the writer reports room for all of it.
            await ReadOnly()
            if not int(dut.wr_space_o.value):
                continue
            await RisingEdge(dut.clk_i)
            car, jslot, sub, info, beats = self.w_queue.pop(0)
            for index, data in enumerate(beats):
                while self.rng.random() < 0.1:
                    dut.w_valid_i.value = 0
                    await RisingEdge(dut.clk_i)
                dut.w_valid_i.value = 1
                dut.w_car_i.value = car
                dut.w_jslot_i.value = jslot
                dut.w_sub_i.value = sub
                dut.w_last_i.value = int(index == len(beats) - 1)
                dut.w_result_i.value = info["result"]
                dut.w_path_i.value = info["path"]
                dut.w_terms_i.value = info["terms"]
                dut.w_cause_i.value = info["cause"]
                dut.w_ratio_i.value = info["ratio"]
                dut.w_eout_i.value = info["e_out"] & 0xFF
                dut.w_data_i.value = data
                while True:
                    await ReadOnly()
                    ready = int(dut.w_ready_o.value)
                    if not ready:
                        self.w_stalls_after_space += 1
                    await RisingEdge(dut.clk_i)
                    if ready:
                        break
            dut.w_valid_i.value = 0

    async def rec_driver(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            if not self.rec_queue:
                continue
            car, jslot, sub, info = self.rec_queue.pop(0)
            dut.rec_valid_i.value = 1
            dut.rec_car_i.value = car
            dut.rec_jslot_i.value = jslot
            dut.rec_sub_i.value = sub
            dut.rec_result_i.value = info["result"]
            dut.rec_path_i.value = info["path"]
            dut.rec_terms_i.value = info["terms"]
            dut.rec_cause_i.value = info["cause"]
            dut.rec_ratio_i.value = info["ratio"]
            dut.rec_eout_i.value = info["e_out"] & 0xFF
            while True:
                await ReadOnly()
                ready = int(dut.rec_ready_o.value)
                await RisingEdge(dut.clk_i)
                if ready:
                    break
            dut.rec_valid_i.value = 0

    # MONITOR
    async def monitor(self):
        dut = self.dut
        aw_count = 0
        w_bursts = 0
        w_beat = 0
        lens = []
        last_sel = 0
        strobe_prev = False
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            self.cycle += 1
            if not int(dut.rst_ni.value):
                aw_count = w_bursts = w_beat = 0
                lens = []
                last_sel = 0
                continue
            sel = int(dut.bank_sel_o.value)
            if sel != last_sel:
                self.flip_log.append((self.cycle, sel ^ last_sel, strobe_prev))
                last_sel = sel
            strobe_prev = bool(int(dut.slot_strobe_i.value))
            if strobe_prev:
                self.strobe_log.append((self.cycle, int(dut.time_o.value)))

            if int(dut.m_axi_wvalid.value) and aw_count <= w_bursts:
                self.violations.append(f"cycle {self.cycle}: W offered before its AW")
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.check_aw(sel)
                lens.append(int(dut.m_axi_awlen.value))
                aw_next = aw_count + 1
            else:
                aw_next = aw_count
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                last = int(dut.m_axi_wlast.value)
                expected_last = lens[w_bursts] == w_beat if w_bursts < len(lens) else None
                if expected_last is None or bool(last) != expected_last:
                    self.violations.append(f"cycle {self.cycle}: WLAST does not match AWLEN")
                w_beat = 0 if last else w_beat + 1
                w_bursts += last
            aw_count = aw_next

            if int(dut.res_valid_o.value):
                self.res_log.append((int(dut.res_car_o.value), int(dut.res_jslot_o.value),
                                     int(dut.res_sub_o.value), int(dut.res_result_o.value),
                                     int(dut.res_cause_o.value)))
            end_valid = int(dut.job_end_valid_o.value)
            for car in range(self.num_car):
                if (end_valid >> car) & 1:
                    self.end_log.append(dict(
                        cycle=self.cycle, car=car,
                        flipped=(int(dut.job_end_flipped_o.value) >> car) & 1,
                        jslot=(int(dut.job_end_jslot_o.value) >> car) & 1,
                        cause=(int(dut.job_end_cause_o.value) >> (3 * car)) & 7,
                        slot=(int(dut.job_end_slot_o.value) >> (16 * car)) & 0xFFFF))
                if (int(dut.err_window_o.value) >> car) & 1:
                    self.err_window[car] = self.err_window.get(car, 0) + 1
                if (int(dut.err_bus_o.value) >> car) & 1:
                    self.err_bus[car] = self.err_bus.get(car, 0) + 1

    def check_aw(self, sel):
        dut = self.dut
        addr = int(dut.m_axi_awaddr.value)
        length = int(dut.m_axi_awlen.value) + 1
        nbytes = length * self.beat_bytes
        self.aw_log.append((addr, length - 1))
        fixed = dict(m_axi_awsize=(self.beat_bytes - 1).bit_length(), m_axi_awburst=1,
                     m_axi_awlock=0, m_axi_awcache=3, m_axi_awprot=0, m_axi_awid=0)
        for name, value in fixed.items():
            if int(getattr(dut, name).value) != value:
                self.violations.append(f"cycle {self.cycle}: {name} is not {value}")
        if length > BURST or (addr % PAGE) + nbytes > PAGE:
            self.violations.append(f"cycle {self.cycle}: burst at {addr:#x} too long or crosses 4 KiB")
        car = addr // REGION - 1
        for low, high, owner in self.extra_regions:
            if low <= addr < high:
                car = owner
        if not 0 <= car < self.num_car:
            self.violations.append(f"cycle {self.cycle}: write at {addr:#x} outside every carrier")
            return
        for job in self.jobs[car]:
            if job is None or not job.valid:
                continue
            low, high = self.model.window(car, job)
            if not (low <= addr and addr + nbytes <= high):
                self.violations.append(f"cycle {self.cycle}: write at {addr:#x} leaves the window")
            held = job.bank1 if (sel >> car) & 1 else job.bank0
            if held <= addr < held + BANK_W_OFFSET + job.nsub * self.sub_bytes:
                self.violations.append(f"cycle {self.cycle}: write at {addr:#x} to the held bank")

    # STIMULUS HELPERS
    def info(self, result=RES_WEIGHTS, path=None, terms=None, cause=CAUSE_NONE):
        path = self.rng.randint(0, 1) if path is None else path
        if terms is None:
            terms = 0 if path else self.rng.choice([2, 3, 4])
        return dict(result=result, path=path, terms=terms, cause=cause,
                    ratio=self.rng.randrange(1 << 16), e_out=self.rng.randint(-128, 127))

    def beats(self):
        return [self.rng.getrandbits(8 * self.beat_bytes) for _ in range(self.sub_beats)]

    def send_weights(self, car, jslot, sub, info, beats):
        self.w_queue.append((car, jslot, sub, info, beats))

    def send_record(self, car, jslot, sub, info):
        self.rec_queue.append((car, jslot, sub, info))

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    async def wait_for(self, predicate, what, limit=WATCHDOG):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            if predicate():
                await RisingEdge(self.dut.clk_i)
                return
        raise AssertionError(f"watchdog: {what} not seen within {limit} cycles")

    async def strobe(self, slot_num, at_time=None):
        """One-cycle slot strobe, optionally in the cycle where TIME equals at_time."""
        dut = self.dut
        if at_time is not None:
            while True:
                await ReadOnly()
                now = int(dut.time_o.value)
                if now == (at_time - 1) & 0xFFFFFFFF:
                    break
                assert (at_time - 1 - now) & 0xFFFFFFFF < WATCHDOG, "strobe time already passed"
                await RisingEdge(dut.clk_i)
            await RisingEdge(dut.clk_i)
        dut.slot_strobe_i.value = 1
        dut.slot_num_i.value = slot_num
        await ReadOnly()
        strobe_time = int(dut.time_o.value)
        await RisingEdge(dut.clk_i)
        dut.slot_strobe_i.value = 0
        return strobe_time

    def results_for(self, car, jslot):
        return [r for r in self.res_log if r[0] == car and r[1] == jslot]

    def idle_all(self):
        return (int(self.dut.idle_o.value) == (1 << self.num_car) - 1 and not self.w_queue
                and not self.rec_queue)

    # FINAL CHECKS
    def check_memory(self):
        assert not self.violations, "\n".join(self.violations[:20])
        assert sorted(self.aw_log) == sorted(self.model.writes), (
            f"write bursts differ: {len(self.aw_log)} issued, {len(self.model.writes)} expected; "
            f"unexpected {sorted(set(self.aw_log) - set(self.model.writes))[:8]}, "
            f"missing {sorted(set(self.model.writes) - set(self.aw_log))[:8]}")
        wrong = []
        for addr, value in self.model.bytes.items():
            got = self.ram.read(addr, 1)[0]
            if got != value:
                wrong.append((addr, got, value))
        assert not wrong, f"{len(wrong)} bytes differ, first {[(hex(a), g, e) for a, g, e in wrong[:8]]}"
        assert sorted(self.res_log) == sorted(self.model.results), (
            f"results differ: got {sorted(self.res_log)}, expected {sorted(self.model.results)}")
        assert self.err_window == self.model.window_errors, (
            f"window errors {self.err_window}, expected {self.model.window_errors}")
        assert self.w_stalls_after_space == 0, "the writer stalled a subband it had room for"


async def run_job(env, car, jslot, subs, bank_sel):
    """Weights for the given subbands of one job, with the model updated as they are sent."""
    for sub in subs:
        info = env.info()
        beats = env.beats()
        env.send_weights(car, jslot, sub, info, beats)
        env.model.weights(car, jslot, sub, info, beats, bank_sel)


def new_job(env, car, jslot, nsub, deadline_in=FAR_DEADLINE):
    job = Job(car, nsub, int(env.dut.time_o.value) + deadline_in, env.rng.getrandbits(32))
    env.jobs[car][jslot] = job
    env.apply()
    return job


async def end_job(env, car, expect_flipped, expect_cause, strobe_slot=None):
    """Wait for the carrier's job end, check it and free the slot as the scheduler would."""
    def events():
        return [e for e in env.end_log if e["car"] == car]

    if len(events()) <= env.consumed[car]:
        await env.wait_for(lambda: len(events()) > env.consumed[car], f"job end of carrier {car}")
    event = events()[env.consumed[car]]
    env.consumed[car] += 1
    assert event["flipped"] == expect_flipped, f"carrier {car}: flipped {event['flipped']}"
    if expect_flipped:
        assert event["slot"] == strobe_slot, f"carrier {car}: commit slot {event['slot']}"
    else:
        assert event["cause"] == expect_cause, f"carrier {car}: cause {event['cause']}"
    job = env.jobs[car][event["jslot"]]
    job.valid = 0
    env.apply()
    return event


@cocotb.test()
async def test_weights_several_carriers(dut):
    """Weights, exponents and records of every carrier, two jobs each, with flips."""
    env = Env(dut, seed=11, busy=0.3, long_every=400)
    await env.start()
    nsub = 3
    for jslot, bank_sel in ((0, 0), (1, 1)):
        for car in range(env.num_car):
            new_job(env, car, jslot, nsub)
        for sub in range(nsub):
            for car in range(env.num_car):
                await run_job(env, car, jslot, [sub], bank_sel)
        await env.wait_for(lambda: int(dut.commit_pending_o.value) == (1 << env.num_car) - 1,
                           "commit pending on every carrier")
        assert len(env.res_log) == env.num_car * nsub * (jslot + 1)
        before = int(dut.bank_sel_o.value)
        flips = len(env.flip_log)
        slot = 100 + jslot
        await env.strobe(slot)
        for car in range(env.num_car):
            await end_job(env, car, 1, CAUSE_NONE, slot)
        assert int(dut.bank_sel_o.value) == before ^ ((1 << env.num_car) - 1)
        assert len(env.flip_log) == flips + 1, "every carrier flips on the same strobe edge"
        assert env.flip_log[-1][2], "the flip follows the strobe cycle"
        ends = env.end_log[-env.num_car:]
        assert len({e["cycle"] for e in ends}) == 1, "flip events of one strobe share a cycle"
        assert ends[0]["cycle"] == env.flip_log[-1][0]
        for car in range(env.num_car):
            env.jobs[car][jslot] = None
        env.apply()
    await env.wait_for(env.idle_all, "idle")
    env.check_memory()


@cocotb.test()
async def test_aborted_job_and_records(dut):
    """A job aborted with a subband on the AW channel, one in the buffer and one record."""
    env = Env(dut, seed=23, busy=0.2)
    await env.start()
    other = 1
    job = new_job(env, 0, 0, 4)
    new_job(env, other, 0, 2)
    await run_job(env, other, 0, [0, 1], 0)
    await run_job(env, 0, 0, [0], 0)
    await env.wait_for(lambda: len(env.results_for(0, 0)) == 1, "first record of carrier 0")
    await env.wait_for(env.idle_all, "idle after the first subbands")

    # AW is held so that the next subband's first burst waits on the channel.
    env.ram.aw_channel.set_pause_generator(iter(lambda: True, None))
    info1 = env.info()
    beats1 = env.beats()
    env.send_weights(0, 0, 1, info1, beats1)
    await env.wait_for(lambda: int(dut.m_axi_awvalid.value) == 1, "burst waiting on AW")
    await env.cycles(20)
    job.aborted = 1
    job.cause = CAUSE_DEADLINE
    env.apply()
    env.model.weights(0, 0, 1, info1, beats1, 0, issued_bursts=1, stale=CAUSE_DEADLINE)
    info2 = env.info()
    beats2 = env.beats()
    env.send_weights(0, 0, 2, info2, beats2)
    env.model.weights(0, 0, 2, info2, beats2, 0, issued_bursts=0, stale=CAUSE_DEADLINE)
    stale = dict(result=RES_STALE, path=1, terms=0, cause=CAUSE_DEADLINE, ratio=0x1234, e_out=0)
    env.send_record(0, 0, 3, stale)
    env.model.record(0, 0, 3, stale)
    await env.cycles(200)
    await env.strobe(7)
    assert int(dut.bank_sel_o.value) & 1 == 0, "an aborted job never flips"
    env.ram.aw_channel.set_pause_generator(stall_pattern(env.rng, 0.2))
    await end_job(env, 0, 0, CAUSE_DEADLINE)
    assert int(dut.bank_sel_o.value) == 1 << other, "only the other carrier flipped"
    await end_job(env, other, 1, CAUSE_NONE, 7)
    await env.wait_for(env.idle_all, "idle")
    env.check_memory()


@cocotb.test()
async def test_flip_against_deadline(dut):
    """Strobes just before and at the deadline, a late strobe, no strobe and a wrapped deadline."""
    env = Env(dut, seed=37, busy=0.1)
    await env.start()
    sel = 0

    async def finished_job(deadline_in):
        job = new_job(env, 0, 0, 1, deadline_in)
        await run_job(env, 0, 0, [0], sel)
        await env.wait_for(lambda: int(dut.commit_pending_o.value) & 1, "commit pending")
        return job

    # strobe one cycle before the deadline
    job = await finished_job(3000)
    strobe_time = await env.strobe(41, at_time=job.deadline - 1)
    assert strobe_time == job.deadline - 1
    await end_job(env, 0, 1, CAUSE_NONE, 41)
    sel ^= 1
    assert int(dut.bank_sel_o.value) & 1 == sel

    # strobe in the cycle TIME reaches the deadline, then a late one
    job = await finished_job(3000)
    strobe_time = await env.strobe(42, at_time=job.deadline)
    assert strobe_time == job.deadline
    await env.cycles(5)
    await env.strobe(43)
    await env.cycles(5)
    assert int(dut.bank_sel_o.value) & 1 == sel, "no flip at or after the deadline"
    assert not [e for e in env.end_log if e["car"] == 0 and e["slot"] in (42, 43)]
    job.aborted = 1
    job.cause = CAUSE_DEADLINE
    env.apply()
    await end_job(env, 0, 0, CAUSE_DEADLINE)

    # no strobe at all
    job = await finished_job(2000)
    await env.cycles(2500)
    assert int(dut.commit_pending_o.value) & 1
    assert int(dut.bank_sel_o.value) & 1 == sel
    job.aborted = 1
    job.cause = CAUSE_DEADLINE
    env.apply()
    await end_job(env, 0, 0, CAUSE_DEADLINE)

    # a strobe before the job has finished does not flip it
    job = new_job(env, 0, 0, 2, 100000)
    await run_job(env, 0, 0, [0], sel)
    await env.wait_for(lambda: len(env.results_for(0, 0)) >= 4, "first record")
    await env.strobe(44)
    await env.cycles(3)
    assert int(dut.bank_sel_o.value) & 1 == sel
    await run_job(env, 0, 0, [1], sel)
    await env.wait_for(lambda: int(dut.commit_pending_o.value) & 1, "commit pending")
    await env.strobe(45)
    await end_job(env, 0, 1, CAUSE_NONE, 45)
    sel ^= 1

    # a deadline more than 2^31 cycles ahead reads as passed
    job = await finished_job(0x80100000)
    await env.strobe(46)
    await env.cycles(3)
    assert int(dut.bank_sel_o.value) & 1 == sel
    job.aborted = 1
    job.cause = CAUSE_DEADLINE
    env.apply()
    await end_job(env, 0, 0, CAUSE_DEADLINE)
    flips = [f for f in env.flip_log if f[1] & 1]
    assert len(flips) == 2 and all(f[2] for f in flips)
    await env.wait_for(env.idle_all, "idle")
    env.check_memory()


@cocotb.test()
async def test_window_drop(dut):
    """Bursts and records outside the current window are not issued and set the window error."""
    env = Env(dut, seed=41, busy=0.2)
    await env.start()
    nsub = PAGE // env.sub_bytes + 2
    job = new_job(env, 0, 0, nsub)
    # The current window ends after the first weight page of bank 1, so the last two
    # subbands and every record fall outside it.
    env.cfg_window[0] = (job.win_base, (job.bank1 + BANK_W_OFFSET + PAGE) // PAGE)
    env.apply()
    await run_job(env, 0, 0, list(range(nsub)), 0)
    await env.wait_for(lambda: int(dut.commit_pending_o.value) & 1, "commit pending")
    assert env.model.window_errors[0] > 0
    await env.strobe(9)
    await end_job(env, 0, 1, CAUSE_NONE, 9)
    await env.wait_for(env.idle_all, "idle")
    env.check_memory()


@cocotb.test()
async def test_page_halves(dut):
    """Weight and record addresses whose page sums carry from the lower into the upper page half."""
    env = Env(dut, seed=43, busy=0.2)
    await env.start()
    nsub = 6
    half = 1 << 14  # pages
    job = new_job(env, 0, 0, nsub)
    # The written bank starts two pages below a page half, so the weights of the later
    # subbands land past it, and the records straddle the next half three and three.
    job.bank1 = (half - 2) * PAGE
    job.bank0 = 2 * half * PAGE
    job.stat_base = 3 * half * PAGE - 3 * 16
    job.win_base = half - 2
    job.win_limit = 3 * half + 1
    env.cfg_window[0] = (job.win_base, job.win_limit)
    env.extra_regions.append((job.win_base * PAGE, job.win_limit * PAGE, 0))
    env.apply()
    await run_job(env, 0, 0, list(range(nsub)), 0)
    await env.wait_for(lambda: int(dut.commit_pending_o.value) & 1, "commit pending")
    await env.strobe(12)
    await end_job(env, 0, 1, CAUSE_NONE, 12)
    await env.wait_for(env.idle_all, "idle")
    pages = {addr // PAGE for addr, _ in env.model.writes}
    assert {half - 1, half, 3 * half - 1, 3 * half} <= pages, f"pages written {sorted(pages)}"
    assert not env.model.window_errors, f"window errors {env.model.window_errors}"
    env.check_memory()


@cocotb.test()
async def test_bus_error_and_quiet(dut):
    """An error response stops the flip until the abort, and quiet follows a window commit."""
    env = Env(dut, seed=53, busy=0.2)
    await env.start()
    env.ram.b_channel.set_pause_generator(stall_pattern(env.rng, 0.9))
    job = new_job(env, 0, 0, 2)
    bank_w = job.bank1 + BANK_W_OFFSET + env.sub_bytes
    env.ram.error_ranges.append((bank_w, bank_w + 1))
    await run_job(env, 0, 0, [0, 1], 0)
    await env.wait_for(lambda: int(dut.m_axi_awvalid.value) == 1, "first write")
    await env.cycles(30)
    dut.win_commit_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.win_commit_i.value = 0
    await ReadOnly()
    assert int(dut.quiet_o.value) & 1 == 0, "writes issued before the commit are outstanding"
    await env.wait_for(lambda: len(env.results_for(0, 0)) == 2, "both records")
    await env.wait_for(lambda: int(dut.quiet_o.value) & 1, "quiet")
    await env.wait_for(lambda: env.err_bus.get(0, 0) >= 1, "bus error")
    await env.cycles(20)
    assert int(dut.commit_pending_o.value) & 1 == 0, "a job with an error response never commits"
    await env.strobe(12)
    await env.cycles(3)
    assert int(dut.bank_sel_o.value) == 0
    job.aborted = 1
    job.cause = CAUSE_BUS
    env.apply()
    await end_job(env, 0, 0, CAUSE_BUS)
    assert env.err_bus == {0: 1}
    env.ram.error_ranges.clear()
    # the beat that got the error response is not in memory
    for offset in range(env.beat_bytes):
        env.model.bytes.pop(bank_w + offset, None)
    assert env.ram.read(bank_w, env.beat_bytes) == bytes(env.beat_bytes)
    env.ram.b_channel.set_pause_generator(stall_pattern(env.rng, 0.2))
    await env.wait_for(env.idle_all, "idle")
    env.check_memory()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with writes in flight, then a whole job from the first cycle after reset."""
    env = Env(dut, seed=67, busy=0.3)
    await env.start()
    for car in range(env.num_car):
        new_job(env, car, 0, 2)
        await run_job(env, car, 0, [0, 1], 0)
    await env.wait_for(lambda: len(env.res_log) >= 1, "traffic")
    await env.cycles(17)
    dut.rst_ni.value = 0
    env.stop_drivers()
    for _ in range(4):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        env.check_reset_outputs()
    await RisingEdge(dut.clk_i)
    # Memory keeps what landed before the reset. The job below rewrites the same places
    # with new random data, so the comparison still sees only post-reset writes.
    env.model = Model(env)
    env.aw_log.clear()
    env.res_log.clear()
    env.end_log.clear()
    env.err_window.clear()
    env.flip_log.clear()
    env.consumed = [0] * env.num_car
    env.start_drivers()
    for car in range(env.num_car):
        env.jobs[car][0] = None
    new_job(env, 0, 0, 1)
    stale_job = new_job(env, 1, 0, 1)
    stale_job.aborted = 1
    stale_job.cause = CAUSE_DISABLE
    env.apply()
    # The record is offered in reset and stays offered through the first cycle after it.
    stale = dict(result=RES_STALE, path=0, terms=2, cause=CAUSE_DISABLE, ratio=0x0800, e_out=3)
    env.send_record(1, 0, 0, stale)
    env.model.record(1, 0, 0, stale)
    await run_job(env, 0, 0, [0], 0)
    await env.cycles(3)
    dut.rst_ni.value = 1
    await env.wait_for(lambda: int(dut.commit_pending_o.value) & 1, "commit pending")
    await env.strobe(3)
    await end_job(env, 0, 1, CAUSE_NONE, 3)
    await end_job(env, 1, 0, CAUSE_DISABLE)
    await env.wait_for(env.idle_all, "idle")
    env.check_memory()
