import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_env import CarrierPlan, cover_deadline
from env.base import scenario_test
from model import channels, engine, numerics as nm, regmap as rm
from model.build import PAGE

STROBE_PERIOD = 1500
JOB_BUDGET = 20_000
MID_JOB_DEADLINE = 1500
TERM_BANDS = ((0.02, 0.2), (0.3, 0.45), (0.55, 0.7))


async def wait_status(env, carrier, bit):
    while not await env.read_ok(rm.carrier(carrier, rm.STATUS)) & bit:
        await env.cycles(32)


async def wait_idle(env, carrier):
    await wait_status(env, carrier, rm.STATUS_IDLE)


# DEADLINE

async def deadline_cases(env):
    dut = env.dut
    rng = np.random.default_rng(31)
    c = 0
    cfg = jobs.job_config(env, c, 1)
    await jobs.prepare_carrier(env, c, cfg)
    await env.enable(c)
    model = engine.CarrierModel()
    for index, case in enumerate(("at", "after", "none", "before")):
        deadline = env.cycle + JOB_BUDGET
        job = await jobs.submit_job(env, c, cfg, jobs.series_subbands(env, rng, 1), index, tag=0x300 + index,
                                    deadline=deadline, bank=model.write_bank())
        await wait_status(env, c, rm.STATUS_PENDING)
        env.check(env.cycle < deadline - 10, f"{case}: job finished too late to test the deadline")
        cover_deadline(case)
        if case == "before":
            await env.strobe_at(deadline - 1)
        elif case == "at":
            await env.strobe_at(deadline)
        elif case == "after":
            await env.cycles(deadline + 5 - env.cycle)
            await env.strobe_at(deadline + 8)
        else:
            await env.cycles(deadline + 20 - env.cycle)
        await env.cycles(20)
        label = f"{case}: "
        jobs.check_records(env, job, label)
        jobs.check_weights(env, job, label)
        if case == "before":
            await jobs.check_slot_record(env, job, engine.STATE_COMMITTED, label=label)
            model.flip(job.desc.tag, 0)
            commit = await env.read_ok(rm.carrier(c, rm.COMMIT))
            env.check(commit == (env.slot - 1 & 0xFFFF) | (job.desc.tag & 0xFFFF) << 16, f"{label}COMMIT {commit:#x}")
        else:
            await jobs.check_stale_job(env, job, engine.CAUSE_DEADLINE, label)
        env.check((int(dut.bank_sel_o.value) >> c & 1) == model.bank, f"{label}bank_sel_o")
        await jobs.clear_flags(env, c)


async def deadline_aborts_running_job(env):
    dut = env.dut
    rng = np.random.default_rng(32)
    c = 0
    cfg = jobs.job_config(env, c, 8)
    await jobs.prepare_carrier(env, c, cfg)
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    await env.enable(c)
    job = await jobs.submit_job(env, c, cfg, jobs.series_subbands(env, rng, 8), 0, tag=0x320,
                                deadline=env.cycle + 600, bank=1)
    await env.wait_job(c, job.desc.tag)
    jobs.check_aborted(env, job, engine.CAUSE_DEADLINE)
    await jobs.check_stale_job(env, job, engine.CAUSE_DEADLINE)
    env.check((int(dut.bank_sel_o.value) >> c & 1) == 0, "bank flipped for a stale job")
    await jobs.clear_flags(env, c)

    # The next job runs normally into the same bank
    cfg = jobs.job_config(env, c, 2)
    await jobs.prepare_carrier(env, c, cfg)
    job = await jobs.submit_job(env, c, cfg, jobs.series_subbands(env, rng, 2), 1, tag=0x321, bank=1)
    await env.wait_job(c, job.desc.tag)
    jobs.check_records(env, job)
    jobs.check_weights(env, job)
    await jobs.check_slot_record(env, job, engine.STATE_COMMITTED)


async def stale_term_counts(env):
    """Deadlines in mid-job over subbands of every term count, so that stale records carry each count.

    Only the subbands whose path was decided before the abort report a count, which are a
    few at the front of the job, so the job runs twice with the bands in other orders.
    """
    rng = np.random.default_rng(39)
    c = 0
    count = 12
    seen = set()
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    for turn in range(len(TERM_BANDS)):
        bands = TERM_BANDS[turn:] + TERM_BANDS[:turn]
        cfg = jobs.job_config(env, c, count)
        await jobs.prepare_carrier(env, c, cfg)
        await env.enable(c)
        subbands = [channels.with_ratio(env.build, rng, *bands[index % len(bands)]) for index in range(count)]
        job = await jobs.submit_job(env, c, cfg, subbands, turn, tag=0x330 + turn,
                                    deadline=env.cycle + MID_JOB_DEADLINE, bank=1)
        label = f"order {turn}: "
        await env.wait_job(c, job.desc.tag)
        await wait_idle(env, c)
        stale = jobs.check_aborted(env, job, engine.CAUSE_DEADLINE, label)
        reported = [env.record(job.desc, index).terms for index in stale]
        env.log.info("%sterm counts %s, reported by the stale records %s", label,
                     [expect.sub.terms for expect in job.expect], reported)
        seen.update(reported)
        await jobs.check_stale_job(env, job, engine.CAUSE_DEADLINE, label)
        await jobs.clear_flags(env, c)
    missing = sorted({2, 3, 4} - seen)
    env.check(not missing, f"no stale record reports a term count of {missing}")


# DESCRIPTOR REJECTION

def rejection_cases(env, c):
    plan = CarrierPlan(c, env.build)
    cfg = jobs.job_config(env, c, 2)
    good = plan.descriptor(0, 0x7FFFFFFF, 0)
    window_base, window_limit = plan.window
    last_page = window_limit * PAGE
    return [
        ("num_sub", dict(num_sub=0), {}),
        ("num_sub", dict(num_sub=70), {}),
        ("page alignment", {}, dict(h_base=good.h_base + 0x80)),
        ("page alignment", dict(banks=(cfg.banks[0] + 0x800, cfg.banks[1])), {}),
        ("exponent alignment", {}, dict(exp_base=good.exp_base + 64)),
        ("record alignment", {}, dict(stat_base=good.stat_base + 8)),
        ("window", {}, dict(h_base=(window_base - 1) * PAGE)),
        ("window", dict(num_sub=5), dict(h_base=last_page - PAGE)),
        ("window", {}, dict(exp_base=last_page)),
        ("window", {}, dict(stat_base=last_page - 16)),
        ("window", dict(banks=(cfg.banks[0], last_page - PAGE)), {}),
    ]


async def descriptor_rejection(env):
    rng = np.random.default_rng(33)
    c = 0
    plan = CarrierPlan(c, env.build)
    await env.enable(c)
    await env.write_ok(rm.IRQ_ENABLE, rm.irq_error(c))
    for number, (reason, cfg_changes, desc_changes) in enumerate(rejection_cases(env, c)):
        settings = {"num_sub": 2, **cfg_changes}
        cfg = jobs.job_config(env, c, settings.pop("num_sub"), **settings)
        desc = plan.descriptor(0, env.cycle + 100_000, 0x400 + number)
        for name, value in desc_changes.items():
            setattr(desc, name, value)
        reasons = engine.validate(env.build, desc, cfg)
        assert reasons == [reason], f"case {number} breaks {reasons}, meant {reason}"
        await jobs.prepare_carrier(env, c, cfg)
        await jobs.check_rejected(env, c, desc, reason, f"case {number} ({reason}): ")

    # The ring moves on to a good descriptor
    cfg = jobs.job_config(env, c, 1)
    await jobs.prepare_carrier(env, c, cfg)
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    job = await jobs.submit_job(env, c, cfg, jobs.series_subbands(env, rng, 1), 1, tag=0x4FF, bank=1)
    await env.wait_job(c, job.desc.tag)
    jobs.check_records(env, job)
    jobs.check_weights(env, job)
    await jobs.check_slot_record(env, job, engine.STATE_COMMITTED)


# WINDOW, BUS AND DISABLE ABORTS

def cut_layout(env, c, tag):
    """A job whose H sits at the top of the window, cut after its first page."""
    plan = CarrierPlan(c, env.build)
    cut = PAGE // env.build.subband_bytes
    desc = plan.descriptor(0, 0x7FFFFFFF, tag)
    h_page = plan.base_page + 900
    desc.h_base = h_page * PAGE
    return desc, cut, cut + 4, h_page


async def start_job(env, c, desc, count, rng):
    cfg = jobs.job_config(env, c, count)
    await jobs.prepare_carrier(env, c, cfg)
    subbands = jobs.series_subbands(env, rng, count)
    env.load_subbands(desc, subbands)
    env.memory.write(desc.stat_base, bytes(16 * count))
    job = jobs.Job(carrier=c, desc=desc, cfg=cfg, bank=1)
    job.expect = [engine.expect_subband(index, *subband, cfg) for index, subband in enumerate(subbands)]
    env.scoreboard.expect(job)
    await env.submit(c, desc)
    await env.enable(c)
    return job


async def window_shrink_aborts(env):
    dut = env.dut
    rng = np.random.default_rng(34)
    c = 0
    desc, cut, count, h_page = cut_layout(env, c, 0x500)
    desc.deadline = env.cycle + 1_000_000
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    job = await start_job(env, c, desc, count, rng)
    while await env.read_ok(rm.carrier(c, rm.RING_HEAD)) != 1:
        pass
    base = rm.carrier(c, 0)
    window = (job.cfg.window[0], h_page + 1)
    await env.write_ok(base + rm.WIN_LIMIT, window[1])
    await env.write_ok(base + rm.WIN_COMMIT, 1)
    env.allow(c, window)
    await env.wait_job(c, desc.tag)
    stale = jobs.check_aborted(env, job, engine.CAUSE_WINDOW)
    env.check(count - 1 in stale, "the last subband, whose H lies outside the window, is not stale")
    await jobs.check_stale_job(env, job, engine.CAUSE_WINDOW)
    env.check((int(dut.bank_sel_o.value) >> c & 1) == 0, "bank flipped for a stale job")


async def read_error_aborts(env):
    rng = np.random.default_rng(35)
    c = 0
    desc, cut, count, h_page = cut_layout(env, c, 0x600)
    desc.deadline = env.cycle + 1_000_000
    env.memory.bad_pages.add(h_page + 1)
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    job = await start_job(env, c, desc, count, rng)
    await env.wait_job(c, desc.tag)
    stale = jobs.check_aborted(env, job, engine.CAUSE_BUS)
    env.check(cut in stale, f"subband {cut}, whose H read fails, is not stale")
    await jobs.check_stale_job(env, job, engine.CAUSE_BUS)


async def write_error_aborts(env):
    dut = env.dut
    rng = np.random.default_rng(36)
    c = 0
    desc, cut, count, h_page = cut_layout(env, c, 0x700)
    desc.deadline = env.cycle + 1_000_000
    bank = CarrierPlan(c, env.build).banks[1]
    env.memory.bad_pages.add(engine.weight_address(env.build, bank, count - 2) // PAGE)
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    job = await start_job(env, c, desc, count, rng)
    await env.wait_job(c, desc.tag)
    jobs.check_aborted(env, job, engine.CAUSE_BUS)
    await jobs.check_stale_job(env, job, engine.CAUSE_BUS)
    env.check((int(dut.bank_sel_o.value) >> c & 1) == 0, "bank flipped for a job with a write error")


async def disable_mid_job(env):
    dut = env.dut
    rng = np.random.default_rng(37)
    c = 0
    desc, cut, count, h_page = cut_layout(env, c, 0x800)
    desc.deadline = env.cycle + 1_000_000
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    job = await start_job(env, c, desc, count, rng)
    dropped = CarrierPlan(c, env.build).descriptor(1, env.cycle + 1_000_000, 0x801)
    env.load_subbands(dropped, jobs.series_subbands(env, rng, count))
    env.memory.write(dropped.stat_base, bytes(16 * count))
    await env.submit(c, dropped)
    while not env.aw_log:
        await env.cycles(4)
    await env.enable(c, False)
    await env.wait_job(c, desc.tag)
    await wait_idle(env, c)
    jobs.check_aborted(env, job, engine.CAUSE_DISABLE)
    await jobs.check_stale_job(env, job, engine.CAUSE_DISABLE)
    head = await env.read_ok(rm.carrier(c, rm.RING_HEAD))
    tail = await env.read_ok(rm.carrier(c, rm.RING_TAIL))
    env.check(head == tail, f"ring head {head} tail {tail} after disable")
    # The second descriptor may already sit in a job slot, and then it is aborted like the first
    if await env.job_slot(c, dropped.tag) is None:
        env.check(not any(env.memory.read(dropped.stat_base, 16 * count)), "the dropped descriptor wrote records")
    else:
        for index in range(count):
            record = env.record(dropped, index)
            env.check(record.result == 3 and record.cause == engine.CAUSE_DISABLE,
                      f"taken second job, subband {index}: result {record.result} cause {record.cause}")
    status = await env.read_ok(rm.carrier(c, rm.STATUS))
    env.check(not status & rm.STATUS_ENABLED and status & rm.STATUS_IDLE, f"STATUS {status:#x} after disable")
    env.check((int(dut.bank_sel_o.value) >> c & 1) == 0, "bank_sel_o moved on disable")


async def deadline_every_carrier_together(env):
    dut = env.dut
    rng = np.random.default_rng(38)
    deadline = env.cycle + JOB_BUDGET
    submitted = []
    for c in range(env.carriers):
        cfg = jobs.job_config(env, c, 1)
        await jobs.prepare_carrier(env, c, cfg)
        submitted.append(await jobs.submit_job(env, c, cfg, jobs.series_subbands(env, rng, 1), 0, tag=0x900 + c,
                                               deadline=deadline, bank=1))
        await env.enable(c)
    await env.cycles(deadline + 50 - env.cycle)
    expected_irq = 0
    for job in submitted:
        label = f"carrier {job.carrier}: "
        await jobs.check_stale_job(env, job, engine.CAUSE_DEADLINE, label)
        expected_irq |= rm.irq_stale(job.carrier)
    irq = await env.read_ok(rm.IRQ_STATUS)
    env.check(irq & expected_irq == expected_irq, f"IRQ_STATUS {irq:#x}, stale bits {expected_irq:#x} expected")
    env.check(int(dut.bank_sel_o.value) == 0, "a bank flipped without a strobe")


# ABORTS ON THE EXACT PATH
# The next job waits in the other slot, shares the aborted job's bank and has its own
# target, so a late weight or exponent of the aborted job shows in the next job's check.

EXACT_SUBBANDS = 6
DEADLINE_FRACTIONS = (0.3, 0.55, 0.8)
NEXT_TARGET = (3, 4)
RECORD_PAGES_FROM_TOP = 8


def exact_subbands(env, rng, count):
    return [channels.quantize(channels.rayleigh(env.build, rng)) for _ in range(count)]


def log_bus_writes(env):
    """Every byte run that a write burst tries to store, as (cycle, address, length)."""
    writes = []
    port = env.ram.write_if
    store = port.write

    def logged(address, data):
        writes.append((env.cycle, address, len(data)))
        store(address, data)

    port.write = logged
    return writes


def record_writes(writes, job):
    """Cycles of the write runs that touch each record of a job."""
    cycles = []
    for index in range(job.cfg.num_sub):
        low = job.desc.stat_base + 16 * index
        cycles.append([cycle for cycle, address, length in writes if address < low + 16 and address + length > low])
    return cycles


def check_written_once(env, writes, job, label):
    cycles = record_writes(writes, job)
    for index, hits in enumerate(cycles):
        env.check(len(hits) == 1, f"{label}record {index} written {len(hits)} times")
    return [cycle for hits in cycles for cycle in hits]


def exact_job(env, rng, count):
    subbands = exact_subbands(env, rng, count)
    cfg = jobs.job_config(env, 0, count)
    expects = [engine.expect_subband(index, *subband, cfg) for index, subband in enumerate(subbands)]
    assert all(expect.sub.path == nm.PATH_EXACT for expect in expects), "stimulus off the exact path"
    return cfg, subbands


async def deadline_abort_on_exact_path(env):
    rng = np.random.default_rng(40)
    c = 0
    writes = log_bus_writes(env)
    model = engine.CarrierModel()
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    await env.enable(c)

    # Length of a whole job, to place the deadlines inside it
    cfg, subbands = exact_job(env, rng, EXACT_SUBBANDS)
    await jobs.prepare_carrier(env, c, cfg)
    start = env.cycle
    job = await jobs.submit_job(env, c, cfg, subbands, 0, tag=0x340, bank=model.write_bank())
    await env.wait_job(c, job.desc.tag)
    length = env.last_b_cycle - start
    await jobs.check_committed(env, job, "whole job: ")
    model.flip(job.desc.tag, 0)
    env.log.info("%d exact subbands take %d cycles from the descriptor to the finish", EXACT_SUBBANDS, length)

    # From the second trial a third descriptor waits in the ring for the aborted job's slot, whose
    # record it then clears, so the aborted job is checked by its records alone there
    decided = undecided = 0
    head = 1
    for trial, fraction in enumerate(DEADLINE_FRACTIONS):
        label = f"deadline at {fraction:.0%} of the job: "
        since = env.cycle
        bank = model.write_bank()
        cfg, subbands = exact_job(env, rng, EXACT_SUBBANDS)
        await jobs.prepare_carrier(env, c, cfg)
        aborted = await jobs.submit_job(env, c, cfg, subbands, 1, tag=0x341 + 3 * trial,
                                        deadline=env.cycle + int(fraction * length), bank=bank)
        head = head + 1 & engine.POINTER_MASK
        await jobs.wait_taken(env, c, head)
        next_cfg = jobs.job_config(env, c, 2, target=NEXT_TARGET)
        await jobs.prepare_carrier(env, c, next_cfg)
        following = await jobs.submit_job(env, c, next_cfg, jobs.series_subbands(env, rng, 2), 2,
                                          tag=0x342 + 3 * trial, bank=bank)
        head = head + 1 & engine.POINTER_MASK
        later = []
        if trial:
            await jobs.wait_taken(env, c, head)
            later_cfg = jobs.job_config(env, c, 2)
            await jobs.prepare_carrier(env, c, later_cfg)
            later.append(await jobs.submit_job(env, c, later_cfg, jobs.series_subbands(env, rng, 2), 3,
                                               tag=0x343 + 3 * trial, bank=model.bank))
            head = head + 1 & engine.POINTER_MASK

        if trial:
            while not all(env.record(aborted.desc, index).result for index in range(EXACT_SUBBANDS)):
                await env.cycles(64)
        else:
            await env.wait_job(c, aborted.desc.tag)
        stale = jobs.check_aborted(env, aborted, engine.CAUSE_DEADLINE, label)
        if not trial:
            await jobs.check_stale_job(env, aborted, engine.CAUSE_DEADLINE, label)
        paths = [env.record(aborted.desc, index).path for index in stale]
        decided += paths.count(nm.PATH_EXACT)
        undecided += paths.count(nm.PATH_SERIES)
        env.log.info("%sstale subbands %s, %d past their path decision", label, stale, paths.count(nm.PATH_EXACT))

        await env.wait_job(c, following.desc.tag)
        await jobs.check_committed(env, following, f"{label}next job: ")
        model.flip(following.desc.tag, 0)
        for job in later:
            await env.wait_job(c, job.desc.tag)
            await jobs.check_committed(env, job, f"{label}job after next: ")
            model.flip(job.desc.tag, 0)
        env.check((int(env.dut.bank_sel_o.value) >> c & 1) == model.bank, f"{label}bank_sel_o")
        env.check(await env.read_ok(rm.carrier(c, rm.ERROR)) & rm.ERROR_DEADLINE, f"{label}ERROR.deadline not set")
        await jobs.clear_flags(env, c)
        recent = [write for write in writes if write[0] >= since]
        old = check_written_once(env, recent, aborted, f"{label}aborted job ")
        for job, name in [(following, "next job")] + [(job, "job after next") for job in later]:
            new = check_written_once(env, recent, job, f"{label}{name} ")
            if old and new:
                env.check(max(old) < min(new), f"{label}a record of the aborted job was written in cycle"
                                               f" {max(old)}, after the first record of the {name} in cycle"
                                               f" {min(new)}")
    env.check(decided > 0, "no deadline met a subband after its path decision")
    env.check(undecided > 0, "no deadline met a subband before its path decision")


async def disable_and_enable_mid_job(env):
    rng = np.random.default_rng(41)
    c = 0
    writes = log_bus_writes(env)
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    cfg, subbands = exact_job(env, rng, EXACT_SUBBANDS)
    await jobs.prepare_carrier(env, c, cfg)
    await env.enable(c)
    aborted = await jobs.submit_job(env, c, cfg, subbands, 0, tag=0x860, bank=1)
    bank = cfg.banks[1]
    bank_end = bank + PAGE + cfg.num_sub * env.build.subband_bytes
    while not any(bank <= address < bank_end for _, address, _ in env.aw_log):
        await env.cycles(4)

    # The clear takes effect only once the carrier is idle, and the enable written again before
    # that leaves it in force, so the next descriptor is taken while the aborted job drains
    await env.enable(c, False)
    await env.enable(c)
    next_cfg = jobs.job_config(env, c, 2, target=NEXT_TARGET)
    await jobs.prepare_carrier(env, c, next_cfg)
    following = await jobs.submit_job(env, c, next_cfg, jobs.series_subbands(env, rng, 2), 1, tag=0x861, bank=1)
    samples = []
    while not all(env.record(aborted.desc, index).result for index in range(cfg.num_sub)):
        sampled, status, _ = await env.read_at(env.cycle + 2, rm.carrier(c, rm.STATUS))
        samples.append((sampled, status))
        await env.cycles(16)
    draining = [sampled for sampled, status in samples if status & rm.STATUS_BUSY]
    env.log.info("STATUS while the aborted job drains: %s", sorted({status for _, status in samples}))
    env.check(bool(draining), "the aborted job had drained before the enable was written again")
    env.check(all(status & rm.STATUS_ENABLED for _, status in samples), "the enable dropped while not idle")
    jobs.check_aborted(env, aborted, engine.CAUSE_DISABLE)

    await env.wait_job(c, following.desc.tag)
    await jobs.check_committed(env, following, "next job: ")
    env.check(await env.read_ok(rm.IRQ_STATUS) & rm.irq_stale(c), "IRQ_STATUS stale not set by the aborted job")
    env.check(await env.read_ok(rm.carrier(c, rm.ERROR)) == 0, "ERROR set by a disable")
    old = check_written_once(env, writes, aborted, "aborted job ")
    new = check_written_once(env, writes, following, "next job ")

    # The next job computes nothing before the aborted job has ended. Its weight bursts share the
    # bank with the aborted job's, so the order is checked on the records.
    records = (aborted.desc.stat_base, aborted.desc.stat_base + 16 * cfg.num_sub)
    old_bursts = [burst for burst in env.bus_monitor.responses
                  if burst.kind == "write" and records[0] <= burst.address < records[1]]
    last_response = max((burst.response for burst in old_bursts), default=-1)
    first_record = min(new, default=None)
    env.log.info("last record response of the aborted job in cycle %d, first record of the next job in cycle %s",
                 last_response, first_record)
    env.check(first_record is not None and first_record > last_response,
              f"next job's first record in cycle {first_record}, before the last record response of the aborted"
              f" job in cycle {last_response}")


# WRITE ERRORS ON EXPONENTS AND RECORDS
# The other carrier runs a job in the same span, and must commit.

async def exponent_and_record_errors(env):
    rng = np.random.default_rng(42)
    c = 0
    count = 4
    writes = log_bus_writes(env)
    plan = CarrierPlan(c, env.build)
    other = 1 if env.carriers > 1 else None
    other_model = engine.CarrierModel()
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    await env.enable(c)
    if other is not None:
        await env.enable(other)
    for trial, name in enumerate(("exponent", "record")):
        label = f"{name} write error: "
        cfg = jobs.job_config(env, c, count)
        await jobs.prepare_carrier(env, c, cfg)
        desc = plan.descriptor(trial, 0, 0)
        page = cfg.banks[1] // PAGE if name == "exponent" else desc.stat_base // PAGE
        env.memory.bad_pages.add(page)
        job = await jobs.submit_job(env, c, cfg, jobs.series_subbands(env, rng, count), trial, tag=0x720 + trial,
                                    bank=1)
        if other is not None:
            other_cfg = jobs.job_config(env, other, count)
            await jobs.prepare_carrier(env, other, other_cfg)
            other_job = await jobs.submit_job(env, other, other_cfg, jobs.series_subbands(env, rng, count), trial,
                                              tag=0x7A0 + trial, bank=other_model.write_bank())

        await env.wait_job(c, job.desc.tag)
        await wait_idle(env, c)
        slot = await env.job_slot(c, job.desc.tag)
        summary, _, words = await env.job_record(c, slot)
        env.check(summary.state == engine.STATE_STALE and summary.cause == engine.CAUSE_BUS,
                  f"{label}job state {summary.state} cause {summary.cause}")
        env.check(summary.with_result == count, f"{label}{summary.with_result} subbands with a result of {count}")
        results = engine.decode_results(words, count)
        env.log.info("%sresults %s", label, results)
        env.check(any(address // PAGE == page for _, address, _ in writes), f"{label}no write reached page {page:#x}")
        for expect, result in zip(job.expect, results):
            env.check(result == nm.RESULT_STALE or result == expect.result,
                      f"{label}RESULT of subband {expect.index} is {result}, model {expect.result}")
        if name == "exponent":
            for expect in job.expect:
                record = env.record(job.desc, expect.index)
                env.check(record.result == results[expect.index], f"{label}record {expect.index} disagrees with"
                                                                  f" RESULT")
                if record.result == nm.RESULT_STALE:
                    env.check(record.cause == engine.CAUSE_BUS, f"{label}record {expect.index} cause {record.cause}")
        check_written_once(env, writes, job, label)
        env.check(await env.read_ok(rm.carrier(c, rm.ERROR)) & rm.ERROR_BUS, f"{label}ERROR.bus not set")
        env.check(await env.read_ok(rm.carrier(c, rm.STATUS)) & rm.STATUS_STALE, f"{label}STATUS.stale not set")
        env.check((int(env.dut.bank_sel_o.value) >> c & 1) == 0, f"{label}bank flipped")
        env.memory.bad_pages.discard(page)
        await jobs.clear_flags(env, c)
        if other is not None:
            await env.wait_job(other, other_job.desc.tag)
            await jobs.check_committed(env, other_job, f"{label}carrier {other}: ")
            other_model.flip(other_job.desc.tag, 0)

    # The writer still serves the carrier
    cfg = jobs.job_config(env, c, count)
    await jobs.prepare_carrier(env, c, cfg)
    job = await jobs.submit_job(env, c, cfg, jobs.series_subbands(env, rng, count), 2, tag=0x722, bank=1)
    await env.wait_job(c, job.desc.tag)
    await jobs.check_committed(env, job, "after the errors: ")


async def record_window_drop(env):
    """Records placed at the top of the window, which shrinks under them once the job has started."""
    rng = np.random.default_rng(43)
    c = 0
    count = 4
    plan = CarrierPlan(c, env.build)
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    cfg = jobs.job_config(env, c, count)
    await jobs.prepare_carrier(env, c, cfg)
    desc = plan.descriptor(0, env.cycle + 1_000_000, 0x580)
    desc.stat_base = (plan.window[1] - RECORD_PAGES_FROM_TOP) * PAGE
    job = jobs.Job(carrier=c, desc=desc, cfg=cfg, bank=1)
    subbands = jobs.series_subbands(env, rng, count)
    job.expect = [engine.expect_subband(index, *subband, cfg) for index, subband in enumerate(subbands)]
    env.load_subbands(desc, subbands)
    env.memory.write(desc.stat_base, bytes(16 * count))
    await env.submit(c, desc)
    await env.enable(c)
    while not env.ar_log:
        await env.cycles(4)
    window = (cfg.window[0], plan.window[1] - RECORD_PAGES_FROM_TOP)
    await env.write_ok(rm.carrier(c, rm.WIN_LIMIT), window[1])
    await env.write_ok(rm.carrier(c, rm.WIN_COMMIT), 1)
    env.allow(c, window)

    await env.wait_job(c, desc.tag)
    await wait_idle(env, c)
    slot = await env.job_slot(c, desc.tag)
    summary, _, words = await env.job_record(c, slot)
    results = engine.decode_results(words, count)
    env.log.info("results %s, summary %s", results, summary)
    env.check(summary.state == engine.STATE_STALE and summary.cause == engine.CAUSE_WINDOW,
              f"job state {summary.state} cause {summary.cause}")
    env.check(summary.with_result == count, f"{summary.with_result} subbands with a result of {count}")
    for expect, result in zip(job.expect, results):
        env.check(result == nm.RESULT_STALE or result == expect.result,
                  f"RESULT of subband {expect.index} is {result}, model {expect.result}")
    env.check(not any(env.memory.read(desc.stat_base, 16 * count)), "a record outside the window was written")
    env.check(not any(low // PAGE == desc.stat_base // PAGE for _, low, _ in env.aw_log),
              "a record burst outside the window was issued")
    env.check(await env.read_ok(rm.carrier(c, rm.ERROR)) & rm.ERROR_WINDOW, "ERROR.window not set")
    env.check((int(env.dut.bank_sel_o.value) >> c & 1) == 0, "bank flipped for a job whose records were dropped")


scenario_test(deadline_cases, 8 * JOB_BUDGET)
scenario_test(deadline_aborts_running_job, 80_000)
scenario_test(stale_term_counts, 80_000)
scenario_test(descriptor_rejection, 60_000)
scenario_test(window_shrink_aborts, 80_000)
scenario_test(read_error_aborts, 80_000)
scenario_test(write_error_aborts, 80_000)
scenario_test(disable_mid_job, 80_000)
scenario_test(deadline_every_carrier_together, 3 * JOB_BUDGET)
scenario_test(deadline_abort_on_exact_path, 200_000)
scenario_test(disable_and_enable_mid_job, 100_000)
scenario_test(exponent_and_record_errors, 120_000)
scenario_test(record_window_drop, 80_000)
