import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_env import CarrierPlan, long_stalls, random_pauses
from env.base import scenario_test
from model import channels, engine, regmap as rm
from model.build import PAGE

STROBE_PERIOD = 2000
ONE_MS = 400_000


def apply_backpressure(env, seed):
    ram = env.ram
    ram.read_if.ar_channel.set_pause_generator(random_pauses(seed, 0.3))
    ram.read_if.r_channel.set_pause_generator(random_pauses(seed + 1, 0.4))
    ram.write_if.aw_channel.set_pause_generator(long_stalls(seed + 2, 0.02, 50, 300))
    ram.write_if.w_channel.set_pause_generator(long_stalls(seed + 3, 0.01, 50, 300))
    ram.write_if.b_channel.set_pause_generator(random_pauses(seed + 4, 0.3))


async def run_carriers(env, carriers, subbands_per_job, rng, channel_of, shares=None, tag_base=0xB00):
    submitted = []
    for c in carriers:
        cfg = jobs.job_config(env, c, subbands_per_job)
        await jobs.prepare_carrier(env, c, cfg, shares=None if shares is None else shares[c])
        subbands = [channel_of(c) for _ in range(subbands_per_job)]
        job = await jobs.submit_job(env, c, cfg, subbands, 0, tag=tag_base + c, bank=1)
        submitted.append((job, env.cycle))
    for c in carriers:
        await env.enable(c)
    return submitted


async def backpressure_all_carriers(env):
    rng = np.random.default_rng(61)
    apply_backpressure(env, 61)
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    carriers = list(range(env.carriers))
    submitted = await run_carriers(env, carriers, 3, rng,
                                   lambda c: channels.with_ratio(env.build, rng, 0.02, 0.6))
    for job, _ in submitted:
        await env.wait_job(job.carrier, job.desc.tag, limit=40_000)
        label = f"carrier {job.carrier}: "
        jobs.check_records(env, job, label)
        jobs.check_weights(env, job, label)
        await jobs.check_slot_record(env, job, engine.STATE_COMMITTED, label=label)
    env.log.info("peak read bursts outstanding under backpressure: %d", env.reads_peak)


async def isolation_shares(env):
    rng = np.random.default_rng(62)
    carriers = list(range(env.carriers))
    shares = {c: (40, 40) if c == 0 else (20, 20) for c in carriers}
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))

    # Carrier 0: an out-of-window descriptor, then a job of exact-path channels
    plan = CarrierPlan(0, env.build)
    cfg0 = jobs.job_config(env, 0, 4)
    await jobs.prepare_carrier(env, 0, cfg0, shares=shares[0])
    outside = plan.descriptor(1, env.cycle + ONE_MS, 0xC10)
    outside.h_base = (plan.window[1] + 8) * PAGE
    await env.submit(0, outside)
    fallback = [channels.quantize(channels.rayleigh(env.build, rng)) for _ in range(4)]
    heavy = await jobs.submit_job(env, 0, cfg0, fallback, 0, tag=0xC00, deadline=env.cycle + ONE_MS, bank=1)

    others = []
    for c in carriers[1:]:
        cfg = jobs.job_config(env, c, 4)
        await jobs.prepare_carrier(env, c, cfg, shares=shares[c])
        subbands = [channels.with_ratio(env.build, rng, 0.02, 0.6) for _ in range(4)]
        others.append((await jobs.submit_job(env, c, cfg, subbands, 0, tag=0xC00 + c,
                                             deadline=env.cycle + ONE_MS, bank=1), env.cycle))
    for c in carriers:
        await env.enable(c)

    for job, submitted_at in others:
        await env.wait_job(job.carrier, job.desc.tag)
        label = f"carrier {job.carrier}: "
        jobs.check_records(env, job, label)
        jobs.check_weights(env, job, label)
        await jobs.check_slot_record(env, job, engine.STATE_COMMITTED, label=label)
        env.log.info("%scommitted within %d cycles of its descriptor", label, env.cycle - submitted_at)
        error = await env.read_ok(rm.carrier(job.carrier, rm.ERROR))
        env.check(error == 0, f"{label}ERROR {error:#x}")
    env.check(await env.read_ok(rm.carrier(0, rm.ERROR)) & rm.ERROR_REJECTED, "carrier 0 descriptor not rejected")
    await env.wait_job(0, heavy.desc.tag)
    jobs.check_records(env, heavy, "carrier 0: ")


scenario_test(backpressure_all_carriers, 40_000 * 5)
scenario_test(isolation_shares, ONE_MS + 50_000)
