import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_families import family_subbands, flip_cycles
from bzf_isolation import ONE_MS, SLOT, Outcome, WriteAnswers, check_slot_commit, finish_of, slot_strobes
from env.base import scenario_test
from model import numerics as nm, regmap as rm
from model.build import MAX_SUBBANDS


def path_mix(job):
    mix = {"series": 0, "exact": 0, "singular": 0, "either": 0}
    for expect in job.expect:
        if expect.sub.path == nm.PATH_SERIES:
            mix["series"] += 1
        elif expect.result == nm.RESULT_SINGULAR:
            mix["singular"] += 1
        elif expect.result is None:
            mix["either"] += 1
        else:
            mix["exact"] += 1
    return mix


async def refresh_all_carriers(env):
    """Every carrier refreshes all 69 subbands at once."""
    rng = np.random.default_rng(95)
    cfgs = [jobs.job_config(env, c, MAX_SUBBANDS) for c in range(env.carriers)]
    for c, cfg in enumerate(cfgs):
        await jobs.prepare_carrier(env, c, cfg)
        await env.enable(c)
    loads = [family_subbands(env.build, rng, MAX_SUBBANDS, c) for c in range(env.carriers)]
    answers = WriteAnswers("write_answers", env, env)

    # Slots start with the first descriptor
    first = env.cycle
    cocotb.start_soon(slot_strobes(env, first + SLOT))
    outcomes = []
    for c, cfg in enumerate(cfgs):
        submitted = env.cycle
        job = await jobs.submit_job(env, c, cfg, loads[c], 0, tag=0xF00 + c,
                                    deadline=(submitted + ONE_MS) & 0xFFFFFFFF, bank=1)
        outcomes.append(Outcome(job, submitted))
        env.log.info("carrier %d: path mix %s", c, path_mix(job))

    for outcome in outcomes:
        job = outcome.job
        await env.wait_job(job.carrier, job.desc.tag, poll=256, limit=ONE_MS + 50_000)
    finish = commit = 0
    for outcome in outcomes:
        job = outcome.job
        c = job.carrier
        label = f"carrier {c}: "
        outcome.finished = finish_of(env, answers, job, outcome.submitted, label)
        await jobs.check_committed(env, job, label)
        flips = flip_cycles(env, c)
        if env.check(len(flips) == 1, f"{label}bank_sel_o flipped {len(flips)} times"):
            outcome.flipped = flips[0]
            check_slot_commit(env, outcome, await env.read_ok(rm.carrier(c, rm.COMMIT)), label)
            commit = max(commit, outcome.flipped - first)
        if outcome.finished is not None:
            finish = max(finish, outcome.finished - first)
            env.log.info("%sfinished %d and committed %s cycles after the first descriptor", label,
                         outcome.finished - first, None if outcome.flipped is None else outcome.flipped - first)
        error = await env.read_ok(rm.carrier(c, rm.ERROR))
        env.check(error == 0, f"{label}ERROR {error:#x}")
    jobs.bank_changes_on_strobes(env)
    env.log.info("refresh of %d carriers: %d cycles from the first descriptor to the last write answered, %d to"
                 " the last commit", env.carriers, finish, commit)
    env.check(commit <= ONE_MS, f"refresh took {commit} cycles, over 1 ms")


scenario_test(refresh_all_carriers, ONE_MS + 100_000)
