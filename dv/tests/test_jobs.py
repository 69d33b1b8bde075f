import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_env import CarrierPlan
from env.base import scenario_test
from model import channels, engine, regmap as rm
from model.build import PAGE

STROBE_PERIOD = 1200
SUBBANDS = 3


async def watch_commits(env, carrier, seen):
    last = None
    while True:
        value = await env.read_ok(rm.carrier(carrier, rm.COMMIT))
        if value != last and value:
            seen.append(value >> 16)
            last = value
        await env.cycles(200)


def moved_banks(env, carrier):
    base = CarrierPlan(carrier, env.build).base_page
    return ((base + 870) * PAGE, (base + 940) * PAGE)


async def check_commit(env, job, model):
    await env.wait_job(job.carrier, job.desc.tag)
    await jobs.check_slot_record(env, job, engine.STATE_COMMITTED, label=f"job {job.desc.tag:#x} ")
    model.flip(job.desc.tag, 0)


async def back_to_back_jobs(env):
    dut = env.dut
    rng = np.random.default_rng(21)
    c = 0
    settings = [
        dict(sigma2=(0, 0), thresholds=jobs.series_thresholds(0.25, 0.5, 0.75), target=(1, 0)),
        dict(sigma2=(13107, -11), thresholds=jobs.series_thresholds(0.5, 0.6, 0.9), target=(3, 4)),
        dict(sigma2=(0xFFFF, 10), thresholds=jobs.series_thresholds(0.1, 0.3, 0.95), target=(0x8000, -20),
             banks=moved_banks(env, c)),
    ]
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    commits = []
    model = engine.CarrierModel()
    submitted = []
    for index, changes in enumerate(settings):
        cfg = jobs.job_config(env, c, SUBBANDS, **changes)
        subbands = [channels.with_ratio(env.build, rng, 0.0, 0.6, sigma2=cfg.sigma2) for _ in range(SUBBANDS)]
        await jobs.prepare_carrier(env, c, cfg)
        job = await jobs.submit_job(env, c, cfg, subbands, index, tag=0x100 + index, bank=(index + 1) % 2)
        for expect in job.expect:
            env.log.info("job %d subband %d: r %.4f N %d sig %d e_out %d", index, expect.index,
                         expect.sub.ratio_float, expect.sub.terms, expect.sub.sig, cfg.e_out)
        submitted.append(job)
        if index == 0:
            await env.enable(c)
            cocotb.start_soon(watch_commits(env, c, commits))
        await jobs.wait_taken(env, c, index + 1)

        # The slot record of a job is cleared when the job after next takes the slot
        if index >= 1:
            await check_commit(env, submitted[index - 1], model)
    await check_commit(env, submitted[-1], model)
    env.check((int(dut.bank_sel_o.value) >> c & 1) == model.bank, "bank_sel_o after three commits")

    for job in submitted:
        label = f"job {job.desc.tag:#x} "
        jobs.check_records(env, job, label)
        jobs.check_weights(env, job, label)
    await env.cycles(400)
    env.check(commits == [job.desc.tag for job in submitted], f"commit order {commits}")
    env.check(len(env.bank_changes) == len(submitted), f"{len(env.bank_changes)} bank flips")
    jobs.bank_changes_on_strobes(env)


scenario_test(back_to_back_jobs, 120_000)
