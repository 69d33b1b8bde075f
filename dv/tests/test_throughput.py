import cocotb
import numpy as np

import bzf_jobs as jobs
from env.base import scenario_test
from model import channels, engine
from model.build import CYCLE_LIMIT

SUBBANDS = 16
TERMS = 3


async def series_throughput(env):
    rng = np.random.default_rng(41)
    c = 0
    cfg = jobs.job_config(env, c, SUBBANDS, thresholds=jobs.series_thresholds(0.2, 0.6, 0.9))
    subbands = [channels.with_ratio(env.build, rng, 0.3, 0.5) for _ in range(SUBBANDS)]
    await jobs.prepare_carrier(env, c, cfg)
    cocotb.start_soon(env.strobe_every(4000))
    job = await jobs.submit_job(env, c, cfg, subbands, 0, tag=0x900, bank=1)
    assert all(expect.sub.terms == TERMS for expect in job.expect)
    await env.enable(c)
    await env.wait_job(c, job.desc.tag)
    jobs.check_records(env, job)
    jobs.check_weights(env, job)

    # First weight burst of every subband marks its output
    bank = cfg.banks[1]
    starts = []
    for index in range(SUBBANDS):
        address = engine.weight_address(env.build, bank, index)
        cycles = [cycle for cycle, burst, _ in env.aw_log if burst == address]
        env.check(len(cycles) == 1, f"subband {index}: {len(cycles)} bursts at its first weight address")
        starts.append(cycles[0] if cycles else 0)
    per_subband = (starts[-1] - starts[0]) / (SUBBANDS - 1)
    first_read = env.ar_log[0][0]
    whole = (env.last_b_cycle - first_read) / SUBBANDS
    limit = CYCLE_LIMIT[env.build.name]
    env.log.info("throughput: %.1f cycles per subband between outputs, %.1f over the whole job (limit %d)",
                 per_subband, whole, limit)
    for diagonal in (False, True):
        macs = env.build.macs_per_subband(TERMS, diagonal_first_step=diagonal)
        use = macs / (env.build.lanes * per_subband) if per_subband > 0 else 0.0
        env.log.info("array use %.1f%% for %d complex MACs per subband%s", 100 * use, macs,
                     " with a diagonal first series step" if diagonal else "")
    env.check(0 < per_subband <= limit, f"{per_subband:.1f} cycles per subband, limit {limit}")


scenario_test(series_throughput, 80_000)
