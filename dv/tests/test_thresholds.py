from fractions import Fraction

import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_env import cover_threshold
from env.base import scenario_test
from model import channels, engine, numerics as nm

STROBE_PERIOD = 1500


def worst_row_threshold(build, leak, seed):
    """A channel and the threshold code that its worst row meets exactly."""
    subband = channels.power_of_two_diagonal(build, np.random.default_rng(seed), leak)
    sub = nm.analyse(*subband, (0, 0), (0, 0, 0))
    worst = max(range(build.layers), key=lambda i: Fraction(sub.rowsum[i], sub.diag[i]))
    assert (sub.rowsum[worst] << 16) % sub.diag[worst] == 0
    return subband, (sub.rowsum[worst] << 16) // sub.diag[worst]


def leak_for(build, target, seed):
    """Leak size whose exact ratio is closest to target, by bisection."""
    low, high = 1, 8000
    while high - low > 1:
        middle = (low + high) // 2
        _, code = worst_row_threshold(build, middle, seed)
        if code < target * 65536:
            low = middle
        else:
            high = middle
    return high


def edge_channels(build, ratios, seed):
    return [worst_row_threshold(build, leak_for(build, ratio, seed + index), seed + index)
            for index, ratio in enumerate(ratios)]


async def run_threshold_job(env, placed, thresholds, tag):
    c = 0
    subbands = [subband for subband, _ in placed]
    cfg = jobs.job_config(env, c, len(subbands), thresholds=thresholds)
    await jobs.prepare_carrier(env, c, cfg)
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    job = await jobs.submit_job(env, c, cfg, subbands, 0, tag=tag, bank=1)
    for expect in job.expect:
        env.log.info("subband %d: r %.5f path %d terms %d", expect.index, expect.sub.ratio_float,
                     expect.sub.path, expect.sub.terms)
    await env.enable(c)
    await env.wait_job(c, tag)
    jobs.check_records(env, job)
    jobs.check_weights(env, job)
    await jobs.check_slot_record(env, job, engine.STATE_COMMITTED)
    return job


async def thresholds_series_edges(env):
    build = env.build
    placed = edge_channels(build, (0.30, 0.50, 0.20, 0.40, 0.60), seed=100)
    codes = [code for _, code in placed]
    thresholds = (codes[0], codes[1], codes[4] + 1)
    expected_terms = [3, 4, 2, 3, 4]
    subs = [nm.analyse(*subband, (0, 0), thresholds) for subband, _ in placed]
    assert [sub.terms for sub in subs] == expected_terms, "channel construction missed its bands"
    cover_threshold(1)
    cover_threshold(2)
    await run_threshold_job(env, placed, thresholds, tag=0x71)


async def threshold_three_exact(env):
    build = env.build
    placed = edge_channels(build, (0.20, 0.40, 0.60), seed=200)
    codes = [code for _, code in placed]
    thresholds = (codes[0] + 1, codes[1] + 1, codes[2])
    subs = [nm.analyse(*subband, (0, 0), thresholds) for subband, _ in placed]
    assert [sub.terms for sub in subs] == [2, 3, 0] and subs[2].path == nm.PATH_EXACT
    cover_threshold(3)
    await run_threshold_job(env, placed, thresholds, tag=0x72)


scenario_test(thresholds_series_edges, 60_000)
scenario_test(threshold_three_exact, 60_000)
