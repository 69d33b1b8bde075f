from bzf_env import CarrierPlan, Job, cover_reject
from env.scoreboard import ACCURACY_MARGIN, CONDITION_LIMIT, LEAKAGE_LIMIT_DB, POWER_TOLERANCE  # noqa: F401
from model import channels, engine, numerics as nm, regmap as rm

FINISH_SLACK = 16
ERROR_OF_CAUSE = {engine.CAUSE_DEADLINE: rm.ERROR_DEADLINE, engine.CAUSE_WINDOW: rm.ERROR_WINDOW,
                  engine.CAUSE_BUS: rm.ERROR_BUS, engine.CAUSE_DISABLE: 0}


def series_subbands(env, rng, count):
    return [channels.with_ratio(env.build, rng, 0.02, 0.2) for _ in range(count)]


def series_thresholds(t1=0.25, t2=0.5, t3=0.75):
    return tuple(nm.threshold_code(value) for value in (t1, t2, t3))


def job_config(env, carrier, num_sub, **changes):
    plan = CarrierPlan(carrier, env.build)
    settings = dict(num_sub=num_sub, thresholds=series_thresholds(), sigma2=(0, 0), target=(1, 0),
                    window=plan.window, banks=plan.banks)
    settings.update(changes)
    return engine.JobConfig(**settings)


async def prepare_carrier(env, carrier, cfg, shares=None, watched_subbands=None):
    await env.configure(carrier, cfg, shares)
    await env.set_window(carrier, cfg.window)
    env.watch_banks(carrier, cfg.banks, watched_subbands)


async def submit_job(env, carrier, cfg, subbands, slot_index, tag, deadline=None, bank=None):
    """Loads a job into memory, works out the model's outcome and hands it to the ring."""
    plan = CarrierPlan(carrier, env.build)
    if deadline is None:
        deadline = (env.cycle + 10_000_000) & 0xFFFFFFFF
    desc = plan.descriptor(slot_index, deadline, tag)
    env.load_subbands(desc, subbands)
    env.memory.write(desc.stat_base, bytes(16 * cfg.num_sub))
    job = Job(carrier=carrier, desc=desc, cfg=cfg, bank=bank)
    job.expect = [engine.expect_subband(index, re, im, exponent, cfg)
                  for index, (re, im, exponent) in enumerate(subbands)]
    env.scoreboard.expect(job)
    await env.submit(carrier, desc)
    return job


def check_records(env, job, label=""):
    return env.scoreboard.check_records(job, label)


def check_weights(env, job, label=""):
    """Weights of every subband against float64 and the verification figures."""
    return env.scoreboard.check_weights(job, label)


async def check_slot_record(env, job, state, cause=engine.CAUSE_NONE, label=""):
    slot = await env.job_slot(job.carrier, job.desc.tag)
    if not env.check(slot is not None, f"{label}no job slot holds tag {job.desc.tag:#x}"):
        return
    summary, tag, words = await env.job_record(job.carrier, slot)
    env.check(summary.state == state, f"{label}job state {summary.state}, expected {state}")
    env.check(summary.cause == cause, f"{label}job cause {summary.cause}, expected {cause}")
    env.check(summary.reserved == 0, f"{label}job summary reserved bits set")
    env.check(summary.with_result == job.cfg.num_sub,
              f"{label}{summary.with_result} subbands with a result, expected {job.cfg.num_sub}")
    results = engine.decode_results(words, job.cfg.num_sub)
    for expect, result in zip(job.expect, results):
        record = env.record(job.desc, expect.index)
        env.check(result == record.result,
                  f"{label}RESULT of subband {expect.index} is {result}, record says {record.result}")
    failing = [index for index, result in enumerate(results) if result in (nm.RESULT_SINGULAR, nm.RESULT_STALE)]
    first_failing = failing[0] if failing else 0
    env.check(summary.first_failing == first_failing,
              f"{label}first failing subband {summary.first_failing}, expected {first_failing}")
    spare = engine.decode_results(words, 80)[job.cfg.num_sub:]
    env.check(not any(spare), f"{label}RESULT bits set past NUM_SUB")


async def check_committed(env, job, label=""):
    """Records, weights and the slot's job record of a job that committed."""
    check_records(env, job, label)
    check_weights(env, job, label)
    await check_slot_record(env, job, engine.STATE_COMMITTED, label=label)


def flip_strobe_ok(env, commit_slot, finish_cycle):
    """The flip must come at the first strobe after the job finished."""
    later = [(cycle, slot) for cycle, slot in env.strobes if cycle > finish_cycle]
    if not later:
        return False
    allowed = [later[0][1]]
    if later[0][0] <= finish_cycle + FINISH_SLACK and len(later) > 1:
        allowed.append(later[1][1])
    return commit_slot in allowed


def bank_changes_on_strobes(env):
    env.scoreboard.check_flips()


def check_aborted(env, job, cause, label=""):
    """Records of an aborted job: the model's result or stale with the abort's cause."""
    return env.scoreboard.check_aborted(job, cause, label)


async def check_stale_job(env, job, cause, label=""):
    c = job.carrier
    await check_slot_record(env, job, engine.STATE_STALE, cause, label)
    error = await env.read_ok(rm.carrier(c, rm.ERROR))
    if ERROR_OF_CAUSE[cause]:
        env.check(error & ERROR_OF_CAUSE[cause], f"{label}ERROR {error:#x} lacks the bit of cause {cause}")
    else:
        env.check(error == 0, f"{label}ERROR {error:#x} after a disable")
    status = await env.read_ok(rm.carrier(c, rm.STATUS))
    env.check(status & rm.STATUS_STALE, f"{label}STATUS.stale not set ({status:#x})")
    env.check(await env.read_ok(rm.IRQ_STATUS) & rm.irq_stale(c), f"{label}IRQ_STATUS stale not set")


async def wait_taken(env, carrier, head, limit=20_000):
    """Waits until the carrier's ring head reaches head, so that descriptor head - 1 is taken."""
    start = env.total_cycles
    while await env.read_ok(rm.carrier(carrier, rm.RING_HEAD)) != head:
        if env.total_cycles - start > limit:
            await env.dump_carrier(carrier, f"head did not reach {head}")
            raise AssertionError(f"descriptor {head - 1} not taken")
        await env.cycles(8)


async def check_rejected(env, carrier, desc, reason, label=""):
    """Submits a descriptor that intake must reject and checks that nothing but the error report follows.

    Returns whether a job slot took it anyway, so that the caller can let that job end.
    """
    reads = len(env.ar_log)
    writes = len(env.aw_log)
    await env.submit(carrier, desc)
    tail = await env.read_ok(rm.carrier(carrier, rm.RING_TAIL))
    while await env.read_ok(rm.carrier(carrier, rm.RING_HEAD)) != tail:
        await env.cycles(8)
    await env.cycles(30)
    env.check(await env.read_ok(rm.carrier(carrier, rm.ERROR)) == rm.ERROR_REJECTED, f"{label}ERROR not rejected")
    env.check(await env.read_ok(rm.IRQ_STATUS) == rm.irq_error(carrier), f"{label}IRQ_STATUS")
    env.check(int(env.dut.irq_o.value) == 1, f"{label}irq_o low")
    env.check(len(env.ar_log) == reads and len(env.aw_log) == writes, f"{label}memory was accessed")
    taken = await env.job_slot(carrier, desc.tag) is not None
    env.check(not taken, f"{label}a job slot took the descriptor")
    status = await env.read_ok(rm.carrier(carrier, rm.STATUS))
    env.check(status & rm.STATUS_IDLE and not status & rm.STATUS_BUSY, f"{label}STATUS {status:#x}")
    cover_reject(reason)
    await clear_flags(env, carrier)
    return taken


async def clear_flags(env, carrier):
    await env.write_ok(rm.carrier(carrier, rm.ERROR), 0x1F)
    await env.write_ok(rm.IRQ_STATUS, rm.irq_mask(env.carriers))
