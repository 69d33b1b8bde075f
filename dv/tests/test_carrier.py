import cocotb
import numpy as np

import bzf_jobs as jobs
from env.base import scenario_test
from model import channels, engine, regmap as rm

STROBE_PERIOD = 1500
BANDS = ((0.02, 0.2), (0.3, 0.45), (0.55, 0.7))


async def commit_checks(env, job, carrier_model):
    """COMMIT, bank select, STATUS and the interrupt after a committed job."""
    c = job.carrier
    commit = await env.read_ok(rm.carrier(c, rm.COMMIT))
    env.check(commit >> 16 == job.desc.tag & 0xFFFF, f"COMMIT tag {commit >> 16:#x}")
    env.check(jobs.flip_strobe_ok(env, commit & 0xFFFF, env.last_b_cycle),
              f"COMMIT slot {commit & 0xFFFF} is not the first strobe after the job finished")
    carrier_model.flip(job.desc.tag, commit & 0xFFFF)
    env.check((int(env.dut.bank_sel_o.value) >> c & 1) == carrier_model.bank, "bank_sel_o after commit")
    status = await env.read_ok(rm.carrier(c, rm.STATUS))
    env.check((status >> 4 & 1) == carrier_model.bank, f"STATUS.bank in {status:#x}")
    env.check(not status & rm.STATUS_STALE, f"STATUS.stale in {status:#x}")
    idle = rm.STATUS_ENABLED | rm.STATUS_IDLE
    env.check(status & (idle | rm.STATUS_BUSY | rm.STATUS_PENDING) == idle, f"STATUS {status:#x} after the only job")
    env.check(await env.read_ok(rm.IRQ_STATUS) & rm.irq_commit(c), "IRQ_STATUS commit not set")
    jobs.bank_changes_on_strobes(env)


def job_watchdog(num_sub):
    return 4000 + num_sub * 3000


async def one_carrier_job(env, num_sub, seed):
    dut = env.dut
    rng = np.random.default_rng(seed)
    c = 0
    cfg = jobs.job_config(env, c, num_sub)
    await jobs.prepare_carrier(env, c, cfg)
    await env.write_ok(rm.IRQ_ENABLE, rm.irq_commit(c))
    subbands = [channels.with_ratio(env.build, rng, *BANDS[index % len(BANDS)]) for index in range(num_sub)]
    model = engine.CarrierModel()
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    job = await jobs.submit_job(env, c, cfg, subbands, 0, tag=0x5A00 + num_sub, bank=model.write_bank())
    await env.enable(c)
    _, summary = await env.wait_job(c, job.desc.tag)
    env.check(int(dut.irq_o.value) == 1, "irq_o low after a commit with the commit interrupt enabled")
    jobs.check_records(env, job)
    jobs.check_weights(env, job)
    await jobs.check_slot_record(env, job, engine.STATE_COMMITTED)
    await commit_checks(env, job, model)
    await env.write_ok(rm.IRQ_STATUS, rm.irq_commit(c))
    await env.cycles(2)
    env.check(int(dut.irq_o.value) == 0, "irq_o still high after clearing the commit bit")


async def one_subband(env):
    await one_carrier_job(env, 1, seed=11)


async def full_job(env):
    await one_carrier_job(env, 69, seed=12)


async def reset_in_traffic(env):
    dut = env.dut
    rng = np.random.default_rng(13)
    c = 0
    cfg = jobs.job_config(env, c, 6)
    await jobs.prepare_carrier(env, c, cfg)
    subbands = [channels.with_ratio(env.build, rng, 0.05, 0.2) for _ in range(6)]
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    await jobs.submit_job(env, c, cfg, subbands, 0, tag=0x77, bank=1)
    await env.enable(c)
    while not env.aw_log:
        await env.cycles(1)
    writes = len(env.aw_log)
    await env.cycles(3)
    await env.reset(cycles=5)
    env.check(int(dut.bank_sel_o.value) == 0, "bank_sel_o after reset")
    for reg in rm.carrier_registers():
        value = await env.read_ok(rm.carrier(c, reg.offset))
        env.check(value == reg.reset, f"{reg.name} reads {value:#x} after reset in traffic")
    env.check(await env.read_ok(rm.job_word(c, 0, rm.SUMMARY)) == 0, "job record survived reset")
    env.log.info("reset after %d write bursts", writes)

    # The engine must work normally afterwards
    cfg = jobs.job_config(env, c, 2)
    await jobs.prepare_carrier(env, c, cfg)
    job = await jobs.submit_job(env, c, cfg, subbands[:2], 1, tag=0x78, bank=1)
    await env.enable(c)
    await env.wait_job(c, job.desc.tag)
    jobs.check_records(env, job)
    jobs.check_weights(env, job)
    await jobs.check_slot_record(env, job, engine.STATE_COMMITTED)


async def every_carrier(env):
    dut = env.dut
    rng = np.random.default_rng(14)
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    for c in range(env.carriers):
        cfg = jobs.job_config(env, c, 1)
        await jobs.prepare_carrier(env, c, cfg)
        job = await jobs.submit_job(env, c, cfg, [channels.with_ratio(env.build, rng, *BANDS[c % 3])], 0,
                                    tag=0x6000 + c, bank=1)
        await env.enable(c)
        await env.wait_job(c, job.desc.tag, limit=15_000)
        label = f"carrier {c}: "
        jobs.check_records(env, job, label)
        jobs.check_weights(env, job, label)
        await jobs.check_slot_record(env, job, engine.STATE_COMMITTED, label=label)
        env.check(int(dut.bank_sel_o.value) == (1 << (c + 1)) - 1, f"{label}bank_sel_o {int(dut.bank_sel_o.value):#x}")


scenario_test(one_subband, job_watchdog(1))
scenario_test(full_job, job_watchdog(69))
scenario_test(reset_in_traffic, 60_000)
scenario_test(every_carrier, 20_000 * 4)
