from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import Event

import bzf_jobs as jobs
from bzf_families import FAMILIES, family_subbands
from bzf_isolation import (ENDED, ONE_MS, POLL, REJECT_INDEX, SLOT, Handover, WriteAnswers, out_of_window,
                           report_windows, run_slotted, slot_strobes, start_carriers, summary_of)
from env.base import scenario_test
from model import engine, regmap as rm
from model.build import MAX_SUBBANDS

OVERRUN_BUDGET = 10_000       # far below what 69 exact subbands take, also with carrier 0 alone
RESUME_LEAD = 5_000
RUNNING, WAITING, DONE = range(3)


# CARRIER 0

@dataclass
class CarrierZero:
    overrun_checked: bool = False
    rejected: int = 0
    stream: list = field(default_factory=list)
    bursts: list = field(default_factory=list)
    computed: int = 0
    jobs: list = field(default_factory=list)
    model: engine.CarrierModel = field(default_factory=engine.CarrierModel)
    handed_over: Event = field(default_factory=Event)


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


async def submit_zero(env, zero, rng, num_sub, deadline=None):
    """A job behind an out-of-window descriptor, in the next of the memory slots below REJECT_INDEX."""
    await reject_one(env, zero, zero.rejected)
    number = len(zero.jobs)
    cfg = jobs.job_config(env, 0, num_sub)
    subbands = family_subbands(env.build, rng, num_sub, number, FAMILIES[:3])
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


def next_strobe(env, first):
    return env.strobes[-1][0] + SLOT if env.strobes and env.strobes[-1][0] >= first else first


async def stream_burst(env, zero, rng, monitor, handover, bank, num_sub):
    """Overrunning jobs, one always waiting behind the running one, while the other carriers compute.

    The deadlines lie OVERRUN_BUDGET apart, so each job starts when the one before it
    has drained after its abort and runs to its own deadline.
    """
    begin = env.cycle
    deadline = env.cycle + OVERRUN_BUDGET
    queue = []
    for _ in range(2):
        cocotb.start_soon(drop_at(env, monitor, deadline))
        queue.append(await submit_zero(env, zero, rng, num_sub, deadline=deadline))
        deadline += OVERRUN_BUDGET
        zero.handed_over.set()
    state = RUNNING
    while queue:
        job = queue.pop(0)
        label = f"carrier 0 stream job {job.desc.tag:#x}: "
        stale = await end_zero(env, zero, job, engine.CAUSE_DEADLINE)
        await check_overrun(env, zero, job, bank, None, label)
        zero.stream.append(job)
        zero.computed += num_sub - len(stale)
        if not queue:
            zero.bursts.append((begin, job.desc.deadline))
            break

        # The next job's flags must not be set before this job's are cleared
        running = queue[0]
        env.check(env.cycle < running.desc.deadline,
                  f"{label}flags cleared at cycle {env.cycle}, after the next deadline {running.desc.deadline}")
        state = await others_state(env, handover)
        seen = env.cycle
        if state != RUNNING:
            continue
        cocotb.start_soon(drop_at(env, monitor, deadline))
        queue.append(await submit_zero(env, zero, rng, num_sub, deadline=deadline))
        deadline += OVERRUN_BUDGET
        while await env.job_slot(0, queue[-1].desc.tag) is None and env.cycle < running.desc.deadline:
            await env.cycles(8)
        env.check(env.cycle < running.desc.deadline,
                  f"carrier 0 stream job {queue[-1].desc.tag:#x}: not taken before the deadline of the job ahead")
    monitor.drop(0)

    # A strobe since the others were seen waiting may have let them hand over again
    if state == WAITING and env.strobes and env.strobes[-1][0] > seen:
        return RUNNING
    return state


async def run_zero(env, zero, rng, monitor, handover, first, num_sub=MAX_SUBBANDS):
    """Streams of overrunning jobs, then a job that commits and an overrun against its held weights.

    The stream pauses while every other carrier waits for its strobe and starts again
    RESUME_LEAD cycles before that strobe. Carrier 0 commits only after the other
    carriers have finished, so that every strobe before then finds it busy.
    """
    bank = int(env.dut.bank_sel_o.value) & 1
    while (state := await stream_burst(env, zero, rng, monitor, handover, bank, num_sub)) != DONE:
        if state == WAITING:
            await env.until(next_strobe(env, first) - RESUME_LEAD)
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


def log_load(env, monitor, shares, zero, outcomes):
    """Carrier 0's use of the exact path while carriers 1 to C-1 computed.

    Those carriers compute from a descriptor to its finish, and every such span
    must lie inside a burst of carrier 0's stream, from its first hand-over to its
    last deadline.
    """
    spans = [(outcome.submitted, outcome.finished) for group in outcomes for outcome in group
             if outcome.finished is not None]
    if not env.check(spans, "no finish of carriers 1 to C-1 was seen"):
        return
    for low, high in spans:
        env.check(any(begin <= low and high <= end for begin, end in zero.bursts),
                  f"carriers 1 to C-1 computed from cycle {low} to {high}, outside carrier 0's bursts {zero.bursts}")
    busy = union(spans)
    admitted = [sum(any(low <= cycle <= high for low, high in busy) for cycle in monitor.exact.cycles[c])
                for c in range(env.carriers)]
    gap = 0
    for low, high in busy:
        inside = [low] + [cycle for cycle in monitor.exact.cycles[0] if low <= cycle <= high] + [high]
        gap = max(gap, max(later - earlier for earlier, later in zip(inside, inside[1:])))
    share = shares[0][1] / sum(exact for _, exact in shares.values())
    env.log.info("carrier 0 load: %d stream jobs in bursts %s, each aborted at its deadline, %d of their subbands"
                 " computed", len(zero.stream), zero.bursts, zero.computed)
    env.log.info("carrier 0 load: over the %d cycles in which carriers 1 to C-1 computed, chol admissions per"
                 " carrier %s, carrier 0 %.0f%% of them against an exact share of %.0f%%, its longest gap between"
                 " admissions %d cycles", sum(high - low for low, high in busy), admitted,
                 100 * admitted[0] / max(1, sum(admitted)), 100 * share, gap)
    env.check(admitted[0] > 0, "carrier 0 took no chol admission while the other carriers computed")


# SLOT PHASES
# Each phase records when job 0 of each of carriers 1 to C-1 finished. The middle
# phase moves the strobes half a slot from the finishes of the slot-start phase, and
# the worst phase places one WORST_LEAD cycles before the earliest finish of the
# middle phase. Both run one job per carrier and carrier 0 commits only after the
# others have finished, so the worst phase repeats the middle phase's stimulus and
# seed, and the two runs differ only from the first strobe that commits a job.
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


def record_figures(env, phase, start, outcomes):
    finishes = observed.setdefault(phase, {})
    for group in outcomes:
        c = group[0].job.carrier
        if group[0].finished is not None:
            finishes[c] = group[0].finished - start
        figures = largest.setdefault(c, {"finish": None, "commit": None})
        for outcome in group:
            for name, cycle in (("finish", outcome.finished), ("commit", outcome.flipped)):
                if cycle is not None:
                    figures[name] = max(figures[name] or 0, cycle - outcome.submitted)
    env.log.info("%s phase: job 0 finishes %s cycles after the carriers start", phase, finishes)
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
    start = env.cycle
    first = first_strobe(env, start, phase)
    env.log.info("%s phase: first strobe %d cycles after the carriers start", phase, first - start)
    cocotb.start_soon(slot_strobes(env, first))

    count = 2 if phase == "start" else 1
    zero = CarrierZero()
    handover = Handover(count)
    zero_task = cocotb.start_soon(run_zero(env, zero, np.random.default_rng(80), monitor, handover, first))
    await zero.handed_over.wait()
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
    log_load(env, monitor, shares, zero, outcomes)
    record_figures(env, phase, start, outcomes)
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
