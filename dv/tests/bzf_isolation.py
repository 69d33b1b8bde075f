from dataclasses import dataclass

import cocotb

import bzf_jobs as jobs
from bzf_env import CarrierPlan
from bzf_families import family_subbands, flip_cycles
from bzf_share_monitor import ShareMonitor
from model import engine, regmap as rm
from model.build import MAX_SUBBANDS, PAGE

STROBE_PERIOD = 2000
ONE_MS = 400_000
POLL = 256
LOOKAHEAD = 8                 # results still missing when the next descriptor is handed over
REJECT_INDEX = 7              # memory slot of the out-of-window descriptors, never read
ENDED = (engine.STATE_COMMITTED, engine.STATE_STALE)


# JOB STATE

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
        await jobs.check_committed(env, job, label)
        if env.check(number < len(flips), f"{label}bank_sel_o did not flip"):
            outcome.flipped = flips[number]
            latency = outcome.flipped - outcome.submitted
            env.log.info("%scommitted %d cycles after its descriptor", label, latency)
            env.check(latency <= ONE_MS, f"{label}committed {latency} cycles after its descriptor")
    error = await env.read_ok(rm.carrier(c, rm.ERROR))
    env.check(error == 0, f"carrier {c}: ERROR {error:#x}")
    return outcomes


# SETUP AND REPORT

def out_of_window(env, tag):
    """A carrier 0 descriptor whose H lies past the window, from a memory slot that is never read."""
    plan = CarrierPlan(0, env.build)
    desc = plan.descriptor(REJECT_INDEX, (env.cycle + ONE_MS) & 0xFFFFFFFF, tag)
    desc.h_base = (plan.window[1] + 8) * PAGE
    return desc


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


def report_windows(monitor, shares, required, label="", **holding):
    return monitor.report({c: shares[c][0] for c in shares}, {c: shares[c][1] for c in shares},
                          required=required, label=label, **holding)
