import cocotb
import numpy as np

import bzf_jobs as jobs
from env.base import scenario_test
from model import channels, engine

STROBE_PERIOD = 4000


def exact_channels(build, rng):
    floats = [channels.rayleigh(build, rng), channels.correlated(build, rng),
              channels.line_of_sight(build, rng), channels.rank_deficient(build, rng),
              channels.weaken_user(channels.rayleigh(build, rng))]
    subbands = [channels.quantize(h) for h in floats]
    re, im, _ = channels.saturated(build, rng, 127)
    subbands.append((re, im, 127))
    re, im, _ = channels.saturated(build, rng, -128)
    subbands.append((re, im, -128))
    return subbands


async def run_exact(env, sigma2, seed, tag):
    rng = np.random.default_rng(seed)
    c = 0
    subbands = exact_channels(env.build, rng)
    cfg = jobs.job_config(env, c, len(subbands), sigma2=sigma2)
    await jobs.prepare_carrier(env, c, cfg)
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    job = await jobs.submit_job(env, c, cfg, subbands, 0, tag=tag, bank=1)
    for expect in job.expect:
        env.log.info("subband %d: path %d r %.3f expected result %s", expect.index, expect.sub.path,
                     expect.sub.ratio_float, expect.result)
    await env.enable(c)
    await env.wait_job(c, tag)
    jobs.check_records(env, job)
    jobs.check_weights(env, job)
    await jobs.check_slot_record(env, job, engine.STATE_COMMITTED)


async def exact_path_zero_forcing(env):
    await run_exact(env, (0, 0), seed=51, tag=0xA00)


async def exact_path_regularized(env):
    await run_exact(env, (13107, -11), seed=52, tag=0xA01)


scenario_test(exact_path_zero_forcing, 150_000)
scenario_test(exact_path_regularized, 150_000)
