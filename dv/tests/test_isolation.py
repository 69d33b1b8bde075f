from dataclasses import dataclass, field

import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_families import FAMILIES, family_subbands
from bzf_isolation import (ENDED, ONE_MS, POLL, REJECT_INDEX, STROBE_PERIOD, out_of_window, report_windows,
                           run_other, start_carriers, summary_of)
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


async def run_zero(env, zero, rng, monitor, num_sub=MAX_SUBBANDS, overrun=True):
    """Exact-path jobs two at a time, with an out-of-window descriptor ahead of each."""
    number = 0
    while not zero.stop and number + 2 <= REJECT_INDEX:
        pair = []
        for _ in range(2):
            await reject_one(env, zero, zero.rejected)
            pair.append(await submit_zero(env, zero, rng, number, num_sub))
            number += 1
        held = pair[-1]
        for job in pair:
            await end_zero(env, zero, monitor, job)

        # Overrun: the job cannot meet its deadline and the carrier keeps its bank
        if overrun and not zero.stop and not zero.disabled:
            overrun = False
            await reject_one(env, zero, zero.rejected)
            bank = int(env.dut.bank_sel_o.value) & 1
            deadline = env.cycle + OVERRUN_BUDGET
            if monitor is not None:
                cocotb.start_soon(drop_at(env, monitor, deadline))
            job = await submit_zero(env, zero, rng, number, num_sub, deadline=deadline)
            number += 1
            await end_zero(env, zero, monitor, job, engine.CAUSE_DEADLINE)
            label = "carrier 0 overrun: "
            await jobs.check_stale_job(env, job, engine.CAUSE_DEADLINE, label)
            env.check((int(env.dut.bank_sel_o.value) & 1) == bank == zero.model.bank,
                      f"{label}bank_sel_o changed from {bank}")
            if held.bank == zero.model.bank:
                jobs.check_weights(env, held, "carrier 0 held weights: ")
            await jobs.clear_flags(env, 0)
            zero.overrun_checked = True
            if monitor is not None:
                monitor.drop(0)


# SCENARIO

async def isolation_full(env):
    shares, monitor, _ = await start_carriers(env, {c: MAX_SUBBANDS for c in range(env.carriers)})
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    first = env.cycle

    zero = CarrierZero()
    zero_task = cocotb.start_soon(run_zero(env, zero, np.random.default_rng(80), monitor))
    others = [cocotb.start_soon(run_other(env, c, np.random.default_rng(81 + c), 2))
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
    latencies = {group[0].job.carrier: max((o.flipped - o.submitted for o in group if o.flipped is not None),
                                           default=None) for group in outcomes}
    env.log.info("worst commit after descriptor per carrier: %s cycles, run of %d cycles", latencies,
                 env.cycle - first)
    # Nearly every subband of these families takes the exact path, so no array window qualifies
    report_windows(monitor, shares, required=("exact path",), must_hold=range(1, env.carriers), least=8)
    jobs.bank_changes_on_strobes(env)


scenario_test(isolation_full, 1_500_000)
