import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_families import FAMILIES, family_subbands, flip_cycles
from bzf_isolation import ONE_MS, STROBE_PERIOD, out_of_window, report_windows, run_other, start_carriers, wait_end
from env.base import scenario_test
from model import engine, regmap as rm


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

    rng = np.random.default_rng(90)
    zero_jobs = []
    for number in range(2):
        desc = out_of_window(env, 0xE100 + number)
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
    report_windows(monitor, shares, required=(), label="with rejections: " if with_rejects else "without: ")
    strobes.cancel()
    timing = {c: (flip_cycles(env, c), list(monitor.array.cycles[c])) for c in range(1, env.carriers)}
    return timing


async def rejection_timing(env, num_sub=12):
    runs = []
    for with_rejects in (True, False):
        if runs:
            await env.start()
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


scenario_test(rejection_timing, 400_000)
