import bisect
import logging
import os

import cocotb
import numpy as np
from cocotb.triggers import Event, RisingEdge

import bzf_jobs as jobs
from bzf_env import CarrierPlan, Job
from bzf_families import flip_cycles
from bzf_share_monitor import field_width
from env.abort_checks import CHECK_LAG, StoreLog, check_aborted_job, end_of, record_placements
from env.base import scenario_test
from model import aborts, channels, engine, numerics as nm, regmap as rm
from model.build import PAGE
from test_abort_latency import hold_for

# ABORT_MIX_SEED picks another random mix; the committed runs use seed 1
SEED = int(os.environ.get("ABORT_MIX_SEED", "1"))
JOBS_PER_CARRIER = {"large": 4, "small": 12}
CAUSE_REPEATS = {"large": 2, "small": 3}
WATCHDOG = 200_000                  # cycles; a run of seed 1 takes 40,000 in the small build
STROBE_PERIOD = 1500
FAR_DEADLINE = 10_000_000
SIZES = (2, 6)
EXACT_SHARE = 0.35
EXACT_HEAVY_JOBS = 0.6              # jobs that are mostly exact, to fill chol
EXACT_HEAVY_SHARE = 0.95
SINGULAR_SHARE = 0.05
TERM_BANDS = ((0.02, 0.2), (0.3, 0.45), (0.55, 0.7))
SUBBAND_CYCLES = 1200               # a first guess of one subband's share of a job, refined by the clean jobs
DEADLINE_SPAN = (300, 0.8)          # earliest deadline after the hand-over, and latest as a part of the job's time
WAIT_LIMIT = 6000                   # cycles that a trigger waits for a subband of the job at a stage
AT_WAIT = 0.7
WINDOW_SUBBANDS = 8
WINDOW_FIRST_TARGET = 5             # the fills past the first four wait for a free context
HIGH_H_PAGE = 900
FILL_LIMIT = 60_000                 # cycles from the hand-over to the fill before the cut one
ENABLE_DELAY = (1, 400)

# Causes
DEADLINE = "deadline"
DISABLE = "disable"
READ_ERROR = "read error"
WRITE_ERROR = "write error"
WINDOW = "read window"
CLEAN = "clean"
CAUSES = (DEADLINE, DISABLE, READ_ERROR, WRITE_ERROR, WINDOW)
SOURCE_NAME = {aborts.DEADLINE: DEADLINE, aborts.DISABLE: DISABLE, aborts.READ_BUS: READ_ERROR,
               aborts.WRITE_FAILURE: WRITE_ERROR, aborts.READ_WINDOW: WINDOW}

# Stage waits
GRAM = "gram"
CHOL = "chol"
PROD = "prod"
STAGES = (GRAM, CHOL, PROD)


# STAGE WAITS

class StageWaits:
    """Cycles in which a subband of each carrier waits at the G, C or P hand-off of bzf_top,
    and every take there.

    This is a white-box probe of the scheduler's three hand-off registers: a wait is valid
    high and ready low, with the carrier of the sb_t at the top of the payload.
    """

    def __init__(self, env):
        self.env = env
        top = env.dut.u_top
        build = env.build
        car_bits = field_width(build.carriers)
        self.ports = {GRAM: (top.g_valid, top.g_ready, top.g_sb), CHOL: (top.c_valid, top.c_ready, top.c_sb),
                      PROD: (top.p_valid, top.p_ready, top.p_start)}
        # The sb_t leads every payload, with the carrier and then the job slot in its top bits
        self.shift = {stage: len(payload) - car_bits - 1 for stage, (_, _, payload) in self.ports.items()}
        self.current = {stage: None for stage in STAGES}
        self.takes = {stage: [] for stage in STAGES}
        self.spells = {(stage, c): [] for stage in STAGES for c in range(build.carriers)}
        self.running = True

    async def run(self):
        clock = RisingEdge(self.env.dut.clk_i)
        while self.running:
            await clock
            cycle = self.env.cycle
            if cycle < 0:
                continue
            for stage, (valid, ready, payload) in self.ports.items():
                carrier = None
                if valid.value == 1:
                    token = int(payload.value) >> self.shift[stage]
                    if ready.value == 1:
                        self.takes[stage].append((cycle, token >> 1, token & 1))
                    else:
                        carrier = token >> 1
                previous = self.current[stage]
                if carrier != previous:
                    if previous is not None:
                        self.spells[(stage, previous)][-1][1] = cycle - 1
                    if carrier is not None:
                        self.spells[(stage, carrier)].append([cycle, None])
                    self.current[stage] = carrier

    def waiting(self, stage, carrier, low, high):
        """Whether a subband of the carrier waits at the stage in any cycle from low to high."""
        spells = self.spells[(stage, carrier)]
        index = bisect.bisect_right(spells, high, key=lambda spell: spell[0]) - 1
        if index < 0:
            return False
        _, end = spells[index]
        return end is None or low <= end

    def lengths(self, stage):
        spells = [spell for c in range(self.env.build.carriers) for spell in self.spells[(stage, c)]
                  if spell[1] is not None]
        lengths = sorted(end - start + 1 for start, end in spells)
        return f"{len(lengths)} spells, median {lengths[len(lengths) // 2] if lengths else 0}" \
               f" max {lengths[-1] if lengths else 0} cycles"

    def late_takes(self, carrier, slot, after):
        """Hand-offs of the job slot's subbands taken after cycle after, by stage."""
        late = {}
        for stage in STAGES:
            cycles = [cycle for cycle, car, jslot in self.takes[stage]
                      if cycle > after and (car, jslot) == (carrier, slot)]
            if cycles:
                late[stage] = cycles
        return late

    async def until_waiting(self, stages, carrier, limit):
        """Returns the stage at which a subband of the carrier waits, or None after limit cycles."""
        clock = RisingEdge(self.env.dut.clk_i)
        for _ in range(limit):
            for stage in stages:
                if self.current[stage] == carrier:
                    return stage
            await clock
        return None


# REGISTER WRITES
# The carriers' coroutines share the register master, so a write cannot be driven on the pins
# at a chosen cycle. The cycle of each write's later transfer is read from the pins instead.

class RegisterWrites:
    """Address and later transfer cycle of every write on the register port, in order."""

    def __init__(self, env):
        self.env = env
        self.addresses = []
        self.address_cycles = []
        self.data_cycles = []

    async def run(self):
        dut = self.env.dut
        clock = RisingEdge(dut.clk_i)
        while True:
            await clock
            if dut.s_axil_awvalid.value == 1 and dut.s_axil_awready.value == 1:
                self.addresses.append(int(dut.s_axil_awaddr.value))
                self.address_cycles.append(self.env.cycle)
            if dut.s_axil_wvalid.value == 1 and dut.s_axil_wready.value == 1:
                self.data_cycles.append(self.env.cycle)

    async def write(self, address, value):
        """Writes through the shared master; returns the cycle of the later transfer."""
        env = self.env
        first = len(self.addresses)
        await env.write_ok(address, value)
        await env.cycles(1)
        index = self.addresses.index(address, first)
        return max(self.address_cycles[index], self.data_cycles[index])


# JOBS

class AbortMix:
    """Job streams on every carrier, with aborts of every cause at random jobs and moments."""

    def __init__(self, env, seed):
        self.env = env
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.plans = [CarrierPlan(c, env.build) for c in range(env.carriers)]
        self.waits = StageWaits(env)
        self.writes = RegisterWrites(env)
        self.busy = {READ_ERROR: False, WRITE_ERROR: False, WINDOW: False}
        self.subband_cycles = SUBBAND_CYCLES
        self.window_released = None
        self.aborts = {cause: 0 for cause in CAUSES}
        self.struck = {stage: 0 for stage in STAGES}
        self.injected = {cause: 0 for cause in CAUSES}
        self.outcomes = {}
        self.paths = {nm.PATH_SERIES: 0, nm.PATH_EXACT: 0}

    def count(self, table, key):
        table[key] = table.get(key, 0) + 1

    # SET-UP

    async def setup(self):
        env = self.env
        env.store_log = StoreLog(env)
        logging.getLogger(f"cocotb.{env.dut._name}.m_axi").setLevel(logging.ERROR)
        cocotb.start_soon(self.waits.run())
        cocotb.start_soon(self.writes.run())
        cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
        for c in range(env.carriers):
            await jobs.prepare_carrier(env, c, jobs.job_config(env, c, 1))
            await env.enable(c)

    def plan_kinds(self):
        """Each cause CAUSE_REPEATS times over the carriers, clean jobs between, and a clean job last on each."""
        carriers = self.env.carriers
        count = JOBS_PER_CARRIER[self.env.build.name]
        causes = list(CAUSES) * CAUSE_REPEATS[self.env.build.name]
        self.rng.shuffle(causes)
        plans = [[] for _ in range(carriers)]
        for index, cause in enumerate(causes):
            plans[index % carriers].append(cause)
        for plan in plans:
            while len(plan) < count - 1:
                plan.append(CLEAN)
            self.rng.shuffle(plan)
            plan.append(CLEAN)
        return plans

    def subbands(self, count):
        build = self.env.build
        exact_share = EXACT_HEAVY_SHARE if self.rng.random() < EXACT_HEAVY_JOBS else EXACT_SHARE
        result = []
        for _ in range(count):
            draw = self.rng.random()
            if draw < SINGULAR_SHARE:
                result.append(channels.quantize(channels.rank_deficient(build, self.rng)))
            elif draw < exact_share:
                family = (channels.rayleigh, channels.correlated, channels.line_of_sight)[int(self.rng.integers(3))]
                result.append(channels.quantize(family(build, self.rng)))
            else:
                band = TERM_BANDS[int(self.rng.integers(len(TERM_BANDS)))]
                result.append(channels.with_ratio(build, self.rng, *band))
        return result

    # ONE JOB

    async def new_job(self, c, index, kind, num_sub, deadline, high_h=False):
        env = self.env
        plan = self.plans[c]
        cfg = jobs.job_config(env, c, num_sub)
        slot = index % 8
        tag = 0x6000_0000 | c << 20 | index
        desc = plan.descriptor(slot, 0, tag)
        if high_h:
            desc.h_base = (plan.base_page + HIGH_H_PAGE) * PAGE
        subbands = self.subbands(num_sub)
        env.load_subbands(desc, subbands)
        env.memory.write(desc.stat_base, bytes(16 * num_sub))
        job = Job(carrier=c, desc=desc, cfg=cfg, bank=1 - (int(env.dut.bank_sel_o.value) >> c & 1))
        job.expect = [engine.expect_subband(number, *subband, cfg) for number, subband in enumerate(subbands)]
        for expect in job.expect:
            self.count(self.paths, expect.sub.path)
        await env.configure(c, cfg)
        job.submitted = env.cycle
        desc.deadline = (job.submitted + deadline) & 0xFFFFFFFF
        reasons = engine.validate(env.build, desc, cfg)
        env.check(not reasons, f"stimulus: carrier {c} job {tag:#x} rejected by the model: {reasons}")
        env.scoreboard.expect(job)
        pointer = await env.read_ok(rm.carrier(c, rm.RING_TAIL))
        await env.submit(c, desc)
        await jobs.wait_taken(env, c, (pointer + 1) & engine.POINTER_MASK)
        job.taken = env.cycle
        env.check(aborts.signed32(desc.deadline - job.taken) > 0,
                  f"stimulus: carrier {c} job {tag:#x} taken in cycle {job.taken}, at or after its deadline")
        paths = "".join("s" if expect.sub.path == nm.PATH_SERIES else "e" for expect in job.expect)
        env.log.info("cycle %d: carrier %d job %#x (%s, subbands %s) taken, deadline %d", env.cycle, c, tag, kind,
                     paths, desc.deadline)
        return job

    async def lock(self, what):
        while self.busy[what]:
            await self.env.cycles(50)
        self.busy[what] = True

    def job_cycles(self, num_sub):
        return int(self.subband_cycles * num_sub)

    async def trigger(self, c, job):
        """Waits for a moment to strike: a subband of the job at a stage, or a random cycle."""
        if self.rng.random() < AT_WAIT:
            # The stage struck least so far comes first, so that every wait kind is struck
            draw = self.rng.random(len(STAGES))
            first = min(STAGES, key=lambda stage: (self.struck[stage], draw[STAGES.index(stage)]))
            stage = await self.waits.until_waiting([first], c, WAIT_LIMIT)
            if stage is None:
                stage = await self.waits.until_waiting(list(STAGES), c, WAIT_LIMIT // 2)
            if stage is not None:
                return f"at a {stage} wait"
        await self.env.cycles(int(self.rng.integers(1, max(2, self.job_cycles(job.cfg.num_sub) // 2))))
        return "at a random cycle"

    async def run_carrier(self, c, kinds):
        env = self.env
        rng = self.rng
        for index, kind in enumerate(kinds):
            await env.cycles(int(rng.integers(1, 300)))
            num_sub = int(rng.integers(SIZES[0], SIZES[1] + 1))
            deadline = FAR_DEADLINE
            if kind == DEADLINE:
                deadline = int(rng.integers(DEADLINE_SPAN[0], max(DEADLINE_SPAN[0] + 1,
                                                                  DEADLINE_SPAN[1] * self.job_cycles(num_sub))))
            if kind in (READ_ERROR, WRITE_ERROR, WINDOW):
                await self.lock(kind)
            try:
                await self.one_job(c, index, kind, num_sub, deadline)
            finally:
                if kind in self.busy:
                    self.busy[kind] = False

    async def one_job(self, c, index, kind, num_sub, deadline):
        env = self.env
        rng = self.rng
        label = f"carrier {c} job {index} ({kind}): "
        events = []
        must_be_stale = ()
        moment = "none"
        faults = env.memory_agent.read_faults
        if kind == WINDOW:
            num_sub = WINDOW_SUBBANDS
        job = await self.new_job(c, index, kind, num_sub, deadline, high_h=kind == WINDOW)
        since = job.submitted
        enabling = None

        if kind == DISABLE:
            moment = await self.trigger(c, job)
            written = await self.writes.write(rm.carrier(c, rm.CTRL), 0)
            events.append(aborts.disable(written))
            env.log.info("%sCTRL write clearing the enable in cycle %d", label, written)
            enabling = cocotb.start_soon(self.enable_later(c))

        elif kind == READ_ERROR:
            failing = int(rng.integers(1, num_sub))
            beat = engine.h_address(env.build, job.desc, failing) + \
                int(rng.integers(16)) * env.build.beat_bytes
            must_be_stale = (failing,)
            seen = len(env.bus_monitor.read_errors)
            reached, gate = self.gate_beat(beat)
            faults.fail(beat)
            await reached.wait()
            moment = await self.trigger(c, job)
            gate.set()
            await end_of(env, job, label)
            faults.failing.discard(beat)
            errors = env.bus_monitor.read_errors[seen:]
            env.check(len(errors) <= 1, f"{label}{len(errors)} read error responses, one injected")
            if errors:
                events.append(aborts.read_error(errors[0][0]))

        elif kind == WRITE_ERROR:
            # The bank's pages only: a refused record would leave nothing to check
            low = job.cfg.banks[job.bank] // PAGE
            pages = set(range(low, low + 1 + -(-num_sub * env.build.subband_bytes // PAGE)))
            seen = len(env.bus_monitor.write_errors)
            moment = await self.trigger(c, job)
            env.memory.bad_pages |= pages
            await end_of(env, job, label)
            env.memory.bad_pages -= pages
            errors = env.bus_monitor.write_errors[seen:]
            if errors:
                events.append(aborts.write_failure(errors[0][0] + 1, engine.CAUSE_BUS))

        elif kind == WINDOW:
            moment, event, target = await self.cut_window(c, job, label)
            if event is not None:
                events.append(event)
                must_be_stale = (target,)

        await end_of(env, job, label)
        if enabling is not None:
            await enabling
        if kind == WINDOW:
            await env.set_window(c, self.plans[c].window)
        events.append(aborts.deadline(job.desc.deadline, job.submitted))
        await self.check_job(c, job, kind, events, must_be_stale, since, moment, label)

    async def enable_later(self, c):
        env = self.env
        await env.cycles(int(self.rng.integers(*ENABLE_DELAY)))
        await env.enable(c)
        env.log.info("cycle %d: carrier %d enabled again", env.cycle, c)

    def gate_beat(self, address):
        """Holds the read beat at address from its request until the second event is set."""
        env = self.env
        port = env.ram.read_if
        inner = port._read
        reached = Event()
        gate = Event()

        async def gated(beat_address, length):
            if beat_address <= address < beat_address + length:
                reached.set()
                await gate.wait()
                port._read = inner
            return await inner(beat_address, length)

        port._read = gated
        return reached, gate

    async def cut_window(self, c, job, label):
        """Holds AR until a burst of a late subband's fill waits, strikes at a stage wait, and cuts
        the window below that burst. The next burst of the fill then fails its check."""
        env = self.env
        build = env.build
        dut = env.dut
        burst_bytes = 16 * build.beat_bytes
        channel = env.ram.read_if.ar_channel
        target = int(self.rng.integers(WINDOW_FIRST_TARGET, WINDOW_SUBBANDS))
        skip = int(self.rng.integers(0, build.subband_bytes // burst_bytes - 1))
        low = engine.h_address(build, job.desc, target)
        # AR is held only once the fill of the subband before the target has started
        before = engine.h_address(build, job.desc, target - 1)
        start = env.cycle
        seen = 0
        while not any(before <= address < low for _, address, _ in env.ar_log[seen:]):
            seen = len(env.ar_log)
            if env.cycle - start > FILL_LIMIT:
                env.error(f"{label}stimulus: subband {target - 1} not read within {FILL_LIMIT} cycles")
                return "none", None, target
            await env.cycles(4)
        waiting = await hold_for(env, channel, dut.m_axi_arvalid, dut.m_axi_arready, dut.m_axi_araddr,
                                 lambda address: low + skip * burst_bytes <= address < low + build.subband_bytes
                                 - burst_bytes, label)
        if waiting is None:
            return "none", None, target
        stage = await self.waits.until_waiting(list(STAGES), c, WAIT_LIMIT // 3)
        moment = f"at a {stage} wait" if stage is not None else "with the fill held"
        cut_page = waiting // PAGE
        await env.write_ok(rm.carrier(c, rm.WIN_LIMIT), cut_page)
        await self.writes.write(rm.carrier(c, rm.WIN_COMMIT), 1)
        await env.cycles(2)
        channel.pause = False
        released = env.cycle
        while not any(cycle >= released and address == waiting for cycle, address, _ in env.ar_log[-16:]):
            await env.cycles(1)
        env.allow(c, (job.cfg.window[0], cut_page))
        high = job.desc.h_base + job.cfg.num_sub * build.subband_bytes
        await end_of(env, job, label)
        cut = [cycle for cycle, address, _ in env.ar_log
               if cycle >= job.submitted and address // PAGE >= cut_page and address < high]
        env.check(all(cycle <= released + 2 for cycle in cut),
                  f"{label}a read outside the cut window was issued after the release in cycle {released}: {cut}")
        env.log.info("%sburst at %#x of subband %d waited, window cut to page %#x, released in cycle %d", label,
                     waiting, target, cut_page, released)
        self.window_released = released
        return moment, aborts.read_window_failure(max(cut) + CHECK_LAG), target

    # OUTCOME

    async def check_job(self, c, job, kind, events, must_be_stale, since, moment, label):
        env = self.env
        if kind != CLEAN and kind != DEADLINE:
            self.injected[kind] += any(event.source != aborts.DEADLINE for event in events)
        slot = await env.job_slot(c, job.desc.tag)
        if not env.check(slot is not None, f"{label}no job slot holds tag {job.desc.tag:#x}"):
            return
        summary, _, _ = await env.job_record(c, slot)
        flips = [cycle for cycle in flip_cycles(env, c) if cycle > since]
        if summary.state == engine.STATE_COMMITTED:
            self.count(self.outcomes, f"{kind} committed")
            if env.check(len(flips) == 1, f"{label}committed with flips in {flips}"):
                strobe = flips[0] - 1
                early = [event for event in events if event.cycle <= strobe]
                env.check(not early, f"{label}committed at the strobe in cycle {strobe} after an abort that took"
                                     f" part in cycle {early[0].cycle if early else 0} (source"
                                     f" {early[0].source if early else 0})")
            for expect in job.expect:
                placed = record_placements(env, job, expect.index, since)
                env.check(len(placed) == 1, f"{label}subband {expect.index}: record written {len(placed)} times")
            await jobs.check_committed(env, job, label)
            error = await env.read_ok(rm.carrier(c, rm.ERROR))
            env.check(error == 0, f"{label}ERROR {error:#x} after a commit")
            if kind == CLEAN:
                self.subband_cycles = 0.8 * self.subband_cycles + 0.2 * (env.cycle - since) / job.cfg.num_sub
            return

        self.count(self.outcomes, f"{kind} stale")
        env.check(kind != CLEAN, f"{label}a clean job ended with state {summary.state} cause {summary.cause}")
        env.check(not flips, f"{label}stale job flipped in {flips}")
        events = [event for event in events if event.cycle <= env.cycle]
        abort = aborts.first_abort(events)
        if not env.check(abort is not None, f"{label}stale with cause {summary.cause} without an abort"):
            return
        first = min(events, key=lambda event: (event.cycle, event.source))
        cause = SOURCE_NAME[first.source]
        self.aborts[cause] += 1
        # A window failure takes part at a cycle that the ports do not show, after the release
        low = self.window_released if first.source == aborts.READ_WINDOW else abort.cycle
        struck = [stage for stage in STAGES if self.waits.waiting(stage, c, low, abort.cycle)]
        for stage in struck:
            self.struck[stage] += 1
        env.log.info("%sabort %s in cycle %d with cause %d (%s), subbands waiting at %s", label, moment, abort.cycle,
                     abort.cause, cause, struck or "no stage")
        # Gram, chol and prod may take a waiting subband of the job up to the cycle after the abort
        late = self.waits.late_takes(c, slot, abort.cycle + 1)
        env.check(not late, f"{label}subbands taken after cycle {abort.cycle + 1} (abort in {abort.cycle}): {late}")
        await check_aborted_job(env, job, abort, must_be_stale, label, bank=1 - job.bank, since=since)
        await jobs.clear_flags(env, c)

    def report(self):
        env = self.env
        env.log.info("abort mix seed %d: %d cycles; aborts by first cause %s; struck while a subband waited %s;"
                     " stage wait spells %s; outcomes %s; subbands by path %s; injected causes that reached a job"
                     " %s", self.seed, env.cycle, self.aborts, self.struck,
                     {stage: self.waits.lengths(stage) for stage in STAGES}, self.outcomes, self.paths, self.injected)
        for cause, count in self.aborts.items():
            env.check(count > 0, f"coverage: no job was aborted by {cause}")
        for stage, count in self.struck.items():
            env.check(count > 0, f"coverage: no abort struck while a subband waited for {stage}")
        env.check(all(self.paths.values()), f"coverage: subbands by path {self.paths}")


async def abort_mix(env):
    """Every carrier runs a job stream, and aborts of every cause strike random jobs."""
    mix = AbortMix(env, SEED * 1000 + 7)
    await mix.setup()
    drivers = [cocotb.start_soon(mix.run_carrier(c, kinds)) for c, kinds in enumerate(mix.plan_kinds())]
    for driver in drivers:
        await driver
    mix.waits.running = False
    mix.report()


scenario_test(abort_mix, WATCHDOG)
