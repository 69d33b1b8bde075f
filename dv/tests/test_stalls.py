import random

import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_env import random_pauses
from bzf_families import flip_cycles
from env.base import scenario_test
from model import channels, engine, numerics as nm, regmap as rm
from model.build import EXP_BLOCK, RECORD_BYTES

STROBE_PERIOD = 1200
SUBBANDS = 6
BANDS = ((0.02, 0.2), (0.3, 0.45))
TAGS = (0x5100, 0x5101, 0x5102, 0x5110)

# Throttle of one subband's weights, in turn
TOGGLE = "toggle"
LONG = "long"
LAST_WEIGHT = "last weight"
LAST_RECORD = "last record"
MODES = (TOGGLE, LONG, LAST_WEIGHT, TOGGLE, LONG, LAST_RECORD)
LONG_STALL = (300, 700)
LAST_STALL = (200, 500)
B_GAP = (1000, 2500)
B_HOLD = (300, 600)
CREEP_BEATS = 4
CREEP_PERIOD = 4
B_HOLD_AFTER_STROBE = 64

# Distinct columns of the stimulus lie at least SEPARATION apart at unit power, so a column
# within half of that of its own reference cannot be another column.
SEPARATION = 0.5
COLUMN_TOLERANCE = SEPARATION / 2


def beam_channel(build, rng, ordinal, band):
    """Beams at DFT bins that no other subband of the test puts in the same column."""
    groups = build.antennas // build.layers
    group, shift = ordinal % groups, ordinal // groups
    beams = [groups * ((k + shift) % build.layers) + group for k in range(build.layers)]
    index = np.arange(build.antennas)
    base = np.exp(2j * np.pi * np.outer(beams, index) / build.antennas)
    for _ in range(4):
        scatter = channels.rayleigh(build, rng)
        placed = channels.place_ratio(lambda spread: base + spread * scatter, (0, 0), *band, (0.0, 4.0), 40)
        if placed is not None:
            return placed
    raise ValueError(f"no channel with r in {band} for subband ordinal {ordinal}")


class Plan:
    """A submitted job with its write ranges, byte counts, throttle modes and column references."""

    def __init__(self, env, job, modes, rng):
        build = env.build
        self.job = job
        self.carrier = job.carrier
        self.num_sub = job.cfg.num_sub
        self.block = build.subband_bytes
        self.beat = build.beat_bytes
        self.bank_base = job.cfg.banks[job.bank]
        self.weight_base = engine.weight_address(build, self.bank_base, 0)
        self.weights = np.zeros(self.num_sub * self.block, dtype=np.int32)
        self.exponents = np.zeros(EXP_BLOCK, dtype=np.int32)
        self.records = np.zeros(RECORD_BYTES * self.num_sub, dtype=np.int32)
        self.regions = ((self.weight_base, self.weights), (self.bank_base, self.exponents),
                        (job.desc.stat_base, self.records))
        self.bytes_left = self.weights.size + self.num_sub + self.records.size
        self.weights_done = None
        self.data_done = None
        self.b_released = None
        self.ended = False
        self.modes = [modes[index % len(modes)] for index in range(self.num_sub)]
        beats = self.block // self.beat
        self.long_start = {s: rng.randrange(beats) for s, mode in enumerate(self.modes) if mode == LONG}
        self.stalls = {}
        self.references = [nm.series_weights(expect.sub, job.cfg.power) / np.sqrt(job.cfg.power)
                           for expect in job.expect]

    def locate(self, address):
        """(subband, kind) of a beat address inside the job's writes, or None."""
        offset = address - self.weight_base
        if 0 <= offset < self.weights.size:
            return offset // self.block, "weights"
        offset = address - self.job.desc.stat_base
        if 0 <= offset < self.records.size:
            return offset // RECORD_BYTES, "record"
        if 0 <= address - self.bank_base < EXP_BLOCK:
            return None, "exponent"
        return None

    def last_weight(self, s):
        return self.weight_base + (s + 1) * self.block - self.beat

    def record_beat(self, s):
        address = self.job.desc.stat_base + RECORD_BYTES * s
        return address - address % self.beat

    def record_written(self, s):
        return self.records[RECORD_BYTES * s:RECORD_BYTES * (s + 1)].min() > 0

    def ready_for_record(self, s):
        """Every earlier record that shares the beat of record s is written."""
        return all(self.record_written(other) for other in range(s)
                   if self.record_beat(other) == self.record_beat(s))

    def add(self, address, mask, cycle):
        """Counts the strobed bytes of one beat and returns those outside the job."""
        left = mask.copy()
        for low, counts in self.regions:
            start, stop = max(address, low), min(address + len(mask), low + counts.size)
            if start >= stop:
                continue
            part = mask[start - address:stop - address]
            window = counts[start - low:stop - low]
            first = part & (window == 0)
            if counts is self.exponents:
                first &= np.arange(start - low, stop - low) < self.num_sub
            self.bytes_left -= int(first.sum())
            window += part
            left[start - address:stop - address] = 0
        if self.weights_done is None and self.weights.min() > 0:
            self.weights_done = cycle
        if self.data_done is None and self.bytes_left == 0:
            self.data_done = cycle
        return left

    def owns(self, address):
        return self.locate(address) is not None


class WriteThrottle:
    """Follows the write channels at every edge, counts the bytes written into each job's ranges,
    and drives the WREADY and BVALID pauses of the memory model."""

    def __init__(self, env, seed):
        self.env = env
        self.rng = random.Random(seed)
        self.beat = env.data_width // 8
        self.plans = []
        self.bursts = []
        self.hold = 0
        self.held = None
        self.creep_wait = 0
        self.toggle = False
        self.mode_beats = {mode: 0 for mode in MODES}
        self.b_hold = 0
        self.b_gap = self.rng.randint(*B_GAP)

    def start(self, seed):
        ram = self.env.ram
        ram.write_if.aw_channel.set_pause_generator(random_pauses(seed, 0.2))
        ram.write_if.w_channel.set_pause_generator(self._w_pauses())
        ram.write_if.b_channel.set_pause_generator(self._b_pauses())

    # BEATS

    def next_beat(self):
        """Address of the next write beat to be taken, once its burst has its address."""
        if not self.bursts:
            return None
        address, length, taken = self.bursts[0]
        return address + taken * self.beat

    def live(self):
        # A job that has ended gives its bank range to the next job that writes it
        return [plan for plan in self.plans if not plan.ended]

    def where(self, address):
        if address is None:
            return None, None, None
        for plan in self.live():
            found = plan.locate(address)
            if found is not None:
                return plan, found[0], found[1]
        return None, None, None

    def sample(self):
        dut = self.env.dut
        if not self.env.out_of_reset:
            return False
        if dut.m_axi_awvalid.value == 1 and dut.m_axi_awready.value == 1:
            self.bursts.append([int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value) + 1, 0])
        offered = dut.m_axi_wvalid.value == 1
        if not (offered and dut.m_axi_wready.value == 1):
            return offered
        if not self.bursts:
            return False
        address = self.next_beat()
        strobe = int(dut.m_axi_wstrb.value)
        mask = np.array([strobe >> index & 1 for index in range(self.beat)], dtype=np.int32)
        plan, s, kind = self.where(address)
        if plan is not None and kind == "weights":
            self.mode_beats[plan.modes[s]] += 1
        for candidate in self.live():
            mask = candidate.add(address, mask, self.env.cycle)
        if mask.any():
            self.env.error(f"cycle {self.env.cycle}: write beat {address:#x} strobe {strobe:#x} lies in no"
                           f" job's weights, exponents or records")
        burst = self.bursts[0]
        burst[2] += 1
        if burst[2] == burst[1]:
            self.bursts.pop(0)
        return False

    # WREADY

    def target(self):
        """The last-beat stall due next as (plan, subband, beat), where beat is None while the
        throttle still creeps up to it."""
        address = self.next_beat()
        for plan in self.live():
            for s, mode in enumerate(plan.modes):
                if s in plan.stalls or mode not in (LAST_WEIGHT, LAST_RECORD):
                    continue
                last = plan.last_weight(s)
                near = address is not None and last - CREEP_BEATS * self.beat <= address <= last
                if mode == LAST_WEIGHT:
                    if near:
                        return plan, s, last if address == last else None
                    continue
                if plan.record_written(s):
                    continue
                if address == plan.record_beat(s) and plan.ready_for_record(s):
                    return plan, s, address
                if near or plan.weights[s * plan.block:(s + 1) * plan.block].min() > 0:
                    return plan, s, None
        return None

    def _w_pauses(self):
        while True:
            offered = self.sample()
            yield self._w_pause(offered)

    def _w_pause(self, offered):
        address = self.next_beat()
        if self.held is not None:
            plan, s, beat, since = self.held
            if address == beat:
                self.hold -= 1
                return self.hold >= 0
            plan.stalls[s] = self.env.cycle - since
            self.held = None
        if self.hold > 0:
            self.hold -= 1
            return True

        due = self.target()
        if due is not None:
            plan, s, beat = due
            if beat is not None:
                # The beat waits with WREADY low, and the stall counts from the cycle it is offered
                if offered:
                    self.held = (plan, s, beat, self.env.cycle)
                    self.hold = self.rng.randint(*LAST_STALL)
                return True

            # One ready cycle every CREEP_PERIOD edges up to the beat, because the memory model
            # answers a pause one or two edges late and must take at most one beat a pulse.
            self.creep_wait = (self.creep_wait + 1) % CREEP_PERIOD
            return self.creep_wait != 0
        self.creep_wait = 0

        plan, s, kind = self.where(address)
        if plan is None or kind != "weights":
            return False
        mode = plan.modes[s]
        if mode == LONG and s not in plan.stalls:
            if (address - plan.weight_base) % plan.block // plan.beat >= plan.long_start[s]:
                plan.stalls[s] = self.rng.randint(*LONG_STALL)
                self.hold = plan.stalls[s] - 1
                return True
        if mode == TOGGLE:
            self.toggle = not self.toggle
            return self.toggle
        return False

    # BVALID
    # Besides the periodic holds, every job's responses are held from its last weight beat until
    # a strobe has passed after its last write, so the strobe finds the job not yet finished.

    def _b_pauses(self):
        while True:
            yield self._b_pause()

    def _b_pause(self):
        env = self.env
        targeted = False
        for plan in self.live():
            if plan.weights_done is None or plan.b_released is not None:
                continue
            after = [cycle for cycle, _ in env.strobes if plan.data_done is not None and cycle > plan.data_done]
            if after and env.cycle >= after[0] + B_HOLD_AFTER_STROBE:
                plan.b_released = env.cycle
            elif env.cycle - plan.weights_done > 3 * STROBE_PERIOD:
                # Released anyway, so that a manager that waits on its responses is not held for
                # ever. The job's check then reports that no strobe fell inside the hold.
                plan.b_released = env.cycle
            else:
                targeted = True
        if self.b_hold > 0:
            self.b_hold -= 1
            return True
        self.b_gap -= 1
        if self.b_gap <= 0:
            self.b_hold = self.rng.randint(*B_HOLD)
            self.b_gap = self.rng.randint(*B_GAP)
        return targeted


async def submit(env, throttle, carrier, cfg, memory_slot, tag, bank, rng, ordinal):
    subbands = [beam_channel(env.build, rng, ordinal + index, BANDS[index % len(BANDS)])
                for index in range(cfg.num_sub)]

    # Fill the bank's range and the records with a pattern, so that a lost write cannot read back as zero
    bank_base = cfg.banks[bank]
    env.memory.write(bank_base, bytes([0xA5]) * (engine.weight_address(env.build, 0, cfg.num_sub)))
    job = await jobs.submit_job(env, carrier, cfg, subbands, memory_slot, tag=tag, bank=bank)

    # The job helper clears the records, and the first record comes thousands of cycles later
    env.memory.write(job.desc.stat_base, bytes([0xA5]) * (RECORD_BYTES * cfg.num_sub))
    plan = Plan(env, job, MODES, throttle.rng)
    throttle.plans.append(plan)
    return plan


def check_separation(env, plans):
    """Every column of the stimulus is far from the other columns of its subband and from the
    same column of every other subband."""
    closest = np.inf
    references = [(plan, s, reference) for plan in plans for s, reference in enumerate(plan.references)]
    for index, (plan, s, reference) in enumerate(references):
        layers = reference.shape[1]
        for k in range(layers):
            others = [reference[:, j] for j in range(layers) if j != k]
            others += [other[:, k] for _, _, other in references[index + 1:]]
            distance = min(np.linalg.norm(reference[:, k] - other) for other in others)
            closest = min(closest, distance)
    env.log.info("closest pair of reference columns: %.3f at unit power", closest)
    env.check(closest >= SEPARATION, f"stimulus: reference columns only {closest:.3f} apart")


def check_columns(env, plan, plans):
    """Each layer column read back is its own model column, not another one of the test."""
    job = plan.job
    label = f"job {job.desc.tag:#x}"
    scale = 2.0 ** (job.cfg.e_out - 15) / np.sqrt(job.cfg.power)
    candidates = [(other.job.desc.tag, t, j, reference[:, j]) for other in plans
                  for t, reference in enumerate(other.references) for j in range(reference.shape[1])]
    stack = np.stack([column for *_, column in candidates], axis=1)
    worst = 0.0
    for s in range(plan.num_sub):
        w_re, w_im = engine.read_weights(env.build, env.memory, plan.bank_base, s)
        w = (w_re + 1j * w_im) * scale
        for k in range(w.shape[1]):
            own = np.linalg.norm(w[:, k] - plan.references[s][:, k])
            worst = max(worst, own)
            if own <= COLUMN_TOLERANCE:
                continue
            distances = np.linalg.norm(stack - w[:, k:k + 1], axis=0)
            tag, t, j, _ = candidates[int(np.argmin(distances))]
            env.error(f"{label} subband {s} column {k}: {own:.3f} from its own model column, nearest is"
                      f" job {tag:#x} subband {t} column {j} at {distances.min():.3f}")
    env.log.info("%s: largest column distance from the model %.2e at unit power", label, worst)


def check_counts(env, plan):
    """Every weight, exponent and record byte of the job written exactly once."""
    label = f"job {plan.job.desc.tag:#x}"
    column_bytes = plan.block // env.build.layers
    for s in range(plan.num_sub):
        block = plan.weights[s * plan.block:(s + 1) * plan.block].reshape(env.build.layers, column_bytes)
        for k, column in enumerate(block):
            env.check(column.min() == 1 and column.max() == 1,
                      f"{label} subband {s} column {k}: bytes written {column.min()} to {column.max()} times")
    env.check(plan.exponents[:plan.num_sub].tolist() == [1] * plan.num_sub and not plan.exponents[plan.num_sub:].any(),
              f"{label}: exponent bytes written {plan.exponents[:plan.num_sub + 1].tolist()} times")
    records = plan.records.reshape(plan.num_sub, RECORD_BYTES)
    env.check(records.min() == 1 and records.max() == 1,
              f"{label}: record bytes written {records.min(axis=1).tolist()} to {records.max(axis=1).tolist()} times")


def check_stalls(env, plan):
    label = f"job {plan.job.desc.tag:#x}"
    for s, mode in enumerate(plan.modes):
        if mode in (LONG, LAST_WEIGHT, LAST_RECORD):
            env.check(s in plan.stalls, f"{label} subband {s}: the {mode} stall was not applied")
        if mode in (LAST_WEIGHT, LAST_RECORD) and s in plan.stalls:
            env.check(plan.stalls[s] >= LAST_STALL[0], f"{label} subband {s}: its {mode} beat waited"
                      f" {plan.stalls[s]} cycles")
    env.log.info("%s: stalls %s", label, {s: (plan.modes[s], cycles) for s, cycles in sorted(plan.stalls.items())})


async def check_ended(env, plan, plans, model):
    """Records, weights, byte counts, columns and the job's flip."""
    job = plan.job
    c = plan.carrier
    label = f"job {job.desc.tag:#x} "
    await env.wait_job(c, job.desc.tag, limit=40_000)
    await jobs.check_committed(env, job, label)
    check_counts(env, plan)
    check_columns(env, plan, plans)
    check_stalls(env, plan)

    # The flip comes at the first strobe after the job's last write response
    finish = max(answer.response for answer in env.bus_monitor.responses
                 if answer.kind == "write" and plan.owns(answer.address))
    commit = await env.read_ok(rm.carrier(c, rm.COMMIT))
    slot = commit & 0xFFFF
    env.check(commit >> 16 == job.desc.tag & 0xFFFF, f"{label}COMMIT tag {commit >> 16:#x}")
    env.check(jobs.flip_strobe_ok(env, slot, finish),
              f"{label}committed at slot {slot}, not at the first strobe after its last response at {finish}")
    strobe = [cycle for cycle, number in env.strobes if number == slot]
    env.check(bool(strobe) and strobe[0] + 1 in flip_cycles(env, c),
              f"{label}bank_sel_o bit {c} did not change in the cycle after the strobe of slot {slot}")
    model.flip(job.desc.tag, slot)
    env.check((int(env.dut.bank_sel_o.value) >> c & 1) == model.bank == job.bank,
              f"{label}bank_sel_o {int(env.dut.bank_sel_o.value):#x} after the commit")

    # The hold of the write responses spans a strobe after the job's last write
    held = [cycle for cycle, _ in env.strobes if plan.data_done is not None and plan.data_done < cycle < finish]
    env.check(bool(held), f"{label}no strobe fell between its last write at {plan.data_done} and its last"
              f" response at {finish}")
    env.log.info("%slast write %s, last response %d, commit slot %d, strobes while held %s", label,
                 plan.data_done, finish, slot, held)
    plan.ended = True


async def write_stalls(env):
    rng = np.random.default_rng(81)
    throttle = WriteThrottle(env, 81)
    throttle.start(82)
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    models = {c: engine.CarrierModel() for c in range(2)}

    # ONE CARRIER, TWO JOBS BACK TO BACK
    cfg = jobs.job_config(env, 0, SUBBANDS)
    await jobs.prepare_carrier(env, 0, cfg)
    first = await submit(env, throttle, 0, cfg, 0, TAGS[0], 1, rng, 0)
    second = await submit(env, throttle, 0, cfg, 1, TAGS[1], 0, rng, SUBBANDS)
    await env.enable(0)
    await check_ended(env, first, throttle.plans, models[0])
    await check_ended(env, second, throttle.plans, models[0])

    # TWO CARRIERS
    cfg = jobs.job_config(env, 1, SUBBANDS)
    await jobs.prepare_carrier(env, 1, cfg)
    third = await submit(env, throttle, 1, cfg, 0, TAGS[3], 1, rng, 2 * SUBBANDS)
    cfg = jobs.job_config(env, 0, SUBBANDS)
    fourth = await submit(env, throttle, 0, cfg, 2, TAGS[2], 1, rng, 3 * SUBBANDS)
    await env.enable(1)
    await check_ended(env, fourth, throttle.plans, models[0])
    await check_ended(env, third, throttle.plans, models[1])

    check_separation(env, throttle.plans)
    for c in range(2):
        env.check(len(flip_cycles(env, c)) == len(models[c].commits),
                  f"carrier {c}: {len(flip_cycles(env, c))} flips for {len(models[c].commits)} commits")
        status = await env.read_ok(rm.carrier(c, rm.STATUS))
        env.check(status & rm.STATUS_IDLE and not status & (rm.STATUS_BUSY | rm.STATUS_PENDING),
                  f"carrier {c}: STATUS {status:#x} after its last job")
    env.check(env.b_count == len(env.aw_log) and not throttle.bursts,
              f"{len(env.aw_log)} write bursts, {env.b_count} responses, {len(throttle.bursts)} still taking data")
    env.check(all(throttle.mode_beats[mode] for mode in MODES),
              f"weight beats taken under each throttle: {throttle.mode_beats}")
    env.log.info("weight beats taken under each throttle: %s", throttle.mode_beats)


scenario_test(write_stalls, 120_000)
