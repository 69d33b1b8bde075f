import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import bzf_jobs as jobs
from bzf_env import CarrierPlan
from bzf_share_monitor import AGE_BITS, SUB_BITS, ShareMonitor
from env.abort_checks import (CHECK_LAG, StoreLog, check_aborted_job, check_job_end, check_job_records,
                               check_slot_end, end_of, first_read_error)
from env.base import scenario_test
from model import aborts, channels, engine, numerics as nm, regmap as rm
from model.build import PAGE

STROBE_PERIOD = 1500
FAR_DEADLINE = 1_000_000
HELD_CYCLES = 800                  # the rest of a failing burst comes this much later
ERROR_DELAY = 400                  # the failing beat itself, so that earlier subbands are nearly done
CUT_HELD_CYCLES = 2000             # data of the cut fill's issued bursts
FIRST_READ_LAG = 400               # from the descriptor to the first H read, with room
DEADLINE_OFFSETS = {"large": (100, 50, 4, 2, 1, 0), "small": (60, 30, 4, 2, 1, 0)}
WINDOW_TARGET = (6, 4)             # subbands of the job, subband whose fill is cut
READ_LAG = 2                       # from a held beat's release to its R transfer
PAUSE_LIMIT = 5000                 # cycles that ARREADY may stay low for the cut
CHOL_DEADLINES = (2600, 3400, 4200, 5000)
CHOL_SUBBANDS = 8
OTHER_SUBBANDS = 12
TAKEN_SUBBANDS = 4                 # each job of the taken-job case


def exact_subband(env, rng):
    return channels.quantize(channels.rayleigh(env.build, rng))


def expectations(subbands, cfg):
    return [engine.expect_subband(index, *subband, cfg) for index, subband in enumerate(subbands)]


# READ ERROR IN MID-JOB
# The first beat of a later subband's first H burst fails and the rest of that burst comes
# HELD_CYCLES later, while earlier subbands are being computed and written.

async def read_error_mid_job(env, subbands, failing, label):
    env.store_log = StoreLog(env)
    faults = env.memory_agent.read_faults
    c = 0
    model = engine.CarrierModel()
    cfg = jobs.job_config(env, c, len(subbands))
    await jobs.prepare_carrier(env, c, cfg)
    desc = CarrierPlan(c, env.build).descriptor(0, FAR_DEADLINE, 0x610)
    first_beat = engine.h_address(env.build, desc, failing)
    faults.fail(first_beat)
    faults.hold_for(first_beat, ERROR_DELAY)
    faults.hold_for(first_beat + env.build.beat_bytes, HELD_CYCLES)
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    job = await jobs.submit_job(env, c, cfg, subbands, 0, tag=0x610, deadline=FAR_DEADLINE, bank=model.write_bank())
    await env.enable(c)
    await end_of(env, job, label)

    e = first_read_error(env, label)
    if e is None:
        return
    abort = aborts.first_abort([aborts.read_error(e), aborts.deadline(FAR_DEADLINE, job.submitted)])
    env.log.info("%sread error response in cycle %d, abort in cycle %d", label, e, abort.cycle)
    await check_aborted_job(env, job, abort, (failing,), label, model.bank)


async def read_error_after_exact_subband(env):
    rng = np.random.default_rng(61)
    subbands = [exact_subband(env, rng)] + jobs.series_subbands(env, rng, 2)
    cfg = jobs.job_config(env, 0, 3)
    paths = [expect.sub.path for expect in expectations(subbands, cfg)]
    assert paths == [nm.PATH_EXACT, nm.PATH_SERIES, nm.PATH_SERIES], f"stimulus paths {paths}"
    await read_error_mid_job(env, subbands, 2, "exact subband 0, error in subband 2: ")


async def read_error_after_series_subbands(env):
    rng = np.random.default_rng(62)
    await read_error_mid_job(env, jobs.series_subbands(env, rng, 4), 2, "four series subbands, error in subband 2: ")


# READ ERROR AROUND THE DEADLINE
# The job's read data is held back until the failing beat, placed a few cycles before the
# deadline, at the deadline's cycle or just before it.

async def read_error_near_deadline(env):
    env.store_log = StoreLog(env)
    faults = env.memory_agent.read_faults
    rng = np.random.default_rng(63)
    c = 0
    model = engine.CarrierModel()
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    await env.enable(c)
    for trial, offset in enumerate(DEADLINE_OFFSETS[env.build.name]):
        label = f"error beat {offset} cycles before the deadline: "
        cfg = jobs.job_config(env, c, 2)
        await jobs.prepare_carrier(env, c, cfg)
        deadline = env.cycle + FIRST_READ_LAG + 50
        desc = CarrierPlan(c, env.build).descriptor(trial % 4, deadline, 0x620 + trial)
        first_beat = engine.h_address(env.build, desc, 0)
        faults.clear()
        env.bus_monitor.read_errors.clear()
        faults.fail(first_beat)
        faults.hold_until(first_beat, deadline - offset - READ_LAG)
        since = env.cycle
        job = await jobs.submit_job(env, c, cfg, jobs.series_subbands(env, rng, 2), trial % 4, tag=0x620 + trial,
                                    deadline=deadline, bank=model.write_bank())
        await end_of(env, job, label)
        e = first_read_error(env, label)
        if e is None:
            continue
        env.check(e == deadline - offset, f"{label}stimulus: error beat in cycle {e}, meant {deadline - offset}")
        abort = aborts.first_abort([aborts.read_error(e), aborts.deadline(deadline, job.submitted)])
        env.log.info("%sdeadline %d, read error in cycle %d: abort in cycle %d with cause %d", label, deadline, e,
                     abort.cycle, abort.cause)
        await check_aborted_job(env, job, abort, (0, 1), label, model.bank, since)
        await jobs.clear_flags(env, c)


# READ WINDOW FAILURE IN MID-FILL
# ARREADY is held low from the end of the fill before the cut one until a burst of the cut
# fill waits, the window shrinks below the cut subband's page, and ARREADY is raised again.
# Bursts of the cut fill already placed are issued and their data held back, and the next
# one fails the check.

async def window_cut_mid_fill(env):
    env.store_log = StoreLog(env)
    faults = env.memory_agent.read_faults
    rng = np.random.default_rng(64)
    dut = env.dut
    c = 0
    build = env.build
    count, target = WINDOW_TARGET
    model = engine.CarrierModel()
    cfg = jobs.job_config(env, c, count)
    await jobs.prepare_carrier(env, c, cfg)
    plan = CarrierPlan(c, build)
    desc = plan.descriptor(0, FAR_DEADLINE, 0x630)
    desc.h_base = (plan.base_page + 900) * PAGE
    cut_address = engine.h_address(build, desc, target)
    cut_page = cut_address // PAGE
    env.check(cut_address % PAGE == 0, "the cut subband does not start a page")
    burst_bytes = 16 * build.beat_bytes
    previous_last = cut_address - burst_bytes
    faults.hold_for(cut_address, CUT_HELD_CYCLES)
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))

    subbands = jobs.series_subbands(env, rng, count)
    env.load_subbands(desc, subbands)
    env.memory.write(desc.stat_base, bytes(16 * count))
    job = jobs.Job(carrier=c, desc=desc, cfg=cfg, bank=model.write_bank())
    job.expect = expectations(subbands, cfg)
    env.scoreboard.expect(job)
    await env.submit(c, desc)
    await env.enable(c)

    ar_channel = env.ram.read_if.ar_channel
    clock = RisingEdge(dut.clk_i)
    while not any(address == previous_last for _, address, _ in env.ar_log):
        await clock
    ar_channel.pause = True
    paused = env.cycle
    while True:
        await clock
        waiting = int(dut.m_axi_araddr.value)
        stalled = dut.m_axi_arvalid.value == 1 and dut.m_axi_arready.value == 0
        if stalled and cut_address <= waiting < cut_address + build.subband_bytes - burst_bytes:
            break
        if stalled and not cut_address <= waiting < cut_address + build.subband_bytes:
            # The exponent read that opens each fill goes through on its own
            ar_channel.pause = False
            while not (dut.m_axi_arvalid.value == 1 and dut.m_axi_arready.value == 1):
                await clock
            ar_channel.pause = True
        if env.cycle > paused + PAUSE_LIMIT:
            ar_channel.pause = False
            recent = [(cycle, f"{address:#x}") for cycle, address, _ in env.ar_log[-8:]]
            env.error(f"stimulus: no burst of the cut fill waited for ARREADY within {PAUSE_LIMIT} cycles of the"
                      f" pause in cycle {paused}; last bursts {recent}, cut fill at {cut_address:#x}, ARVALID"
                      f" {dut.m_axi_arvalid.value} ARADDR {waiting:#x}")
            return
    window = (cfg.window[0], cut_page)
    await env.write_ok(rm.carrier(c, rm.WIN_LIMIT), window[1])
    commit, _ = await env.write_at(env.cycle + 2, rm.carrier(c, rm.WIN_COMMIT), 1)
    await env.cycles(2)
    ar_channel.pause = False
    released = env.cycle
    while dut.m_axi_arvalid.value == 1:
        await clock
    env.allow(c, window)

    cut_bursts = [(cycle, address) for cycle, address, _ in env.ar_log if address // PAGE == cut_page]
    fill_bursts = [cycle for cycle, address in cut_bursts if address < cut_address + build.subband_bytes]
    env.log.info("window commit written in cycle %d, ARREADY raised in cycle %d, bursts of the cut fill issued in"
                 " cycles %s", commit, released, fill_bursts)
    env.check(0 < len(fill_bursts) < build.subband_bytes // burst_bytes,
              f"stimulus: {len(fill_bursts)} bursts of the cut fill issued, the cut is not inside the fill")
    env.check(all(cycle <= released + 2 for cycle, _ in cut_bursts),
              f"a burst outside the new window was issued after the commit: {cut_bursts}")
    last_issued = max(fill_bursts, default=released)
    await end_of(env, job, "")

    check = last_issued + CHECK_LAG
    abort = aborts.first_abort([aborts.read_window_failure(check), aborts.deadline(FAR_DEADLINE, job.submitted)])
    env.log.info("last burst of the cut fill issued in cycle %d, failing check by cycle %d, abort by cycle %d",
                 last_issued, check, abort.cycle)
    await check_aborted_job(env, job, abort, (target,), "", model.bank)


# CHOL WAIT OF AN ABORTED JOB
# Both carriers send exact-path subbands, so that chol is full and a subband of carrier 1
# waits in the chol handshake when its job is aborted.

class CholTakes:
    """Chol's input handshake, read at bzf_top's u_chol instance."""

    def __init__(self, env):
        self.env = env
        self.decode = ShareMonitor(env)
        self.taken = []
        self.waiting = {}
        self.running = True

    def token(self, value):
        car, jslot, _ = self.decode._token(value, len(self.env.dut.u_top.u_chol.c_sb_i))
        sub = value >> AGE_BITS & ((1 << SUB_BITS) - 1)
        return car, jslot, sub

    async def run(self):
        chol = self.env.dut.u_top.u_chol
        clock = RisingEdge(self.env.dut.clk_i)
        while self.running:
            await clock
            cycle = self.env.cycle
            if cycle < 0 or not chol.c_valid_i.value == 1:
                continue
            token = self.token(int(chol.c_sb_i.value))
            if chol.c_ready_o.value == 1:
                self.taken.append((cycle, *token))
            else:
                self.waiting[cycle] = token


async def chol_wait_trial(env, takes, rng, c, other, cause, label, deadline_after=None, tag=0):
    cfg = jobs.job_config(env, c, CHOL_SUBBANDS)
    other_cfg = jobs.job_config(env, other, OTHER_SUBBANDS)
    await jobs.prepare_carrier(env, other, other_cfg)
    await jobs.prepare_carrier(env, c, cfg)
    other_job = await jobs.submit_job(env, other, other_cfg, [exact_subband(env, rng) for _ in range(OTHER_SUBBANDS)],
                                      tag % 4, tag=0x7C0 + tag, bank=None)
    deadline = None if deadline_after is None else env.cycle + deadline_after
    since = env.cycle
    job = await jobs.submit_job(env, c, cfg, [exact_subband(env, rng) for _ in range(CHOL_SUBBANDS)], tag % 4,
                                tag=0x640 + tag, deadline=deadline, bank=None)
    assert all(expect.sub.path == nm.PATH_EXACT for expect in job.expect), "stimulus off the exact path"
    if cause == engine.CAUSE_DISABLE:
        while True:
            await env.cycles(1)
            waiting = takes.waiting.get(env.cycle - 1)
            if waiting is not None and waiting[0] == c:
                break
        written, _ = await env.write_at(env.cycle + 2, rm.carrier(c, rm.CTRL), 0)
        abort = aborts.first_abort([aborts.disable(written)])
    else:
        abort = aborts.first_abort([aborts.deadline(deadline, since)])
    slot, summary = await env.wait_job(c, job.desc.tag, states=(engine.STATE_STALE, engine.STATE_COMMITTED))
    await end_of(env, job, label)
    if summary.state == engine.STATE_COMMITTED:
        # The job finished before its deadline, so the trial has no abort to check
        env.log.info("%sjob committed before its deadline in cycle %d", label, abort.cycle)
        await jobs.check_committed(env, job, label)
        await env.wait_job(other, other_job.desc.tag)
        return False

    waiting = takes.waiting.get(abort.cycle)
    met = waiting is not None and waiting[0] == c and waiting[1] == slot
    env.log.info("%sabort in cycle %d with cause %d, subband waiting for chol then: %s", label, abort.cycle,
                 abort.cause, waiting)
    late = [(cycle, sub) for cycle, car, jslot, sub in takes.taken
            if car == c and jslot == slot and cycle > abort.chol_leave and cycle >= since]
    env.check(not late, f"{label}chol took subbands {late} of the aborted job after the abort in cycle {abort.cycle}")
    stale = check_job_records(env, job, abort, label, since=since, must_be_stale=(waiting[2],) if met else ())
    env.log.info("%sstale subbands %s", label, stale)
    await check_job_end(env, job, abort, label)
    status = await env.read_ok(rm.carrier(c, rm.STATUS))
    env.check(status & rm.STATUS_IDLE and not status & rm.STATUS_BUSY, f"{label}STATUS {status:#x} after the job")
    await env.wait_job(other, other_job.desc.tag)
    await jobs.clear_flags(env, c)
    return met


async def next_job_runs(env, rng, c, label):
    cfg = jobs.job_config(env, c, 2)
    await jobs.prepare_carrier(env, c, cfg)
    job = await jobs.submit_job(env, c, cfg, jobs.series_subbands(env, rng, 2), 3, tag=0x6F0, bank=None)
    await env.wait_job(c, job.desc.tag)
    jobs.check_records(env, job, label)
    await jobs.check_slot_record(env, job, engine.STATE_COMMITTED, label=label)


async def chol_wait_deadline(env):
    env.store_log = StoreLog(env)
    rng = np.random.default_rng(65)
    c, other = 1, 0
    takes = CholTakes(env)
    cocotb.start_soon(takes.run())
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    await env.enable(c)
    await env.enable(other)
    met = 0
    for trial, after in enumerate(CHOL_DEADLINES):
        met += await chol_wait_trial(env, takes, rng, c, other, engine.CAUSE_DEADLINE,
                                     f"deadline {after} cycles after the descriptor: ", deadline_after=after,
                                     tag=trial)
    env.check(met > 0, "no deadline met a subband of the job waiting for chol")
    await next_job_runs(env, rng, c, "next job: ")


async def chol_wait_disable(env):
    env.store_log = StoreLog(env)
    rng = np.random.default_rng(66)
    c, other = 1, 0
    takes = CholTakes(env)
    cocotb.start_soon(takes.run())
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    await env.enable(c)
    await env.enable(other)
    met = await chol_wait_trial(env, takes, rng, c, other, engine.CAUSE_DISABLE, "disable: ")
    env.check(met, "the disable did not meet a subband of the job waiting for chol")
    await env.enable(c)
    await next_job_runs(env, rng, c, "next job: ")


# READ ERROR OF A JOB TAKEN BEHIND A RUNNING ONE
# Carrier 0's second job is taken while its first one runs, and the exponent read of the
# second job's first fill fails. Another carrier runs a job at the same time.


class JobEnds:
    """Cycles of one carrier's job end events, read at the writer's commit unit."""

    def __init__(self, env, carrier):
        self.env, self.carrier, self.cycles = env, carrier, []

    async def run(self):
        ends = self.env.dut.u_top.u_wr.u_commit.job_end_valid_o
        clock = RisingEdge(self.env.dut.clk_i)
        while True:
            await clock
            if int(ends.value) >> self.carrier & 1:
                self.cycles.append(self.env.cycle)


async def check_taken_job_end(env, job, abort, ends, flip):
    """A stale end of a job that never ran; STATUS.stale tells whether it ended after the flip
    of the job in front of it."""
    c = job.carrier
    label = "second job: "
    if not await check_slot_end(env, job, abort, label):
        return
    env.check(await env.read_ok(rm.IRQ_STATUS) & rm.irq_stale(c), f"{label}IRQ_STATUS stale not set")
    stale_end = [cycle for cycle in ends.cycles if flip is None or abs(cycle - flip) > 1]
    env.log.info("%sjob ends of the carrier in cycles %s, flip in cycle %s", label, ends.cycles, flip)
    if not env.check(len(stale_end) == 1, f"{label}stale ends {stale_end}"):
        return
    status = await env.read_ok(rm.carrier(c, rm.STATUS))
    last_stale = flip is None or stale_end[0] > flip
    env.check(bool(status & rm.STATUS_STALE) == last_stale,
              f"{label}STATUS {status:#x}, the stale end in cycle {stale_end[0]} and the flip in cycle {flip}")


async def read_error_of_taken_job(env):
    env.store_log = StoreLog(env)
    faults = env.memory_agent.read_faults
    rng = np.random.default_rng(67)
    c, other = 0, 1
    model = engine.CarrierModel()
    cfg = jobs.job_config(env, c, TAKEN_SUBBANDS)
    other_cfg = jobs.job_config(env, other, TAKEN_SUBBANDS)
    await jobs.prepare_carrier(env, c, cfg)
    await jobs.prepare_carrier(env, other, other_cfg)
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    first = await jobs.submit_job(env, c, cfg, jobs.series_subbands(env, rng, TAKEN_SUBBANDS), 0, tag=0x650,
                                  bank=model.write_bank())
    second_desc = CarrierPlan(c, env.build).descriptor(1, FAR_DEADLINE, 0x651)
    exp_beat = second_desc.exp_base - second_desc.exp_base % env.build.beat_bytes
    faults.fail(exp_beat)
    second = await jobs.submit_job(env, c, cfg, jobs.series_subbands(env, rng, TAKEN_SUBBANDS), 1, tag=0x651,
                                   deadline=FAR_DEADLINE, bank=None)
    third = await jobs.submit_job(env, other, other_cfg, jobs.series_subbands(env, rng, TAKEN_SUBBANDS), 0,
                                  tag=0x652, bank=engine.CarrierModel().write_bank())
    ends = JobEnds(env, c)
    cocotb.start_soon(ends.run())
    await env.enable(other)
    await env.enable(c)
    await end_of(env, first, "first job: ")
    await end_of(env, second, "second job: ")
    await end_of(env, third, "other carrier: ")

    e = first_read_error(env, "")
    if e is None:
        return
    flips, previous = [], 0
    for cycle, value in env.bank_changes:
        if (value ^ previous) >> c & 1:
            flips.append(cycle)
        previous = value
    env.log.info("read error of the second job in cycle %d, bank changes in cycles %s", e, flips)
    env.check(flips and flips[0] > e, f"stimulus: the first job flipped in {flips[:1]}, before the error in {e}")
    await jobs.check_committed(env, first, "first job: ")
    await jobs.check_committed(env, third, "other carrier: ")
    abort = aborts.first_abort([aborts.read_error(e), aborts.deadline(FAR_DEADLINE, second.submitted)])
    check_job_records(env, second, abort, "second job: ", must_be_stale=tuple(range(TAKEN_SUBBANDS)))
    await check_taken_job_end(env, second, abort, ends, flips[0] if flips else None)
    other_error = await env.read_ok(rm.carrier(other, rm.ERROR))
    env.check(other_error == 0, f"other carrier: ERROR {other_error:#x}")


scenario_test(read_error_after_exact_subband, 60_000)
scenario_test(read_error_after_series_subbands, 60_000)
scenario_test(read_error_near_deadline, 80_000)
scenario_test(window_cut_mid_fill, 60_000)
scenario_test(chol_wait_deadline, 200_000)
scenario_test(chol_wait_disable, 80_000)
scenario_test(read_error_of_taken_job, 80_000)
