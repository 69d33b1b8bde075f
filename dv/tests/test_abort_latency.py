import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import bzf_jobs as jobs
from bzf_env import CarrierPlan, Job
from env.abort_checks import (CHECK_LAG, StoreLog, check_aborted_job, end_of, placed_writes,
                              record_placements)
from env.base import scenario_test
from model import aborts, engine, numerics as nm, regmap as rm
from model.build import PAGE

STROBE_PERIOD = 1500
FAR_DEADLINE = 1_000_000           # from the descriptor
SUBBANDS = 3
CUT_SUBBANDS = 8                   # the fills past the first four wait for a free context
FIRST_CUT = 5
EXP_PAGE = 580                     # exponents and records below both banks
STAT_PAGE = 590
HIGH_H_PAGE = 900                  # H above everything else, for a window cut under it
JITTER = 8
READ_LAG = 2                       # from a held beat's release to its R transfer
HELD_LAST = 3000                   # the last subband's H in the read error reference job
PAUSE_LIMIT = 6000
WATCHDOG = 200_000

# Moments of the reference job. A trial aims its abort at the cycle before the moment.
WEIGHTS = "weights"                # a weight burst of a subband other than the last
RECORD = "record"                  # the record of a subband other than the last
LAST = "last"                      # the job's last record
LAST_WEIGHTS = "last weights"      # the first weight burst of the last subband
LAST_OTHER = "last other record"   # the last record of the other subbands


def descriptor(env, c, deadline, tag, high_h=False):
    plan = CarrierPlan(c, env.build)
    desc = plan.descriptor(0, deadline, tag)
    desc.exp_base = (plan.base_page + EXP_PAGE) * PAGE
    desc.stat_base = (plan.base_page + STAT_PAGE) * PAGE
    if high_h:
        desc.h_base = (plan.base_page + HIGH_H_PAGE) * PAGE
    return desc


async def submit(env, c, cfg, desc, subbands):
    env.load_subbands(desc, subbands)
    env.memory.write(desc.stat_base, bytes(16 * cfg.num_sub))
    bank = 1 - (int(env.dut.bank_sel_o.value) >> c & 1)
    job = Job(carrier=c, desc=desc, cfg=cfg, bank=bank)
    job.expect = [engine.expect_subband(index, *subband, cfg) for index, subband in enumerate(subbands)]
    env.scoreboard.expect(job)
    await env.submit(c, desc)
    return job


def weight_bursts(env, job, index, since):
    low = engine.weight_address(env.build, job.cfg.banks[job.bank], index)
    return sorted(placed for placed, _, address, _ in placed_writes(env)
                  if low <= address < low + env.build.subband_bytes and placed >= since)


def bank_bursts(env, job, since):
    low = job.cfg.banks[job.bank]
    high = low + PAGE + job.cfg.num_sub * env.build.subband_bytes
    return [(placed, issued, address) for placed, issued, address, _ in placed_writes(env)
            if low <= address < high and placed >= since]


# REFERENCE JOB
# A job that commits gives the moments, counted from its submission, at which the trials of
# the same test aim their cause.

async def reference_job(env, rng, c, cfg, held=None):
    """Placements of every weight burst and record of a committed job, from its submission.

    With held, the first beat of the last subband's H comes that many cycles after the
    submission, as in the read error trials.
    """
    start = env.cycle
    desc = descriptor(env, c, start + FAR_DEADLINE, 0x900)
    if held is not None:
        env.memory_agent.read_faults.hold_until(engine.h_address(env.build, desc, cfg.num_sub - 1), start + held)
    job = await submit(env, c, cfg, desc, jobs.series_subbands(env, rng, cfg.num_sub))
    await end_of(env, job, "reference: ")
    await jobs.check_committed(env, job, "reference: ")
    indices = range(cfg.num_sub)
    weights = [[placed - start for placed in weight_bursts(env, job, index, start)] for index in indices]
    records = [min(record_placements(env, job, index, start), default=start) - start for index in indices]
    env.check(all(weights), f"reference: weight bursts per subband {weights}")
    env.log.info("reference job from cycle %d: weight bursts %s, records %s", start, weights, records)
    return weights, records


def aim(rng, timeline, moment, start):
    """The cycle before a moment of the reference job, counted from start, and its name."""
    weights, records = timeline
    last = len(records) - 1
    if moment == WEIGHTS:
        index = int(rng.integers(0, last))
        burst = int(rng.integers(0, len(weights[index])))
        placed, name = weights[index][burst], f"weight burst {burst} of subband {index}"
    elif moment == RECORD:
        index = int(rng.integers(0, last))
        placed, name = records[index], f"record of subband {index}"
    elif moment == LAST:
        placed, name = max(records), "last record"
    elif moment == LAST_WEIGHTS:
        placed, name = weights[last][0], "first weight burst of the last subband"
    else:
        placed, name = max(records[:last]), "last record before the last subband's"
    return start + placed - 1, name


# TRIAL CHECKS

def distance(env, job, abort, since):
    """Last weight, exponent or non-stale record burst of the job, counted from the abort."""
    last = [placed for placed, _, _ in bank_bursts(env, job, since)]
    for expect in job.expect:
        placed = record_placements(env, job, expect.index, since)
        if placed and env.record(job.desc, expect.index).result != nm.RESULT_STALE:
            last.append(placed[0])
    return max(last) - abort.cycle if last else None


async def check_trial(env, job, abort, since, label, must_be_stale=()):
    stale = await check_aborted_job(env, job, abort, must_be_stale, label, 1 - job.bank, since)
    gap = distance(env, job, abort, since)
    bursts = bank_bursts(env, job, since)
    before = sum(1 for placed, _, _ in bursts if placed <= abort.cycle)
    env.log.info("%sabort in cycle %d with cause %d, %d of %d bank bursts placed by then, stale subbands %s,"
                 " distance %s", label, abort.cycle, abort.cause, before, len(bursts), stale, gap)
    return gap


async def committed_trial(env, job, label):
    """A trial whose cause never reached the job, which must then have committed."""
    slot = await env.job_slot(job.carrier, job.desc.tag)
    summary, _, _ = await env.job_record(job.carrier, slot)
    env.log.info("%sno abort reached the job, state %d", label, summary.state)
    env.check(summary.state == engine.STATE_COMMITTED, f"{label}job state {summary.state} without an abort")
    await jobs.check_committed(env, job, label)


def report(env, name, gaps):
    env.check(bool(gaps), f"{name}: no trial aborted its job")
    placed = [gap for gap in gaps if gap is not None]
    env.log.info("%s: largest distance from the abort to a weight, exponent or non-stale record burst: %s"
                 " over %d trials (%s)", name, max(placed, default=None), len(gaps), gaps)


async def setup(env, c, seed):
    env.store_log = StoreLog(env)
    rng = np.random.default_rng(seed)
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    await env.enable(c)
    return rng


async def next_trial(env, c, count):
    cfg = jobs.job_config(env, c, count)
    await jobs.prepare_carrier(env, c, cfg)
    await jobs.clear_flags(env, c)
    return cfg, env.cycle


# CAUSES AIMED AT A MOMENT

async def deadline_trials(env):
    c = 0
    rng = await setup(env, c, 81)
    cfg, _ = await next_trial(env, c, SUBBANDS)
    timeline = await reference_job(env, rng, c, cfg)
    gaps = []
    for trial, moment in enumerate((WEIGHTS, RECORD, LAST)):
        cfg, start = await next_trial(env, c, SUBBANDS)
        deadline, name = aim(rng, timeline, moment, start)
        label = f"deadline before the {name}: "
        desc = descriptor(env, c, deadline, 0x910 + trial)
        job = await submit(env, c, cfg, desc, jobs.series_subbands(env, rng, SUBBANDS))
        await end_of(env, job, label)
        abort = aborts.first_abort([aborts.deadline(deadline, job.submitted)])
        gaps.append(await check_trial(env, job, abort, start, label))
    report(env, "deadline", gaps)


async def disable_trials(env):
    c = 0
    rng = await setup(env, c, 82)
    cfg, _ = await next_trial(env, c, SUBBANDS)
    timeline = await reference_job(env, rng, c, cfg)
    gaps = []
    for trial, moment in enumerate((WEIGHTS, RECORD, LAST)):
        cfg, start = await next_trial(env, c, SUBBANDS)
        target, name = aim(rng, timeline, moment, start)
        label = f"disable before the {name}: "
        deadline = start + FAR_DEADLINE
        desc = descriptor(env, c, deadline, 0x920 + trial)
        job = await submit(env, c, cfg, desc, jobs.series_subbands(env, rng, SUBBANDS))
        written, _ = await env.write_at(max(target - 2, env.cycle + 2), rm.carrier(c, rm.CTRL), 0)
        await end_of(env, job, label)
        abort = aborts.first_abort([aborts.disable(written), aborts.deadline(deadline, job.submitted)])
        gaps.append(await check_trial(env, job, abort, start, label))
        await env.enable(c)
    report(env, "disable", gaps)


async def write_error_trials(env):
    c = 0
    rng = await setup(env, c, 83)
    cfg, _ = await next_trial(env, c, SUBBANDS)
    timeline = await reference_job(env, rng, c, cfg)
    gaps = []
    for trial, moment in enumerate((WEIGHTS, RECORD, LAST_WEIGHTS)):
        cfg, start = await next_trial(env, c, SUBBANDS)
        failing, name = aim(rng, timeline, moment, start)
        label = f"write error from the cycle before the {name}: "
        deadline = start + FAR_DEADLINE
        desc = descriptor(env, c, deadline, 0x930 + trial)
        job = await submit(env, c, cfg, desc, jobs.series_subbands(env, rng, SUBBANDS))
        # Every page of the job's bank answers SLVERR from the aimed cycle on
        low = job.cfg.banks[job.bank] // PAGE
        pages = set(range(low, low + 1 + -(-SUBBANDS * env.build.subband_bytes // PAGE)))
        await env.until(failing)
        env.memory.bad_pages |= pages
        await end_of(env, job, label)
        env.memory.bad_pages -= pages
        errors = [cycle for cycle, _ in env.bus_monitor.write_errors if cycle >= failing]
        if not errors:
            await committed_trial(env, job, label)
            continue
        abort = aborts.first_abort([aborts.write_failure(errors[0] + 1, engine.CAUSE_BUS),
                                    aborts.deadline(deadline, job.submitted)])
        env.log.info("%spages bad from cycle %d, first error response in cycle %d", label, failing, errors[0])
        gaps.append(await check_trial(env, job, abort, start, label))
    report(env, "write error", gaps)


async def read_error_trials(env):
    """The first beat of the last subband's H fails, held until the aimed cycle, so that the
    other subbands are computed and written around the abort."""
    c = 0
    rng = await setup(env, c, 84)
    faults = env.memory_agent.read_faults
    cfg, _ = await next_trial(env, c, SUBBANDS)
    timeline = await reference_job(env, rng, c, cfg, held=HELD_LAST)
    gaps = []
    for trial, moment in enumerate((WEIGHTS, RECORD, LAST_OTHER)):
        cfg, start = await next_trial(env, c, SUBBANDS)
        target, name = aim(rng, timeline, moment, start)
        label = f"read error before the {name}: "
        deadline = start + FAR_DEADLINE
        desc = descriptor(env, c, deadline, 0x940 + trial)
        first_beat = engine.h_address(env.build, desc, SUBBANDS - 1)
        faults.clear()
        env.bus_monitor.read_errors.clear()
        faults.fail(first_beat)
        faults.hold_until(first_beat, target - 1 - READ_LAG)
        job = await submit(env, c, cfg, desc, jobs.series_subbands(env, rng, SUBBANDS))
        await end_of(env, job, label)
        errors = env.bus_monitor.read_errors
        if not env.check(len(errors) == 1, f"{label}{len(errors)} read error responses seen, one injected"):
            continue
        abort = aborts.first_abort([aborts.read_error(errors[0][0]), aborts.deadline(deadline, job.submitted)])
        gaps.append(await check_trial(env, job, abort, start, label, must_be_stale=(SUBBANDS - 1,)))
    report(env, "read error", gaps)


# WINDOW CUTS
# A window failure is not seen at the ports, because the failing burst is never placed. The
# channel is held until a burst of the chosen range waits on it, the window is cut below that
# burst and the channel is released. The waiting burst is issued, and the next one of the
# range is taken to fail its check within CHECK_LAG cycles of that transfer, on both channels.

async def hold_for(env, channel, valid, ready, address, wanted, label):
    """Holds the channel until a burst that wanted() accepts waits, letting others through."""
    clock = RisingEdge(env.dut.clk_i)
    channel.pause = True
    paused = env.cycle
    while env.cycle <= paused + PAUSE_LIMIT:
        await clock
        if not (valid.value == 1 and ready.value == 0):
            continue
        waiting = int(address.value)
        if wanted(waiting):
            return waiting
        channel.pause = False
        while not (valid.value == 1 and ready.value == 1):
            await clock
        channel.pause = True
    channel.pause = False
    env.error(f"{label}stimulus: no burst of the chosen range waited within {PAUSE_LIMIT} cycles of cycle {paused}")
    return None


async def next_weight_burst(env, job, since, last_of_subband=False):
    """Waits until the job places a weight burst, or the last weight burst of a subband."""
    build = env.build
    weights = job.cfg.banks[job.bank] + PAGE
    last = build.subband_bytes - 16 * build.beat_bytes
    while env.cycle <= since + PAUSE_LIMIT:
        for placed, _, address, _ in placed_writes(env):
            offset = address - weights
            if placed >= since and 0 <= offset < job.cfg.num_sub * build.subband_bytes and \
                    (not last_of_subband or offset % build.subband_bytes == last):
                return placed
        await env.cycles(1)
    env.error(f"stimulus: no weight burst placed within {PAUSE_LIMIT} cycles of cycle {since}")
    return None


async def cut_and_release(env, c, cfg, channel, log, limit_page, waiting):
    """Cuts the window to end at limit_page and releases the channel; returns the release cycle."""
    window = (cfg.window[0], limit_page)
    await env.write_ok(rm.carrier(c, rm.WIN_LIMIT), limit_page)
    await env.write_at(env.cycle + 2, rm.carrier(c, rm.WIN_COMMIT), 1)
    await env.cycles(2)
    channel.pause = False
    released = env.cycle
    while not any(cycle >= released and address == waiting for cycle, address, _ in log):
        await env.cycles(1)
    env.allow(c, window)
    return released


async def read_window_trials(env):
    c = 0
    rng = await setup(env, c, 85)
    build = env.build
    burst_bytes = 16 * build.beat_bytes
    dut = env.dut
    ar_channel = env.ram.read_if.ar_channel
    gaps = []
    for trial, moment in enumerate((WEIGHTS, RECORD, "held")):
        target = int(rng.integers(FIRST_CUT, CUT_SUBBANDS))
        skip = int(rng.integers(0, build.subband_bytes // burst_bytes - 1))
        label = f"read window cut at burst {skip} of subband {target}, {moment} moment: "
        cfg, start = await next_trial(env, c, CUT_SUBBANDS)
        deadline = start + FAR_DEADLINE
        desc = descriptor(env, c, deadline, 0x950 + trial, high_h=True)
        low = engine.h_address(build, desc, target)
        job = await submit(env, c, cfg, desc, jobs.series_subbands(env, rng, CUT_SUBBANDS))
        waiting = await hold_for(env, ar_channel, dut.m_axi_arvalid, dut.m_axi_arready, dut.m_axi_araddr,
                                 lambda address: low + skip * burst_bytes <= address < low + build.subband_bytes
                                 - burst_bytes, label)
        if waiting is None:
            await end_of(env, job, label)
            continue
        # The fill stays held until the other subbands write weights, or finish one
        if moment != "held":
            await next_weight_burst(env, job, env.cycle, last_of_subband=moment == RECORD)
            await env.cycles(int(rng.integers(1, JITTER + 1)))
        cut_page = waiting // PAGE
        released = await cut_and_release(env, c, cfg, ar_channel, env.ar_log, cut_page, waiting)
        await end_of(env, job, label)
        cut = [cycle for cycle, address, _ in env.ar_log if cycle >= start and address // PAGE >= cut_page]
        env.check(all(cycle <= released + 2 for cycle in cut),
                  f"{label}a read outside the cut window was issued after the release in cycle {released}: {cut}")
        check = max(cut) + CHECK_LAG
        abort = aborts.first_abort([aborts.read_window_failure(check), aborts.deadline(deadline, job.submitted)])
        env.log.info("%sburst at %#x waited, released in cycle %d, last read of the cut page issued in cycle %d",
                     label, waiting, released, max(cut))
        gaps.append(await check_trial(env, job, abort, start, label, must_be_stale=(target,)))
    report(env, "read window", gaps)


async def write_window_trials(env):
    """The window is cut at a weight burst that is not the last of its subband, so that the
    next weight burst of that subband fails its check."""
    c = 0
    rng = await setup(env, c, 86)
    build = env.build
    burst_bytes = 16 * build.beat_bytes
    dut = env.dut
    aw_channel = env.ram.write_if.aw_channel
    cfg, _ = await next_trial(env, c, SUBBANDS)
    timeline = await reference_job(env, rng, c, cfg)
    gaps = []
    for trial, moment in enumerate((WEIGHTS, RECORD, LAST_WEIGHTS)):
        cfg, start = await next_trial(env, c, SUBBANDS)
        target, name = aim(rng, timeline, moment, start)
        label = f"write window cut before the {name}: "
        deadline = start + FAR_DEADLINE
        desc = descriptor(env, c, deadline, 0x960 + trial)
        job = await submit(env, c, cfg, desc, jobs.series_subbands(env, rng, SUBBANDS))
        weights = job.cfg.banks[job.bank] + PAGE

        def inner_weight_burst(address):
            offset = address - weights
            return 0 <= offset < SUBBANDS * build.subband_bytes and \
                offset % build.subband_bytes < build.subband_bytes - burst_bytes

        await env.until(target - JITTER)
        waiting = await hold_for(env, aw_channel, dut.m_axi_awvalid, dut.m_axi_awready, dut.m_axi_awaddr,
                                 inner_weight_burst, label)
        if waiting is None:
            await end_of(env, job, label)
            continue
        cut_page = waiting // PAGE
        released = await cut_and_release(env, c, cfg, aw_channel, env.aw_log, cut_page, waiting)
        await end_of(env, job, label)
        cut = [issued for _, issued, address in bank_bursts(env, job, start) if address // PAGE >= cut_page]
        env.check(all(cycle <= released + 2 for cycle in cut),
                  f"{label}a write outside the cut window was issued after the release in cycle {released}: {cut}")
        # A write that fails the window check is taken to take part in the cycle after the check, as a read does
        check = max(cut) + CHECK_LAG
        abort = aborts.first_abort([aborts.write_failure(check + 1, engine.CAUSE_WINDOW),
                                    aborts.deadline(deadline, job.submitted)])
        env.log.info("%sweight burst at %#x waited, released in cycle %d, last write of the cut page issued in"
                     " cycle %d", label, waiting, released, max(cut))
        gaps.append(await check_trial(env, job, abort, start, label))
    report(env, "write window", gaps)


scenario_test(deadline_trials, WATCHDOG)
scenario_test(disable_trials, WATCHDOG)
scenario_test(write_error_trials, WATCHDOG)
scenario_test(read_error_trials, WATCHDOG)
scenario_test(read_window_trials, WATCHDOG)
scenario_test(write_window_trials, WATCHDOG)
