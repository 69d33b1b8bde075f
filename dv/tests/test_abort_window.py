from bisect import bisect_right

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import bzf_jobs as jobs
from bzf_families import FAMILIES, family_subbands
from bzf_isolation import ONE_MS, STROBE_PERIOD, isolation_shares, wait_end
from bzf_share_monitor import ShareMonitor
from env.base import scenario_test
from model import engine, sharing
from model.build import MAX_SUBBANDS

CHECKED = 1
CARRIER_SUB = {"small": 24, "large": 16}      # each job of the checked carrier
ABORT_AFTER = {"small": 5_000, "large": 6_000}  # deadline of the job that overruns, from its descriptor
AFTER_RETURN = sharing.WINDOW_SUBBANDS       # admissions of any carrier to run from the return
BEFORE_DISABLE = 3                            # own admissions of the checked carrier
GAIN_LAG = 6                                  # cycles from a chol completion to the offered pick

# Full-rank subbands only. A singular subband leaves chol in about 40% of the time of a
# full-rank one, and then each carrier's four contexts rather than chol set the pace, so that
# no carrier keeps a subband waiting for chol.
FAMILY_SET = FAMILIES[:3]


# CHOL OCCUPANCY

class CholLog:
    """Cycles in which chol takes a subband and in which it reports one done.

    These are the hand-offs that the share monitor reads for its exact-path
    admissions, and the done pulse that the scheduler counts as a gain.
    """

    def __init__(self, env):
        self.env = env
        self.taken = []
        self.finished = []
        self.running = True

    async def run(self):
        top = self.env.dut.u_top
        while self.running:
            await RisingEdge(self.env.dut.clk_i)
            cycle = self.env.cycle
            if cycle < 0:
                continue
            if int(top.c_valid.value) and int(top.c_ready.value):
                self.taken.append(cycle)
            if int(top.c_done_valid.value):
                self.finished.append(cycle)

    def in_flight(self, cycle):
        """Q at an admission: subbands in chol, and those finished too recently for the pick."""
        taken = bisect_right(self.taken, cycle)
        finished = bisect_right(self.finished, cycle)
        recent = finished - bisect_right(self.finished, cycle - GAIN_LAG)
        return taken - finished + recent


# WINDOWS OF THE CHECKED CARRIER

def exact_share(shares, carrier):
    exact = {c: pair[1] for c, pair in shares.items()}
    return exact[carrier], sum(share for share in exact.values() if share)


def held_windows(monitor, chol, shares, carrier):
    """Every window of 32 exact-path admissions over which the carrier stays backlogged.

    Yields (index of the first admission, admissions, subbands received, floor), with
    the 32 admissions counted from the first to the last, both included.
    """
    share, total = exact_share(shares, carrier)
    admissions = monitor.exact.admissions
    size = sharing.WINDOW_SUBBANDS
    for start in range(len(admissions) - size + 1):
        run = admissions[start:start + size]
        if run[0].epoch != run[-1].epoch or run[0].epoch % 2:
            continue
        if carrier not in run[0].backlogged or any(carrier not in item.steady for item in run[1:]):
            continue
        received = sum(1 for item in run if item.carrier == carrier)
        floor = sharing.window_floor(share, total, size, 1, 0, chol.in_flight(run[-1].cycle))
        yield start, run, received, floor


def return_admission(monitor, carrier, abort):
    """Index of the first admission after the abort at which the carrier is backlogged again."""
    out = False
    for index, item in enumerate(monitor.exact.admissions):
        if item.cycle <= abort:
            continue
        out = out or carrier not in item.steady
        if out and carrier in item.backlogged:
            return index
    return None


async def admissions_after(env, monitor, count, since):
    """Waits until count exact-path admissions have followed the admission of index since."""
    while len(monitor.exact.admissions) < since + count:
        await env.cycles(64)


async def first_return(env, monitor, carrier, abort, limit):
    start = env.cycle
    while (index := return_admission(monitor, carrier, abort)) is None:
        if env.cycle - start > limit:
            raise AssertionError(f"carrier {carrier} not backlogged again within {limit} cycles of cycle {abort}")
        await env.cycles(64)
    return index


def check_windows(env, monitor, chol, shares, returns):
    """Holds the checked carrier to the general window in every window, and in the window that
    opens at each return."""
    share, total = exact_share(shares, CHECKED)
    windows = list(held_windows(monitor, chol, shares, CHECKED))
    env.log.info("carrier %d: exact share %d of %d, %d exact-path admissions, %d windows held", CHECKED, share,
                 total, len(monitor.exact.admissions), len(windows))
    for start, run, received, floor in windows:
        env.check(received >= floor,
                  f"carrier {CHECKED} received {received} of the 32 exact-path admissions from cycle {run[0].cycle}"
                  f" to {run[-1].cycle}, below the window of {floor:.2f}")
    if windows:
        worst = min(windows, key=lambda window: window[2] - window[3])
        env.log.info("carrier %d: smallest margin %.2f subbands, %d of 32 against %.2f from cycle %d", CHECKED,
                     worst[2] - worst[3], worst[2], worst[3], worst[1][0].cycle)
    for name, abort, index in returns:
        opened = [window for window in windows if window[0] == index]
        cycle = monitor.exact.admissions[index].cycle
        stayed = next((count for count, item in enumerate(monitor.exact.admissions[index + 1:], 1)
                       if CHECKED not in item.steady), len(monitor.exact.admissions) - index)
        if env.check(opened, f"after the {name} at cycle {abort}, carrier {CHECKED} is back at the admission of"
                             f" cycle {cycle} but leaves the backlog again within {stayed} admissions, so no"
                             " window opens at its return"):
            _, run, received, floor = opened[0]
            env.log.info("after the %s at cycle %d: back at cycle %d, window to cycle %d receives %d of 32,"
                         " window %.2f", name, abort, cycle, run[-1].cycle, received, floor)


# TRAFFIC

class Others:
    """One long job on every carrier but the checked one, disabled at the end.

    A single job keeps the carrier backlogged without a job boundary, where the next job's
    subbands would wait in their contexts for the previous job's flip.
    """

    def __init__(self, env):
        self.env = env
        self.jobs = {}

    async def start(self):
        env = self.env
        for c in range(env.carriers):
            if c == CHECKED:
                continue
            cfg = jobs.job_config(env, c, MAX_SUBBANDS)
            subbands = family_subbands(env.build, np.random.default_rng(120 + c), MAX_SUBBANDS, c, FAMILY_SET)
            bank = 1 - (int(env.dut.bank_sel_o.value) >> c & 1)
            self.jobs[c] = await jobs.submit_job(env, c, cfg, subbands, 0, tag=0xB000 + 0x100 * c,
                                                 deadline=(env.cycle + ONE_MS) & 0xFFFFFFFF, bank=bank)

    async def finish(self):
        env = self.env
        for c in self.jobs:
            await env.enable(c, False)
        for c, job in self.jobs.items():
            label = f"carrier {c} job: "
            await wait_end(env, c, job.desc.tag, ONE_MS)
            jobs.check_aborted(env, job, engine.CAUSE_DISABLE, label)
            await jobs.check_stale_job(env, job, engine.CAUSE_DISABLE, label)


async def start(env):
    build = env.build.name
    shares = isolation_shares(env)
    monitor = ShareMonitor(env)
    cocotb.start_soon(monitor.run())
    cfgs = {}
    for c in range(env.carriers):
        cfgs[c] = jobs.job_config(env, c, CARRIER_SUB[build] if c == CHECKED else MAX_SUBBANDS)
        await jobs.prepare_carrier(env, c, cfgs[c], shares=shares[c])
        await env.enable(c)
    chol = CholLog(env)
    cocotb.start_soon(chol.run())
    strobes = cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    return shares, monitor, chol, cfgs[CHECKED], strobes


async def submit(env, cfg, rng, number, deadline=None):
    """A job of the checked carrier, writing the bank that is not selected now, because no job
    of this carrier flips between its descriptor and its start."""
    subbands = family_subbands(env.build, rng, cfg.num_sub, number, FAMILY_SET)
    deadline = (env.cycle + ONE_MS) & 0xFFFFFFFF if deadline is None else deadline
    bank = 1 - (int(env.dut.bank_sel_o.value) >> CHECKED & 1)
    return await jobs.submit_job(env, CHECKED, cfg, subbands, number % 4, tag=0xA100 + number, deadline=deadline,
                                 bank=bank)


async def end_aborted(env, job, cause, label):
    await wait_end(env, CHECKED, job.desc.tag, ONE_MS)
    jobs.check_aborted(env, job, cause, label)
    await jobs.check_stale_job(env, job, cause, label)
    await jobs.clear_flags(env, CHECKED)


async def end_committed(env, job, label):
    await wait_end(env, CHECKED, job.desc.tag, ONE_MS + 50_000)
    await jobs.check_committed(env, job, label)


async def finish(env, monitor, chol, shares, strobes, returns):
    monitor.running = False
    chol.running = False
    strobes.cancel()
    check_windows(env, monitor, chol, shares, returns)
    jobs.bank_changes_on_strobes(env)


# SCENARIOS

async def own_deadline_abort(env):
    """The checked carrier's job overruns its deadline while the others compute, and the job
    queued behind it starts once the aborted subbands have drained."""
    shares, monitor, chol, cfg, strobes = await start(env)
    others = Others(env)
    await others.start()
    rng = np.random.default_rng(110)
    deadline = env.cycle + ABORT_AFTER[env.build.name]
    overrun = await submit(env, cfg, rng, 0, deadline=deadline)
    queued = await submit(env, cfg, rng, 1)

    await env.until(deadline)
    monitor.drop(CHECKED)
    index = await first_return(env, monitor, CHECKED, deadline, ONE_MS)
    await admissions_after(env, monitor, AFTER_RETURN, index)
    await others.finish()
    await end_aborted(env, overrun, engine.CAUSE_DEADLINE, "job that overran: ")
    await end_committed(env, queued, "job queued behind it: ")
    await finish(env, monitor, chol, shares, strobes, [("deadline abort", deadline, index)])


async def disable_and_enable(env):
    """The checked carrier is disabled in the middle of a job while the others compute, then
    enabled again with a new job."""
    shares, monitor, chol, cfg, strobes = await start(env)
    others = Others(env)
    await others.start()
    rng = np.random.default_rng(111)
    running = await submit(env, cfg, rng, 0)
    while monitor.exact_taken[CHECKED] < BEFORE_DISABLE:
        await env.cycles(64)

    await env.enable(CHECKED, False)
    disabled = env.cycle
    monitor.drop(CHECKED, slots=(0, 1))
    await end_aborted(env, running, engine.CAUSE_DISABLE, "job disabled: ")
    await env.enable(CHECKED)
    after = await submit(env, cfg, rng, 1)
    index = await first_return(env, monitor, CHECKED, disabled, ONE_MS)
    await admissions_after(env, monitor, AFTER_RETURN, index)
    await others.finish()
    await end_committed(env, after, "job after the enable: ")
    await finish(env, monitor, chol, shares, strobes, [("disable", disabled, index)])


WATCHDOG = 600_000
scenario_test(own_deadline_abort, WATCHDOG)
scenario_test(disable_and_enable, WATCHDOG)
