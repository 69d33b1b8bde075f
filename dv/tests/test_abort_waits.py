import cocotb
import numpy as np
from cocotb.triggers import Event, RisingEdge

import bzf_jobs as jobs
from bzf_env import CarrierPlan
from bzf_share_monitor import AGE_BITS, SUB_BITS, ShareMonitor, read
from env.abort_checks import StoreLog, check_aborted_job, end_of
from env.base import scenario_test
from model import aborts, engine, regmap as rm, sharing
from model.build import MAX_SUBBANDS

OTHER = 0
CHECKED = 1
SHARES = {OTHER: 1, CHECKED: 1}   # array and exact shares, the others get 0
STROBE_PERIOD = 2000
TRIAL_SUB = 8                     # each aborted job of the checked carrier
FAILING_SUB = 5                   # its subband whose H read fails, fetched once a context is free
NEXT_SUB = 20                     # its job after the aborts
# The other carrier's one job, long enough to keep its stage busy through the checked carrier's jobs
OTHER_SUB = {"gram": {"small": MAX_SUBBANDS, "large": MAX_SUBBANDS}, "prod": {"small": 32, "large": 24},
             "chol": {"small": 24, "large": 16}}
CLOSING_SUB = 4                   # the checked carrier's job after the aborts where no window is measured
FAR = 2_000_000
DEADLINE_TRIALS = 8
ARM_LIMIT = 40_000                # cycles to wait for the wait to arm a disable
WATCHDOG = 400_000
EXACT_THRESHOLDS = (0, 0, 0)      # r >= T3 = 0 holds for every subband, so every subband takes the exact path

# Stage, whether the checked carrier's trial jobs and the other carrier's job take the exact
# path, and the deadline's first lead from the trial's descriptor in each build
KINDS = {
    "gram": dict(checked_exact=False, other_exact=False, lead={"small": 1200, "large": 2000}),
    "prod": dict(checked_exact=True, other_exact=False, lead={"small": 2500, "large": 4000}),
    "chol": dict(checked_exact=True, other_exact=True, lead={"small": 2500, "large": 4000}),
}
BEHIND = {"gram": f" behind carrier {OTHER}'s subband", "prod": "", "chol": ""}
LEAD_STEP = 211                   # prime, so the trials fall at different phases of the picks


def behind_other(stage, holder, carrier):
    """Whether a wait counts: at gram only behind another carrier's subband, elsewhere behind any."""
    return holder is not None and (stage != "gram" or holder != carrier)


# HAND-OFF LOG
# Every wait (valid and not ready) and take of the scheduler's G, C and P registers, and every
# product done, read on the nets of bzf_top.

class Handoffs:
    def __init__(self, env, monitor):
        self.env = env
        self.monitor = monitor
        top = env.dut.u_top
        self.ports = {"gram": (top.g_valid, top.g_ready, top.g_sb), "chol": (top.c_valid, top.c_ready, top.c_sb),
                      "prod": (top.p_valid, top.p_ready, top.p_start)}
        self.takes = {name: [] for name in self.ports}
        self.waits = {name: [] for name in self.ports}
        self.holder = {name: None for name in self.ports}
        self.done = []
        self.armed = None
        self.running = True

    def token(self, value, width):
        car, jslot, _ = self.monitor._token(value, width)
        sub = value >> (width - self.monitor.sb_bits + AGE_BITS) & ((1 << SUB_BITS) - 1)
        return car, jslot, sub

    def arm(self, stage, carrier):
        """An event set once the carrier waits at stage, at gram while gram holds another carrier's subband."""
        self.armed = (stage, carrier, Event())
        return self.armed[2]

    async def run(self):
        env = self.env
        top = env.dut.u_top
        widths = {name: len(data) for name, (_, _, data) in self.ports.items()}
        done_width = len(top.p_done)
        while self.running:
            await RisingEdge(env.dut.clk_i)
            cycle = env.cycle
            if cycle < 0:
                continue
            for name, (valid, ready, data) in self.ports.items():
                if not read(valid):
                    continue
                car, jslot, sub = self.token(read(data), widths[name])
                if read(ready):
                    self.takes[name].append((cycle, car, jslot, sub))
                    self.holder[name] = car
                    continue
                waits = self.waits[name]
                if waits and waits[-1][1] == cycle - 1 and waits[-1][2:5] == [car, jslot, sub]:
                    waits[-1][1] = cycle
                else:
                    waits.append([cycle, cycle, car, jslot, sub, self.holder[name]])
                holder = self.holder[name]
                if self.armed and self.armed[0] == name and self.armed[1] == car and behind_other(name, holder, car):
                    self.armed[2].set()
                    self.armed = None
            if read(top.p_done_valid):
                car, _, _ = self.monitor._token(read(top.p_done), done_width)
                self.done.append((cycle, car))

    def wait_at(self, stage, carrier, jslot, cycle):
        """The wait of the carrier's job slot at stage that covers cycle, as (first, last, sub, holder)."""
        for first, last, car, slot, sub, holder in reversed(self.waits[stage]):
            if first <= cycle <= last and car == carrier and slot == jslot:
                return first, last, sub, holder
            if last < cycle:
                break
        return None

    def late_takes(self, carrier, jslot, after, until):
        return [(name, cycle, sub) for name, takes in self.takes.items() for cycle, car, slot, sub in takes
                if car == carrier and slot == jslot and after < cycle <= until]

    def in_flight(self, carrier, since, cycle):
        """Subbands of the carrier loaded for the array from since on and not through prod by cycle."""
        taken = sum(1 for at, car, _, _ in self.takes["gram"] if car == carrier and since <= at <= cycle)
        waiting = any(self.wait_at("gram", carrier, slot, at) for slot in (0, 1) for at in (cycle, cycle + 1))
        finished = sum(1 for at, car in self.done if car == carrier and since <= at <= cycle)
        return max(0, taken + waiting - finished)


# SETUP

def trial_config(env, carrier, count, exact):
    return jobs.job_config(env, carrier, count, thresholds=EXACT_THRESHOLDS if exact else jobs.series_thresholds())


async def start(env, kind):
    env.store_log = StoreLog(env)
    # Equal shares alternate the picks, so that most waits of the checked carrier are behind the other's subband
    shares = {c: (SHARES[c], SHARES[c]) if c in SHARES else (0, 0) for c in range(env.carriers)}
    monitor = ShareMonitor(env)
    cocotb.start_soon(monitor.run())
    handoffs = Handoffs(env, monitor)
    cocotb.start_soon(handoffs.run())
    for c in range(env.carriers):
        if c not in (OTHER, CHECKED):
            await env.write_ok(rm.carrier(c, rm.SHARES), 0)
    other_sub = OTHER_SUB[kind][env.build.name]
    other_cfg = trial_config(env, OTHER, other_sub, KINDS[kind]["other_exact"])
    await jobs.prepare_carrier(env, OTHER, other_cfg, shares=shares[OTHER])
    cfg = trial_config(env, CHECKED, TRIAL_SUB, KINDS[kind]["checked_exact"])
    await jobs.prepare_carrier(env, CHECKED, cfg, shares=shares[CHECKED])
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    rng = np.random.default_rng(300 + list(KINDS).index(kind))
    other = await jobs.submit_job(env, OTHER, other_cfg, jobs.series_subbands(env, rng, other_sub), 0,
                                  tag=0xC000, deadline=(env.cycle + FAR) & 0xFFFFFFFF,
                                  bank=1 - (int(env.dut.bank_sel_o.value) >> OTHER & 1))
    await env.enable(OTHER)
    await env.enable(CHECKED)
    return shares, monitor, handoffs, cfg, other, rng


async def submit(env, cfg, rng, deadline):
    number = env.checked_jobs = getattr(env, "checked_jobs", -1) + 1
    bank = 1 - (int(env.dut.bank_sel_o.value) >> CHECKED & 1)
    return await jobs.submit_job(env, CHECKED, cfg, jobs.series_subbands(env, rng, cfg.num_sub), number % 4,
                                 tag=0xA000 + number, deadline=deadline & 0xFFFFFFFF, bank=bank)


# TRIAL CHECKS

async def check_trial(env, handoffs, stage, job, abort, since, label, extra_stale=()):
    """Whether the wait was reached, and every abort rule on the job that it aborted."""
    slot = await env.job_slot(CHECKED, job.desc.tag)
    if not env.check(slot is not None, f"{label}no job slot holds tag {job.desc.tag:#x}"):
        return False
    wait = handoffs.wait_at(stage, CHECKED, slot, abort.cycle)
    hit = wait is not None and behind_other(stage, wait[3], CHECKED)
    if wait is None:
        env.log.info("%sno subband of the job waits at %s in cycle %d", label, stage, abort.cycle)
    else:
        env.log.info("%ssubband %d waits at %s from cycle %d to %d, the stage holding carrier %s's subband,"
                     " abort in cycle %d with cause %d", label, wait[2], stage, wait[0], wait[1], wait[3],
                     abort.cycle, abort.cause)
    ended = env.cycle
    late = handoffs.late_takes(CHECKED, slot, abort.chol_leave, ended)
    env.check(not late, f"{label}taken after cycle {abort.chol_leave} (abort in {abort.cycle}): {late[:4]}"
                        " as (stage, cycle, subband)")
    must_be_stale = tuple(extra_stale) + ((wait[2],) if wait is not None else ())
    await check_aborted_job(env, job, abort, must_be_stale, label, 1 - job.bank, since)
    await jobs.clear_flags(env, CHECKED)
    return hit


def drop_at(env, monitor, cycle):
    async def run():
        await env.until(cycle)
        monitor.drop(CHECKED)
    cocotb.start_soon(run())


async def disable_trial(env, handoffs, monitor, stage, cfg, rng, label):
    since = env.cycle
    job = await submit(env, cfg, rng, since + FAR)
    armed = handoffs.arm(stage, CHECKED)
    waited = env.cycle
    while not armed.is_set():
        if env.cycle - waited > ARM_LIMIT:
            env.error(f"{label}no subband of carrier {CHECKED} waited at {stage} within {ARM_LIMIT} cycles")
            handoffs.armed = None
            break
        await env.cycles(4)
    written, _ = await env.write_at(env.cycle + 2, rm.carrier(CHECKED, rm.CTRL), 0)
    abort = aborts.first_abort([aborts.disable(written), aborts.deadline(job.desc.deadline, since)])
    drop_at(env, monitor, abort.cycle)
    await end_of(env, job, label)
    hit = await check_trial(env, handoffs, stage, job, abort, since, label)
    env.check(hit, f"{label}stimulus: the disable in cycle {abort.cycle} did not meet a subband of the job"
                   f" waiting at {stage}{BEHIND[stage]}")
    await env.enable(CHECKED)
    return abort


def gate_on_wait(env, handoffs, stage, address):
    """Holds the beat at address until a subband of the checked carrier waits at stage, and then
    answers it with SLVERR. Returns the event of the wait and the port's read to put back."""
    port = env.ram.read_if
    inner = port._read
    reached = Event()

    async def gated(beat_address, length):
        if beat_address == address:
            armed = handoffs.arm(stage, CHECKED)
            start = env.cycle
            while not armed.is_set() and env.cycle - start < ARM_LIMIT:
                await env.cycles(1)
            handoffs.armed = None
            reached.set()
        return await inner(beat_address, length)

    env.memory_agent.read_faults.fail(address)
    port._read = gated
    return reached, inner


async def read_error_trial(env, handoffs, monitor, stage, cfg, rng, label):
    """A read error on the first beat of a later subband's H, answered while a subband waits."""
    since = env.cycle
    errors = len(env.bus_monitor.read_errors)
    number = getattr(env, "checked_jobs", -1) + 1
    desc_index = number % 4
    failing = FAILING_SUB
    address = engine.h_address(env.build, CarrierPlan(CHECKED, env.build).descriptor(desc_index, 0, 0), failing)
    reached, inner = gate_on_wait(env, handoffs, stage, address)
    job = await submit(env, cfg, rng, since + FAR)
    await reached.wait()
    await end_of(env, job, label)
    env.ram.read_if._read = inner
    seen = env.bus_monitor.read_errors[errors:]
    if not env.check(len(seen) == 1, f"{label}{len(seen)} read error responses seen, one injected"):
        return None
    abort = aborts.first_abort([aborts.read_error(seen[0][0]), aborts.deadline(job.desc.deadline, since)])
    drop_at(env, monitor, abort.cycle)
    hit = await check_trial(env, handoffs, stage, job, abort, since, label, extra_stale=(failing,))
    env.check(hit, f"{label}stimulus: the read error in cycle {abort.cycle} did not meet a subband of the job"
                   f" waiting at {stage}{BEHIND[stage]}")
    return abort


async def deadline_trials(env, handoffs, monitor, stage, cfg, rng, label):
    """Jobs with deadlines at stepped leads, until one expires while a subband waits."""
    lead = KINDS[stage]["lead"][env.build.name]
    abort = None
    for trial in range(DEADLINE_TRIALS):
        since = env.cycle
        deadline = since + lead + LEAD_STEP * trial
        where = f"{label}trial {trial}, deadline {deadline - since} cycles after the descriptor: "
        job = await submit(env, cfg, rng, deadline)
        drop_at(env, monitor, deadline)
        await end_of(env, job, where)
        slot, summary = await env.wait_job(CHECKED, job.desc.tag)
        if summary.state == engine.STATE_COMMITTED:
            env.log.info("%sthe job committed before its deadline", where)
            await jobs.check_committed(env, job, where)
            continue
        abort = aborts.first_abort([aborts.deadline(deadline, since)])
        if await check_trial(env, handoffs, stage, job, abort, since, where):
            return abort
    env.error(f"{label}stimulus: none of {DEADLINE_TRIALS} deadlines met a subband of the job waiting at"
              f" {stage}{BEHIND[stage]}")
    return abort


# AFTER THE ABORTS

def array_windows(env, monitor, handoffs, shares, since, first):
    """Every window of 32 array admissions from admission first on over which the checked carrier
    stays backlogged, as (first cycle, last cycle, received, total, floor)."""
    share = shares[CHECKED][0]
    share_sum = sum(pair[0] for pair in shares.values() if pair[0])
    cost = sharing.subband_cycles(env.build)
    admissions = monitor.array.admissions
    size = sharing.WINDOW_SUBBANDS
    for start in range(first, len(admissions) - size + 1):
        run = admissions[start:start + size]
        if CHECKED not in run[0].backlogged or any(CHECKED not in item.steady for item in run[1:]):
            continue
        total = sum(run[-1].issued[c] - run[0].issued[c] for c in range(env.carriers))
        received = run[-1].issued[CHECKED] - run[0].issued[CHECKED]
        # O is bounded by a full subband for each subband still on its way, at most four
        owed = cost * min(sharing.CONTEXTS_PER_CARRIER, handoffs.in_flight(CHECKED, since, run[-1].cycle))
        yield start, run[0].cycle, run[-1].cycle, received, total, sharing.window_floor(share, share_sum, total,
                                                                                        cost, owed)


async def next_job(env, monitor, handoffs, shares, rng, label, windows=True):
    """The checked carrier's next job commits, and with windows, its array share holds from its return."""
    cfg = trial_config(env, CHECKED, NEXT_SUB if windows else CLOSING_SUB, False)
    await jobs.prepare_carrier(env, CHECKED, cfg)
    since = env.cycle
    job = await submit(env, cfg, rng, since + FAR)
    await env.wait_job(CHECKED, job.desc.tag, limit=WATCHDOG // 2)
    await jobs.check_committed(env, job, label)
    if not windows:
        return

    admissions = monitor.array.admissions
    back = next((index for index, item in enumerate(admissions)
                 if item.cycle >= since and CHECKED in item.backlogged), None)
    if not env.check(back is not None, f"{label}carrier {CHECKED} never backlogged again"):
        return
    windows = list(array_windows(env, monitor, handoffs, shares, since, back))
    env.log.info("%sback at array admission %d in cycle %d, %d windows held", label, back, admissions[back].cycle,
                 len(windows))
    env.check(bool(windows), f"{label}carrier {CHECKED} is back at the admission of cycle {admissions[back].cycle}"
                             " but does not stay backlogged over 32 admissions from it or a later one, so no window"
                             " opens after its return")
    for _, first, last, received, total, floor in windows:
        env.check(received >= floor, f"{label}carrier {CHECKED} received {received} of {total} issue cycles in the"
                                     f" window of cycles {first} to {last}, below {floor:.1f}")
    if windows:
        worst = min(windows, key=lambda window: window[3] - window[5])
        env.log.info("%ssmallest margin %.1f issue cycles, %d of %d against %.1f from cycle %d", label,
                     worst[3] - worst[5], worst[3], worst[4], worst[5], worst[1])


async def finish(env, monitor, handoffs, other):
    await env.wait_job(OTHER, other.desc.tag, limit=WATCHDOG // 2)
    await jobs.check_committed(env, other, f"carrier {OTHER}: ")
    error = await env.read_ok(rm.carrier(OTHER, rm.ERROR))
    env.check(error == 0, f"carrier {OTHER}: ERROR {error:#x} after the other carrier's aborts")
    monitor.running = False
    handoffs.running = False
    jobs.bank_changes_on_strobes(env)


# SCENARIOS

async def wait_scenario(env, stage, causes, windows=False):
    shares, monitor, handoffs, cfg, other, rng = await start(env, stage)
    for cause in causes:
        label = f"{cause} at the {stage} wait: "
        if cause == "disable":
            await disable_trial(env, handoffs, monitor, stage, cfg, rng, label)
        elif cause == "read error":
            await read_error_trial(env, handoffs, monitor, stage, cfg, rng, label)
        else:
            await deadline_trials(env, handoffs, monitor, stage, cfg, rng, label)
    await next_job(env, monitor, handoffs, shares, rng, "next job: ", windows)
    await finish(env, monitor, handoffs, other)


async def gram_wait(env):
    await wait_scenario(env, "gram", ("disable", "deadline", "read error"), windows=True)


async def prod_wait(env):
    await wait_scenario(env, "prod", ("disable", "deadline"))


async def chol_wait(env):
    await wait_scenario(env, "chol", ("disable",))


scenario_test(gram_wait, WATCHDOG)
scenario_test(prod_wait, WATCHDOG)
scenario_test(chol_wait, WATCHDOG)
