import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_families import family_subbands, flip_cycles
from env.base import scenario_test
from model import numerics as nm, regmap as rm
from model.build import MAX_SUBBANDS

STROBE_PERIOD = 2000
ONE_MS = 400_000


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
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))

    submitted = []
    first = None
    for c, cfg in enumerate(cfgs):
        job = await jobs.submit_job(env, c, cfg, loads[c], 0, tag=0xF00 + c,
                                    deadline=(env.cycle + ONE_MS) & 0xFFFFFFFF, bank=1)
        first = env.cycle if first is None else first
        submitted.append(job)
        env.log.info("carrier %d: path mix %s", c, path_mix(job))

    for job in submitted:
        await env.wait_job(job.carrier, job.desc.tag, poll=256, limit=ONE_MS + 50_000)
    last = 0
    for job in submitted:
        c = job.carrier
        label = f"carrier {c}: "
        await jobs.check_committed(env, job, label)
        flips = flip_cycles(env, c)
        if env.check(len(flips) == 1, f"{label}bank_sel_o flipped {len(flips)} times"):
            last = max(last, flips[0])
            env.log.info("%scommitted %d cycles after the first descriptor", label, flips[0] - first)
        error = await env.read_ok(rm.carrier(c, rm.ERROR))
        env.check(error == 0, f"{label}ERROR {error:#x}")
    jobs.bank_changes_on_strobes(env)
    env.log.info("refresh of %d carriers: %d cycles from the first descriptor to the last commit", env.carriers,
                 last - first)
    env.check(last - first <= ONE_MS, f"refresh took {last - first} cycles, over 1 ms")


scenario_test(refresh_all_carriers, ONE_MS + 100_000)
