import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

# Cycles from an input of bzf_sched_admit to the deficit register that holds its step.
STEP_LATENCY = 4


def unpack(value, width, count, signed=False):
    word = int(value)
    fields = []
    for index in range(count):
        field = (word >> (index * width)) & ((1 << width) - 1)
        if signed and field >> (width - 1):
            field -= 1 << width
        fields.append(field)
    return fields


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


class Reference:
    """Deficit steps and epochs of the admission rule, written from the rule alone.

    The rule: every issue cycle gives each carrier that keeps its deficit its share; an
    admission charges the admitted carrier COST times the backlogged share sum of the cycle
    before; a refund or a skip adds its amount when its epoch is the carrier's current one; a
    carrier that leaves the backlog, or every carrier at a share change, is cleared and
    advances its epoch; a carrier with share 0 keeps zero. Deficits are compared by their
    differences, because the unit may subtract a common floor from carriers that keep theirs.
    """

    def __init__(self, carriers, cost, epoch_bits):
        self.carriers = carriers
        self.cost = cost
        self.epoch_mask = (1 << epoch_bits) - 1
        self.epoch = [0] * carriers
        self.backlog_prev = [0] * carriers
        self.share_prev = [0] * carriers
        self.share_sum_prev = 0
        self.keep_prev = [False] * carriers
        self.steps = []  # (keep, carry, delta) per cycle

    def step(self, inputs):
        backlog = inputs["backlog"]
        share = inputs["share"]
        restart = share != self.share_prev
        keep = [bool(backlog[c]) and share[c] != 0 and not restart
                for c in range(self.carriers)]
        delta = [0] * self.carriers
        for c in range(self.carriers):
            if inputs["gain"]:
                delta[c] += share[c]
            if inputs["charge"] is not None and inputs["charge"] == c:
                delta[c] -= self.cost * self.share_sum_prev
            for kind in ("refund", "skip"):
                event = inputs[kind]
                if event is not None and event[0] == c and event[2] == self.epoch[c]:
                    delta[c] += event[1]
        carry = [keep[c] and self.keep_prev[c] for c in range(self.carriers)]
        self.steps.append((keep, carry, delta))

        for c in range(self.carriers):
            if self.backlog_prev[c] and (not backlog[c] or restart):
                self.epoch[c] = (self.epoch[c] + 1) & self.epoch_mask
        self.share_sum_prev = sum(share[c] for c in range(self.carriers) if backlog[c])
        self.backlog_prev = list(backlog)
        self.share_prev = list(share)
        self.keep_prev = keep


def idle_join(dut):
    """Holds the two four-carrier units of the harness idle."""
    for name in ("join_backlog_i", "join_share_i", "join_gain_i", "join_charge_i"):
        getattr(dut, name).value = 0


class AdmitEnv:
    """Drives the proof's model of the work in flight by its rules and checks each step."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.model = dut.u_model
        self.admit = dut.u_model.u_admit
        self.random = random.Random(seed)
        self.carriers = len(dut.backlog_i)
        self.entries = 1 << len(dut.gain_entry_i)
        self.g_steps = int(dut.gram_cycles_o.value)
        self.s_steps = int(dut.step_cycles_o.value)
        self.p_steps = int(dut.product_cycles_o.value)
        self.cost = self.g_steps + 3 * self.s_steps + self.p_steps
        self.after_gram = self.cost - self.g_steps
        self.deficit_w = int(dut.deficit_width_o.value)
        self.entry_w = max(1, (self.entries - 1).bit_length())
        self.owed_w = self.cost.bit_length()
        self.reference = Reference(self.carriers, self.cost, 4)
        self.deficits = []
        self.errors = []
        self.admissions = [0] * self.carriers
        self.checked_steps = 0
        self.held_clears = 0
        self.cycle = 0

        self.backlog = [0] * self.carriers
        self.share = [0] * self.carriers
        self.charge_chance = 0.5
        self.issue_chance = 0.9
        self.decide_steps = None  # refund steps at the path decision, None for random
        self.singular_chance = 0.2
        self.abort_chance = 0.0
        self.singular_carriers = None  # carriers whose subbands may go singular, None for all
        self.window_start = 0
        self.ledger = []  # [carrier, issue cycles left after returns, settled] per admission
        self.entry_admission = {}
        self.skipped = [0] * self.carriers

    async def reset(self):
        cocotb.start_soon(Clock(self.dut.clk_i, 2.5, unit="ns").start())
        self.dut.rst_ni.value = 0
        self.drive_idle()
        for _ in range(3):
            await RisingEdge(self.dut.clk_i)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    def drive_idle(self):
        dut = self.dut
        idle_join(dut)
        for name in ("gain_i", "gain_entry_i", "charge_valid_i", "refund_valid_i",
                     "refund_entry_i", "refund_steps_i", "skip_valid_i", "skip_entry_i",
                     "skip_cycles_i", "drop_valid_i", "drop_entry_i", "window_start_i"):
            getattr(dut, name).value = 0
        dut.backlog_i.value = pack(self.backlog, 1)
        dut.share_i.value = pack(self.share, 8)

    def read_entries(self):
        model = self.model
        valid = int(model.entry_valid_q.value)
        decided = int(model.entry_decided_q.value)
        owed = unpack(model.entry_owed_q.value, self.owed_w, self.entries)
        return [{"valid": (valid >> e) & 1, "decided": (decided >> e) & 1, "owed": owed[e]}
                for e in range(self.entries)]

    def choose(self, entries, entry_car):
        """Picks this cycle's legal actions on the entries, one action per entry."""
        busy = set()
        actions = {"gain": None, "refund": None, "skip": None, "drop": None}
        order = list(range(self.entries))
        self.random.shuffle(order)

        for e in order:
            entry = entries[e]
            if entry["valid"] and entry["owed"] == 0:
                actions["drop"] = e
                busy.add(e)
                break

        for e in order:
            entry = entries[e]
            if e in busy or not entry["valid"] or entry["decided"]:
                continue
            if entry["owed"] <= self.after_gram and self.random.random() < 0.5:
                steps = self.decide_steps or self.random.randint(1, 3)
                if entry["owed"] >= steps * self.s_steps:
                    actions["refund"] = (e, steps)
                    busy.add(e)
                    break

        for e in order:
            entry = entries[e]
            if e in busy or not entry["valid"] or not entry["decided"]:
                continue
            singular_here = (self.singular_carriers is None
                             or entry_car[e] in self.singular_carriers)
            if (entry["owed"] == self.p_steps and singular_here
                    and self.random.random() < self.singular_chance):
                actions["skip"] = (e, self.p_steps)
                busy.add(e)
                break
            if 0 < entry["owed"] <= self.after_gram and self.random.random() < self.abort_chance:
                actions["skip"] = (e, entry["owed"])
                busy.add(e)
                break

        if self.random.random() < self.issue_chance:
            # the oldest work first: Gram of every entry, then passes after their decision
            for e in range(self.entries):
                entry = entries[e]
                if e in busy or not entry["valid"] or entry["owed"] == 0:
                    continue
                if entry["owed"] > self.after_gram or entry["decided"]:
                    actions["gain"] = e
                    break
        return actions

    def hold_epochs(self, entries):
        """Keeps the model's rule that an epoch never comes round to a charge in flight.

        A clear that would do so is put off: the carrier stays backlogged and the shares keep
        their values for this cycle.
        """
        car = unpack(self.model.entry_car_q.value, max(1, (self.carriers - 1).bit_length()),
                     self.entries)
        epoch = unpack(self.model.entry_epoch_q.value, 4, self.entries)
        reference = self.reference
        blocked = set()
        for e, entry in enumerate(entries):
            if entry["valid"] and entry["owed"] != 0:
                if (reference.epoch[car[e]] + 1) & reference.epoch_mask == epoch[e]:
                    blocked.add(car[e])
        if not blocked:
            return
        restart = self.share != reference.share_prev
        for c in blocked:
            if reference.backlog_prev[c] and (restart or not self.backlog[c]):
                self.backlog[c] = 1
                if restart:
                    self.share = list(reference.share_prev)
                    restart = False
                self.held_clears += 1

    def check_window(self):
        """Reports a service window that ends below a carrier's share, with its figures."""
        model = self.model
        if not int(model.window_checked.value) or int(model.window_fair.value):
            return
        width = len(model.window_total)
        net = unpack(model.window_net_q.value, width, self.carriers, signed=True)
        total = sum(net)
        share = self.share
        window_share = sum(share[c] for c in range(self.carriers)
                           if (int(model.window_set_q.value) >> c) & 1)
        for c in range(self.carriers):
            if share[c] and net[c] * window_share + self.cost * window_share ** 2 < share[c] * total:
                fair = share[c] * total / window_share
                self.errors.append(
                    f"cycle {self.cycle}: carrier {c} got {net[c]} of the window's {total}, "
                    f"its share is {fair:.0f} and one subband is {self.cost * window_share}")

    def check_deficits(self):
        """Compares the deficit steps that reached the register with the reference."""
        index = len(self.deficits) - 1 - STEP_LATENCY
        if index < 1 or index >= len(self.reference.steps):
            return
        keep, carry, delta = self.reference.steps[index]
        now = self.deficits[-1]
        before = self.deficits[-2]
        for c in range(self.carriers):
            if not keep[c] and now[c] != 0:
                self.errors.append(f"cycle {self.cycle}: carrier {c} left but holds {now[c]}")
            if keep[c] and not carry[c] and now[c] != delta[c]:
                self.errors.append(f"cycle {self.cycle}: carrier {c} joined at {now[c]}, "
                                   f"expected its first step {delta[c]}")
        kept = [c for c in range(self.carriers) if carry[c]]
        for a, b in zip(kept, kept[1:]):
            seen = (now[a] - now[b]) - (before[a] - before[b])
            if seen != delta[a] - delta[b]:
                self.errors.append(f"cycle {self.cycle}: carriers {a} and {b} moved apart by "
                                   f"{seen}, expected {delta[a] - delta[b]}")
        self.checked_steps += 1

    async def run(self, cycles, stimulus=None):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            self.deficits.append(unpack(self.admit.deficit_q.value, self.deficit_w,
                                        self.carriers, signed=True))
            self.check_deficits()
            epochs = unpack(self.admit.epoch_q.value, 4, self.carriers)
            if epochs != self.reference.epoch:
                self.errors.append(f"cycle {self.cycle}: epochs {epochs}, "
                                   f"expected {self.reference.epoch}")

            self.check_window()
            if stimulus is not None:
                stimulus(self)
            entries = self.read_entries()
            self.hold_epochs(entries)
            entry_car = unpack(self.model.entry_car_q.value,
                               max(1, (self.carriers - 1).bit_length()), self.entries)
            actions = self.choose(entries, entry_car)

            pick_valid = int(self.model.pick_valid.value)
            pick = int(self.model.pick_idx.value)
            charge = (pick_valid and self.backlog[pick] and self.random.random() < self.charge_chance
                      and not int(self.model.charge_prev_q.value)
                      and int(self.model.free_found.value) and int(self.model.gram_done.value))

            dut.backlog_i.value = pack(self.backlog, 1)
            dut.share_i.value = pack(self.share, 8)
            dut.charge_valid_i.value = int(bool(charge))
            dut.window_start_i.value = self.window_start
            dut.gain_i.value = int(actions["gain"] is not None)
            dut.gain_entry_i.value = actions["gain"] or 0
            dut.drop_valid_i.value = int(actions["drop"] is not None)
            dut.drop_entry_i.value = actions["drop"] or 0

            entry_sum = unpack(self.model.entry_sum_q.value,
                               (self.carriers * 255).bit_length(), self.entries)
            entry_epoch = unpack(self.model.entry_epoch_q.value, 4, self.entries)
            refund = skip = None
            if actions["refund"] is not None:
                e, steps = actions["refund"]
                dut.refund_valid_i.value = 1
                dut.refund_entry_i.value = e
                dut.refund_steps_i.value = steps
                refund = (entry_car[e], steps * self.s_steps * entry_sum[e], entry_epoch[e])
            else:
                dut.refund_valid_i.value = 0
            if actions["skip"] is not None:
                e, cycles_back = actions["skip"]
                dut.skip_valid_i.value = 1
                dut.skip_entry_i.value = e
                dut.skip_cycles_i.value = cycles_back
                skip = (entry_car[e], cycles_back * entry_sum[e], entry_epoch[e])
            else:
                dut.skip_valid_i.value = 0

            if actions["drop"] is not None:
                self.ledger[self.entry_admission[actions["drop"]]][2] = True
            if actions["refund"] is not None:
                e, steps = actions["refund"]
                self.ledger[self.entry_admission[e]][1] -= steps * self.s_steps
            if actions["skip"] is not None:
                e, cycles_back = actions["skip"]
                self.ledger[self.entry_admission[e]][1] -= cycles_back
                self.skipped[entry_car[e]] += 1
            if charge:
                self.admissions[pick] += 1
                self.entry_admission[int(self.model.free_entry.value)] = len(self.ledger)
                self.ledger.append([pick, self.cost, False])
            self.reference.step({"backlog": list(self.backlog), "share": list(self.share),
                                 "gain": actions["gain"] is not None,
                                 "charge": pick if charge else None,
                                 "refund": refund, "skip": skip})

    def finish(self):
        assert self.checked_steps > 0, "no deficit step was compared"
        assert not self.errors, "\n".join(self.errors[:20])


async def start(dut, seed):
    env = AdmitEnv(dut, seed)
    await env.reset()
    return env


@cocotb.test()
async def test_random_traffic(dut):
    """Random backlog, share writes, path decisions, skips and aborts; every step is exact."""
    env = await start(dut, seed=11)
    env.abort_chance = 0.05

    def stimulus(env):
        for c in range(env.carriers):
            if env.random.random() < 0.02:
                env.backlog[c] ^= 1
        if env.random.random() < 0.002:
            c = env.random.randrange(env.carriers)
            env.share[c] = env.random.choice([0, 1, 7, 64, 128, 255])

    env.share = [env.random.randint(1, 255) for _ in range(env.carriers)]
    env.backlog = [1] * env.carriers
    await env.run(70 * env.cost, stimulus)
    assert sum(env.admissions) > 50, f"only {sum(env.admissions)} admissions"
    env.finish()


@cocotb.test()
async def test_share_write_before_each_admission(dut):
    """Shares drop to zero in the cycle before each pick and return, the case that let a
    charge of zero meet full gains."""
    env = await start(dut, seed=12)
    env.backlog = [1] * env.carriers
    full = [255] * env.carriers

    def stimulus(env):
        ready = int(env.model.pick_valid.value) and not int(env.model.charge_prev_q.value)
        env.share = [0] * env.carriers if ready and env.random.random() < 0.5 else full
        env.charge_chance = 1.0 if env.share == full else 0.0

    env.share = full
    await env.run(25 * env.cost, stimulus)
    assert sum(env.admissions) > 20, f"admissions {env.admissions}"
    env.finish()


@cocotb.test()
async def test_leave_after_each_admission(dut):
    """The last carrier leaves after each admission and joins before the next, so the share
    sum of every charge is larger than the shares that gain, and the levels would drift."""
    env = await start(dut, seed=13)
    env.share = [200] + [1] * (env.carriers - 2) + [255]
    env.backlog = [1] * env.carriers
    last = env.carriers - 1

    def stimulus(env):
        if int(env.model.charge_prev_q.value):
            env.backlog[last] = 0
        elif not env.backlog[last] and env.random.random() < 0.3:
            env.backlog[last] = 1

    await env.run(70 * env.cost, stimulus)
    assert sum(env.admissions) > 50, f"admissions {env.admissions}"
    env.finish()


@cocotb.test()
async def test_leave_to_clear_own_charge(dut):
    """Carrier 0 leaves after each of its admissions and joins again before its refund, the
    case that used to keep the others from being admitted."""
    env = await start(dut, seed=14)
    env.share = [128] * env.carriers
    env.backlog = [1] * env.carriers

    def stimulus(env):
        if int(env.model.charge_prev_q.value) and int(env.model.pick_idx.value) == 0:
            env.backlog[0] = 0
        elif not env.backlog[0]:
            env.backlog[0] = 1

    await env.run(70 * env.cost, stimulus)
    others = sum(env.admissions[1:])
    assert others * 2 >= env.admissions[0], f"admissions {env.admissions}"
    env.finish()


async def start_window(dut, seed, singular_chance):
    """Shares 254 and 53 on the first two carriers, every subband on the exact path (refund of
    three steps) and singular with the given chance per cycle, window at the first admission."""
    env = await start(dut, seed)
    env.share = [254, 53] + [0] * (env.carriers - 2)
    env.backlog = [1, 1] + [0] * (env.carriers - 2)
    env.decide_steps = 3
    env.singular_chance = singular_chance
    env.charge_chance = 1.0
    env.window_start = 1
    return env


@cocotb.test()
async def test_window_singular_exact_path(dut):
    """The trace of the 32-subband window counterexample: every subband takes the exact path
    and is singular, and its product pass comes back as soon as it may."""
    env = await start_window(dut, seed=15, singular_chance=1.0)
    await env.run(3000 + 40 * env.cost)
    assert int(env.model.window_checked_q.value), "the window was not checked"
    assert min(env.admissions[:2]) > 0, f"admissions {env.admissions}"
    env.finish()


@cocotb.test()
async def test_window_late_skips(dut):
    """As above, but the product pass of each singular subband comes back long after its
    admission, as chol reports it, so the returns of several subbands are in flight when the
    picks are made."""
    env = await start_window(dut, seed=16, singular_chance=0.01)
    await env.run(400 * env.cost)
    assert int(env.model.window_checked_q.value), "the window was not checked"
    env.finish()


# SHARE WINDOWS FROM THE RULE OF THE SPECIFICATION

WINDOW = 32  # admissions per service window


def window_misses(admissions, shares, one_subband, backlogged, checked):
    """Every run of WINDOW admissions in which a checked carrier gets less than its share less one
    subband.

    admissions holds (carrier, issue cycles) per admission in order, and the cycles are what the
    subband issued in the end. The floor of carrier c over a window of total T is
    share_c x T / (sum of the backlogged shares) - one_subband, compared in integers.
    """
    weight = sum(shares[c] for c in backlogged)
    misses = []
    for start in range(len(admissions) - WINDOW + 1):
        run = admissions[start:start + WINDOW]
        total = sum(cycles for _, cycles in run)
        for c in checked:
            received = sum(cycles for car, cycles in run if car == c)
            if received * weight + one_subband * weight < shares[c] * total:
                floor = shares[c] * total / weight - one_subband
                misses.append(f"admissions {start} to {start + WINDOW - 1}: carrier {c} received "
                              f"{received} of {total} cycles, floor {floor:.1f}")
    return misses


def worst_margins(admissions, shares, one_subband, backlogged):
    """Smallest margin over the floor per carrier, in issue cycles, over every window."""
    weight = sum(shares[c] for c in backlogged)
    worst = {}
    for start in range(len(admissions) - WINDOW + 1):
        run = admissions[start:start + WINDOW]
        total = sum(cycles for _, cycles in run)
        for c in backlogged:
            received = sum(cycles for car, cycles in run if car == c)
            margin = received - (shares[c] * total / weight - one_subband)
            worst[c] = min(worst.get(c, margin), margin)
    return worst


@cocotb.test()
async def test_window_late_skips_other_carriers(dut):
    """The scenario of test_window_late_skips with the singular subbands on carrier 0 alone. The
    other backlogged carrier keeps its share less one subband over every 32-subband window, while
    the returns of carrier 0 are in flight and during its catch-up after them."""
    env = await start_window(dut, seed=16, singular_chance=0.01)
    env.singular_carriers = {0}
    env.window_start = 0  # the model's own window is the listed test's
    await env.run(400 * env.cost)
    env.charge_chance = 0.0  # drain, so that every admission has issued or returned its cycles
    await env.run(40 * env.cost)

    unsettled = [index for index, (_, _, done) in enumerate(env.ledger) if not done]
    assert not unsettled, f"admissions {unsettled[:10]} still owe cycles"
    settled = [(car, cycles) for car, cycles, _ in env.ledger]
    assert env.skipped[0] >= 20 and env.skipped[1] == 0, f"returns per carrier {env.skipped}"
    backlogged = [c for c in range(env.carriers) if env.backlog[c]]
    others = [c for c in backlogged if c != 0]
    misses = window_misses(settled, env.share, env.cost, backlogged, others)
    windows = len(settled) - WINDOW + 1
    dut._log.info("%d windows of %d admissions, %d returns of carrier 0, admissions %s",
                  windows, WINDOW, env.skipped[0], env.admissions)
    dut._log.info("smallest window margin per carrier in issue cycles, one subband %d: %s",
                  env.cost, worst_margins(settled, env.share, env.cost, backlogged))
    assert windows >= 100, f"only {windows} windows"
    assert not misses, f"{len(misses)} short windows:\n" + "\n".join(misses[:20])
    env.finish()


# FOUR CARRIERS JOINING TOGETHER

JOIN_SHARES = [40, 20, 20, 20]
ARRAY = 0  # budget index of the harness's four-carrier units
EXACT = 1
CHOL_CYCLES = (900, 1300)  # a chol subband from start to X, two at a time


def set_join(dut, budget, backlog=None, gain=False, charge=False):
    """Drives one budget's four-carrier unit, the other one's gain and charge held low."""
    if backlog is not None:
        dut.join_backlog_i.value = backlog << (4 * budget)
    dut.join_gain_i.value = int(gain) << budget
    dut.join_charge_i.value = int(charge) << budget


def join_pick(dut, budget):
    """The carrier that a budget's unit offers, or None."""
    if not (int(dut.join_pick_valid_o.value) >> budget) & 1:
        return None
    return (int(dut.join_pick_o.value) >> (2 * budget)) & 3


class JoinArray:
    """Four carriers backlogged from the first cycle on the array budget.

    Every subband takes the four-term series, so it issues exactly one subband's cycles. The
    array serves the oldest pass that is ready, and the passes after Gram are ready after a
    random wait for the path decision and the series unit, so that newer Gram passes go ahead
    of them. The next admission waits for the Gram pass before it and for a free context.
    """

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.gram = int(dut.gram_cycles_o.value)
        self.cost = (self.gram + 3 * int(dut.step_cycles_o.value)
                     + int(dut.product_cycles_o.value))
        self.contexts = int(dut.join_in_flight_o.value)
        self.work = []  # [cycles left, cycle from which the passes after Gram are ready]
        self.charged_last = False
        self.admissions = []
        self.cycle = 0

    def ready(self, item):
        return item[0] > self.cost - self.gram or self.cycle >= item[1]

    async def run(self, count):
        dut = self.dut
        set_join(dut, ARRAY, backlog=0xF)
        while len(self.admissions) < count:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            gram_done = not self.work or self.work[-1][0] <= self.cost - self.gram
            charge = (join_pick(dut, ARRAY) is not None and not self.charged_last
                      and gram_done and len(self.work) < self.contexts)
            ready = [item for item in self.work if self.ready(item)]
            if ready:
                item = ready[0]
                item[0] -= 1
                if item[0] == self.cost - self.gram:
                    item[1] = self.cycle + self.rng.randint(0, 2 * self.gram)
                self.work = [item for item in self.work if item[0] > 0]
            if charge:
                self.admissions.append((join_pick(dut, ARRAY), self.cost))
                self.work.append([self.cost, 0])
            set_join(dut, ARRAY, gain=bool(ready), charge=bool(charge))
            self.charged_last = bool(charge)
        await FallingEdge(dut.clk_i)
        set_join(dut, ARRAY)


class JoinExact:
    """Four carriers backlogged from the first cycle on the exact budget, one unit a subband.

    chol holds two subbands at a time, each for a random time in CHOL_CYCLES, and every subband
    it finishes is the gain of the exact deficits.
    """

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.slots = []  # cycles left per subband in chol
        self.charged_last = False
        self.admissions = []

    async def run(self, count):
        dut = self.dut
        set_join(dut, EXACT, backlog=0xF)
        while len(self.admissions) < count:
            await FallingEdge(dut.clk_i)
            self.slots = [left - 1 for left in self.slots]
            gain = 0 in self.slots
            self.slots = [left for left in self.slots if left > 0]
            charge = (join_pick(dut, EXACT) is not None and not self.charged_last
                      and len(self.slots) < 2)
            if charge:
                self.admissions.append((join_pick(dut, EXACT), 1))
                self.slots.append(self.rng.randint(*CHOL_CYCLES))
            set_join(dut, EXACT, gain=gain, charge=bool(charge))
            self.charged_last = bool(charge)
        await FallingEdge(dut.clk_i)
        set_join(dut, EXACT)


async def start_join(dut):
    cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
    dut.rst_ni.value = 0
    idle_join(dut)
    AdmitEnv(dut, 0).drive_idle()
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)
    dut.join_share_i.value = pack([pack(JOIN_SHARES, 8)] * 2, 32)


def check_join(dut, name, admissions, one_subband):
    misses = window_misses(admissions, JOIN_SHARES, one_subband, range(4), range(4))
    first = [carrier for carrier, _ in admissions[:WINDOW]]
    dut._log.info("%s: first %d picks %s, %d windows checked", name, WINDOW, first,
                  len(admissions) - WINDOW + 1)
    assert not misses, f"{name}: {len(misses)} short windows:\n" + "\n".join(misses[:20])


@cocotb.test()
async def test_join_four_array(dut):
    """Four carriers at 40/20/20/20 join in one cycle on the array budget. Every 32-subband
    window from the first admission holds the share less one subband of each."""
    await start_join(dut)
    model = JoinArray(dut, random.Random(21))
    await model.run(4 * WINDOW)
    check_join(dut, "array", model.admissions, model.cost)


@cocotb.test()
async def test_join_four_exact(dut):
    """Four carriers at 40/20/20/20 join in one cycle on the exact budget, behind a chol that
    holds two subbands. Every 32-subband window from the first admission holds the share less
    one subband of each."""
    await start_join(dut)
    model = JoinExact(dut, random.Random(22))
    await model.run(4 * WINDOW)
    check_join(dut, "exact path", model.admissions, 1)
