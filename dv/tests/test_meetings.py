import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_env import CarrierPlan, cover_meeting, long_stalls, random_pauses
from env.base import scenario_test
from model import channels, engine, regmap as rm

CARRIER = 0
STROBE_LEAD = 40
SETTLE = 200
REGISTER_OFFSETS = range(-2, 14)
WATCH_SPAN = 2000


# TRIALS
# A trial holds job A finished and waiting for its flip, job B in the other slot and, where
# asked, descriptor C in the ring. The strobe flips A and frees its slot, so C is taken a
# fixed number of cycles after a strobe that the testbench places to the cycle.

async def hold_before_flip(env, rng, with_third):
    await env.reset()
    cfg = jobs.job_config(env, CARRIER, 1)
    await jobs.prepare_carrier(env, CARRIER, cfg)
    subband = channels.with_ratio(env.build, rng, 0.05, 0.2)
    submitted = []
    for index in range(3 if with_third else 2):
        submitted.append(await jobs.submit_job(env, CARRIER, cfg, [subband], index, tag=0xE00 + index,
                                               bank=1 if index % 2 == 0 else 0))
    await env.enable(CARRIER)
    while not await env.read_ok(rm.carrier(CARRIER, rm.STATUS)) & rm.STATUS_PENDING:
        await env.cycles(32)
    return cfg, submitted


async def strobe_and_write(env, offset, address, value):
    """Strobe at S and a write whose AW and W are raised for cycle S + offset."""
    strobe_cycle = env.cycle + STROBE_LEAD
    strobe = cocotb.start_soon(env.strobe_at(strobe_cycle))
    written, response = await env.write_at(strobe_cycle + offset, address, value)
    await strobe
    env.check(response == rm.RESP_OKAY, f"write {address:#x} answered {response}")
    return written - strobe_cycle


async def sweep(env, rng, offsets, write_of, outcome_of, prepare=None):
    """Maps the measured write offset from the strobe to the outcome of each trial."""
    outcomes = {}
    for offset in offsets:
        _, submitted = await hold_before_flip(env, rng, with_third=True)
        if prepare is not None:
            await prepare()
        address, value = write_of(submitted[2])
        measured = await strobe_and_write(env, offset, address, value)
        await env.cycles(SETTLE)
        outcomes[measured] = await outcome_of(submitted[2])
    env.log.info("outcome by write offset from the strobe: %s", outcomes)
    return outcomes


async def strobe_and_read(env, offset, address):
    """Strobe at S and a read whose AR is raised for cycle S + offset."""
    strobe_cycle = env.cycle + STROBE_LEAD
    strobe = cocotb.start_soon(env.strobe_at(strobe_cycle))
    sampled, value, response = await env.read_at(strobe_cycle + offset, address)
    await strobe
    env.check(response == rm.RESP_OKAY, f"read {address:#x} answered {response}")
    return sampled - strobe_cycle, value


def last_offset(env, outcomes, name):
    """The last offset with the outcome True, after which every outcome is False."""
    ordered = sorted(outcomes.items())
    flips = [index for index in range(1, len(ordered)) if ordered[index][1] != ordered[index - 1][1]]
    if not env.check(len(flips) == 1 and ordered[0][1], f"{name}: outcomes {ordered} are not one step"):
        return None
    return ordered[flips[0] - 1][0]


def first_offset(env, outcomes, name):
    """The first offset with the outcome True, before which every outcome is False."""
    last_before = last_offset(env, {offset: not outcome for offset, outcome in outcomes.items()}, name)
    if last_before is None:
        return None
    return min(offset for offset in outcomes if offset > last_before)


async def rejected(env, job):
    return bool(await env.read_ok(rm.carrier(CARRIER, rm.ERROR)) & rm.ERROR_REJECTED)


async def refused(env, job):
    error = await env.read_ok(rm.carrier(CARRIER, rm.ERROR))
    tag = await env.read_ok(rm.ring_word(CARRIER, 2, 7))
    env.check(bool(error & rm.ERROR_RING) == (tag == job.desc.tag),
              f"ring entry write: ERROR {error:#x} disagrees with the entry's TAG {tag:#x}")
    return bool(error & rm.ERROR_RING)


# INTAKE MEETINGS
# The interface specification gives the outcome of a write in the cycle of the intake, but
# the intake cycle is not visible at the ports. Writes to NUM_SUB and to a ring entry take
# effect in the cycle after their transfers, WIN_COMMIT one cycle later still, and a read
# samples its register in the cycle after its AR transfer, so the sweeps share one intake.
# NUM_SUB reaches the job when it is written up to the cycle before the intake. The entry
# stays owned in the intake cycle and the next, so the ring boundary lies two cycles after the
# NUM_SUB boundary. The head advances in the cycle after the intake, and a read in that cycle
# returns the value before the advance, as it would beside a write, so RING_HEAD first shows
# the advance three cycles after the NUM_SUB boundary. A WIN_COMMIT written with the last
# NUM_SUB that reaches the job still leaves the job the old window, so the WIN_COMMIT boundary
# lies one cycle before the NUM_SUB boundary.

async def intake_meetings(env):
    rng = np.random.default_rng(71)
    register = await sweep(env, rng, REGISTER_OFFSETS,
                           lambda job: (rm.carrier(CARRIER, rm.NUM_SUB), 0),
                           lambda job: rejected(env, job))
    last_new = last_offset(env, register, "NUM_SUB against the intake")
    if last_new is None:
        return
    cover_meeting("register and intake")

    ring = await sweep(env, rng, range(last_new - 1, last_new + 5),
                       lambda job: (rm.ring_word(CARRIER, 2, 7), 0x5A5A),
                       lambda job: refused(env, job))
    last_owned = last_offset(env, ring, "ring entry write against the intake")
    env.check(last_owned == last_new + 2,
              f"last refused entry write at offset {last_owned}, last NUM_SUB write that reached the job at"
              f" {last_new}: the entry write in the intake cycle and in the next must be refused")
    cover_meeting("ring entry and intake")

    head = await head_sweep(env, rng, range(last_new, last_new + 6))
    first_advanced = first_offset(env, head, "RING_HEAD read against the intake")
    env.check(first_advanced == last_new + 3,
              f"RING_HEAD first read advanced at offset {first_advanced}, last NUM_SUB write that reached the"
              f" job at {last_new}: the head must advance in the cycle after the intake")

    window = await sweep(env, rng, range(last_new - 3, last_new + 2),
                         lambda job: (rm.carrier(CARRIER, rm.WIN_COMMIT), 1),
                         lambda job: rejected(env, job), prepare=lambda: narrow_shadow_window(env))
    last_window = last_offset(env, window, "WIN_COMMIT against the intake")
    env.check(last_window == last_new - 1,
              f"last WIN_COMMIT that reached the job at offset {last_window}, last NUM_SUB at {last_new}: a"
              f" WIN_COMMIT written with the last NUM_SUB that reaches the job must leave it the old window")
    cover_meeting("window commit and intake")
    env.log.info("intake boundaries: NUM_SUB %s, ring entry %s, first advanced RING_HEAD %s, WIN_COMMIT %s",
                 last_new, last_owned, first_advanced, last_window)


async def head_sweep(env, rng, offsets):
    """Maps the measured RING_HEAD read offset from the strobe to whether the read shows C taken."""
    address = rm.carrier(CARRIER, rm.RING_HEAD)
    outcomes = {}
    for offset in offsets:
        await hold_before_flip(env, rng, with_third=True)
        before = await env.read_ok(address)
        advanced = (before + 1) & engine.POINTER_MASK
        measured, value = await strobe_and_read(env, offset, address)
        env.check(value in (before, advanced),
                  f"RING_HEAD read {value} at offset {measured}, {before} before the strobe")
        outcomes[measured] = value == advanced
        await env.cycles(SETTLE)
        after = await env.read_ok(address)
        env.check(after == advanced, f"RING_HEAD {after} after the trial at offset {measured}, {before} before it")
    env.log.info("RING_HEAD advanced by read offset from the strobe: %s", outcomes)
    return outcomes


async def narrow_shadow_window(env):
    """A shadow window that leaves out descriptor C's H, so that committing it rejects C."""
    plan = CarrierPlan(CARRIER, env.build)
    base = rm.carrier(CARRIER, 0)
    await env.write_ok(base + rm.WIN_LIMIT, plan.base_page + 2 * 72)


# DISABLE AT A FLIP

async def disable_at_flip(env):
    rng = np.random.default_rng(72)
    meetings = []
    for offset in (-2, -1, 0):
        _, submitted = await hold_before_flip(env, rng, with_third=False)
        first, second = submitted
        bank_before = int(env.dut.bank_sel_o.value) >> CARRIER & 1
        # The write is performed in the cycle after its transfer, so offset -1 meets the strobe
        measured = await strobe_and_write(env, offset, rm.carrier(CARRIER, rm.CTRL), 0)
        meeting = measured + 1
        meetings.append(meeting)
        await env.cycles(SETTLE)
        label = f"CTRL cleared {meeting:+d} cycles from the strobe: "
        flipped = (int(env.dut.bank_sel_o.value) >> CARRIER & 1) != bank_before
        commit = await env.read_ok(rm.carrier(CARRIER, rm.COMMIT))
        slot = await env.job_slot(CARRIER, second.desc.tag)
        summary = None
        if slot is not None:
            summary, _, _ = await env.job_record(CARRIER, slot)
        env.log.info("%sflipped %s, COMMIT %#x, second job %s", label, flipped, commit, summary)
        if meeting < 0:
            continue
        env.check(flipped, f"{label}no flip")
        env.check(commit >> 16 == first.desc.tag & 0xFFFF, f"{label}COMMIT {commit:#x}")
        env.check(summary is not None and summary.state == engine.STATE_STALE
                  and summary.cause == engine.CAUSE_DISABLE, f"{label}second job ends as {summary}")
        if meeting == 0:
            cover_meeting("disable at flip")
    env.check(0 in meetings, f"CTRL was cleared {meetings} cycles from the strobe, never in its cycle")


# WINDOW QUIESCENT UNDER TRAFFIC

async def quiescent_under_traffic(env):
    rng = np.random.default_rng(73)
    ram = env.ram
    ram.read_if.ar_channel.set_pause_generator(random_pauses(81, 0.3))
    ram.write_if.b_channel.set_pause_generator(long_stalls(82, 0.05, 60, 200))
    cfg = jobs.job_config(env, CARRIER, 6)
    await jobs.prepare_carrier(env, CARRIER, cfg)
    cocotb.start_soon(env.strobe_every(1500))
    subbands = [channels.with_ratio(env.build, rng, 0.05, 0.3) for _ in range(6)]
    job = await jobs.submit_job(env, CARRIER, cfg, subbands, 0, tag=0xE20, bank=1)
    await env.enable(CARRIER)
    monitor = env.bus_monitor
    while len(monitor.aw_log) < 4 or monitor.b_count >= len(monitor.aw_log):
        await env.cycles(4)

    # The same window again, so the job goes on
    commit, _ = await env.write_at(env.cycle + 2, rm.carrier(CARRIER, rm.WIN_COMMIT), 1)
    samples = []
    cycle = env.cycle + 1
    while cycle < commit + WATCH_SPAN:
        sampled, status, _ = await env.read_at(cycle, rm.carrier(CARRIER, rm.STATUS))
        samples.append((sampled, bool(status & rm.STATUS_QUIESCENT)))
        cycle = env.cycle + 3
    await env.wait_job(CARRIER, job.desc.tag)
    jobs.check_records(env, job)

    # The commit applies a cycle after a register write would, and a burst whose valid rose
    # in that cycle may count either way
    answered = [burst for burst in monitor.responses if burst.issued >= 0]
    before = [burst for burst in answered if burst.valid_since <= commit + 1 and burst.response > commit]
    either = [burst for burst in answered if burst.valid_since <= commit + 2 and burst.response > commit]
    env.check(bool(before), "no burst was outstanding at the WIN_COMMIT")
    last_response = max(burst.response for burst in before) if before else commit
    last_either = max(burst.response for burst in either) if either else commit
    low = high = 0
    for sampled, quiescent in samples:
        if sampled >= last_either + 1:
            high += 1
            env.check(quiescent, f"STATUS sampled in cycle {sampled}: not quiescent, though every burst"
                                 f" issued before the commit in cycle {commit} had its response by {last_response}")
        elif sampled < last_response - 1:
            low += 1
            env.check(not quiescent, f"STATUS sampled in cycle {sampled}: quiescent before the last response"
                                     f" (cycle {last_response}) of a burst issued before the commit")
    env.log.info("commit in cycle %d, last earlier burst answered in cycle %d, %d samples low, %d high",
                 commit, last_response, low, high)
    env.check(low > 0 and high > 0, f"samples did not bracket the last response ({low} low, {high} high)")


scenario_test(intake_meetings, 400_000)
scenario_test(disable_at_flip, 100_000)
scenario_test(quiescent_under_traffic, 80_000)
