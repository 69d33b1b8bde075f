from dataclasses import dataclass, field

import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_env import CarrierPlan, Env
from bzf_families import FAMILIES, family_subbands, flip_cycles
from bzf_share_monitor import ShareMonitor
from model import channels, engine, regmap as rm
from model.build import MAX_SUBBANDS, PAGE

STROBE_PERIOD = 2000
ONE_MS = 400_000
POLL = 256
LOOKAHEAD = 8                 # results still missing when the next descriptor is handed over
OVERRUN_BUDGET = 10_000       # far below what 69 exact subbands take
REJECT_INDEX = 7              # memory slot of the out-of-window descriptors, never read
ENDED = (engine.STATE_COMMITTED, engine.STATE_STALE)


def isolation_shares(env):
    return {c: (40, 40) if c == 0 else (20, 20) for c in range(env.carriers)}


async def summary_of(env, carrier, tag):
    slot = await env.job_slot(carrier, tag)
    if slot is None:
        return None
    summary, _, _ = await env.job_record(carrier, slot)
    return summary


async def wait_results(env, carrier, tag, count):
    while True:
        summary = await summary_of(env, carrier, tag)
        if summary is not None and (summary.with_result >= count or summary.state in ENDED):
            return
        await env.cycles(POLL)


async def wait_end(env, carrier, tag, limit, on_poll=None):
    start = env.cycle
    while env.cycle - start < limit:
        summary = await summary_of(env, carrier, tag)
        if summary is not None and summary.state in ENDED:
            return summary
        if on_poll is not None:
            await on_poll()
        await env.cycles(POLL)
    await env.dump_carrier(carrier, f"job {tag:#x} did not end within {limit} cycles")
    raise AssertionError(f"carrier {carrier} job {tag:#x} did not end within {limit} cycles")


# CARRIERS 1 TO C-1

@dataclass
class Outcome:
    job: jobs.Job
    submitted: int
    flipped: int = None


async def run_other(env, c, rng, count, num_sub=MAX_SUBBANDS):
    """Back-to-back jobs of the four channel families, each due 1 ms after its descriptor."""
    cfg = jobs.job_config(env, c, num_sub)
    outcomes = []
    for number in range(count):
        subbands = family_subbands(env.build, rng, num_sub, number + c)
        submitted = env.cycle
        job = await jobs.submit_job(env, c, cfg, subbands, number, tag=0xD000 + 0x100 * c + number,
                                    deadline=(submitted + ONE_MS) & 0xFFFFFFFF, bank=1 - number % 2)
        outcomes.append(Outcome(job, submitted))
        if number + 1 < count:
            await wait_results(env, c, job.desc.tag, num_sub - LOOKAHEAD)
    for outcome in outcomes:
        await wait_end(env, c, outcome.job.desc.tag, ONE_MS + 50_000)
    flips = flip_cycles(env, c)
    for number, outcome in enumerate(outcomes):
        job = outcome.job
        label = f"carrier {c} job {number}: "
        jobs.check_records(env, job, label)
        jobs.check_weights(env, job, label)
        await jobs.check_slot_record(env, job, engine.STATE_COMMITTED, label=label)
        if env.check(number < len(flips), f"{label}bank_sel_o did not flip"):
            outcome.flipped = flips[number]
            latency = outcome.flipped - outcome.submitted
            env.log.info("%scommitted %d cycles after its descriptor", label, latency)
            env.check(latency <= ONE_MS, f"{label}committed {latency} cycles after its descriptor")
    error = await env.read_ok(rm.carrier(c, rm.ERROR))
    env.check(error == 0, f"carrier {c}: ERROR {error:#x}")
    return outcomes


# CARRIER 0

@dataclass
class CarrierZero:
    stop: bool = False
    disabled: bool = False
    rejected: int = 0
    jobs: list = field(default_factory=list)
    model: engine.CarrierModel = field(default_factory=engine.CarrierModel)


async def reject_one(env, zero, number):
    """An out-of-window descriptor: rejected whole, reported, and no memory touched."""
    plan = CarrierPlan(0, env.build)
    cfg = jobs.job_config(env, 0, MAX_SUBBANDS)
    desc = plan.descriptor(REJECT_INDEX, (env.cycle + ONE_MS) & 0xFFFFFFFF, 0xE000 + number)
    desc.h_base = (plan.window[1] + 8) * PAGE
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
            if monitor is not None:
                monitor.drop(0)


# SCENARIOS

async def start_carriers(env, sizes):
    """Programs and enables every carrier with the isolation shares, and starts the share monitor."""
    shares = isolation_shares(env)
    monitor = ShareMonitor(env)
    cocotb.start_soon(monitor.run())
    cfgs = {}
    for c in range(env.carriers):
        cfgs[c] = jobs.job_config(env, c, sizes[c])
        await jobs.prepare_carrier(env, c, cfgs[c], shares=shares[c])
        await env.enable(c)
    return shares, monitor, cfgs


async def scenario_isolation(env):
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
    env.check(len(zero.model.commits) > 0, "carrier 0 committed no job")
    latencies = {group[0].job.carrier: max((o.flipped - o.submitted for o in group if o.flipped is not None),
                                           default=None) for group in outcomes}
    env.log.info("worst commit after descriptor per carrier: %s cycles, run of %d cycles", latencies,
                 env.cycle - first)
    # Every family takes the exact path, whose backlog empties between picks, so no window may qualify here
    monitor.report({c: shares[c][0] for c in shares}, {c: shares[c][1] for c in shares}, required=())
    jobs.bank_changes_on_strobes(env)
    env.finish()


async def scenario_array_windows(env):
    """Series subbands on every carrier, sized so that all stay backlogged on the array together."""
    rng = np.random.default_rng(85)
    sizes = {c: MAX_SUBBANDS if c == 0 else MAX_SUBBANDS // 2 for c in range(env.carriers)}
    shares, monitor, cfgs = await start_carriers(env, sizes)
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    submitted = []
    for c in range(env.carriers):
        subbands = [channels.with_ratio(env.build, rng, 0.02, 0.6) for _ in range(sizes[c])]
        submitted.append(await jobs.submit_job(env, c, cfgs[c], subbands, 0, tag=0xB100 + c, bank=1))
    for job in submitted:
        await wait_end(env, job.carrier, job.desc.tag, ONE_MS)
    monitor.running = False
    for job in submitted:
        label = f"carrier {job.carrier}: "
        jobs.check_records(env, job, label)
        jobs.check_weights(env, job, label)
        await jobs.check_slot_record(env, job, engine.STATE_COMMITTED, label=label)
    monitor.report({c: shares[c][0] for c in shares}, {c: shares[c][1] for c in shares}, required=("array",))
    env.finish()


async def placeholder(env, c, desc):
    """The register writes of a submission, with the tail left where it was."""
    tail = await env.read_ok(rm.carrier(c, rm.RING_TAIL))
    entry = tail % engine.RING_ENTRIES
    for word, value in enumerate(desc.words()):
        await env.write_ok(rm.ring_word(c, entry, word), value)
    await env.write_ok(rm.carrier(c, rm.RING_TAIL), tail)


async def timing_run(env, with_rejects, num_sub):
    """One run of short jobs on every carrier; out-of-window descriptors on carrier 0 or the same writes without."""
    shares, monitor, _ = await start_carriers(env, {c: num_sub for c in range(env.carriers)})
    strobes = cocotb.start_soon(env.strobe_every(STROBE_PERIOD))

    plan = CarrierPlan(0, env.build)
    rng = np.random.default_rng(90)
    zero_jobs = []
    for number in range(2):
        desc = plan.descriptor(REJECT_INDEX, (env.cycle + ONE_MS) & 0xFFFFFFFF, 0xE100 + number)
        desc.h_base = (plan.window[1] + 8) * PAGE
        if with_rejects:
            await env.submit(0, desc)
        else:
            await placeholder(env, 0, desc)
        cfg = jobs.job_config(env, 0, num_sub)
        subbands = family_subbands(env.build, rng, num_sub, number, FAMILIES[:3])
        zero_jobs.append(await jobs.submit_job(env, 0, cfg, subbands, number, tag=0xC100 + number))
    others = [cocotb.start_soon(run_other(env, c, np.random.default_rng(91 + c), 1, num_sub))
              for c in range(1, env.carriers)]
    for task in others:
        await task
    for job in zero_jobs:
        await wait_end(env, 0, job.desc.tag, ONE_MS)
    error = await env.read_ok(rm.carrier(0, rm.ERROR))
    env.check(bool(error & rm.ERROR_REJECTED) == with_rejects,
              f"carrier 0 ERROR {error:#x} with{'' if with_rejects else 'out'} rejected descriptors")
    monitor.running = False
    monitor.report({c: shares[c][0] for c in shares}, {c: shares[c][1] for c in shares}, required=(),
                   label="with rejections: " if with_rejects else "without: ")
    strobes.cancel()
    timing = {c: (flip_cycles(env, c), list(monitor.array.cycles[c])) for c in range(1, env.carriers)}
    return timing


async def scenario_rejection_timing(env, num_sub=12):
    runs = []
    for with_rejects in (True, False):
        if runs:
            await env.start()
            env.bank_changes = []
            env.strobes = []
            env.slot = 0
        runs.append(await timing_run(env, with_rejects, num_sub))
    rejected, clean = runs
    for c in range(1, env.carriers):
        flips, admissions = rejected[c]
        clean_flips, clean_admissions = clean[c]
        env.check(flips == clean_flips, f"carrier {c}: flips at {flips} with rejections, {clean_flips} without")
        shifts = [abs(a - b) for a, b in zip(admissions, clean_admissions)]
        env.check(len(admissions) == len(clean_admissions),
                  f"carrier {c}: {len(admissions)} admissions with rejections, {len(clean_admissions)} without")
        env.log.info("carrier %d: flips %s in both runs, largest admission shift %d cycles", c, flips,
                     max(shifts) if shifts else 0)
    env.finish()


@cocotb.test()
async def test_isolation_full(dut):
    env = Env(dut, watchdog_cycles=1_500_000)
    await env.start()
    await scenario_isolation(env)


@cocotb.test()
async def test_array_windows(dut):
    env = Env(dut, watchdog_cycles=ONE_MS)
    await env.start()
    await scenario_array_windows(env)


@cocotb.test()
async def test_rejection_timing(dut):
    env = Env(dut, watchdog_cycles=400_000)
    await env.start()
    await scenario_rejection_timing(env)
