import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_env import CarrierPlan
from env.base import scenario_test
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


async def reject_case(env, c, desc, model, label):
    if await jobs.check_rejected(env, c, desc, "status overlap", label):
        # Let the wrongly taken job end so that the later cases start from a known bank
        await env.wait_job(c, desc.tag)
        await env.cycles(4)
        model.bank = int(env.dut.bank_sel_o.value) >> c & 1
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


async def status_overlap(env):
    rng = np.random.default_rng(71)
    for c in range(env.carriers):
        cfg = jobs.job_config(env, c, NUM_SUB)
        # Records just past a bank of this job size are not weights
        await jobs.prepare_carrier(env, c, cfg, watched_subbands=NUM_SUB)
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
                await reject_case(env, c, desc, model, label)
            env.log.info("%schecked, the model expects it %s", label, "taken" if accepted else "rejected")


scenario_test(status_overlap, 120_000)
