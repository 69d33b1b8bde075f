import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_env import CarrierPlan, Env
from model import channels, engine, regmap as rm
from model.build import PAGE

STROBE_PERIOD = 1500
NUM_SUB = 2
RECORD_BYTES = 16


def status_cases(env, plan):
    """Status bases at each edge of both bank ranges, and the bases that only touch them."""
    records = RECORD_BYTES * NUM_SUB
    bank_bytes = PAGE + NUM_SUB * env.build.subband_bytes
    cases = []
    for index, bank in enumerate(plan.banks):
        cases += [(f"bank {index} low edge", bank - records + RECORD_BYTES, False),
                  (f"bank {index} high edge", bank + bank_bytes - RECORD_BYTES, False),
                  (f"below bank {index}", bank - records, True),
                  (f"above bank {index}", bank + bank_bytes, True)]
    return cases


def exact_bank_ranges(env, carrier, banks):
    """Held-bank check on this job size, so that records just past a bank are not taken for weights."""
    size = PAGE + NUM_SUB * env.build.subband_bytes
    env.bank_ranges[carrier] = [{(bank, bank + size)} for bank in banks]


async def check_rejected(env, c, desc, model, label):
    reads = len(env.ar_log)
    writes = len(env.aw_log)
    await env.submit(c, desc)
    tail = await env.read_ok(rm.carrier(c, rm.RING_TAIL))
    while await env.read_ok(rm.carrier(c, rm.RING_HEAD)) != tail:
        await env.cycles(8)
    await env.cycles(30)
    env.check(await env.read_ok(rm.carrier(c, rm.ERROR)) == rm.ERROR_REJECTED, f"{label}ERROR not rejected")
    env.check(await env.read_ok(rm.IRQ_STATUS) == rm.irq_error(c), f"{label}IRQ_STATUS")
    env.check(int(env.dut.irq_o.value) == 1, f"{label}irq_o low")
    env.check(len(env.ar_log) == reads and len(env.aw_log) == writes, f"{label}memory was accessed")
    taken = await env.job_slot(c, desc.tag) is not None
    env.check(not taken, f"{label}a job slot took the descriptor")
    if taken:
        # Let the wrongly taken job end so that the later cases start from a known bank
        await env.wait_job(c, desc.tag)
        await env.cycles(4)
        model.bank = int(env.dut.bank_sel_o.value) >> c & 1
    status = await env.read_ok(rm.carrier(c, rm.STATUS))
    env.check(status & rm.STATUS_IDLE and not status & rm.STATUS_BUSY, f"{label}STATUS {status:#x}")
    await jobs.clear_flags(env, c)


async def check_accepted(env, c, cfg, desc, rng, model, label):
    subbands = [channels.with_ratio(env.build, rng, 0.02, 0.4) for _ in range(NUM_SUB)]
    env.load_subbands(desc, subbands)
    env.memory.write(desc.stat_base, bytes(RECORD_BYTES * NUM_SUB))
    job = jobs.Job(carrier=c, desc=desc, cfg=cfg, bank=model.write_bank())
    job.expect = [engine.expect_subband(index, *subband, cfg) for index, subband in enumerate(subbands)]
    await env.submit(c, desc)
    await env.wait_job(c, desc.tag)
    jobs.check_records(env, job, label)
    jobs.check_weights(env, job, label)
    await jobs.check_slot_record(env, job, engine.STATE_COMMITTED, label=label)
    model.flip(desc.tag, 0)
    env.check((int(env.dut.bank_sel_o.value) >> c & 1) == model.bank, f"{label}bank_sel_o")
    env.check(await env.read_ok(rm.carrier(c, rm.ERROR)) == 0, f"{label}ERROR set")
    await jobs.clear_flags(env, c)


async def scenario_status_overlap(env):
    rng = np.random.default_rng(71)
    for c in range(env.carriers):
        cfg = jobs.job_config(env, c, NUM_SUB)
        await jobs.prepare_carrier(env, c, cfg)
        exact_bank_ranges(env, c, cfg.banks)
    await env.write_ok(rm.IRQ_ENABLE, rm.irq_mask(env.carriers))
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))

    # Carrier 0 takes every edge, the last carrier the two rejected edges of bank 1
    plans = [(0, status_cases(env, CarrierPlan(0, env.build)))]
    if env.carriers > 1:
        last = env.carriers - 1
        plans.append((last, [case for case in status_cases(env, CarrierPlan(last, env.build))
                             if case[0].startswith("bank 1")]))
    for c, cases in plans:
        plan = CarrierPlan(c, env.build)
        cfg = jobs.job_config(env, c, NUM_SUB)
        model = engine.CarrierModel()
        await env.enable(c)
        for number, (name, stat_base, accepted) in enumerate(cases):
            desc = plan.descriptor(number % 4, env.cycle + 200_000, 0x700 + 0x10 * c + number)
            desc.stat_base = stat_base
            reasons = engine.validate(env.build, desc, cfg)
            assert reasons == ([] if accepted else ["status overlap"]), f"{name}: the model gives {reasons}"
            label = f"carrier {c} {name} ({stat_base:#x}): "
            if accepted:
                await check_accepted(env, c, cfg, desc, rng, model, label)
            else:
                await check_rejected(env, c, desc, model, label)
            env.log.info("%schecked, the model expects it %s", label, "taken" if accepted else "rejected")
    env.finish()


@cocotb.test()
async def test_status_overlap(dut):
    env = Env(dut, watchdog_cycles=120_000)
    await env.start()
    await scenario_status_overlap(env)
