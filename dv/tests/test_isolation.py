from dataclasses import dataclass, field

import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_env import Job
from bzf_families import FAMILIES, family_subbands
from bzf_isolation import (ENDED, ONE_MS, POLL, REJECT_INDEX, SLOT, Handover, WriteAnswers, out_of_window,
                           report_windows, run_slotted, slot_strobes, start_carriers, summary_of)
from env.base import scenario_test
from model import engine, numerics as nm, regmap as rm
from model.build import MAX_SUBBANDS

OVERRUN_BUDGET = 10_000       # far below what 69 exact subbands take, also with carrier 0 alone
WARMUP = 14_000               # carrier 0 alone before the others hand over
HANDOVER_LEAD = 2_000         # warm-up deadline ahead of the others' descriptors
SUBMIT_LEAD = 4_000           # next stream job handed over this long before the deadline ahead
RESUME_LEAD = 5_000
MARGIN = 3                    # exact subbands of a stream job not yet in chol at its deadline
RATE_SAMPLE = 24              # chol admissions that set the exact path's rate
LATE_PICK = 100               # a subband picked for chol before its job's abort is taken up to this late
WEIGHT_SAMPLE = 8             # chol admissions of each other carrier that set carrier 0's weight
RUNNING, WAITING, DONE = range(3)


# CARRIER 0

@dataclass
class StreamJob:
    job: Job = None
    begin: int = None         # deadline of the job ahead, or the hand-over that starts a burst
    exact: int = 0
    target: float = None      # chol admissions planned before the deadline
    capped: bool = False
    fresh: bool = False
    lead: int = None          # from begin to the first chol admission
    admitted: int = None
    computed: int = None
    finished: bool = False    # before its deadline, so the flip was cancelled

    @property
    def deadline(self):
        return self.job.desc.deadline


@dataclass
class CarrierZero:
    start: int
    first: int
    shares: dict              # exact shares
    overrun_checked: bool = False
    rejected: int = 0
    stream: list = field(default_factory=list)
    bursts: list = field(default_factory=list)
    jobs: list = field(default_factory=list)
    model: engine.CarrierModel = field(default_factory=engine.CarrierModel)
    interval: float = None    # cycles between chol admissions of any carriers
    weight: float = None      # carrier 0's share of chol as served against the other carriers' shares
    fresh_lead: int = None
    chained_lead: int = None

    @property
    def share(self):
        return self.shares[0]

    @property
    def total(self):
        return sum(self.shares.values())

    def strobe_from(self, cycle):
        """First strobe at or after cycle."""
        if cycle <= self.first:
            return self.first
        return self.first + -(-(cycle - self.first) // SLOT) * SLOT


async def reject_one(env, zero, number):
    """An out-of-window descriptor: rejected whole, reported, and no memory touched."""
    cfg = jobs.job_config(env, 0, MAX_SUBBANDS)
    desc = out_of_window(env, 0xE000 + number)
    assert engine.validate(env.build, desc, cfg) == ["window"]
    head = await env.read_ok(rm.carrier(0, rm.RING_HEAD))
    tail = await env.read_ok(rm.carrier(0, rm.RING_TAIL))
    position = (tail - head) & engine.POINTER_MASK
    await env.submit(0, desc)
    while ((await env.read_ok(rm.carrier(0, rm.RING_HEAD))) - head) & engine.POINTER_MASK <= position:
        await env.cycles(32)
    await env.cycles(8)
    label = f"carrier 0 descriptor {desc.tag:#x}: "
    error = await env.read_ok(rm.carrier(0, rm.ERROR))
    env.check(error & rm.ERROR_REJECTED, f"{label}not reported rejected (ERROR {error:#x})")
    env.check(await env.read_ok(rm.IRQ_STATUS) & rm.irq_error(0), f"{label}IRQ_STATUS error not set")
    env.check(await env.job_slot(0, desc.tag) is None, f"{label}a job slot took it")
    await env.write_ok(rm.carrier(0, rm.ERROR), rm.ERROR_REJECTED)
    await env.write_ok(rm.IRQ_STATUS, rm.irq_error(0))
    zero.rejected += 1


def exact_subbands(cfg, subbands):
    return sum(nm.analyse(re, im, exponent, cfg.sigma2, cfg.thresholds).path != nm.PATH_SERIES
               for re, im, exponent in subbands)


async def submit_zero(env, zero, rng, num_sub, deadline=None, plan=None):
    """A job behind an out-of-window descriptor, in the next of the memory slots below REJECT_INDEX.

    plan, when given, sets the deadline from the count of exact subbands.
    """
    await reject_one(env, zero, zero.rejected)
    number = len(zero.jobs)
    cfg = jobs.job_config(env, 0, num_sub)
    subbands = family_subbands(env.build, rng, num_sub, number, FAMILIES[:3])
    if plan is not None:
        deadline = plan(exact_subbands(cfg, subbands))
    job = await jobs.submit_job(env, 0, cfg, subbands, number % REJECT_INDEX, tag=0xC000 + number,
                                deadline=deadline)
    zero.jobs.append(job)
    return job
async def end_zero(env, zero, job, cause=engine.CAUSE_NONE):
    """Waits for a carrier 0 job and checks it by how it ended."""
    label = f"carrier 0 job {job.desc.tag:#x}: "
    start = env.cycle
    while True:
        summary = await summary_of(env, 0, job.desc.tag)
        if summary is not None and summary.state in ENDED:
            break
        if env.cycle - start > 2 * ONE_MS:
            await env.dump_carrier(0, f"{label}did not end")
            raise AssertionError(f"{label}did not end")
        await env.cycles(POLL)
    job.bank = zero.model.write_bank()
    if summary.state == engine.STATE_COMMITTED:
        env.check(cause == engine.CAUSE_NONE, f"{label}committed, expected stale with cause {cause}")
        jobs.check_records(env, job, label)
        jobs.check_weights(env, job, label)
        await jobs.check_slot_record(env, job, engine.STATE_COMMITTED, label=label)
        zero.model.flip(job.desc.tag, 0)
        return []
    # A job that had finished when its deadline came has no stale subband, only its flip cancelled
    if not any(env.record(job.desc, expect.index).result == nm.RESULT_STALE for expect in job.expect):
        env.log.info("%sfinished before its deadline, flip cancelled", label)
        jobs.check_records(env, job, label)
        await jobs.check_slot_record(env, job, engine.STATE_STALE, cause, label)
        return None
    stale = jobs.check_aborted(env, job, cause, label)
    await jobs.check_slot_record(env, job, engine.STATE_STALE, cause, label)
    return stale


async def drop_at(env, monitor, cycle):
    while env.cycle < cycle:
        await env.cycles(16)
    monitor.drop(0)


async def check_overrun(env, zero, job, bank, held, label):
    """Stale with cause deadline, the bank kept and the held weights untouched."""
    await jobs.check_stale_job(env, job, engine.CAUSE_DEADLINE, label)
    env.check((int(env.dut.bank_sel_o.value) & 1) == bank == zero.model.bank,
              f"{label}bank_sel_o changed from {bank}")
    if held is not None and held.bank == zero.model.bank:
        jobs.check_weights(env, held, "carrier 0 held weights: ")
    await jobs.clear_flags(env, 0)


async def overrun_zero(env, zero, rng, monitor, held, num_sub):
    """A job that cannot meet its deadline, so the carrier keeps its bank and held weights."""
    bank = int(env.dut.bank_sel_o.value) & 1
    deadline = env.cycle + OVERRUN_BUDGET
    cocotb.start_soon(drop_at(env, monitor, deadline))
    job = await submit_zero(env, zero, rng, num_sub, deadline=deadline)
    await end_zero(env, zero, job, engine.CAUSE_DEADLINE)
    await check_overrun(env, zero, job, bank, held, "carrier 0 overrun: ")
    zero.overrun_checked = True
    monitor.drop(0)


async def others_state(env, handover):
    """RUNNING while some other carrier computes or is about to hand over a job, WAITING while every
    one has finished and waits for its strobe, DONE once every last job has finished."""
    state = DONE
    for c in range(1, env.carriers):
        handed = handover.jobs.get(c, [])
        if not handed:
            return RUNNING
        job = handed[-1]
        if await env.read_ok(rm.carrier(c, rm.STATUS)) & rm.STATUS_PENDING:
            finished, ended = True, False
        else:
            summary = await summary_of(env, c, job.desc.tag)
            finished = ended = summary is not None and summary.state in ENDED
        if not finished or (ended and len(handed) < handover.count):
            return RUNNING
        if len(handed) < handover.count:
            state = WAITING
    return state




# STREAM
# Carrier 0 keeps one job queued behind the one running. Each job is planned to be
# aborted while MARGIN of its exact subbands still wait for chol. The job behind it
# starts only once the aborted one has drained, and a job that finished early would
# leave carrier 0 idle until its deadline, so both a short and a long plan cost
# admissions. The plan runs the chol rate seen so far over the other carriers'
# remaining exact subbands and adds the lead from the deadline ahead to the first
# chol admission of the job behind it.

def chol_interval(monitor, since):
    cycles = [admission.cycle for admission in monitor.exact.admissions[-RATE_SAMPLE:] if admission.cycle >= since]
    return (cycles[-1] - cycles[0]) / (len(cycles) - 1) if len(cycles) >= 3 else None


def first_admission(monitor, after, carrier=0):
    return next((cycle for cycle in monitor.exact.cycles[carrier] if cycle > after), None)


def measure(zero, monitor, handover, entry):
    if entry.lead is None:
        cycle = first_admission(monitor, entry.begin + (0 if entry.fresh else LATE_PICK))
        if cycle is None:
            return
        entry.lead = cycle - entry.begin
        if entry.fresh:
            zero.fresh_lead = entry.lead
        else:
            zero.chained_lead = entry.lead
    since = entry.begin + entry.lead
    interval = chol_interval(monitor, since)
    if interval is not None:
        zero.interval = interval if zero.interval is None else min(zero.interval, interval)

    # Carrier 0's weight as chol served it while every other carrier computed
    for c, handed in handover.jobs.items():
        own = first_admission(monitor, handover.cycles[handed[-1].desc.tag], c)
        since = max(since, own if own is not None else float("inf"))
    made = {c: sum(cycle >= since for cycle in cycles) for c, cycles in monitor.exact.cycles.items()}
    others = sum(made.values()) - made[0]
    if made[0] and len(handover.jobs) == len(made) - 1 and all(made[c] >= WEIGHT_SAMPLE for c in made if c):
        zero.weight = made[0] / others * (zero.total - zero.share)


async def others_work(env, zero, handover, monitor):
    """(entry cycle, share, exact subbands not yet in chol) of each other carrier's running job.

    A carrier that has not handed over a job yet enters at the start of the phase,
    and one that has finished a job and has another to hand over enters at the
    next strobe, each after the lead of a fresh job and with as many exact
    subbands as its last job.
    """
    work = []
    for c in range(1, env.carriers):
        handed = handover.jobs.get(c, [])
        if not handed:
            work.append((zero.start + (zero.fresh_lead or 0), zero.shares[c], MAX_SUBBANDS))
            continue
        job = handed[-1]
        exact = sum(expect.sub.path != nm.PATH_SERIES for expect in job.expect)
        finished = await env.read_ok(rm.carrier(c, rm.STATUS)) & rm.STATUS_PENDING
        if not finished:
            summary = await summary_of(env, c, job.desc.tag)
            finished = summary is not None and summary.state in ENDED
        if finished and len(handed) < handover.count:
            work.append((zero.strobe_from(env.cycle) + (zero.fresh_lead or 0), zero.shares[c], exact))
        elif not finished:
            since = handover.cycles[job.desc.tag]
            admitted = sum(cycle >= since for cycle in monitor.exact.cycles[c])
            work.append((env.cycle, zero.shares[c], max(0, exact - admitted)))
    return work


def fluid_finish(zero, now, begin, lead, target, work):
    """Cycle at which carrier 0 has made target chol admissions from begin + lead on.

    Chol admits at the measured rate, split among the backlogged carriers by their
    shares, with carrier 0 at the weight it was last served with. Carrier 0 is
    backlogged up to begin (the job ahead, if any) and from begin + lead, and each
    other carrier from its entry until its work is done.
    """
    rate = 1 / zero.interval
    own = zero.weight or zero.share
    others = [[enter, share, left] for enter, share, left in work if left > 0]
    marks = sorted({begin, begin + lead} | {enter for enter, _, _ in others})
    cycle = now
    made = 0.0
    while True:
        zero_in = cycle < begin or cycle >= begin + lead
        active = [other for other in others if other[0] <= cycle and other[2] > 1e-9]
        weight = (own if zero_in else 0) + sum(share for _, share, _ in active)
        ahead = [mark for mark in marks if mark > cycle]
        ends = [cycle + left * weight / (rate * share) for _, share, left in active]
        if cycle >= begin + lead:
            ends.append(cycle + (target - made) * weight / (rate * own))
        step = min(ahead + ends) - cycle
        if cycle >= begin + lead and made + step * rate * own / weight >= target - 1e-9:
            return cycle + (target - made) * weight / (rate * own)
        for other in active:
            other[2] -= step * rate * other[1] / weight
        if cycle >= begin + lead:
            made += step * rate * own / weight
        cycle += step


def planner(zero, entry, now, work):
    """Deadline from the count of exact subbands.

    A job cannot finish within half the time that its exact subbands take at the
    full chol rate, so the deadline is held at or before the first strobe after
    that. A job that runs ahead of its plan then never commits.
    """
    lead = zero.fresh_lead if entry.fresh or zero.chained_lead is None else zero.chained_lead
    if zero.interval is None or lead is None:
        raise AssertionError("carrier 0 warm-up job: no chol admission to plan the stream from")

    def plan(exact):
        entry.exact = exact
        planned = fluid_finish(zero, now, entry.begin, lead, exact - MARGIN - 0.5, work)
        shortest = entry.begin + exact * zero.interval / 2
        latest = max(zero.strobe_from(shortest) - lead, shortest)
        entry.capped = planned > latest
        entry.target = None if entry.capped else exact - MARGIN
        return int(min(planned, latest)) & 0xFFFFFFFF

    return plan


async def stream_job(env, zero, rng, monitor, num_sub, handover, begin=None, deadline=None):
    entry = StreamJob(begin=begin, fresh=begin is None)
    if entry.fresh:
        entry.begin = env.cycle
    if deadline is None:
        plan = planner(zero, entry, env.cycle, await others_work(env, zero, handover, monitor))
    else:
        def plan(exact):
            entry.exact = exact
            return deadline
    entry.job = await submit_zero(env, zero, rng, num_sub, plan=plan)
    zero.stream.append(entry)
    cocotb.start_soon(drop_at(env, monitor, entry.deadline))
    return entry


async def close_stream_job(env, zero, entry, bank):
    label = f"carrier 0 stream job {entry.job.desc.tag:#x}: "
    stale = await end_zero(env, zero, entry.job, engine.CAUSE_DEADLINE)
    await check_overrun(env, zero, entry.job, bank, None, label)
    entry.finished = stale is None
    entry.computed = entry.job.cfg.num_sub - len(stale or ())


async def run_stream(env, zero, rng, monitor, handover, bank, num_sub):
    """Bursts of overrunning jobs, from the warm-up until every other carrier has finished its last job.

    A burst ends while every other carrier has finished and waits for its strobe,
    and the next starts RESUME_LEAD cycles before that strobe.
    """
    running = await stream_job(env, zero, rng, monitor, num_sub, handover, deadline=zero.start - HANDOVER_LEAD)
    burst = running.begin
    while True:
        await env.until(running.deadline - SUBMIT_LEAD)
        measure(zero, monitor, handover, running)
        state = await others_state(env, handover)
        queued = None
        resume = zero.strobe_from(env.cycle)
        if state == RUNNING or (state == WAITING and resume <= running.deadline + RESUME_LEAD):
            queued = await stream_job(env, zero, rng, monitor, num_sub, handover, begin=running.deadline)
            while await env.job_slot(0, queued.job.desc.tag) is None and env.cycle < running.deadline:
                await env.cycles(8)
            env.check(env.cycle < running.deadline,
                      f"carrier 0 stream job {queued.job.desc.tag:#x}: not taken before the deadline of the job ahead")
        await close_stream_job(env, zero, running, bank)
        if queued is not None:
            # The next job's flags must not be set before this job's are cleared
            env.check(env.cycle < queued.deadline, f"carrier 0 stream job {running.job.desc.tag:#x}: flags cleared"
                                                   f" at cycle {env.cycle}, after the next deadline {queued.deadline}")
            running = queued
            continue
        zero.bursts.append((burst, running.deadline))
        if state == DONE:
            return
        await env.until(resume - RESUME_LEAD)
        running = await stream_job(env, zero, rng, monitor, num_sub, handover)
        burst = running.begin


async def run_zero(env, zero, rng, monitor, handover, num_sub=MAX_SUBBANDS):
    """The stream, then a job that commits and an overrun against its held weights.

    Carrier 0 commits only after the other carriers have finished, so that every
    strobe before then finds it busy.
    """
    bank = int(env.dut.bank_sel_o.value) & 1
    await run_stream(env, zero, rng, monitor, handover, bank, num_sub)
    held = await submit_zero(env, zero, rng, num_sub)
    await end_zero(env, zero, held)
    await overrun_zero(env, zero, rng, monitor, held, num_sub)


def union(spans):
    merged = []
    for low, high in sorted(spans):
        if merged and low <= merged[-1][1]:
            merged[-1][1] = max(merged[-1][1], high)
        else:
            merged.append([low, high])
    return merged




def admissions_in(monitor, carriers, spans):
    return [sum(any(low <= cycle <= high for low, high in spans) for cycle in monitor.exact.cycles[c])
            for c in range(carriers)]


def log_stream(env, monitor, zero):
    for entry in zero.stream:
        low = entry.begin + (0 if entry.fresh else LATE_PICK)
        entry.admitted = sum(low < cycle <= entry.deadline + LATE_PICK for cycle in monitor.exact.cycles[0])
        env.log.info("carrier 0 stream job %#x: from cycle %d to its deadline %d, %d exact subbands, chol admissions"
                     " %s planned and %d made, the first %s cycles after the start, %s subbands computed%s",
                     entry.job.desc.tag, entry.begin, entry.deadline, entry.exact,
                     "none" if entry.target is None else entry.target, entry.admitted, entry.lead, entry.computed,
                     ", cut at a strobe" if entry.capped else ", finished before its deadline" if entry.finished
                     else "")
    env.log.info("carrier 0 stream: chol interval %s cycles, lead %s cycles from a hand-over and %s from a deadline",
                 None if zero.interval is None else round(zero.interval, 1), zero.fresh_lead, zero.chained_lead)


def log_load(env, monitor, zero, outcomes):
    """Carrier 0's share of the chol admissions while carriers 1 to C-1 computed.

    Those carriers compute from a descriptor to its finish, and every such span
    must lie inside a burst of carrier 0's stream. Carrier 0 must take its exact
    share of the admissions there, less one subband. The share from each job's
    first chol admission to its last is logged as well.
    """
    log_stream(env, monitor, zero)
    spans = [(outcome.submitted, outcome.finished) for group in outcomes for outcome in group
             if outcome.finished is not None]
    if not env.check(spans, "no finish of carriers 1 to C-1 was seen"):
        return None
    for low, high in spans:
        env.check(any(begin <= low and high <= end for begin, end in zero.bursts),
                  f"carriers 1 to C-1 computed from cycle {low} to {high}, outside carrier 0's bursts {zero.bursts}")
    busy = union(spans)
    admitted = admissions_in(monitor, env.carriers, busy)
    total = sum(admitted)
    gap = 0
    for low, high in busy:
        inside = [low] + [cycle for cycle in monitor.exact.cycles[0] if low <= cycle <= high] + [high]
        gap = max(gap, max(later - earlier for earlier, later in zip(inside, inside[1:])))
    floor = zero.share * total / zero.total - 1
    env.log.info("carrier 0 load: %d stream jobs in bursts %s, %d of them finished before their deadline",
                 len(zero.stream), zero.bursts, sum(entry.finished for entry in zero.stream))
    env.log.info("carrier 0 load: over the %d cycles in which carriers 1 to C-1 computed, chol admissions per"
                 " carrier %s, carrier 0 %.1f%% of them against an exact share of %.1f%%, %d against a floor of"
                 " %.1f, its longest gap between admissions %d cycles", sum(high - low for low, high in busy),
                 admitted, 100 * admitted[0] / max(1, total), 100 * zero.share / zero.total, admitted[0], floor, gap)

    admitting = []
    for group in outcomes:
        c = group[0].job.carrier
        for outcome in group:
            if outcome.finished is None:
                continue
            own = [cycle for cycle in monitor.exact.cycles[c] if outcome.submitted <= cycle <= outcome.finished]
            if own:
                admitting.append((own[0], own[-1]))
    inner = admissions_in(monitor, env.carriers, union(admitting))
    env.log.info("carrier 0 load: from the first to the last chol admission of each job of carriers 1 to C-1, chol"
                 " admissions per carrier %s, carrier 0 %.1f%% of them", inner, 100 * inner[0] / max(1, sum(inner)))

    env.check(total > 0, "no chol admission while carriers 1 to C-1 computed")
    env.check(admitted[0] * zero.total >= zero.share * total - zero.total,
              f"carrier 0 took {admitted[0]} of the {total} chol admissions while carriers 1 to C-1 computed, below"
              f" its exact share less one subband ({floor:.1f}), so they did not compute at full load")
    return 100 * admitted[0] / max(1, total)


# SLOT PHASES
# Each phase records when job 0 of each of carriers 1 to C-1 finished. The middle
# phase moves the strobes half a slot from the finishes of the slot-start phase, and
# the worst phase places one WORST_LEAD cycles before the earliest finish of the
# middle phase. Both run one job per carrier and carrier 0 commits only after the
# others have finished, so the worst phase repeats the middle phase's stimulus and
# seed. The two runs differ from the stream job that the first strobe cuts short,
# because a stream deadline is held at a strobe (planner).
# check_worst fails the worst phase when its strobe did not land shortly before a
# finish.

WORST_LEAD = 6_000
WORST_WINDOW = 20_000         # the worst phase must leave at least 90% of a slot to wait
PHASE_SOURCE = {"middle": "start", "worst": "middle"}
observed = {}
largest = {}


def first_strobe(env, start, phase):
    if phase == "start":
        return start + SLOT
    finishes = observed.get(PHASE_SOURCE[phase])
    if not finishes:
        raise AssertionError(f"{phase} phase: the {PHASE_SOURCE[phase]} phase recorded no finish")
    offset = min(finishes.values()) - WORST_LEAD
    if phase == "middle":
        offset += SLOT // 2
    first = start + offset % SLOT
    return first + SLOT if first <= env.cycle + 2 else first


def record_figures(env, phase, start, outcomes, share):
    finishes = observed.setdefault(phase, {})
    phase_largest = {"finish": (0, None), "commit": (0, None)}
    for group in outcomes:
        c = group[0].job.carrier
        if group[0].finished is not None:
            finishes[c] = group[0].finished - start
        figures = largest.setdefault(c, {"finish": None, "commit": None})
        for outcome in group:
            for name, cycle in (("finish", outcome.finished), ("commit", outcome.flipped)):
                if cycle is not None:
                    figures[name] = max(figures[name] or 0, cycle - outcome.submitted)
                    phase_largest[name] = max(phase_largest[name], (cycle - outcome.submitted, c))
    env.log.info("%s phase: job 0 finishes %s cycles after the carriers start", phase, finishes)
    env.log.info("%s phase: largest finish %d cycles (carrier %s), largest commit %d cycles (carrier %s) after the"
                 " descriptor, carrier 0 took %s%% of the chol admissions", phase, *phase_largest["finish"],
                 *phase_largest["commit"], None if share is None else round(share, 1))
    for c, figures in sorted(largest.items()):
        env.log.info("carrier %d, largest over the phases run so far: finish %s, commit %s cycles after the"
                     " descriptor", c, figures["finish"], figures["commit"])


def check_worst(env, outcomes):
    """At least one carrier's job 0 must have seen a strobe shortly before its finish."""
    gaps = [group[0].finished - group[0].strobe_before for group in outcomes
            if group[0].finished is not None and group[0].strobe_before is not None]
    env.log.info("worst phase: strobe %s cycles before each job 0 finish", gaps)
    env.check(gaps and 0 <= min(gaps) <= WORST_WINDOW,
              f"worst phase not reached: strobe {gaps} cycles before the job 0 finishes")




# SCENARIO

async def isolation_slots(env, phase):
    shares, monitor, _ = await start_carriers(env, {c: MAX_SUBBANDS for c in range(env.carriers)})
    answers = WriteAnswers("write_answers", env, env)
    start = env.cycle + WARMUP
    first = first_strobe(env, start, phase)
    env.log.info("%s phase: carriers 1 to C-1 start at cycle %d, the first strobe %d cycles later", phase, start,
                 first - start)
    cocotb.start_soon(slot_strobes(env, first))

    count = 2 if phase == "start" else 1
    zero = CarrierZero(start, first, {c: exact for c, (_, exact) in shares.items()})
    handover = Handover(count)
    zero_task = cocotb.start_soon(run_zero(env, zero, np.random.default_rng(80), monitor, handover))
    await env.until(start)
    others = [cocotb.start_soon(run_slotted(env, c, np.random.default_rng(81 + c), count, answers, handover))
              for c in range(1, env.carriers)]
    outcomes = [await task for task in others]
    await zero_task
    monitor.running = False

    env.log.info("carrier 0: %d descriptors rejected, %d jobs, %d committed", zero.rejected, len(zero.jobs),
                 len(zero.model.commits))
    env.check(zero.rejected >= 2, "carrier 0 saw fewer than two out-of-window descriptors")
    env.check(len(zero.stream) >= 2, f"carrier 0's stream ended after {len(zero.stream)} overruns")
    env.check(zero.overrun_checked, "carrier 0's overrun after its commit was not checked")
    env.check(len(zero.model.commits) > 0, "carrier 0 committed no job")
    share = log_load(env, monitor, zero, outcomes)
    record_figures(env, phase, start, outcomes, share)
    if phase == "worst":
        check_worst(env, outcomes)
    env.log.info("%s phase: run of %d cycles", phase, env.cycle - start)
    # Nearly every subband of these families takes the exact path, so no array window qualifies
    report_windows(monitor, shares, required=("exact path",), must_hold=range(1, env.carriers), least=8)
    jobs.bank_changes_on_strobes(env)

async def isolation_slot_start(env):
    await isolation_slots(env, "start")


async def isolation_slot_worst(env):
    await isolation_slots(env, "worst")


async def isolation_slot_middle(env):
    await isolation_slots(env, "middle")


PHASE_WATCHDOG = 1_200_000
scenario_test(isolation_slot_start, PHASE_WATCHDOG)
scenario_test(isolation_slot_middle, PHASE_WATCHDOG)
scenario_test(isolation_slot_worst, PHASE_WATCHDOG)
