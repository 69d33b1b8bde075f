from dataclasses import replace

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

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


# HELD AND PENDING BANKS

HELD_STROBE_PERIOD = 1500
HELD_WATCHDOG = 100_000
FRESH_BANK_PAGE = 900     # pages from the carrier's window base, clear of the plan's ranges
SETTLE_CYCLES = 30


class Intake:
    """One carrier's bank select and the weight ranges that its intake must respect."""

    def __init__(self, env, c, seed):
        self.env = env
        self.c = c
        self.plan = CarrierPlan(c, env.build)
        self.model = engine.CarrierModel()
        self.held = None                    # bank base and NUM_SUB of the held bank
        self.rng = np.random.default_rng(seed)
        self.jobs = 0

    def descriptor(self, stat_base=None):
        desc = self.plan.descriptor(self.jobs % 4, self.env.cycle + 200_000, 0x900 + 0x10 * self.c + self.jobs)
        self.jobs += 1
        if stat_base is not None:
            desc.stat_base = stat_base
        return desc

    def fresh_bank(self):
        return (self.plan.base_page + FRESH_BANK_PAGE) * PAGE

    def load(self, desc, cfg):
        subbands = [channels.with_ratio(self.env.build, self.rng, 0.02, 0.4) for _ in range(cfg.num_sub)]
        self.env.load_subbands(desc, subbands)
        job = jobs.Job(carrier=self.c, desc=desc, cfg=cfg, bank=self.model.write_bank(), submitted=self.env.cycle)
        job.expect = [engine.expect_subband(index, *subband, cfg) for index, subband in enumerate(subbands)]
        return job

    def flipped(self, cfg):
        """Follows a flip of a job that copied cfg."""
        self.model.flip(0, 0)
        self.held = (cfg.banks[self.model.bank], cfg.num_sub)

    def range_bytes(self, weight):
        return self.env.memory.read(*weight)

    def check_unchanged(self, weight, before, label):
        after = self.range_bytes(weight)
        changed = [offset for offset in range(len(before)) if before[offset] != after[offset]]
        if changed:
            first = changed[0]
            part = "exponent block" if first < PAGE else f"subband {(first - PAGE) // self.env.build.subband_bytes}"
            self.env.error(f"{label}{len(changed)} bytes of bank range {weight[0]:#x} + {weight[1]:#x} changed,"
                           f" the first at {weight[0] + first:#x} ({part})")
        return not changed


async def write_num_sub(env, c, num_sub):
    await env.write_ok(rm.carrier(c, rm.NUM_SUB), num_sub)


async def write_bank(env, c, index, base):
    offset = rm.BANK0_LO if index == 0 else rm.BANK1_LO
    await env.write_ok(rm.carrier(c, offset), base & 0xFFFFFFFF)
    await env.write_ok(rm.carrier(c, offset + 4), base >> 32)


async def start_carrier(env, state, cfg):
    await jobs.prepare_carrier(env, state.c, cfg, watched_subbands=cfg.num_sub)
    await env.write_ok(rm.IRQ_ENABLE, rm.irq_mask(env.carriers))
    await env.enable(state.c)


async def after_slot(env):
    """Returns once a whole slot has passed."""
    count = len(env.strobes)
    while len(env.strobes) < count + 2:
        await env.cycles(64)


async def run_committed(env, state, cfg, label, stat_base=None):
    """A job that the model takes, checked against the model from its descriptor to its flip."""
    desc = state.descriptor(stat_base)
    reasons = engine.validate(env.build, desc, cfg, held=state.held)
    assert reasons == [], f"{label}the model rejects the job: {reasons}"
    job = state.load(desc, cfg)
    env.memory.write(desc.stat_base, bytes(RECORD_BYTES * cfg.num_sub))
    await env.submit(state.c, desc)
    await env.wait_job(state.c, desc.tag)
    await jobs.check_committed(env, job, label)
    state.flipped(cfg)
    await env.cycles(4)
    env.check((int(env.dut.bank_sel_o.value) >> state.c & 1) == state.model.bank, f"{label}bank_sel_o")
    error = await env.read_ok(rm.carrier(state.c, rm.ERROR))
    env.check(error == 0, f"{label}ERROR {error:#x} after the job")
    await jobs.clear_flags(env, state.c)
    env.log.info("%sstatus base %#x checked, the model expects it taken", label, desc.stat_base)
    return job


async def taken_anyway(env, state, cfg, desc, label):
    """Lets a wrongly taken job end, so that the next case knows the held bank."""
    _, summary = await env.wait_job(state.c, desc.tag)
    env.log.info("%sthe rejected descriptor was taken and ended in state %d", label, summary.state)
    await env.cycles(4)
    bank = int(env.dut.bank_sel_o.value) >> state.c & 1
    if bank != state.model.bank:
        state.flipped(cfg)
    await jobs.clear_flags(env, state.c)


async def reject_beside_held(env, state, cfg, desc, label):
    """A descriptor that must be rejected while the apply datapath holds state.held.

    The held range must keep its bytes over the next whole slot, or until the job ends if
    it was taken anyway.
    """
    reasons = engine.validate(env.build, desc, cfg, held=state.held)
    assert reasons == ["status overlap"], f"{label}the model gives {reasons}"
    assert engine.validate(env.build, desc, cfg) == [], f"{label}the case does not need the held bank"
    state.load(desc, cfg)
    held = state.held
    before = state.range_bytes(engine.weight_range(env.build, *held))
    taken = await jobs.check_rejected(env, state.c, desc, "status overlap", label)
    if taken:
        await taken_anyway(env, state, cfg, desc, label)
    await after_slot(env)
    state.check_unchanged(engine.weight_range(env.build, *held), before, label)
    env.log.info("%sstatus base %#x checked, the model expects it rejected", label, desc.stat_base)
    return taken


async def held_bank_lowered_num_sub(env):
    """Job A fills three subbands of the held bank, then NUM_SUB drops to 2 under job B."""
    c = 0
    state = Intake(env, c, seed=73)
    cfg_a = jobs.job_config(env, c, 3)
    await start_carrier(env, state, cfg_a)
    cocotb.start_soon(env.strobe_every(HELD_STROBE_PERIOD))
    await run_committed(env, state, cfg_a, "job A: ")

    await write_num_sub(env, c, 2)
    cfg_b = jobs.job_config(env, c, 2)
    held_base = state.held[0]
    desc = state.descriptor(held_base + PAGE + 2 * env.build.subband_bytes)
    await reject_beside_held(env, state, cfg_b, desc, f"job B, records past two subbands of held bank"
                                                      f" {held_base:#x}: ")


async def held_bank_moved(env):
    """Job A fills the held bank, then its bank register moves to fresh memory under job B."""
    c = env.carriers - 1
    state = Intake(env, c, seed=79)
    cfg_a = jobs.job_config(env, c, 2)
    await start_carrier(env, state, cfg_a)
    cocotb.start_soon(env.strobe_every(HELD_STROBE_PERIOD))
    await run_committed(env, state, cfg_a, "job A: ")

    held_base = state.held[0]
    banks = list(cfg_a.banks)
    banks[state.model.bank] = state.fresh_bank()
    await write_bank(env, c, state.model.bank, banks[state.model.bank])
    cfg_b = jobs.job_config(env, c, 2, banks=tuple(banks))
    env.watch_banks(c, cfg_b.banks, cfg_b.num_sub)
    desc = state.descriptor(held_base + PAGE)
    await reject_beside_held(env, state, cfg_b, desc, f"job B, records on subband 0 of held bank {held_base:#x}"
                                                      f" after BANK{state.model.bank} moved: ")


async def held_range_upper_edge(env):
    """Records that touch the end of the held range are taken, 16 bytes further down they are not."""
    c = 0
    state = Intake(env, c, seed=83)
    cfg_a = jobs.job_config(env, c, 3)
    await start_carrier(env, state, cfg_a)
    cocotb.start_soon(env.strobe_every(HELD_STROBE_PERIOD))
    await run_committed(env, state, cfg_a, "job A: ")

    await write_num_sub(env, c, 2)
    cfg_b = jobs.job_config(env, c, 2)
    held = state.held
    end = held[0] + engine.weight_range(env.build, *held)[1]
    desc = state.descriptor(end - RECORD_BYTES)
    if await reject_beside_held(env, state, cfg_b, desc, f"records 16 bytes into held range end {end:#x}: "):
        # Job A fills the same bank again, so that the next case meets the same held range
        await write_num_sub(env, c, 3)
        await run_committed(env, state, cfg_a, "job A again: ")
        await write_num_sub(env, c, 2)
        assert state.held == held

    label = f"records touching held range end {end:#x}: "
    before = state.range_bytes(engine.weight_range(env.build, *held))
    await run_committed(env, state, cfg_b, label, stat_base=end)
    state.check_unchanged(engine.weight_range(env.build, *held), before, label)


async def held_range_lower_edge(env):
    """With the held bank's register moved away, records ending at the held base are taken and
    records 16 bytes into it are not."""
    c = env.carriers - 1
    state = Intake(env, c, seed=89)
    cfg_a = jobs.job_config(env, c, 2)
    await start_carrier(env, state, cfg_a)
    cocotb.start_soon(env.strobe_every(HELD_STROBE_PERIOD))
    await run_committed(env, state, cfg_a, "job A: ")

    held = state.held
    banks = list(cfg_a.banks)
    banks[state.model.bank] = state.fresh_bank()
    await write_bank(env, c, state.model.bank, banks[state.model.bank])
    cfg_b = jobs.job_config(env, c, 2, banks=tuple(banks))
    env.watch_banks(c, cfg_b.banks, cfg_b.num_sub)
    records = RECORD_BYTES * cfg_b.num_sub
    desc = state.descriptor(held[0] - records + RECORD_BYTES)
    if await reject_beside_held(env, state, cfg_b, desc, f"records 16 bytes into held base {held[0]:#x}: "):
        # Job A fills the same bank again, so that the next case meets the same held range
        await write_bank(env, c, 1 - state.model.bank, held[0])
        await run_committed(env, state, cfg_a, "job A again: ")
        await write_bank(env, c, state.model.bank, banks[state.model.bank])
        assert state.held == held

    label = f"records ending at held base {held[0]:#x}: "
    before = state.range_bytes(engine.weight_range(env.build, *held))
    await run_committed(env, state, cfg_b, label, stat_base=held[0] - records)
    state.check_unchanged(engine.weight_range(env.build, *held), before, label)


async def pending(env, c):
    return bool(await env.read_ok(rm.carrier(c, rm.STATUS)) & rm.STATUS_PENDING)


async def wait_pending(env, c, limit=40_000):
    start = env.total_cycles
    while not await pending(env, c):
        if env.total_cycles - start > limit:
            await env.dump_carrier(c, "the job did not finish")
            raise AssertionError(f"carrier {c}: no commit pending within {limit} cycles")
        await env.cycles(32)


async def reject_beside_job(env, state, cfg, desc, job_a, label):
    """A descriptor that must be rejected while job A is in its slot: no slot takes it and none
    of its memory is read."""
    c = state.c
    reasons = engine.validate(env.build, desc, cfg, others=[job_a.cfg], held=state.held)
    assert reasons == ["status overlap"], f"{label}the model gives {reasons}"
    assert engine.validate(env.build, desc, cfg, held=state.held) == [], f"{label}the case does not need job A"
    state.load(desc, cfg)
    reads = len(env.ar_log)
    await env.submit(c, desc)
    await jobs.wait_taken(env, c, await env.read_ok(rm.carrier(c, rm.RING_TAIL)))
    await env.cycles(SETTLE_CYCLES)
    error = await env.read_ok(rm.carrier(c, rm.ERROR))
    env.check(error == rm.ERROR_REJECTED, f"{label}ERROR {error:#x}, expected rejected only")
    irq = await env.read_ok(rm.IRQ_STATUS)
    env.check(irq & rm.irq_error(c), f"{label}IRQ_STATUS {irq:#x} lacks the error bit")
    taken = await env.job_slot(c, desc.tag) is not None
    env.check(not taken, f"{label}a job slot took the descriptor")
    own = [(desc.h_base, cfg.num_sub * env.build.subband_bytes), (desc.exp_base, 128)]
    own_reads = [address for _, address, _ in env.ar_log[reads:]
                 if any(start <= address < start + size for start, size in own)]
    if own_reads:
        env.error(f"{label}{len(own_reads)} reads of the descriptor's own H or exponents, the first at"
                  f" {own_reads[0]:#x}")
    env.log.info("%sstatus base %#x checked beside job A (%s), the model expects it rejected", label,
                 desc.stat_base, "finished" if await pending(env, c) else "running")
    await jobs.clear_flags(env, c)
    return taken


async def flip_job_a(env, state, job_a, desc_b, cfg_b, label):
    """Lets job A flip, then checks that the bank it filled keeps A's weights over a whole slot."""
    c = state.c
    await wait_pending(env, c)
    target = engine.weight_range(env.build, job_a.cfg.banks[job_a.bank], job_a.cfg.num_sub)
    before = state.range_bytes(target)
    cocotb.start_soon(env.strobe_every(HELD_STROBE_PERIOD))
    await env.wait_job(c, job_a.desc.tag)
    state.flipped(job_a.cfg)
    await env.cycles(4)
    env.check((int(env.dut.bank_sel_o.value) >> c & 1) == state.model.bank, f"{label}bank_sel_o after job A")
    if await env.job_slot(c, desc_b.tag) is not None:
        await taken_anyway(env, state, cfg_b, desc_b, label)
    await after_slot(env)
    state.check_unchanged(target, before, label)
    await jobs.check_committed(env, job_a, f"{label}job A: ")


async def submit_job_a(env, state, cfg):
    desc = state.descriptor()
    job = state.load(desc, cfg)
    env.memory.write(desc.stat_base, bytes(RECORD_BYTES * cfg.num_sub))
    assert engine.validate(env.build, desc, cfg, held=state.held) == []
    await env.submit(state.c, desc)
    await jobs.wait_taken(env, state.c, 1)
    return job


async def other_job_lowered_num_sub(env):
    """While job A runs on three subbands, NUM_SUB drops to 2 and job B puts its records in A's
    third subband."""
    c = 0
    state = Intake(env, c, seed=97)
    cfg_a = jobs.job_config(env, c, 3)
    await start_carrier(env, state, cfg_a)
    job_a = await submit_job_a(env, state, cfg_a)

    await write_num_sub(env, c, 2)
    cfg_b = jobs.job_config(env, c, 2)
    target = cfg_a.banks[job_a.bank]
    desc = state.descriptor(target + PAGE + 2 * env.build.subband_bytes)
    label = f"job B, records past two subbands of job A's bank {target:#x}: "
    await reject_beside_job(env, state, cfg_b, desc, job_a, label)
    await flip_job_a(env, state, job_a, desc, cfg_b, label)


async def other_job_moved_bank(env):
    """Job A has finished and waits for its strobe, its bank register moves to fresh memory and
    job B puts its records in A's subband 0."""
    c = env.carriers - 1
    state = Intake(env, c, seed=101)
    cfg_a = jobs.job_config(env, c, 2)
    await start_carrier(env, state, cfg_a)
    job_a = await submit_job_a(env, state, cfg_a)
    await wait_pending(env, c)

    target = cfg_a.banks[job_a.bank]
    banks = list(cfg_a.banks)
    banks[job_a.bank] = state.fresh_bank()
    await write_bank(env, c, job_a.bank, banks[job_a.bank])
    cfg_b = jobs.job_config(env, c, 2, banks=tuple(banks))
    env.watch_banks(c, cfg_b.banks, cfg_b.num_sub)
    desc = state.descriptor(target + PAGE)
    label = f"job B, records on subband 0 of job A's bank {target:#x} after BANK{job_a.bank} moved: "
    await reject_beside_job(env, state, cfg_b, desc, job_a, label)
    await flip_job_a(env, state, job_a, desc, cfg_b, label)


scenario_test(held_bank_lowered_num_sub, HELD_WATCHDOG)
scenario_test(held_bank_moved, HELD_WATCHDOG)
scenario_test(other_job_lowered_num_sub, HELD_WATCHDOG)
scenario_test(other_job_moved_bank, HELD_WATCHDOG)
scenario_test(held_range_upper_edge, HELD_WATCHDOG)
scenario_test(held_range_lower_edge, HELD_WATCHDOG)


# WRITE BANKS AGAINST THE HELD BANK AND THE OTHER JOB

BANK_SUBBANDS = 4           # whole pages of weights in both builds


def probe_descriptor(state):
    """The addresses of the next descriptor, for the model's verdict before it is built."""
    return state.plan.descriptor(state.jobs % 4, 0, 0)


async def run_taken(env, state, cfg, label):
    """A job that the model takes with the carrier's bank select known, run to its flip."""
    reasons = engine.validate(env.build, probe_descriptor(state), cfg, held=state.held, select=state.model.bank)
    assert reasons == [], f"{label}the model rejects the job: {reasons}"
    return await run_committed(env, state, cfg, label)


async def reject_over_held(env, state, cfg, desc, label, held=None):
    """A descriptor whose write bank overlaps the held bank: rejected, and the held range keeps
    its bytes over the next whole slot. Before the carrier's first flip the held range is
    given, because no flip has recorded one."""
    reasons = engine.validate(env.build, desc, cfg, held=state.held, select=state.model.bank)
    assert reasons == ["bank overlap"], f"{label}the model gives {reasons}"
    own = [engine.weight_range(env.build, bank, cfg.num_sub) for bank in cfg.banks]
    if not engine.overlaps(*own):
        assert engine.validate(env.build, desc, cfg, held=state.held) == [], \
            f"{label}the case needs the bank select"
    state.load(desc, cfg)
    env.memory.write(desc.stat_base, bytes(RECORD_BYTES * cfg.num_sub))
    if held is None:
        held = engine.weight_range(env.build, *state.held)
    before = state.range_bytes(held)
    taken = await jobs.check_rejected(env, state.c, desc, "bank overlap", label)
    if taken:
        await taken_anyway(env, state, cfg, desc, label)
    await after_slot(env)
    state.check_unchanged(held, before, label)
    env.log.info("%sbanks %#x and %#x checked, the model expects them rejected", label, *cfg.banks)
    return taken


async def reject_beside_pending(env, state, cfg, desc, job_a, label):
    """A descriptor whose bank S overlaps the write bank of finished job A: rejected, without a
    memory access, and job A's slot record and commit pending stay."""
    c = state.c
    others = [job_a.cfg]
    reasons = engine.validate(env.build, desc, cfg, others=others, held=state.held, select=state.model.bank)
    assert reasons == ["bank overlap"], f"{label}the model gives {reasons}"
    assert engine.validate(env.build, desc, cfg, others=others, held=state.held) == [], \
        f"{label}the case needs the bank select"
    state.load(desc, cfg)
    env.memory.write(desc.stat_base, bytes(RECORD_BYTES * cfg.num_sub))
    slot_a = await env.job_slot(c, job_a.desc.tag)
    record_a = await env.job_record(c, slot_a)
    reads = len(env.ar_log)
    writes = len(env.aw_log)
    head = await env.read_ok(rm.carrier(c, rm.RING_HEAD))
    await env.submit(c, desc)
    await jobs.wait_taken(env, c, (head + 1) & engine.POINTER_MASK)
    await env.cycles(SETTLE_CYCLES)

    error = await env.read_ok(rm.carrier(c, rm.ERROR))
    env.check(error == rm.ERROR_REJECTED, f"{label}ERROR {error:#x}, expected rejected only")
    irq = await env.read_ok(rm.IRQ_STATUS)
    env.check(irq == rm.irq_error(c), f"{label}IRQ_STATUS {irq:#x}, expected the error bit only")
    taken = await env.job_slot(c, desc.tag) is not None
    env.check(not taken, f"{label}a job slot took the descriptor")
    env.check(len(env.ar_log) == reads and len(env.aw_log) == writes,
              f"{label}{len(env.ar_log) - reads} reads and {len(env.aw_log) - writes} writes after the descriptor")
    env.check(await pending(env, c), f"{label}job A no longer waits for its strobe")
    env.check(await env.job_record(c, slot_a) == record_a, f"{label}job A's slot record changed")
    jobs.cover_reject("bank overlap")
    env.log.info("%sbanks %#x and %#x checked beside finished job A, the model expects them rejected", label,
                 *cfg.banks)
    await jobs.clear_flags(env, c)
    return taken


async def write_bank_moved_into_held(env):
    """After job A flips into bank X, the other bank register moves one page into X."""
    c = 0
    state = Intake(env, c, seed=103)
    cfg = jobs.job_config(env, c, BANK_SUBBANDS)
    await start_carrier(env, state, cfg)
    cocotb.start_soon(env.strobe_every(HELD_STROBE_PERIOD))
    await run_taken(env, state, cfg, "job A: ")

    select = state.model.bank
    held_base = state.held[0]
    banks = list(cfg.banks)
    banks[1 - select] = held_base + PAGE
    await write_bank(env, c, 1 - select, banks[1 - select])
    cfg_b = jobs.job_config(env, c, BANK_SUBBANDS, banks=tuple(banks))
    label = f"job B, BANK{1 - select} moved to {banks[1 - select]:#x} inside held bank {held_base:#x}: "
    await reject_over_held(env, state, cfg_b, state.descriptor(), label)


async def write_bank_moved_into_moved_held(env):
    """After job A flips into bank X, BANK S moves to fresh memory and BANK 1-S one page into X,
    so that the job's own banks stay apart and only the held range rejects it."""
    c = env.carriers - 1
    state = Intake(env, c, seed=137)
    cfg = jobs.job_config(env, c, BANK_SUBBANDS)
    await start_carrier(env, state, cfg)
    cocotb.start_soon(env.strobe_every(HELD_STROBE_PERIOD))
    await run_taken(env, state, cfg, "job A: ")

    select = state.model.bank
    held_base = state.held[0]
    banks = [0, 0]
    banks[select] = state.fresh_bank()
    banks[1 - select] = held_base + PAGE
    await write_bank(env, c, select, banks[select])
    await write_bank(env, c, 1 - select, banks[1 - select])
    cfg_b = jobs.job_config(env, c, BANK_SUBBANDS, banks=tuple(banks))
    env.watch_banks(c, cfg_b.banks, cfg_b.num_sub)
    desc = state.descriptor()
    label = (f"job B, BANK{select} moved to {banks[select]:#x} and BANK{1 - select} to {banks[1 - select]:#x}"
             f" inside held bank {held_base:#x}: ")
    assert engine.validate(env.build, desc, cfg_b, select=select) == [], f"{label}the case needs the held bank"
    await reject_over_held(env, state, cfg_b, desc, label)


async def write_bank_equal_after_flip(env):
    """After job A flips into bank X, the other bank register is written equal to X."""
    c = env.carriers - 1
    state = Intake(env, c, seed=107)
    cfg = jobs.job_config(env, c, BANK_SUBBANDS)
    await start_carrier(env, state, cfg)
    cocotb.start_soon(env.strobe_every(HELD_STROBE_PERIOD))
    await run_taken(env, state, cfg, "job A: ")

    select = state.model.bank
    held_base = state.held[0]
    banks = [held_base, held_base]
    await write_bank(env, c, 1 - select, held_base)
    cfg_b = jobs.job_config(env, c, BANK_SUBBANDS, banks=tuple(banks))
    label = f"job B, BANK{1 - select} written equal to BANK{select} {held_base:#x} after the first flip: "
    await reject_over_held(env, state, cfg_b, state.descriptor(), label)


async def write_bank_equal_before_flip(env):
    """Both bank registers equal before the first flip: rejected, because the job would write
    bank 0, which the apply datapath holds, and bank 0 keeps its bytes over a slot."""
    c = 0
    state = Intake(env, c, seed=109)
    cfg = jobs.job_config(env, c, BANK_SUBBANDS)
    await start_carrier(env, state, cfg)
    await write_bank(env, c, 0, cfg.banks[1])
    cfg_same = jobs.job_config(env, c, BANK_SUBBANDS, banks=(cfg.banks[1], cfg.banks[1]))
    cocotb.start_soon(env.strobe_every(HELD_STROBE_PERIOD))
    label = f"job A, BANK0 equal to BANK1 {cfg.banks[1]:#x} before the first flip: "
    bank0 = engine.weight_range(env.build, cfg_same.banks[0], cfg_same.num_sub)
    await reject_over_held(env, state, cfg_same, state.descriptor(), label, held=bank0)


async def write_bank_over_pending_job(env):
    """Job A has finished and waits for its strobe, and bank S moves one page into A's write bank."""
    c = env.carriers - 1
    state = Intake(env, c, seed=113)
    cfg_a = jobs.job_config(env, c, BANK_SUBBANDS)
    await start_carrier(env, state, cfg_a)
    job_a = await submit_job_a(env, state, cfg_a)
    await wait_pending(env, c)

    select = state.model.bank
    target = cfg_a.banks[job_a.bank]
    # bank 1 - S takes bank S's old place, so that the two banks of job B stay apart
    banks = [0, 0]
    banks[select] = target + PAGE
    banks[1 - select] = cfg_a.banks[select]
    await write_bank(env, c, select, banks[select])
    await write_bank(env, c, 1 - select, banks[1 - select])
    cfg_b = jobs.job_config(env, c, BANK_SUBBANDS, banks=tuple(banks))
    desc = state.descriptor()
    label = f"job B, BANK{select} moved to {banks[select]:#x} inside job A's write bank {target:#x}: "
    await reject_beside_pending(env, state, cfg_b, desc, job_a, label)
    await flip_job_a(env, state, job_a, desc, cfg_b, label)


async def write_bank_touching_held(env):
    """Write banks that only touch the held range are taken: job B's bank starts where the held
    bank ends, then job C's bank ends where B's bank, now held, starts."""
    c = 0
    state = Intake(env, c, seed=127)
    cfg = jobs.job_config(env, c, BANK_SUBBANDS)
    await start_carrier(env, state, cfg)
    cocotb.start_soon(env.strobe_every(HELD_STROBE_PERIOD))
    await run_taken(env, state, cfg, "job A: ")

    select = state.model.bank
    held = engine.weight_range(env.build, *state.held)
    banks = list(cfg.banks)
    banks[1 - select] = held[0] + held[1]
    await write_bank(env, c, 1 - select, banks[1 - select])
    cfg_moved = jobs.job_config(env, c, BANK_SUBBANDS, banks=tuple(banks))
    env.watch_banks(c, cfg_moved.banks, cfg_moved.num_sub)
    for name in ("B", "C"):
        held = engine.weight_range(env.build, *state.held)
        written = cfg_moved.banks[state.model.write_bank()]
        label = f"job {name}, bank {written:#x} touching held range {held[0]:#x} + {held[1]:#x}: "
        before = state.range_bytes(held)
        await run_taken(env, state, cfg_moved, label)
        state.check_unchanged(held, before, label)


async def write_bank_touching_pending_job(env):
    """Job A has finished and waits for its strobe, and bank S starts where A's write bank ends:
    job B is taken, runs after A's flip into its bank S and commits."""
    c = env.carriers - 1
    state = Intake(env, c, seed=131)
    cfg_a = jobs.job_config(env, c, BANK_SUBBANDS)
    await start_carrier(env, state, cfg_a)
    job_a = await submit_job_a(env, state, cfg_a)
    await wait_pending(env, c)

    select = state.model.bank
    target = engine.weight_range(env.build, cfg_a.banks[job_a.bank], cfg_a.num_sub)
    banks = list(cfg_a.banks)
    banks[select] = target[0] + target[1]
    await write_bank(env, c, select, banks[select])
    cfg_b = jobs.job_config(env, c, BANK_SUBBANDS, banks=tuple(banks))
    env.watch_banks(c, cfg_b.banks, cfg_b.num_sub)
    desc = state.descriptor()
    label = f"job B, BANK{select} at {banks[select]:#x} touching job A's write bank {target[0]:#x} + {target[1]:#x}: "
    reasons = engine.validate(env.build, desc, cfg_b, others=[cfg_a], held=state.held, select=select)
    assert reasons == [], f"{label}the model rejects the job: {reasons}"
    job_b = state.load(desc, cfg_b)
    job_b.bank = select         # B runs after A's flip, into the bank that A's flip leaves inactive
    env.memory.write(desc.stat_base, bytes(RECORD_BYTES * cfg_b.num_sub))
    await env.submit(c, desc)
    await jobs.wait_taken(env, c, 2)
    env.check(await env.job_slot(c, desc.tag) is not None, f"{label}no job slot took the descriptor")

    before = state.range_bytes(target)
    cocotb.start_soon(env.strobe_every(HELD_STROBE_PERIOD))
    await env.wait_job(c, job_a.desc.tag)
    state.flipped(cfg_a)
    await jobs.check_committed(env, job_a, "job A: ")
    await env.wait_job(c, desc.tag)
    state.check_unchanged(target, before, label)
    await jobs.check_committed(env, job_b, label)
    state.flipped(cfg_b)
    await env.cycles(4)
    env.check((int(env.dut.bank_sel_o.value) >> c & 1) == state.model.bank, f"{label}bank_sel_o after job B")
    error = await env.read_ok(rm.carrier(c, rm.ERROR))
    env.check(error == 0, f"{label}ERROR {error:#x} after job B")
    env.log.info("%schecked, the model expects it taken", label)


async def write_bank_past_held_num_sub(env):
    """Job A fills eight subbands of bank X and NUM_SUB drops to four. The other bank register
    moves to where four subbands of X end, inside the range that A filled."""
    c = 0
    state = Intake(env, c, seed=137)
    cfg_a = jobs.job_config(env, c, 2 * BANK_SUBBANDS)
    await start_carrier(env, state, cfg_a)
    cocotb.start_soon(env.strobe_every(HELD_STROBE_PERIOD))
    await run_taken(env, state, cfg_a, "job A: ")

    await write_num_sub(env, c, BANK_SUBBANDS)
    select = state.model.bank
    held_base = state.held[0]
    banks = list(cfg_a.banks)
    banks[1 - select] = held_base + PAGE + BANK_SUBBANDS * env.build.subband_bytes
    await write_bank(env, c, 1 - select, banks[1 - select])
    cfg_b = jobs.job_config(env, c, BANK_SUBBANDS, banks=tuple(banks))
    desc = state.descriptor()
    assert engine.validate(env.build, desc, cfg_b, held=(held_base, BANK_SUBBANDS), select=select) == [], \
        "the case does not need the held bank's own NUM_SUB"
    label = (f"job B, BANK{1 - select} moved to {banks[1 - select]:#x} past {BANK_SUBBANDS} subbands of held bank"
             f" {held_base:#x} filled with {cfg_a.num_sub}: ")
    await reject_over_held(env, state, cfg_b, desc, label)


async def write_bank_past_pending_num_sub(env):
    """Job A writes eight subbands and waits for its strobe, NUM_SUB drops to four and bank S
    moves to where four subbands of A's write bank end."""
    c = env.carriers - 1
    state = Intake(env, c, seed=139)
    cfg_a = jobs.job_config(env, c, 2 * BANK_SUBBANDS)
    await start_carrier(env, state, cfg_a)
    job_a = await submit_job_a(env, state, cfg_a)
    await wait_pending(env, c)

    await write_num_sub(env, c, BANK_SUBBANDS)
    select = state.model.bank
    target = cfg_a.banks[job_a.bank]
    banks = [0, 0]
    banks[select] = target + PAGE + BANK_SUBBANDS * env.build.subband_bytes
    banks[1 - select] = cfg_a.banks[select]
    await write_bank(env, c, select, banks[select])
    await write_bank(env, c, 1 - select, banks[1 - select])
    cfg_b = jobs.job_config(env, c, BANK_SUBBANDS, banks=tuple(banks))
    desc = state.descriptor()
    shorter_a = replace(cfg_a, num_sub=BANK_SUBBANDS)
    assert engine.validate(env.build, desc, cfg_b, others=[shorter_a], held=state.held, select=select) == [], \
        "the case does not need job A's own NUM_SUB"
    label = (f"job B, BANK{select} moved to {banks[select]:#x} past {BANK_SUBBANDS} subbands of job A's write bank"
             f" {target:#x} filled with {cfg_a.num_sub}: ")
    await reject_beside_pending(env, state, cfg_b, desc, job_a, label)
    await flip_job_a(env, state, job_a, desc, cfg_b, label)


scenario_test(write_bank_moved_into_held, HELD_WATCHDOG)
scenario_test(write_bank_moved_into_moved_held, HELD_WATCHDOG)
scenario_test(write_bank_equal_after_flip, HELD_WATCHDOG)
scenario_test(write_bank_equal_before_flip, HELD_WATCHDOG)
scenario_test(write_bank_over_pending_job, HELD_WATCHDOG)
scenario_test(write_bank_touching_held, HELD_WATCHDOG)
scenario_test(write_bank_touching_pending_job, HELD_WATCHDOG)
scenario_test(write_bank_past_held_num_sub, HELD_WATCHDOG)
scenario_test(write_bank_past_pending_num_sub, HELD_WATCHDOG)


# INTAKE IN THE CYCLE AFTER A FLIP

FLIP_PROBE_PAGE = 400       # pages from the carrier's window base, clear of the plan's ranges
# The head advances in the cycle after the take, so head_q first shows the advance two cycles after the take
TAKE_TO_HEAD = 2


async def first_change(env, read):
    """Cycle of the first rising edge after which read() differs from its value now."""
    start = read()
    while True:
        await RisingEdge(env.dut.clk_i)
        await ReadOnly()
        if read() != start:
            return env.cycle


class FlipTiming:
    """The take cycle after a tail write and the edge at which bank_sel_o changes after a strobe."""

    def __init__(self, env, c):
        self.env = env
        self.c = c
        self.head = env.dut.u_top.u_regs.g_car[c].u_car.head_q
        self.tail_to_take = None
        self.strobe_to_bank = None

    def read_head(self):
        return int(self.head.value)

    def read_bank(self):
        return int(self.env.dut.bank_sel_o.value) >> self.c & 1

    async def submit(self, desc, strobe=None):
        """Writes the entry, then the tail at a known cycle, with a strobe at strobe if given.
        Returns the take cycle and the edge at which the bank select changes."""
        env, c = self.env, self.c
        tail = await env.read_ok(rm.carrier(c, rm.RING_TAIL))
        for word, value in enumerate(desc.words()):
            await env.write_ok(rm.ring_word(c, tail % engine.RING_ENTRIES, word), value)
        start = env.cycle + 40
        if strobe is not None:
            cocotb.start_soon(env.strobe_at(start + strobe))
        await env.until(start)
        head_edge = cocotb.start_soon(first_change(env, self.read_head))
        bank_edge = cocotb.start_soon(first_change(env, self.read_bank)) if strobe is not None else None
        await env.write_ok(rm.carrier(c, rm.RING_TAIL), (tail + 1) & engine.POINTER_MASK)
        head = await head_edge
        take = head - TAKE_TO_HEAD
        bank = await bank_edge if bank_edge is not None else None
        if self.tail_to_take is None:
            self.tail_to_take = take - start
        return take, bank

    async def flip(self):
        """A strobe for a job that waits for it, returning the edge at which bank_sel_o changes."""
        env = self.env
        at = env.cycle + 20
        bank_edge = cocotb.start_soon(first_change(env, self.read_bank))
        cocotb.start_soon(env.strobe_at(at))
        edge = await bank_edge
        if self.strobe_to_bank is None:
            self.strobe_to_bank = edge - at
        return edge


async def flip_pending(env, state, timing, cfg):
    await wait_pending(env, state.c)
    await timing.flip()
    state.flipped(cfg)
    await env.cycles(8)


async def intake_beside_flip(env, state, timing, target, number, rule):
    """Job F waits for its strobe with banks apart from the held bank. Descriptor N is taken
    target cycles from the first cycle in which bank_sel_o shows F's flip, with its records
    (rule "status") or its bank 1-S (rule "write") on the held bank's subband 0. Before that
    cycle the held bank is applied and N must be rejected. From that cycle on F's bank is
    applied, N will write the bank that F's flip left inactive, and N must be taken."""
    c = state.c
    select = state.model.bank
    held = state.held
    base = (state.plan.base_page + FLIP_PROBE_PAGE + 20 * number) * PAGE
    banks = [0, 0]
    banks[select] = base
    banks[1 - select] = base + 10 * PAGE
    for index in range(2):
        await write_bank(env, c, index, banks[index])
    cfg = jobs.job_config(env, c, NUM_SUB, banks=tuple(banks))
    env.watch_banks(c, cfg.banks, NUM_SUB)

    desc_f = state.descriptor()
    job_f = state.load(desc_f, cfg)
    env.memory.write(desc_f.stat_base, bytes(RECORD_BYTES * NUM_SUB))
    await timing.submit(desc_f)
    await wait_pending(env, c)

    if rule == "status":
        cfg_n = cfg
        desc_n = state.descriptor(held[0] + PAGE)
        reason = "status overlap"
    else:
        banks[1 - select] = held[0] + PAGE
        await write_bank(env, c, 1 - select, banks[1 - select])
        cfg_n = jobs.job_config(env, c, NUM_SUB, banks=tuple(banks))
        desc_n = state.descriptor()
        reason = "bank overlap"
    job_n = state.load(desc_n, cfg_n)
    env.memory.write(desc_n.stat_base, bytes(RECORD_BYTES * NUM_SUB))
    before = engine.validate(env.build, desc_n, cfg_n, others=[cfg], held=held, select=select)
    flipped = (cfg.banks[1 - select], NUM_SUB)
    after = [engine.validate(env.build, desc_n, cfg_n, others=others, held=flipped, select=1 - select)
             for others in ([cfg], [])]
    assert before == [reason] and after == [[], []], f"the model gives {before} and {after}"

    strobe = timing.tail_to_take - target - timing.strobe_to_bank
    take, bank_edge = await timing.submit(desc_n, strobe=strobe)
    offset = take - bank_edge
    taken_expected = offset >= 0
    placed = "records" if rule == "status" else f"BANK{1 - select}"
    label = (f"N taken {offset:+d} cycles from the first cycle of bank_sel_o {1 - select}, {placed} on held bank"
             f" {held[0]:#x}: ")
    await env.cycles(SETTLE_CYCLES)
    error = await env.read_ok(rm.carrier(c, rm.ERROR))
    taken = await env.job_slot(c, desc_n.tag) is not None
    env.check(taken == taken_expected and error == (0 if taken_expected else rm.ERROR_REJECTED),
              f"{label}{'taken' if taken else 'rejected'} with ERROR {error:#x}, the specification"
              f" {'takes' if taken_expected else 'rejects'} it")
    await jobs.clear_flags(env, c)
    state.flipped(cfg)
    await env.cycles(4)
    # N taken into F's slot clears F's slot record
    jobs.check_records(env, job_f, f"{label}job F: ")
    jobs.check_weights(env, job_f, f"{label}job F: ")
    if not taken:
        await jobs.check_slot_record(env, job_f, engine.STATE_COMMITTED, label=f"{label}job F: ")
    if taken:
        job_n.bank = state.model.write_bank()
        await flip_pending(env, state, timing, cfg_n)
        await jobs.check_committed(env, job_n, f"{label}job N: ")
    env.log.info("%schecked", label)
    return offset


async def intake_after_flip_edge(env):
    """Descriptors over the held bank taken in the strobe cycle that flips the other job, in the
    cycle after it and one cycle later, by their records and by their bank 1-S."""
    c = 0
    state = Intake(env, c, seed=149)
    cfg_p = jobs.job_config(env, c, NUM_SUB)
    await start_carrier(env, state, cfg_p)
    timing = FlipTiming(env, c)
    desc_p = state.descriptor()
    job_p = state.load(desc_p, cfg_p)
    env.memory.write(desc_p.stat_base, bytes(RECORD_BYTES * NUM_SUB))
    await timing.submit(desc_p)
    await flip_pending(env, state, timing, cfg_p)
    await jobs.check_committed(env, job_p, "job P: ")

    cases = [(rule, target) for rule in ("status", "write") for target in (0, -1, 1)]
    for number, (rule, target) in enumerate(cases):
        offset = await intake_beside_flip(env, state, timing, target, number, rule)
        env.check(offset == target, f"{rule} case for {target:+d} cycles taken {offset:+d} cycles from the flip")


scenario_test(intake_after_flip_edge, HELD_WATCHDOG)
