from collections import deque
from dataclasses import dataclass, field

import cocotb
from pyuvm import uvm_subscriber

import bzf_jobs as jobs
from bzf_env import CarrierPlan
from bzf_families import family_subbands, flip_cycles
from bzf_share_monitor import ShareMonitor
from model import engine, regmap as rm
from model.build import MAX_SUBBANDS, PAGE

STROBE_PERIOD = 2000
ONE_MS = 400_000
SLOT = 200_000                # 0.5 ms slot of a 30 kHz carrier
POLL = 256
LOOKAHEAD = 8                 # results still missing when the next descriptor is handed over
REJECT_INDEX = 7              # memory slot of the out-of-window descriptors, never read
ENDED = (engine.STATE_COMMITTED, engine.STATE_STALE)


# JOB STATE

def isolation_shares(env):
    return {c: (40, 40) if c == 0 else (20, 20) for c in range(env.carriers)}


async def summary_of(env, carrier, tag):
    slot = await env.job_slot(carrier, tag)
    if slot is None:
        return None
    summary, _, _ = await env.job_record(carrier, slot)
    return summary


async def wait_results(env, carrier, tag, count):
    while True:
        summary = await summary_of(env, carrier, tag)
        if summary is not None and (summary.with_result >= count or summary.state in ENDED):
            return
        await env.cycles(POLL)


async def wait_end(env, carrier, tag, limit, on_poll=None):
    start = env.cycle
    while env.cycle - start < limit:
        summary = await summary_of(env, carrier, tag)
        if summary is not None and summary.state in ENDED:
            return summary
        if on_poll is not None:
            await on_poll()
        await env.cycles(POLL)
    await env.dump_carrier(carrier, f"job {tag:#x} did not end within {limit} cycles")
    raise AssertionError(f"carrier {carrier} job {tag:#x} did not end within {limit} cycles")


# CARRIERS 1 TO C-1

@dataclass
class Outcome:
    job: jobs.Job
    submitted: int
    flipped: int = None
    finished: int = None
    strobe_before: int = None


@dataclass
class Handover:
    """Jobs of carriers 1 to C-1 as they are handed over, count per carrier in all."""
    count: int
    jobs: dict = field(default_factory=dict)
    cycles: dict = field(default_factory=dict)

    def add(self, job, cycle):
        self.jobs.setdefault(job.carrier, []).append(job)
        self.cycles[job.desc.tag] = cycle


# WRITE RESPONSES

@dataclass
class Answer:
    address: int
    nbytes: int
    issued: int
    response: int
    bresp: int


class WriteAnswers(uvm_subscriber):
    """Pairs each write burst with its response and the BRESP it carried.

    The manager uses one ID, so responses come back in address order.
    """

    def __init__(self, name, parent, env):
        super().__init__(name, parent)
        self.env = env
        self.waiting = deque()
        self.answered = []
        env.bus_monitor.bursts.connect(self.analysis_export)

    def write(self, burst):
        if burst.kind == "write":
            self.waiting.append(burst)
        elif burst.kind == "write response":
            if not self.env.check(self.waiting, f"cycle {burst.cycle}: write response with no write outstanding"):
                return
            issued = self.waiting.popleft()
            self.answered.append(Answer(issued.address, issued.nbytes, issued.cycle, burst.cycle,
                                        int(self.env.dut.m_axi_bresp.value)))


def job_ranges(env, job):
    """Status records and both weight banks of a job's carrier."""
    size = PAGE + job.cfg.num_sub * env.build.subband_bytes
    ranges = [(job.desc.stat_base, job.desc.stat_base + 16 * job.cfg.num_sub)]
    return ranges + [(bank, bank + size) for bank in job.cfg.banks]


def finish_of(env, answers, job, submitted, label=""):
    """Cycle of the last write response of a job that has ended, or None.

    The carrier's next job is handed over only after this one has ended, so every
    write into the job's ranges since its descriptor belongs to it.
    """
    ranges = job_ranges(env, job)

    def inside(address, nbytes):
        return any(address < high and address + nbytes > low for low, high in ranges)

    mine = [answer for answer in answers.answered if answer.issued >= submitted
            and inside(answer.address, answer.nbytes)]
    open_writes = [burst for burst in answers.waiting if burst.cycle >= submitted
                   and inside(burst.address, burst.nbytes)]
    env.check(not open_writes, f"{label}{len(open_writes)} writes without a response after the job ended")
    refused = [answer for answer in mine if answer.bresp != rm.RESP_OKAY]
    env.check(not refused, f"{label}{len(refused)} writes answered other than OKAY")
    if not env.check(mine, f"{label}no write of the job was answered"):
        return None
    return max(answer.response for answer in mine)


def strobe_before(env, cycle):
    earlier = [strobe for strobe, _ in env.strobes if strobe <= cycle]
    return earlier[-1] if earlier else None


async def slot_strobes(env, first):
    """Strobes a slot apart from cycle first on."""
    await env.strobe_at(first)
    await env.strobe_every(SLOT)


def check_slot_commit(env, outcome, commit, label):
    """Finish within a slot and flip within 1 ms of the descriptor, at the first strobe after the finish."""
    job = outcome.job
    env.check(commit >> 16 == job.desc.tag & 0xFFFF, f"{label}COMMIT tag bits {commit >> 16:#x}")
    slot = commit & 0xFFFF
    strobes = [cycle for cycle, number in env.strobes if number == slot]
    env.check(outcome.flipped - 1 in strobes, f"{label}flip at cycle {outcome.flipped}, COMMIT says slot {slot}")
    if outcome.finished is None:
        return
    env.check(jobs.flip_strobe_ok(env, slot, outcome.finished),
              f"{label}flipped at slot {slot}, not the first strobe after the finish at cycle {outcome.finished}")
    finish = outcome.finished - outcome.submitted
    latency = outcome.flipped - outcome.submitted
    env.check(finish <= SLOT, f"{label}finished {finish} cycles after its descriptor, over one slot ({SLOT})")
    env.check(latency <= ONE_MS, f"{label}committed {latency} cycles after its descriptor")


async def run_slotted(env, c, rng, count, answers, handover=None, num_sub=MAX_SUBBANDS):
    """Jobs of the four channel families, each due 1 ms after its descriptor.

    Each descriptor is handed over once the previous job has ended, because with
    slots of 0.5 ms a job queued behind one that waits for its strobe could not
    meet 1 ms. Each job is entered in handover once it is handed over.
    """
    cfg = jobs.job_config(env, c, num_sub)
    outcomes = []
    for number in range(count):
        label = f"carrier {c} job {number}: "
        subbands = family_subbands(env.build, rng, num_sub, number + c)
        flips_before = len(flip_cycles(env, c))
        submitted = env.cycle
        job = await jobs.submit_job(env, c, cfg, subbands, number, tag=0xD000 + 0x100 * c + number,
                                    deadline=(submitted + ONE_MS) & 0xFFFFFFFF, bank=1 - number % 2)
        outcome = Outcome(job, submitted)
        outcomes.append(outcome)
        if handover is not None:
            handover.add(job, submitted)
        summary = await wait_end(env, c, job.desc.tag, ONE_MS + 50_000)
        outcome.finished = finish_of(env, answers, job, submitted, label)
        if outcome.finished is not None:
            outcome.strobe_before = strobe_before(env, outcome.finished)
        await jobs.check_committed(env, job, label)
        flips = flip_cycles(env, c)
        if not env.check(summary.state == engine.STATE_COMMITTED and len(flips) == flips_before + 1,
                         f"{label}ended in state {summary.state} with {len(flips) - flips_before} flips"):
            continue
        outcome.flipped = flips[-1]
        check_slot_commit(env, outcome, await env.read_ok(rm.carrier(c, rm.COMMIT)), label)
    for number, outcome in enumerate(outcomes):
        env.log.info("carrier %d job %d: finished %s and committed %s cycles after its descriptor, strobe %s"
                     " cycles before the finish", c, number, delay(outcome.finished, outcome.submitted),
                     delay(outcome.flipped, outcome.submitted), delay(outcome.finished, outcome.strobe_before))
    error = await env.read_ok(rm.carrier(c, rm.ERROR))
    env.check(error == 0, f"carrier {c}: ERROR {error:#x}")
    return outcomes


def delay(later, earlier):
    return None if later is None or earlier is None else later - earlier


async def run_other(env, c, rng, count, num_sub=MAX_SUBBANDS):
    """Back-to-back jobs of the four channel families, each due 1 ms after its descriptor."""
    cfg = jobs.job_config(env, c, num_sub)
    outcomes = []
    for number in range(count):
        subbands = family_subbands(env.build, rng, num_sub, number + c)
        submitted = env.cycle
        job = await jobs.submit_job(env, c, cfg, subbands, number, tag=0xD000 + 0x100 * c + number,
                                    deadline=(submitted + ONE_MS) & 0xFFFFFFFF, bank=1 - number % 2)
        outcomes.append(Outcome(job, submitted))
        if number + 1 < count:
            await wait_results(env, c, job.desc.tag, num_sub - LOOKAHEAD)
    for outcome in outcomes:
        await wait_end(env, c, outcome.job.desc.tag, ONE_MS + 50_000)
    flips = flip_cycles(env, c)
    for number, outcome in enumerate(outcomes):
        job = outcome.job
        label = f"carrier {c} job {number}: "
        await jobs.check_committed(env, job, label)
        if env.check(number < len(flips), f"{label}bank_sel_o did not flip"):
            outcome.flipped = flips[number]
            latency = outcome.flipped - outcome.submitted
            env.log.info("%scommitted %d cycles after its descriptor", label, latency)
            env.check(latency <= ONE_MS, f"{label}committed {latency} cycles after its descriptor")
    error = await env.read_ok(rm.carrier(c, rm.ERROR))
    env.check(error == 0, f"carrier {c}: ERROR {error:#x}")
    return outcomes


# SETUP AND REPORT

def out_of_window(env, tag):
    """A carrier 0 descriptor whose H lies past the window, from a memory slot that is never read."""
    plan = CarrierPlan(0, env.build)
    desc = plan.descriptor(REJECT_INDEX, (env.cycle + ONE_MS) & 0xFFFFFFFF, tag)
    desc.h_base = (plan.window[1] + 8) * PAGE
    return desc


async def start_carriers(env, sizes):
    """Programs and enables every carrier with the isolation shares, and starts the share monitor."""
    shares = isolation_shares(env)
    monitor = ShareMonitor(env)
    cocotb.start_soon(monitor.run())
    cfgs = {}
    for c in range(env.carriers):
        cfgs[c] = jobs.job_config(env, c, sizes[c])
        await jobs.prepare_carrier(env, c, cfgs[c], shares=shares[c])
        await env.enable(c)
    return shares, monitor, cfgs


def report_windows(monitor, shares, required, label="", **holding):
    return monitor.report({c: shares[c][0] for c in shares}, {c: shares[c][1] for c in shares},
                          required=required, label=label, **holding)
