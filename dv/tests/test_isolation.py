from dataclasses import dataclass, field

import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_families import FAMILIES, family_subbands
from bzf_isolation import (ENDED, ONE_MS, POLL, REJECT_INDEX, SLOT, WriteAnswers, out_of_window, report_windows,
                           run_slotted, slot_strobes, start_carriers, summary_of)
from env.base import scenario_test
from model import engine, regmap as rm
from model.build import MAX_SUBBANDS

OVERRUN_BUDGET = 10_000       # far below what 69 exact subbands take


# CARRIER 0

@dataclass
class CarrierZero:
    stop: bool = False
    disabled: bool = False
    overrun_checked: bool = False
    rejected: int = 0
    jobs: list = field(default_factory=list)
    model: engine.CarrierModel = field(default_factory=engine.CarrierModel)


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


async def submit_zero(env, zero, rng, number, num_sub, deadline=None):
    cfg = jobs.job_config(env, 0, num_sub)
    subbands = family_subbands(env.build, rng, num_sub, number, FAMILIES[:3])
    job = await jobs.submit_job(env, 0, cfg, subbands, number, tag=0xC000 + number, deadline=deadline)
    zero.jobs.append(job)
    return job


async def end_zero(env, zero, monitor, job, cause=engine.CAUSE_NONE):
    """Waits for a carrier 0 job and checks it by how it ended."""

    async def stop_check():
        if zero.stop and not zero.disabled:
            zero.disabled = True
            await env.enable(0, False)
            if monitor is not None:
                monitor.drop(0)

    label = f"carrier 0 job {job.desc.tag:#x}: "
    start = env.cycle
    while True:
        summary = await summary_of(env, 0, job.desc.tag)
        if summary is not None and summary.state in ENDED:
            break
        if summary is None and zero.disabled:
            # Dropped from the ring by the disable, with no results
            env.log.info("%sdropped from the ring at the disable", label)
            return None
        if env.cycle - start > 2 * ONE_MS:
            await env.dump_carrier(0, f"{label}did not end")
            raise AssertionError(f"{label}did not end")
        # A disable before the deadline would replace the overrun's cause, so it waits for the end
        if cause != engine.CAUSE_DEADLINE:
            await stop_check()
        await env.cycles(POLL)
    job.bank = zero.model.write_bank()
    if summary.state == engine.STATE_COMMITTED:
        env.check(cause == engine.CAUSE_NONE, f"{label}committed, expected stale with cause {cause}")
        jobs.check_records(env, job, label)
        jobs.check_weights(env, job, label)
        await jobs.check_slot_record(env, job, engine.STATE_COMMITTED, label=label)
        zero.model.flip(job.desc.tag, 0)
        return summary
    if zero.disabled and cause == engine.CAUSE_NONE:
        cause = engine.CAUSE_DISABLE
    jobs.check_aborted(env, job, cause, label)
    await jobs.check_slot_record(env, job, engine.STATE_STALE, cause, label)
    return summary


async def drop_at(env, monitor, cycle):
    while env.cycle < cycle:
        await env.cycles(16)
    monitor.drop(0)


async def overrun_zero(env, zero, rng, monitor, held, number, num_sub):
    """A job that cannot meet its deadline, so the carrier keeps its bank and held weights."""
    await reject_one(env, zero, zero.rejected)
    bank = int(env.dut.bank_sel_o.value) & 1
    deadline = env.cycle + OVERRUN_BUDGET
    if monitor is not None:
        cocotb.start_soon(drop_at(env, monitor, deadline))
    job = await submit_zero(env, zero, rng, number, num_sub, deadline=deadline)
    await end_zero(env, zero, monitor, job, engine.CAUSE_DEADLINE)
    label = "carrier 0 overrun: "
    await jobs.check_stale_job(env, job, engine.CAUSE_DEADLINE, label)
    env.check((int(env.dut.bank_sel_o.value) & 1) == bank == zero.model.bank,
              f"{label}bank_sel_o changed from {bank}")
    if held is not None and held.bank == zero.model.bank:
        jobs.check_weights(env, held, "carrier 0 held weights: ")
    await jobs.clear_flags(env, 0)
    zero.overrun_checked = True
    if monitor is not None:
        monitor.drop(0)


async def run_zero(env, zero, rng, monitor, num_sub=MAX_SUBBANDS, overrun_first=False):
    """Exact-path jobs, each behind an out-of-window descriptor, and one overrun.

    The overrun must fall while the other carriers compute. It follows the first commit
    where they run two jobs each, and otherwise comes first, before any commit.
    """
    number = 0
    if overrun_first:
        await overrun_zero(env, zero, rng, monitor, None, number, num_sub)
        number += 1
    else:
        await reject_one(env, zero, zero.rejected)
        held = await submit_zero(env, zero, rng, number, num_sub)
        number += 1
        await end_zero(env, zero, monitor, held)
        if not zero.stop and not zero.disabled:
            await overrun_zero(env, zero, rng, monitor, held, number, num_sub)
            number += 1
    while not zero.stop and number + 2 <= REJECT_INDEX:
        pair = []
        for _ in range(2):
            await reject_one(env, zero, zero.rejected)
            pair.append(await submit_zero(env, zero, rng, number, num_sub))
            number += 1
        for job in pair:
            await end_zero(env, zero, monitor, job)


# SLOT PHASES
# Each phase records when job 0 of each of carriers 1 to C-1 finished. The middle
# phase moves the strobes half a slot from the finishes of the slot-start phase, and
# the worst phase places one WORST_LEAD cycles before the earliest finish of the
# middle phase. Both run one job per carrier, with carrier 0 overrunning first, so
# the worst phase repeats the middle phase's stimulus and seed, and the two runs
# differ only from the first strobe that commits a carrier 0 job. check_worst fails
# the worst phase when its strobe did not land shortly before a finish.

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
    zero_task = cocotb.start_soon(run_zero(env, zero, np.random.default_rng(80), monitor, overrun_first=count == 1))
    others = [cocotb.start_soon(run_slotted(env, c, np.random.default_rng(81 + c), count, answers))
              for c in range(1, env.carriers)]
    outcomes = [await task for task in others]
    zero.stop = True
    await zero_task
    monitor.running = False

    env.log.info("carrier 0: %d descriptors rejected, %d jobs, %d committed", zero.rejected, len(zero.jobs),
                 len(zero.model.commits))
    env.check(zero.rejected >= 2, "carrier 0 saw fewer than two out-of-window descriptors")
    env.check(zero.overrun_checked, "the other carriers finished before carrier 0's overrun job")
    env.check(len(zero.model.commits) > 0, "carrier 0 committed no job")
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
