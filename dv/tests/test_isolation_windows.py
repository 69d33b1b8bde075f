import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_isolation import ONE_MS, STROBE_PERIOD, report_windows, start_carriers, wait_end
from env.base import scenario_test
from model import channels, engine
from model.build import MAX_SUBBANDS


async def array_windows(env):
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
    report_windows(monitor, shares, required=("array",), must_hold=range(env.carriers))


scenario_test(array_windows, ONE_MS)
