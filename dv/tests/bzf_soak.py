import bisect
import logging
import os
from dataclasses import dataclass, field, replace

import cocotb
import numpy as np
from cocotb.triggers import First, RisingEdge, Timer

import bzf_jobs as jobs
from bzf_env import CarrierPlan, Job, long_stalls, random_pauses
from bzf_families import flip_cycles
from bzf_series_probe import write_case
from env.scoreboard import ACCURACY_MARGIN, POWER_TOLERANCE
from model import channels, engine, numerics as nm, regmap as rm
from model.build import EXP_BLOCK, MAX_SUBBANDS, PAGE, RECORD_BYTES

CLOCK_PS = 2500
JOB_SLOTS = 2
MEMORY_SLOTS = 8              # H blocks of 72 pages below the banks at page 600
WINDOW_JOB_PAGE = 900         # H of the window-cut job, above the records
RECORD_PAGE = 820
EXACT_CYCLES = 3000           # the exact path's per-subband latency, the longest per-subband figure
FAR_DEADLINE = 1 << 30
ONE_MS = 400_000
STROBE_GAPS = (300, 3000)
POLL = 1500
INTAKE_LIMIT = 2000
ENDED = (engine.STATE_COMMITTED, engine.STATE_STALE)
FINISH_SLACK = jobs.FINISH_SLACK
TERM_BANDS = ((0.02, 0.2), (0.3, 0.45), (0.55, 0.7))
GRAM_CONDITION_LIMIT = 1e6

# Kinds of job
CLEAN = "clean"
REJECT = "reject"
READ_ERROR = "read error"
RECORD_ERROR = "record error"
WEIGHT_ERROR = "weight error"
DEADLINE = "deadline"
WINDOW_CUT = "window cut"

# Abort causes each kind may end with, besides disable after a CTRL write
CAUSES = {CLEAN: (), READ_ERROR: (engine.CAUSE_BUS,), RECORD_ERROR: (engine.CAUSE_BUS,),
          WEIGHT_ERROR: (engine.CAUSE_BUS,), DEADLINE: (engine.CAUSE_DEADLINE,),
          WINDOW_CUT: (engine.CAUSE_WINDOW,)}
MAY_COMMIT = (CLEAN, DEADLINE, WINDOW_CUT)
ERROR_BITS = {engine.CAUSE_DEADLINE: rm.ERROR_DEADLINE, engine.CAUSE_WINDOW: rm.ERROR_WINDOW,
              engine.CAUSE_BUS: rm.ERROR_BUS}


@dataclass
class SoakJob(Job):
    kind: str = CLEAN
    memory_slot: int = 0
    pointer: int = 0
    submitted: int = 0
    disabled: bool = False
    bad_page: int = None
    state: int = None
    cause: int = None
    ended: int = None
    order: int = 0
    cut: tuple = None
    slot: int = None


@dataclass
class Mix:
    """Probabilities of the job kinds, and the job sizes."""
    faults: dict = field(default_factory=dict)
    sizes: tuple = (1, 6)
    large_size: float = 0.05
    disable: float = 0.0
    clean_deadline: int = FAR_DEADLINE
    sigma2: float = 0.2
    thresholds: float = 0.3


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & 0x80000000 else value


class CarrierState:
    def __init__(self, index):
        self.index = index
        self.live = []
        self.free = list(range(MEMORY_SLOTS))
        self.committed = []
        self.ended = []
        self.kinds = set()
        self.rejected = 0
        self.causes = set()
        self.busy = False
        self.disabling = False
        self.disables = 0


class TrafficMonitor:
    """Counts writes per status record and checks that every burst belongs to a live job.

    Write data is matched to its AW burst lazily, because the bus monitor logs the AW in
    a coroutine of its own that may wake after ours in the same cycle.
    """

    def __init__(self, env, soak):
        self.env = env
        self.soak = soak
        self.clear()
        cocotb.start_soon(self._write_data())

    def clear(self):
        self.reads_seen = 0
        self.writes_seen = 0
        self.beats = []
        self.beat_in_burst = 0
        self.record_writes = {}

    async def _write_data(self):
        dut = self.env.dut
        clock = RisingEdge(dut.clk_i)
        rise = RisingEdge(dut.m_axi_wvalid)
        while True:
            if not dut.m_axi_wvalid.value == 1:
                await rise
            await clock
            if not self.env.out_of_reset or not dut.m_axi_wvalid.value == 1:
                continue
            if dut.m_axi_wready.value == 1:
                self.beats.append(int(dut.m_axi_wstrb.value))
                self.match_writes()

    def match_writes(self):
        env = self.env
        beat_bytes = env.data_width // 8
        aw_log = env.aw_log
        while self.beats and self.writes_seen < len(aw_log):
            cycle, address, length = aw_log[self.writes_seen]
            strobe = self.beats.pop(0)
            beat_address = address + self.beat_in_burst * beat_bytes
            self.beat_in_burst += 1
            if self.beat_in_burst > length:
                self.beat_in_burst = 0
                self.writes_seen += 1
            for offset in range(0, beat_bytes, RECORD_BYTES):
                if strobe >> offset & 0xFFFF:
                    self.written(cycle, beat_address + offset)

    def written(self, cycle, address):
        owner = self.soak.record_owner(address)
        if owner is not None:
            self.record_writes[address] = self.record_writes.get(address, 0) + 1
            return
        if not self.soak.in_bank(address):
            self.env.error(f"cycle {cycle}: write {address:#x} lies in no live job's records and no bank")

    def match_reads(self):
        env = self.env
        beat_bytes = env.data_width // 8
        ar_log = env.ar_log
        while self.reads_seen < len(ar_log):
            cycle, address, length = ar_log[self.reads_seen]
            self.reads_seen += 1
            if not self.soak.read_owner(address, address + (length + 1) * beat_bytes):
                env.error(f"cycle {cycle}: read {address:#x} len {length} belongs to no live job")

    def forget(self, job):
        for index in range(job.cfg.num_sub):
            self.record_writes.pop(job.desc.stat_base + RECORD_BYTES * index, None)

    def record_count(self, job, index):
        return self.record_writes.get(job.desc.stat_base + RECORD_BYTES * index, 0)


class Soak:
    """Random traffic on every carrier, with the end of every job checked against the model."""

    def __init__(self, env, seed, mix, shares=(0, 255), fault_carriers=None):
        self.env = env
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.mix = mix
        self.shares = shares
        self.fault_carriers = set(range(env.carriers) if fault_carriers is None else fault_carriers)
        self.carriers = [CarrierState(c) for c in range(env.carriers)]
        self.plans = [CarrierPlan(c, env.build) for c in range(env.carriers)]
        self.monitor = TrafficMonitor(env, self)
        env.check(env.series_probe is not None, "no probe at the series unit")
        self.tasks = []
        self.submitting = False
        self.tag_count = 0
        self.order = 0
        self.counts = {}
        self.weights_checked = 0
        self.subbands_ended = 0
        self.series_checked = 0
        self.accuracy_misses = []
        self.probe_checked = 0
        self.probe_misses = []
        self.case_dir = os.environ.get("SERIES_CASE_DIR")

    # ADDRESS OWNERSHIP

    def live_jobs(self):
        for state in self.carriers:
            yield from state.live

    def record_owner(self, address):
        for job in self.live_jobs():
            if job.kind == REJECT:
                continue
            base = job.desc.stat_base
            if base <= address < base + RECORD_BYTES * job.cfg.num_sub:
                return job
        return None

    def in_bank(self, address):
        size = PAGE + MAX_SUBBANDS * self.env.build.subband_bytes
        return any(bank <= address < bank + size for plan in self.plans for bank in plan.banks)

    def read_owner(self, low, high):
        subband_bytes = self.env.build.subband_bytes
        for job in self.live_jobs():
            if job.kind == REJECT:
                continue
            h_base = job.desc.h_base
            if h_base <= low and high <= h_base + job.cfg.num_sub * subband_bytes:
                return job
            if job.desc.exp_base <= low and high <= job.desc.exp_base + EXP_BLOCK:
                return job
        return None

    # SET-UP

    async def setup(self):
        env = self.env
        # The memory model warns at every refused beat of a bad page
        logging.getLogger(f"cocotb.{env.dut._name}.m_axi").setLevel(logging.ERROR)
        await env.write_ok(rm.IRQ_ENABLE, rm.irq_mask(env.carriers))
        for c, plan in enumerate(self.plans):
            cfg = jobs.job_config(env, c, 1)
            await jobs.prepare_carrier(env, c, cfg, shares=self.random_shares())
            await env.enable(c)

    def random_shares(self):
        low, high = self.shares
        pick = lambda: int(self.rng.integers(low, high + 1)) if self.rng.random() > 0.15 else low
        return pick(), pick()

    def backpressure(self, on):
        ram = self.env.ram
        channels_of = (ram.read_if.ar_channel, ram.read_if.r_channel, ram.write_if.aw_channel,
                       ram.write_if.w_channel, ram.write_if.b_channel)
        if not on:
            # A generator stopped in mid-pause leaves its channel paused
            for channel in channels_of:
                channel.set_pause_generator(None)
                channel.pause = False
            return
        seed = int(self.rng.integers(1 << 30))
        ram.read_if.ar_channel.set_pause_generator(random_pauses(seed, 0.2))
        ram.read_if.r_channel.set_pause_generator(long_stalls(seed + 1, 0.01, 50, 400))
        ram.write_if.aw_channel.set_pause_generator(long_stalls(seed + 2, 0.02, 50, 300))
        ram.write_if.w_channel.set_pause_generator(random_pauses(seed + 3, 0.3))
        ram.write_if.b_channel.set_pause_generator(long_stalls(seed + 4, 0.01, 100, 600))

    def start(self):
        self.submitting = True
        self.tasks = [cocotb.start_soon(self._strobes()), cocotb.start_soon(self._events())]
        self.tasks += [cocotb.start_soon(self._driver(c)) for c in range(self.env.carriers)]

    def stop(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []

    def forget_all(self):
        """After a reset every job is gone, with its bad pages."""
        self.env.memory.bad_pages.clear()
        self.monitor.clear()
        for state in self.carriers:
            for job in state.live:
                self.monitor.forget(job)
            self.carriers[state.index] = CarrierState(state.index)

    # STIMULUS

    async def _strobes(self):
        env = self.env
        while True:
            await env.strobe_at(env.cycle + int(self.rng.integers(*STROBE_GAPS)))

    async def change_shares(self, count, gap):
        for _ in range(count):
            await self.env.cycles(int(self.rng.integers(*gap)))
            c = int(self.rng.integers(self.env.carriers))
            shares = self.random_shares()
            await self.env.write_ok(rm.carrier(c, rm.SHARES), shares[0] | shares[1] << 8)
            self.count("share change")

    def count(self, what):
        self.counts[what] = self.counts.get(what, 0) + 1

    def pick_kind(self, c):
        if c not in self.fault_carriers:
            return CLEAN
        draw = self.rng.random()
        for kind, probability in self.mix.faults.items():
            if draw < probability:
                return kind
            draw -= probability
        return CLEAN

    def subbands(self, count):
        build = self.env.build
        result = []
        for _ in range(count):
            family = int(self.rng.integers(6))
            if family < 2:
                result.append(channels.with_ratio(build, self.rng, *TERM_BANDS[int(self.rng.integers(3))]))
            else:
                generator = (channels.rayleigh, channels.correlated, channels.line_of_sight,
                             channels.rank_deficient)[family - 2]
                result.append(channels.quantize(generator(build, self.rng)))
        return result

    def config(self, c, num_sub):
        rng = self.rng
        changes = {}
        if rng.random() < self.mix.thresholds:
            changes["thresholds"] = jobs.series_thresholds(*sorted(rng.uniform(0.05, 0.9, 3)))
        if rng.random() < self.mix.sigma2:
            changes["sigma2"] = (int(rng.integers(1, 1 << 16)), int(rng.integers(-8, 4)))
        if rng.random() < 0.3:
            changes["target"] = (int(rng.integers(1, 1 << 16)), int(rng.integers(-20, 4)))
        return jobs.job_config(self.env, c, num_sub, **changes)

    async def _driver(self, c):
        env = self.env
        state = self.carriers[c]
        while True:
            await env.cycles(int(self.rng.integers(40, 600)))
            if not self.submitting or state.busy or len(state.live) >= JOB_SLOTS:
                continue
            kind = self.pick_kind(c)
            if kind in (WINDOW_CUT, WEIGHT_ERROR):
                state.busy = True
                while state.live:
                    await env.cycles(100)
                await self.exclusive_job(c, kind)
                state.busy = False
                continue
            await self.submit(c, kind)
            if self.rng.random() < self.mix.disable and state.live:
                state.busy = True
                await env.cycles(int(self.rng.integers(0, 3000)))
                await self.disable(c)
                state.busy = False

    def new_tag(self, c):
        self.tag_count += 1
        return 0x50000000 | c << 24 | self.tag_count

    async def submit(self, c, kind, num_sub=None, h_page=None):
        env = self.env
        rng = self.rng
        state = self.carriers[c]
        plan = self.plans[c]
        if num_sub is None:
            num_sub = int(rng.integers(self.mix.sizes[0], self.mix.sizes[1] + 1))
            if rng.random() < self.mix.large_size:
                num_sub = int(rng.integers(8, 17))
        cfg = self.config(c, num_sub)
        memory_slot = state.free.pop(0)
        deadline = env.cycle + self.mix.clean_deadline
        if kind == DEADLINE:
            deadline = env.cycle + int(rng.integers(300, 15_000))
        desc = plan.descriptor(memory_slot, deadline & 0xFFFFFFFF, self.new_tag(c))
        if h_page is not None:
            desc.h_base = (plan.base_page + h_page) * PAGE
        job = SoakJob(carrier=c, desc=desc, cfg=cfg, kind=kind, memory_slot=memory_slot)
        if kind == REJECT:
            self.break_descriptor(job)
            assert engine.validate(env.build, desc, job.cfg), "the broken descriptor passes validation"
        else:
            assert not engine.validate(env.build, desc, cfg), f"descriptor rejected: {engine.validate(env.build, desc, cfg)}"
            subbands = self.subbands(num_sub)
            env.load_subbands(desc, subbands)
            env.memory.write(desc.stat_base, bytes(RECORD_BYTES * num_sub))
            job.expect = [engine.expect_subband(index, *subband, cfg) for index, subband in enumerate(subbands)]
            env.scoreboard.expect(job)
        if kind == READ_ERROR:
            sub = int(rng.integers(num_sub))
            job.bad_page = engine.h_address(env.build, desc, sub) // PAGE
        elif kind == RECORD_ERROR:
            job.bad_page = desc.stat_base // PAGE
        elif kind == WEIGHT_ERROR:
            # Alone on its carrier, so the bank it writes is the one not selected now
            bank = plan.banks[1 - (int(env.dut.bank_sel_o.value) >> c & 1)]
            job.bad_page = engine.weight_address(env.build, bank, int(rng.integers(num_sub))) // PAGE
        if job.bad_page is not None:
            env.memory.bad_pages.add(job.bad_page)
        await env.configure(c, job.cfg)
        job.pointer = await env.read_ok(rm.carrier(c, rm.RING_TAIL))
        job.submitted = env.cycle
        self.order += 1
        job.order = self.order
        state.live.append(job)
        state.kinds.add(kind)
        self.count(kind)
        await env.submit(c, desc)
        env.log.info("cycle %d: carrier %d job %#x (%s) of %d subbands handed over, deadline %d", env.cycle, c,
                     desc.tag, kind, job.cfg.num_sub, desc.deadline)
        await self.wait_intake(c, job)
        return job

    def break_descriptor(self, job):
        """A descriptor that intake rejects, by one rule of the specification's validation list."""
        plan = self.plans[job.carrier]
        desc = job.desc
        rule = int(self.rng.integers(7))
        if rule == 0:
            job.cfg.num_sub = int(self.rng.choice([0, 70, 127]))
        elif rule == 1:
            desc.h_base += 0x80
        elif rule == 2:
            desc.exp_base += 64
        elif rule == 3:
            desc.stat_base += 8
        elif rule == 4:
            desc.h_base = (plan.window[0] - 1) * PAGE
        elif rule == 5:
            desc.exp_base = plan.window[1] * PAGE
        else:
            desc.stat_base = plan.banks[int(self.rng.integers(2))] + PAGE
        job.expect = []

    async def wait_intake(self, c, job):
        """Holds the next register writes until the descriptor is taken, so that it copies its own."""
        env = self.env
        start = env.cycle
        while True:
            head = await env.read_ok(rm.carrier(c, rm.RING_HEAD))
            if (head - job.pointer) & engine.POINTER_MASK in range(1, engine.RING_ENTRIES + 1):
                return True
            if not job in self.carriers[c].live:
                return False
            if env.cycle - start > INTAKE_LIMIT:
                env.error(f"carrier {c}: descriptor {job.desc.tag:#x} not taken within {INTAKE_LIMIT} cycles"
                          f" with a free job slot")
                return False
            await env.cycles(16)

    async def exclusive_job(self, c, kind):
        """A window cut or a weight write error, alone on its carrier so that no other job meets it."""
        env = self.env
        rng = self.rng
        plan = self.plans[c]
        if kind == WEIGHT_ERROR:
            job = await self.submit(c, kind, num_sub=int(rng.integers(2, 7)))
        else:
            per_page = max(1, PAGE // env.build.subband_bytes)
            num_sub = int(rng.integers(3 * per_page, 6 * per_page + 1))
            job = await self.submit(c, kind, num_sub=num_sub, h_page=WINDOW_JOB_PAGE)
            pages = -(-num_sub * env.build.subband_bytes // PAGE)
            limit = plan.base_page + WINDOW_JOB_PAGE + int(rng.integers(1, pages))
            await env.cycles(int(rng.integers(0, 400)))
            await env.write_ok(rm.carrier(c, rm.WIN_LIMIT), limit)
            await env.write_ok(rm.carrier(c, rm.WIN_COMMIT), 1)
            job.cut = (limit * PAGE, env.cycle)
            env.log.info("cycle %d: carrier %d window cut to page %#x", env.cycle, c, limit)
        while job in self.carriers[c].live:
            await env.cycles(200)
        if kind == WINDOW_CUT:
            await env.write_ok(rm.carrier(c, rm.WIN_LIMIT), plan.window[1])
            await env.write_ok(rm.carrier(c, rm.WIN_COMMIT), 1)

    async def disable(self, c):
        """Clears the enable with jobs in flight, waits for idle and enables the carrier again."""
        env = self.env
        state = self.carriers[c]
        state.disabling = True
        for job in state.live:
            job.disabled = True
        tail = await env.read_ok(rm.carrier(c, rm.RING_TAIL))
        await env.enable(c, False)
        env.log.info("cycle %d: carrier %d enable cleared", env.cycle, c)
        self.count("disable")
        state.disables += 1
        bound = self.drain_bound(state.live)
        start = env.cycle
        while True:
            status = await env.read_ok(rm.carrier(c, rm.STATUS))
            if status & rm.STATUS_IDLE and not status & (rm.STATUS_BUSY | rm.STATUS_ENABLED):
                break
            if env.cycle - start > bound:
                await env.dump_carrier(c, f"hang: not idle {bound} cycles after the enable was cleared")
                raise AssertionError(f"carrier {c} hangs after disable")
            await env.cycles(64)
        head = await env.read_ok(rm.carrier(c, rm.RING_HEAD))
        env.check(head == tail, f"carrier {c}: head {head} tail {tail} after disable")
        # A broken descriptor may have been rejected or dropped, which ERROR tells apart only in sum
        for job in [job for job in state.live if job.kind == REJECT]:
            self.release(job)
        await self.process(c)
        for job in list(state.live):
            # Never taken, so dropped without results
            writes = sum(self.monitor.record_count(job, index) for index in range(job.cfg.num_sub))
            env.check(writes == 0, f"carrier {c}: dropped descriptor {job.desc.tag:#x} wrote {writes} records")
            self.count("dropped")
            env.log.info("carrier %d job %#x (%s) dropped", c, job.desc.tag, job.kind)
            self.release(job)
        state.disabling = False
        await env.enable(c)

    # JOB ENDS

    async def _events(self):
        env = self.env
        dut = env.dut
        while True:
            if not dut.irq_o.value == 1:
                await First(RisingEdge(dut.irq_o), Timer(POLL * CLOCK_PS, unit="ps"))
            status = await env.read_ok(rm.IRQ_STATUS)
            if status:
                await env.write_ok(rm.IRQ_STATUS, status)
            for c in range(env.carriers):
                if self.carriers[c].live:
                    await self.process(c)

    async def process(self, c):
        env = self.env
        state = self.carriers[c]
        self.monitor.match_reads()
        self.monitor.match_writes()
        ended = []
        for slot in range(JOB_SLOTS):
            tag = await env.read_ok(rm.job_word(c, slot, rm.JOB_TAG))
            job = next((job for job in state.live if job.desc.tag == tag and job.kind != REJECT), None)
            if job is None:
                continue
            summary, tag_again, words = await env.job_record(c, slot)
            if tag_again == tag and summary.state in ENDED:
                job.slot = slot
                ended.append((job, summary, words))
        for job, summary, words in sorted(ended, key=lambda item: item[0].order):
            if job in state.live:
                self.end_job(job, summary, words)
        if not state.disabling and any(job.kind == REJECT for job in state.live):
            head = await env.read_ok(rm.carrier(c, rm.RING_HEAD))
            for job in list(state.live):
                if job.kind == REJECT and (head - job.pointer) & engine.POINTER_MASK in range(1, 5):
                    state.rejected += 1
                    self.count("rejected")
                    self.release(job)

    def end_job(self, job, summary, words):
        env = self.env
        state = self.carriers[job.carrier]
        label = f"carrier {job.carrier} job {job.desc.tag:#x} ({job.kind}): "
        job.state = summary.state
        job.cause = summary.cause
        job.ended = env.cycle
        env.log.info("cycle %d: %sstate %d cause %d, %d subbands in memory slot %d, submitted in cycle %d, sigma2 %s"
                     " target %s", env.cycle, label, job.state, job.cause, job.cfg.num_sub, job.memory_slot, job.submitted,
                     job.cfg.sigma2, job.cfg.target)
        self.subbands_ended += job.cfg.num_sub
        self.monitor.match_writes()
        if summary.state == engine.STATE_COMMITTED:
            env.check(job.kind in MAY_COMMIT, f"{label}committed")
            env.check(summary.cause == engine.CAUSE_NONE, f"{label}committed with cause {summary.cause}")
            state.committed.append(job)
            self.count("committed")
        else:
            allowed = CAUSES[job.kind] + ((engine.CAUSE_DISABLE,) if job.disabled else ())
            env.check(summary.cause in allowed, f"{label}stale with cause {summary.cause}, allowed {allowed}")
            state.causes.add(summary.cause)
            self.count(f"stale cause {summary.cause}")
        state.ended.append(job)
        self.check_slot(job, summary, words, label)
        self.check_records(job, label)
        if summary.state == engine.STATE_COMMITTED:
            self.check_weights(job, label)
        if job.cut is not None:
            self.check_cut(job, label)
        self.release(job)

    def check_slot(self, job, summary, words, label):
        env = self.env
        num_sub = job.cfg.num_sub
        env.check(summary.reserved == 0, f"{label}summary reserved bits set")
        env.check(summary.with_result == num_sub, f"{label}{summary.with_result} of {num_sub} subbands have a result")
        results = engine.decode_results(words, num_sub)
        env.check(all(results), f"{label}RESULT {results} has subbands without a result")
        env.check(not any(engine.decode_results(words, 80)[num_sub:]), f"{label}RESULT bits set past NUM_SUB")
        failing = [index for index, result in enumerate(results) if result in (nm.RESULT_SINGULAR, nm.RESULT_STALE)]
        env.check(summary.first_failing == (failing[0] if failing else 0),
                  f"{label}first failing subband {summary.first_failing}, results {results}")
        if job.kind == RECORD_ERROR:
            return
        for index, result in enumerate(results):
            record = env.record(job.desc, index)
            env.check(record.result == result, f"{label}subband {index}: RESULT {result}, record {record.result}")

    def check_records(self, job, label):
        """One record write per subband; the model's result, or stale with the job's cause."""
        env = self.env
        for index in range(job.cfg.num_sub):
            writes = self.monitor.record_count(job, index)
            env.check(writes == 1, f"{label}subband {index}: {writes} record writes")
        if job.kind == RECORD_ERROR:
            return
        for expect in job.expect:
            record = env.scoreboard.record(job, expect.index)
            where = f"{label}subband {expect.index}"
            if record.result == nm.RESULT_STALE and job.state == engine.STATE_STALE:
                env.check(not record.tail, f"{where}: stale record with the tail flag")
                env.scoreboard.check_stale_record(record, job, expect, job.cause, where)
                continue
            for text in engine.check_record(record, expect, job.cfg, job.desc.tag):
                env.error(f"{where} record: {text}")

    def check_series_inverse(self, job, label):
        """The series inverse at the series unit's output against the float64 inverse of A, and every
        column of it within its hard limit."""
        env = self.env
        for expect in job.expect:
            if expect.sub.path != nm.PATH_SERIES or env.record(job.desc, expect.index).result != nm.RESULT_WEIGHTS:
                continue
            where = f"{label}subband {expect.index}"
            result = env.scoreboard.series_result(job, expect, where)
            if result is None:
                continue
            env.scoreboard.check_series_limit(job, expect, where)
            sub = expect.sub
            accuracy = nm.probe_accuracy(sub, result.columns)
            bound = nm.truncation_bound(sub.ratio_float, sub.terms) + ACCURACY_MARGIN
            self.probe_checked += 1
            expect.probe_accuracy = accuracy
            if not accuracy <= bound:
                self.probe_misses.append(f"{label}subband {expect.index} r {sub.ratio_float:.4f} N {sub.terms}"
                                         f" error {accuracy:.2e} bound {bound:.2e}")
                env.log.info("%ssubband %d misses the series figure at the series unit: %s", label, expect.index,
                             self.probe_misses[-1])
                self.write_case(job, expect, label, dict(series_unit=accuracy, bound=bound))

    def write_case(self, job, expect, label, figures):
        if self.case_dir is None:
            return
        name = f"soak_{self.env.build.name}_{self.seed}_{job.desc.tag:08x}_{expect.index}.json"
        write_case(os.path.join(self.case_dir, name), self.env.build, expect.sub, job.cfg,
                   f"test_soak {self.env.build.name}, soak seed {self.seed}, {label}subband {expect.index}", figures)

    def check_weights(self, job, label):
        env = self.env
        state = self.carriers[job.carrier]
        self.check_series_inverse(job, label)
        job.bank = len(state.committed) % 2
        if (int(env.dut.bank_sel_o.value) >> job.carrier & 1) != job.bank:
            # A later job of the carrier has flipped already, so these weights may be overwritten
            self.count("weights not checked")
            return
        # Above the Gram condition limit the recovery through (H0 H0^H)^-1 bounds nothing, so such
        # subbands (rank-deficient channels that sigma^2 made regular) are held below without it.
        # The figure holds on 99% of the series subbands of the whole run, so misses are counted
        # here and judged at the end.
        base = job.cfg.banks[job.bank]
        own_checks = []
        for expect in job.expect:
            if expect.sub.path != nm.PATH_SERIES or env.record(job.desc, expect.index).result != nm.RESULT_WEIGHTS:
                continue
            condition = nm.gram_condition(expect.sub.h0)
            if condition > GRAM_CONDITION_LIMIT:
                own_checks.append(expect)
                self.count("series subbands without a Gram inverse")
                continue
            w_re, w_im = engine.read_weights(env.build, env.memory, base, expect.index)
            w = nm.weights_value(w_re, w_im, job.cfg.e_out)
            accuracy = nm.series_accuracy(expect.sub, w, job.cfg.power)
            rounding = nm.output_rounding_bound(expect.sub, job.cfg.power, job.cfg.e_out, w_re, w_im)
            bound = nm.truncation_bound(expect.sub.ratio_float, expect.sub.terms) + ACCURACY_MARGIN + rounding
            self.series_checked += 1
            if accuracy > bound:
                # The model's own weights, rounded to the output format, tell a rounding limit from a fault
                ideal = nm.weights_value(*nm.quantize_weights(nm.series_weights(expect.sub, job.cfg.power),
                                                              job.cfg.e_out), job.cfg.e_out)
                ideal_accuracy = nm.series_accuracy(expect.sub, ideal, job.cfg.power)
                own_checks.append(expect)
                self.write_case(job, expect, label, dict(ports=accuracy, model_ports=ideal_accuracy, bound=bound,
                                                         output_rounding=rounding,
                                                         series_unit=getattr(expect, "probe_accuracy", np.nan)))
                self.accuracy_misses.append(f"{label}subband {expect.index} {accuracy:.2e} > {bound:.2e}"
                                            f" (output rounding {rounding:.2e} of the bound,"
                                            f" r {expect.sub.ratio_float:.4f}, Gram condition {condition:.0f},"
                                            f" sigma2 {job.cfg.sigma2}, the model's rounded weights"
                                            f" {ideal_accuracy:.2e})")
                env.log.info("%ssubband %d misses the series figure: %s", label, expect.index,
                             self.accuracy_misses[-1])
        checked = replace(job, expect=[expect for expect in job.expect if expect not in own_checks])
        env.scoreboard.check_weights(checked, label)
        exponents = env.memory.read(base, 128)
        for expect in own_checks:
            w_re, w_im = engine.read_weights(env.build, env.memory, base, expect.index)
            env.scoreboard.check_series(job, expect, w_re, w_im, f"{label}subband {expect.index}")
            w = nm.weights_value(w_re, w_im, job.cfg.e_out)
            error = nm.column_power_error(w, job.cfg.power)
            env.check(error <= POWER_TOLERANCE, f"{label}subband {expect.index}: layer power off by {error:.2e}")
            env.check(nm.signed8(exponents[expect.index]) == job.cfg.e_out,
                      f"{label}subband {expect.index}: exponent block holds {nm.signed8(exponents[expect.index])}")
        self.weights_checked += job.cfg.num_sub

    def check_cut(self, job, label):
        limit, cycle = job.cut
        for burst in self.env.bus_monitor.responses + self.env.bus_monitor.waiting["read"]:
            if burst.kind == "read" and burst.address >= limit and burst.valid_since > cycle \
                    and job.desc.h_base <= burst.address < job.desc.h_base + job.cfg.num_sub * self.env.build.subband_bytes:
                self.env.error(f"{label}read {burst.address:#x} past the cut window issued in cycle {burst.issued}")

    def release(self, job):
        state = self.carriers[job.carrier]
        self.monitor.match_reads()
        if job.bad_page is not None:
            self.env.memory.bad_pages.discard(job.bad_page)
        self.monitor.forget(job)
        state.live.remove(job)
        state.free.append(job.memory_slot)

    # DRAIN AND FINAL STATE

    def drain_bound(self, pending):
        subbands = sum(job.cfg.num_sub for job in pending if job.kind != REJECT)
        return EXACT_CYCLES * (subbands + 1) + 2 * STROBE_GAPS[1]

    async def drain(self):
        """Stops new work and waits for every carrier to be idle with every burst answered."""
        env = self.env
        self.submitting = False
        while any(state.busy for state in self.carriers):
            await env.cycles(100)
        self.backpressure(False)
        pending = list(self.live_jobs())
        bound = self.drain_bound(pending)
        start = env.cycle
        env.log.info("drain: %d jobs, %d subbands pending, bound %d cycles", len(pending),
                     sum(job.cfg.num_sub for job in pending), bound)
        while True:
            quiet = not any(self.live_jobs()) and env.reads_outstanding == 0 and not env.writes_pending \
                and env.b_count == len(env.aw_log)
            if quiet:
                statuses = [await env.read_ok(rm.carrier(c, rm.STATUS)) for c in range(env.carriers)]
                if all(status & rm.STATUS_IDLE and not status & (rm.STATUS_BUSY | rm.STATUS_PENDING)
                       for status in statuses):
                    break
            if env.cycle - start > bound:
                for c in range(env.carriers):
                    await env.dump_carrier(c, f"hang: not drained {bound} cycles after the last descriptor")
                pins = " ".join(f"{name} {getattr(env.dut, 'm_axi_' + name).value}" for name in
                                ("awvalid", "awready", "wvalid", "wready", "bvalid", "bready", "arvalid", "arready"))
                env.error(f"hang: manager pins {pins}, last writes {env.aw_log[-4:]}, last reads {env.ar_log[-4:]}")
                for job in self.live_jobs():
                    env.error(f"hang: carrier {job.carrier} job {job.desc.tag:#x} ({job.kind}, {job.cfg.num_sub}"
                              f" subbands) submitted in cycle {job.submitted} has not ended")
                raise AssertionError(f"engine not drained within {bound} cycles")
            await env.cycles(200)
        env.log.info("drained in %d cycles", env.cycle - start)
        self.stop()
        await self.final_checks()

    async def final_checks(self):
        env = self.env
        self.monitor.match_reads()
        self.monitor.match_writes()
        bank = int(env.dut.bank_sel_o.value)
        for state in self.carriers:
            c = state.index
            label = f"carrier {c}: "
            status = await env.read_ok(rm.carrier(c, rm.STATUS))
            error = await env.read_ok(rm.carrier(c, rm.ERROR))
            head = await env.read_ok(rm.carrier(c, rm.RING_HEAD))
            tail = await env.read_ok(rm.carrier(c, rm.RING_TAIL))
            env.check(head == tail, f"{label}head {head} tail {tail} when drained")
            expected_bank = len(state.committed) % 2
            env.check((bank >> c & 1) == expected_bank, f"{label}bank_sel_o {bank:#x} after {len(state.committed)} commits")
            env.check((status >> 4 & 1) == expected_bank, f"{label}STATUS.bank in {status:#x}")
            env.check(status & rm.STATUS_ENABLED and status & rm.STATUS_QUIESCENT,
                      f"{label}STATUS {status:#x} when drained")
            last = max(state.ended, key=lambda job: (job.ended, job.order), default=None)
            if last is not None and sum(job.ended == last.ended for job in state.ended) == 1:
                stale = last.state == engine.STATE_STALE
                env.check(bool(status & rm.STATUS_STALE) == stale,
                          f"{label}STATUS.stale in {status:#x}, last job {last.desc.tag:#x} state {last.state}")
            expected = rm.ERROR_REJECTED if state.rejected else 0
            for cause in state.causes:
                expected |= ERROR_BITS.get(cause, 0)
            allowed = expected | (rm.ERROR_WINDOW if WINDOW_CUT in state.kinds else 0) | \
                (rm.ERROR_REJECTED if REJECT in state.kinds else 0) | \
                (rm.ERROR_BUS if state.kinds & {READ_ERROR, RECORD_ERROR, WEIGHT_ERROR} else 0)
            env.check(error & expected == expected and not error & ~allowed,
                      f"{label}ERROR {error:#x}, expected {expected:#x} within {allowed:#x}")
            self.check_flips(state, label)
            if state.committed:
                commit = await env.read_ok(rm.carrier(c, rm.COMMIT))
                env.check(commit >> 16 == state.committed[-1].desc.tag & 0xFFFF,
                          f"{label}COMMIT {commit:#x}, last commit {state.committed[-1].desc.tag:#x}")
        env.check(self.weights_checked > 0 and self.series_checked > 0 and self.probe_checked > 0,
                  f"soak compared too little: {self.weights_checked} subbands' weights, {self.series_checked}"
                  f" series subbands at the ports, {self.probe_checked} at the series unit")
        probe_allowed = self.probe_checked // 100
        env.check(len(self.probe_misses) <= probe_allowed,
                  f"{len(self.probe_misses)} of {self.probe_checked} series inverses at the series unit miss the"
                  f" accuracy figure (allowed {probe_allowed}): {'; '.join(self.probe_misses)}")
        allowed = self.series_checked // 100
        env.check(len(self.accuracy_misses) <= allowed,
                  f"{len(self.accuracy_misses)} of {self.series_checked} series subbands miss the accuracy figure"
                  f" (allowed {allowed}): {'; '.join(self.accuracy_misses)}")
        self.report()

    def check_flips(self, state, label):
        """Each flip of the carrier follows the finish of its own job at the first strobe."""
        env = self.env
        c = state.index
        flips = flip_cycles(env, c)
        committed = sorted(state.committed, key=lambda job: job.order)
        env.check(len(flips) == len(committed), f"{label}{len(flips)} flips for {len(committed)} committed jobs")
        strobe_cycles = [cycle for cycle, _ in env.strobes]
        writes = [burst for burst in env.bus_monitor.responses if burst.kind == "write"]
        plan = self.plans[c]
        size = PAGE + MAX_SUBBANDS * env.build.subband_bytes
        for job, flip in zip(committed, flips):
            strobe = flip - 1
            where = f"{label}job {job.desc.tag:#x} flipped in cycle {flip}"
            env.check(signed32(job.desc.deadline - strobe) > 0, f"{where}, at or after its deadline {job.desc.deadline}")
            own = [burst.response for burst in writes if job.submitted <= burst.issued < flip and (
                job.desc.stat_base <= burst.address < job.desc.stat_base + RECORD_BYTES * job.cfg.num_sub
                or any(bank <= burst.address < bank + size for bank in plan.banks))]
            if not own:
                env.error(f"{where} without a write of its own")
                continue
            finish = max(own)
            if not env.check(finish <= strobe, f"{where} before its last write response in cycle {finish}"):
                continue
            first = bisect.bisect_right(strobe_cycles, finish)
            allowed = strobe_cycles[first:first + 1]
            if allowed and allowed[0] <= finish + FINISH_SLACK:
                allowed = strobe_cycles[first:first + 2]
            env.check(strobe in allowed, f"{where}, not at the first strobe after its finish in cycle {finish}"
                      f" (strobes {strobe_cycles[first:first + 3]})")

    def report(self):
        env = self.env
        env.log.info("soak seed %d: %d cycles, %d subbands ended, %d subbands' weights checked, %d series subbands"
                     " held to the accuracy figure, %d missed, %d series inverses held at the series unit, %d"
                     " missed, %s", self.seed, env.cycle, self.subbands_ended, self.weights_checked,
                     self.series_checked, len(self.accuracy_misses), self.probe_checked, len(self.probe_misses),
                     ", ".join(f"{name} {count}" for name, count in sorted(self.counts.items())))
