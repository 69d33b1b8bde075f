import cocotb
import numpy as np
from cocotbext.axi.constants import AxiResp

import bzf_jobs as jobs
import test_intake as intake
from bzf_env import CarrierPlan
from env.base import scenario_test
from model import aborts, engine, regmap as rm
from model.build import PAGE
from env.abort_checks import StoreLog, check_aborted_job, end_of, first_read_error
from test_read_abort import ERROR_DELAY, FAR_DEADLINE, HELD_CYCLES, READ_LAG, STROBE_PERIOD

BURST_BEATS = 16
GATE_EXTRA = 20
NEAR_DEADLINE_OFFSETS = (2, 1, 0)
# The other carrier's reads come ahead of the failing beat, so the deadline leaves room for them
DEADLINE_LAG = 1500
OTHER_SUBBANDS = 4


# READ ERROR VARIANTS IN MID-JOB
# A beat of a later subband's first H burst fails once the job's first weight burst is out,
# and everything behind it comes HELD_CYCLES later.

def decode_errors(env):
    """Answers every injected read error with DECERR instead of SLVERR."""
    channel = env.ram.read_if.r_channel
    send = channel.send

    async def decoded(beat):
        if int(beat.rresp) == AxiResp.SLVERR:
            beat.rresp = AxiResp.DECERR
        await send(beat)

    channel.send = decoded


def gate_on_weights(env, address, bank):
    """Holds the beat at address until the job's first weight burst to bank is on AW.

    The earlier subbands are then being computed and written when the error arrives.
    """
    port = env.ram.read_if
    inner = port._read

    async def gated(beat_address, length):
        if beat_address == address:
            while not any(bank + PAGE <= aw_address for _, aw_address, _ in env.aw_log if aw_address >= bank
                          and aw_address < bank + PAGE + 69 * env.build.subband_bytes):
                await env.cycles(4)
            await env.cycles(GATE_EXTRA)
        return await inner(beat_address, length)

    port._read = gated


def inject_mid_burst(env, desc, failing, beat, bank=None):
    faults = env.memory_agent.read_faults
    step = env.build.beat_bytes
    first = engine.h_address(env.build, desc, failing)
    failing_beat = first + beat * step
    faults.fail(failing_beat)
    if bank is None:
        faults.hold_for(first, ERROR_DELAY)
    else:
        gate_on_weights(env, first, bank)
    faults.hold_for(failing_beat + step, HELD_CYCLES)


async def check_failed_job(env, job, e, must_be_stale, label, model=None, since=0):
    """Writes, records and job end of a job whose read failed in cycle e, and with model, that
    the bank did not flip."""
    abort = aborts.first_abort([aborts.read_error(e), aborts.deadline(job.desc.deadline, job.submitted)])
    env.log.info("%sread error response in cycle %d, abort in cycle %d with cause %d", label, e, abort.cycle,
                 abort.cause)
    await check_aborted_job(env, job, abort, must_be_stale, label, None if model is None else model.bank, since)


async def error_mid_job(env, c, count, failing, beat, label, response=AxiResp.SLVERR):
    env.store_log = StoreLog(env)
    if response == AxiResp.DECERR:
        decode_errors(env)
    rng = np.random.default_rng(200 + 16 * c + beat)
    model = engine.CarrierModel()
    cfg = jobs.job_config(env, c, count)
    await jobs.prepare_carrier(env, c, cfg)
    desc = CarrierPlan(c, env.build).descriptor(0, FAR_DEADLINE, 0x710 + c)
    inject_mid_burst(env, desc, failing, beat, cfg.banks[model.write_bank()])
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    job = await jobs.submit_job(env, c, cfg, jobs.series_subbands(env, rng, count), 0, tag=0x710 + c,
                                deadline=FAR_DEADLINE, bank=model.write_bank())
    await env.enable(c)
    await end_of(env, job, label)

    e = first_read_error(env, label)
    if e is None:
        return
    seen = env.bus_monitor.read_errors[0][1]
    env.check(seen == int(response), f"{label}stimulus: response {seen} on the failing beat, meant {int(response)}")
    await check_failed_job(env, job, e, (failing,), label, model)


async def decerr_mid_job(env):
    await error_mid_job(env, 0, 4, 2, 0, "DECERR on subband 2's first beat: ", AxiResp.DECERR)


async def error_on_middle_beat(env):
    await error_mid_job(env, 0, 4, 2, BURST_BEATS // 2 - 1, "SLVERR on beat 7 of subband 2's first burst: ")


async def error_on_last_beat(env):
    await error_mid_job(env, 0, 4, 2, BURST_BEATS - 1, "SLVERR on the last beat of subband 2's first burst: ")


async def error_on_last_carrier(env):
    c = env.carriers - 1
    await error_mid_job(env, c, 4, 2, 0, f"carrier {c}, SLVERR on subband 2's first beat: ")


# EXPONENT READ ERROR
# The first read of the beat that holds subband 0's exponent fails, so subband 0 can have
# no result and the job is aborted with cause bus.

async def exponent_read_error(env):
    env.store_log = StoreLog(env)
    rng = np.random.default_rng(211)
    label = "SLVERR on the exponent table's first beat: "
    c = 0
    model = engine.CarrierModel()
    cfg = jobs.job_config(env, c, 3)
    await jobs.prepare_carrier(env, c, cfg)
    desc = CarrierPlan(c, env.build).descriptor(0, FAR_DEADLINE, 0x720)
    env.memory_agent.read_faults.fail(desc.exp_base)
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    job = await jobs.submit_job(env, c, cfg, jobs.series_subbands(env, rng, 3), 0, tag=0x720, deadline=FAR_DEADLINE,
                                bank=model.write_bank())
    await env.enable(c)
    await end_of(env, job, label)
    e = first_read_error(env, label)
    if e is None:
        return
    await check_failed_job(env, job, e, (0,), label, model)


# READ ERROR OF THE SECOND JOB SLOT
# Job A takes slot 0 and job B slot 1. B's subband 2 fails once B writes weights after A's flip.

async def error_in_second_slot(env):
    env.store_log = StoreLog(env)
    rng = np.random.default_rng(212)
    label = "job B in slot 1, SLVERR on subband 2's first beat: "
    c = 0
    model = engine.CarrierModel()
    cfg_a = jobs.job_config(env, c, 2)
    cfg_b = jobs.job_config(env, c, 4)
    await jobs.prepare_carrier(env, c, cfg_a)
    desc_b = CarrierPlan(c, env.build).descriptor(1, FAR_DEADLINE, 0x731)
    # B writes the bank that A's flip leaves inactive
    inject_mid_burst(env, desc_b, 2, 0, cfg_b.banks[model.bank])

    job_a = await jobs.submit_job(env, c, cfg_a, jobs.series_subbands(env, rng, 2), 0, tag=0x730, deadline=FAR_DEADLINE,
                                  bank=model.write_bank())
    # NUM_SUB for B is written after A is taken
    await env.enable(c)
    await jobs.wait_taken(env, c, 1)
    await env.write_ok(rm.carrier(c, rm.NUM_SUB), cfg_b.num_sub)
    job_b = await jobs.submit_job(env, c, cfg_b, jobs.series_subbands(env, rng, 4), 1, tag=0x731, deadline=FAR_DEADLINE,
                                  bank=1 - model.write_bank())
    await jobs.wait_taken(env, c, 2)
    env.check(await env.job_slot(c, 0x731) == 1, f"{label}job B is not in slot 1")
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))

    await env.wait_job(c, job_a.desc.tag)
    model.flip(job_a.desc.tag, 0)
    await jobs.check_committed(env, job_a, "job A: ")
    await end_of(env, job_b, label)
    e = first_read_error(env, label)
    if e is None:
        return
    flips = [cycle for cycle, value in env.bank_changes if value >> c & 1]
    env.check(flips and flips[0] < e, f"stimulus: the read error in cycle {e} came before job A's flip {flips}")
    await check_failed_job(env, job_b, e, (2,), label, model)


# READ ERROR BESIDE ANOTHER CARRIER'S JOB
# Carrier C-1 fails in mid-job while carrier 0 runs a clean job, which must commit.

async def error_beside_other_carrier(env):
    env.store_log = StoreLog(env)
    rng = np.random.default_rng(213)
    c, other = env.carriers - 1, 0
    label = f"carrier {c} SLVERR on subband 2 beside carrier {other}'s job: "
    model = engine.CarrierModel()
    other_model = engine.CarrierModel()
    cfg = jobs.job_config(env, c, 4)
    other_cfg = jobs.job_config(env, other, 4)
    await jobs.prepare_carrier(env, c, cfg)
    await jobs.prepare_carrier(env, other, other_cfg)
    desc = CarrierPlan(c, env.build).descriptor(0, FAR_DEADLINE, 0x740)
    inject_mid_burst(env, desc, 2, 0, cfg.banks[model.write_bank()])
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    other_job = await jobs.submit_job(env, other, other_cfg, jobs.series_subbands(env, rng, 4), 0, tag=0x741,
                                      deadline=FAR_DEADLINE, bank=other_model.write_bank())
    job = await jobs.submit_job(env, c, cfg, jobs.series_subbands(env, rng, 4), 0, tag=0x740, deadline=FAR_DEADLINE,
                                bank=model.write_bank())
    await env.enable(other)
    await env.enable(c)
    await end_of(env, job, label)
    await env.wait_job(other, other_job.desc.tag)
    e = first_read_error(env, label)
    if e is None:
        return
    await check_failed_job(env, job, e, (2,), label)
    await jobs.check_committed(env, other_job, f"carrier {other}: ")
    error = await env.read_ok(rm.carrier(other, rm.ERROR))
    env.check(error == 0, f"carrier {other}: ERROR {error:#x} after the other carrier's read error")


# READ ERROR AT THE DEADLINE OF CARRIER C-1
# As the carrier 0 case of test_read_abort, on the last carrier with carrier 0 busy.

async def error_at_deadline_last_carrier(env):
    env.store_log = StoreLog(env)
    faults = env.memory_agent.read_faults
    rng = np.random.default_rng(214)
    c, other = env.carriers - 1, 0
    model = engine.CarrierModel()
    other_cfg = jobs.job_config(env, other, OTHER_SUBBANDS)
    await jobs.prepare_carrier(env, other, other_cfg)
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    await env.enable(other)
    await env.enable(c)
    for trial, offset in enumerate(NEAR_DEADLINE_OFFSETS):
        label = f"carrier {c}, error beat {offset} cycles before the deadline: "
        other_job = await jobs.submit_job(env, other, other_cfg, jobs.series_subbands(env, rng, OTHER_SUBBANDS),
                                          trial % 4, tag=0x750 + trial, deadline=FAR_DEADLINE + env.cycle,
                                          bank=None)
        cfg = jobs.job_config(env, c, 2)
        await jobs.prepare_carrier(env, c, cfg)
        deadline = env.cycle + DEADLINE_LAG
        desc = CarrierPlan(c, env.build).descriptor(trial % 4, deadline, 0x760 + trial)
        first_beat = engine.h_address(env.build, desc, 0)
        faults.clear()
        env.bus_monitor.read_errors.clear()
        faults.fail(first_beat)
        faults.hold_until(first_beat, deadline - offset - READ_LAG)
        since = env.cycle
        job = await jobs.submit_job(env, c, cfg, jobs.series_subbands(env, rng, 2), trial % 4, tag=0x760 + trial,
                                    deadline=deadline, bank=model.write_bank())
        await end_of(env, job, label)
        e = first_read_error(env, label)
        if e is not None:
            env.check(e == deadline - offset, f"{label}stimulus: error beat in cycle {e}, meant {deadline - offset}")
            await check_failed_job(env, job, e, (0, 1), label, model, since)
        await env.wait_job(other, other_job.desc.tag)
        jobs.check_records(env, other_job, f"carrier {other} beside {label}")
        await jobs.check_slot_record(env, other_job, engine.STATE_COMMITTED, label=f"carrier {other} beside {label}")
        await jobs.clear_flags(env, c)
        await jobs.clear_flags(env, other)


# HELD BANK 0
# Two jobs flip, so that the apply datapath holds bank 0, and then a descriptor puts its
# records into bank 0's weights.

async def held_bank0_lowered_num_sub(env):
    c = 0
    state = intake.Intake(env, c, seed=221)
    cfg_a = jobs.job_config(env, c, 3)
    await intake.start_carrier(env, state, cfg_a)
    cocotb.start_soon(env.strobe_every(intake.HELD_STROBE_PERIOD))
    await intake.run_committed(env, state, cfg_a, "job A1: ")
    await intake.run_committed(env, state, cfg_a, "job A2: ")
    env.check(state.model.bank == 0, "the model holds bank 1 after two flips")

    await intake.write_num_sub(env, c, 2)
    cfg_b = jobs.job_config(env, c, 2)
    held_base = state.held[0]
    desc = state.descriptor(held_base + PAGE + 2 * env.build.subband_bytes)
    await intake.reject_beside_held(env, state, cfg_b, desc, f"job B, records past two subbands of held bank 0"
                                                             f" {held_base:#x}: ")


async def held_bank0_moved(env):
    c = env.carriers - 1
    state = intake.Intake(env, c, seed=223)
    cfg_a = jobs.job_config(env, c, 2)
    await intake.start_carrier(env, state, cfg_a)
    cocotb.start_soon(env.strobe_every(intake.HELD_STROBE_PERIOD))
    await intake.run_committed(env, state, cfg_a, "job A1: ")
    await intake.run_committed(env, state, cfg_a, "job A2: ")
    env.check(state.model.bank == 0, "the model holds bank 1 after two flips")

    held_base = state.held[0]
    banks = list(cfg_a.banks)
    banks[0] = state.fresh_bank()
    await intake.write_bank(env, c, 0, banks[0])
    cfg_b = jobs.job_config(env, c, 2, banks=tuple(banks))
    env.watch_banks(c, cfg_b.banks, cfg_b.num_sub)
    desc = state.descriptor(held_base + PAGE + env.build.subband_bytes)
    await intake.reject_beside_held(env, state, cfg_b, desc, f"job B, records on subband 1 of held bank 0"
                                                             f" {held_base:#x} after BANK0 moved: ")


# RING OWNERSHIP WITH BYTE STROBES
# A wrapped owned range and a write that strobes one upper byte of an owned entry below head mod 4.

async def ring_wrapped_byte_write(env):
    c = 0
    state = engine.Ring()
    await env.enable(c)
    for entry in range(4):
        desc = engine.Descriptor(0xA1_0000_1000, 0xA2_0000_0080, 0xA3_0000_0010, 0xD000 + entry, 0x5000 + entry)
        for word, value in enumerate(desc.words()):
            await env.write_ok(rm.ring_word(c, entry, word), value)
    # Six descriptors that the empty window rejects bring the head to 6
    for tail in (4, 6):
        await env.write_ok(rm.carrier(c, rm.RING_TAIL), tail)
        await jobs.wait_taken(env, c, tail)
        while state.tail != tail:
            assert state.tail_write((state.tail + 1) & engine.POINTER_MASK)
            state.take()
    await env.cycles(30)
    await env.enable(c, False)
    await env.write_ok(rm.carrier(c, rm.ERROR), 0x1F)
    await env.write_ok(rm.IRQ_STATUS, rm.irq_mask(env.carriers))
    env.check(state.tail_write(1), "the model refuses tail 1 at head 6")
    await env.write_ok(rm.carrier(c, rm.RING_TAIL), 1)
    env.check(await env.read_ok(rm.carrier(c, rm.RING_TAIL)) == 1, "tail 1 at head 6 not applied")
    for entry in (2, 3, 0):
        env.check(state.entry_owned(entry), f"the model does not own entry {entry}")
        before = await env.read_ok(rm.ring_word(c, entry, 7))
        await env.write_ok(rm.ring_word(c, entry, 7), 0xABCD_0000 | entry, strobe=0x4)
        seen = await env.read_ok(rm.ring_word(c, entry, 7))
        error = await env.read_ok(rm.carrier(c, rm.ERROR))
        irq = await env.read_ok(rm.IRQ_STATUS)
        where = f"head 6 tail 1, owned entry {entry} TAG written with byte 2 only: "
        env.check(seen == before, f"{where}reads {seen:#x}, expected {before:#x}")
        env.check(error == rm.ERROR_RING, f"{where}ERROR {error:#x}, expected {rm.ERROR_RING:#x}")
        env.check(irq == rm.irq_error(c), f"{where}IRQ_STATUS {irq:#x}, expected {rm.irq_error(c):#x}")
        await env.write_ok(rm.carrier(c, rm.ERROR), error)
        await env.write_ok(rm.IRQ_STATUS, irq)
    free = 1
    env.check(not state.entry_owned(free), "the model owns entry 1")
    await env.write_ok(rm.ring_word(c, free, 7), 0x00EF_0000, strobe=0x4)
    seen = await env.read_ok(rm.ring_word(c, free, 7))
    env.check(seen == (0x5001 | 0xEF << 16), f"free entry 1 TAG reads {seen:#x} after a byte 2 write")
    env.check(await env.read_ok(rm.carrier(c, rm.ERROR)) == 0, "ERROR set by a write to a free entry")


scenario_test(decerr_mid_job, 60_000)
scenario_test(error_on_middle_beat, 60_000)
scenario_test(error_on_last_beat, 60_000)
scenario_test(error_on_last_carrier, 60_000)
scenario_test(exponent_read_error, 40_000)
scenario_test(error_in_second_slot, 80_000)
scenario_test(error_beside_other_carrier, 80_000)
scenario_test(error_at_deadline_last_carrier, 120_000)
scenario_test(held_bank0_lowered_num_sub, intake.HELD_WATCHDOG)
scenario_test(held_bank0_moved, intake.HELD_WATCHDOG)
scenario_test(ring_wrapped_byte_write, 20_000)
