import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_env import CarrierPlan, cover_deadline
from env.base import scenario_test
from model import channels, engine, regmap as rm
from model.build import PAGE

STROBE_PERIOD = 1500
JOB_BUDGET = 20_000
MID_JOB_DEADLINE = 1500
TERM_BANDS = ((0.02, 0.2), (0.3, 0.45), (0.55, 0.7))


def series_subbands(env, rng, count):
    return [channels.with_ratio(env.build, rng, 0.02, 0.2) for _ in range(count)]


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
        job = await jobs.submit_job(env, c, cfg, series_subbands(env, rng, 1), index, tag=0x300 + index,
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
    job = await jobs.submit_job(env, c, cfg, series_subbands(env, rng, 8), 0, tag=0x320,
                                deadline=env.cycle + 600, bank=1)
    await env.wait_job(c, job.desc.tag)
    jobs.check_aborted(env, job, engine.CAUSE_DEADLINE)
    await jobs.check_stale_job(env, job, engine.CAUSE_DEADLINE)
    env.check((int(dut.bank_sel_o.value) >> c & 1) == 0, "bank flipped for a stale job")
    await jobs.clear_flags(env, c)

    # The next job runs normally into the same bank
    cfg = jobs.job_config(env, c, 2)
    await jobs.prepare_carrier(env, c, cfg)
    job = await jobs.submit_job(env, c, cfg, series_subbands(env, rng, 2), 1, tag=0x321, bank=1)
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
    job = await jobs.submit_job(env, c, cfg, series_subbands(env, rng, 1), 1, tag=0x4FF, bank=1)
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
    subbands = series_subbands(env, rng, count)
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
    env.load_subbands(dropped, series_subbands(env, rng, count))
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
        submitted.append(await jobs.submit_job(env, c, cfg, series_subbands(env, rng, 1), 0, tag=0x900 + c,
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


scenario_test(deadline_cases, 8 * JOB_BUDGET)
scenario_test(deadline_aborts_running_job, 80_000)
scenario_test(stale_term_counts, 80_000)
scenario_test(descriptor_rejection, 60_000)
scenario_test(window_shrink_aborts, 80_000)
scenario_test(read_error_aborts, 80_000)
scenario_test(write_error_aborts, 80_000)
scenario_test(disable_mid_job, 80_000)
scenario_test(deadline_every_carrier_together, 3 * JOB_BUDGET)
