import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_families import flip_cycles
from bzf_isolation import ONE_MS, POLL, STROBE_PERIOD, report_windows, start_carriers, wait_end
from env.base import scenario_test
from model import channels, engine, regmap as rm
from model.build import MAX_SUBBANDS

HELD_FIRST = 2                # carrier 0's job that then waits at its flip
HELD_NEXT = 48                # carrier 0's next job, fetched while it waits
OTHER_SUBBANDS = {"small": 56, "large": 48}
HOLD_ADMISSIONS = 24          # admissions of every other carrier while carrier 0 waits
RETURN_WINDOWS = 8            # windows from carrier 0's return that must hold every other carrier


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


async def held_at_flip(env):
    """Carrier 0 waits at its flip with its next job fetched while the others run, then rejoins."""
    rng = np.random.default_rng(86)
    others = range(1, env.carriers)
    sizes = {c: HELD_FIRST if c == 0 else OTHER_SUBBANDS[env.build.name] for c in range(env.carriers)}
    shares, monitor, cfgs = await start_carriers(env, sizes)
    submitted = {}
    for c in range(env.carriers):
        subbands = [channels.with_ratio(env.build, rng, 0.02, 0.6) for _ in range(sizes[c])]
        submitted[c] = await jobs.submit_job(env, c, cfgs[c], subbands, 0, tag=0xB200 + c, bank=1)
    await jobs.wait_taken(env, 0, 1)
    next_cfg = jobs.job_config(env, 0, HELD_NEXT)
    await jobs.prepare_carrier(env, 0, next_cfg, shares=shares[0])
    subbands = [channels.with_ratio(env.build, rng, 0.02, 0.6) for _ in range(HELD_NEXT)]
    held = await jobs.submit_job(env, 0, next_cfg, subbands, 1, tag=0xB210, bank=0)

    # No strobe until the next job is fetched and every other carrier has been served a while
    async def holding():
        status = await env.read_ok(rm.carrier(0, rm.STATUS))
        head = await env.read_ok(rm.carrier(0, rm.RING_HEAD))
        fetched = any(address == held.desc.h_base for _, address, _ in env.ar_log)
        served = all(len(monitor.array.cycles[c]) >= HOLD_ADMISSIONS for c in others)
        return status & rm.STATUS_PENDING and head == 2 and fetched and served

    start = env.cycle
    while not await holding():
        env.check(env.cycle - start < ONE_MS // 2, "carrier 0 never came to wait at its flip")
        if env.cycle - start >= ONE_MS // 2:
            return
        await env.cycles(POLL)
    admitted_while_held = len(monitor.array.cycles[0])
    env.log.info("carrier 0 held at its flip from before cycle %d, other carriers admitted %s times", env.cycle,
                 [len(monitor.array.cycles[c]) for c in others])
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))

    await wait_end(env, 0, held.desc.tag, ONE_MS)
    for c in others:
        await wait_end(env, c, submitted[c].desc.tag, ONE_MS)
    monitor.running = False
    flips = flip_cycles(env, 0)
    env.check(len(flips) == 2, f"carrier 0 flipped {len(flips)} times")
    rejoin = flips[0] if flips else 0
    early = [cycle for cycle in monitor.array.cycles[0] if cycle < rejoin]
    env.check(admitted_while_held == HELD_FIRST and len(early) == HELD_FIRST,
              f"carrier 0 had {len(early)} admissions before its flip in cycle {rejoin}, {HELD_FIRST} expected")
    for job in [submitted[0], held] + [submitted[c] for c in others]:
        await jobs.check_committed(env, job, f"carrier {job.carrier} job {job.desc.tag:#x}: ")

    results = report_windows(monitor, shares, required=("array",), must_hold=range(env.carriers))

    # A carrier that had gathered credit while held would take the admissions that follow its return
    array = results.get("array")
    after = [cycle for cycle in (admission.cycle for admission in monitor.array.admissions) if cycle >= rejoin]
    starts = set(after[:RETURN_WINDOWS])
    for c in others:
        windows = [window for window in array.checked if c in window.held and window.first in starts] \
            if array else []
        env.log.info("carrier %d: %d windows held among the first %d after carrier 0's return in cycle %d", c,
                     len(windows), RETURN_WINDOWS, rejoin)
        env.check(bool(windows), f"carrier {c} is held in none of the first {RETURN_WINDOWS} windows after"
                                 f" carrier 0's return")


scenario_test(array_windows, ONE_MS)
scenario_test(held_at_flip, ONE_MS)
