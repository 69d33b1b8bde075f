import random
import sys

from model.sharing import window_floor

WINDOW = 32  # admissions per service window
PICK_LAG = 6  # cycles from a gain's input cycle until the offered pick has it, at most
STEADY = 6  # input cycles a carrier with a share must be kept before it is offered


def level_bound(carriers, in_flight, cost, share_max=255):
    return carriers * carriers * (in_flight + 2) * cost * share_max


def level_cap(carriers, in_flight, cost, share_max=255):
    """The bound rounded up to a power of two less one."""
    return (1 << level_bound(carriers, in_flight, cost, share_max).bit_length()) - 1


class AdmissionReference:
    """Levels, kept bits, epochs and the registered pick of one admission unit.

    The update takes two cycles. Input cycle 0 is the first cycle after reset and a select
    cycle, and select and apply cycles alternate from there. Stage 1 registers the terms of
    every input cycle t, comparing its returns with the epochs of cycle t. In a select cycle
    stage 2 holds what stage 1 shows, and in the apply cycle after it stage 2 loads the sum of
    the held terms and those stage 1 shows then. A carrier counts as backlogged, and its share
    as nonzero, only when it was so in both input cycles. Returns of a carrier cleared by the
    select in between are dropped from both. The next select decides the hold, the floor and
    the clears from those steps and the levels, and the epochs of the cleared carriers change
    at its end. The levels and the kept bits load together at the end of the apply cycle after
    it, so a term of input cycle t is in the levels from t+4 when t is a select cycle and from
    t+5 otherwise.

    The pick register is loaded at t+1 from the levels and the backlog and shares of cycle t,
    and holds no pick when a charge was made in cycle t or in any of the four cycles before it.
    A carrier with a nonzero share is a candidate only when it was backlogged with a nonzero
    share in cycles t-5 to t. A carrier with share 0 is a candidate only when no carrier with
    a nonzero share is backlogged in cycle t, and with share_zero_alone only when no other
    carrier is backlogged at all.
    """

    def __init__(self, carriers, cost, in_flight, epoch_bits=4, share_max=255,
                 share_zero_alone=False, sum_of_cycle_before=False):
        self.carriers = carriers
        self.cost = cost
        self.cap = level_cap(carriers, in_flight, cost, share_max)
        self.bound = level_bound(carriers, in_flight, cost, share_max)
        self.epoch_mask = (1 << epoch_bits) - 1
        self.share_zero_alone = share_zero_alone
        self.sum_of_cycle_before = sum_of_cycle_before
        self.sum_before = 0

        self.cycle = 0  # input cycle of the next step, even in a select cycle
        self.level = [0] * carriers
        self.kept = [False] * carriers
        self.held = [False] * carriers
        self.epoch = [0] * carriers
        self.steady = [0] * carriers  # input cycles in a row kept, up to the last one
        self.age = list(range(carriers))  # oldest first
        self.pick_valid = False
        self.pick = 0
        self.stage1 = self.idle_terms()
        self.stage2_held = None
        self.stage2 = None
        self.selected = None  # (levels, held bits, kept bits) waiting for the apply cycle
        self.cleared = [False] * carriers  # clear bits of the last select
        self.charges = [False] * 4  # charge in the last four input cycles, newest first

        # counts for the tests to show what a run exercised
        self.returns_landed = 0
        self.returns_stale = 0  # epoch no longer matches in stage 1, or cleared before stage 2
        self.returns_off = 0  # the term meets a leaver or joiner
        self.charges_dropped = 0
        self.charges_on_joiners = 0  # charges of a carrier with a share that was not kept
        self.holds = 0  # levels held at CAP
        self.held_updates = 0  # carriers held in an update after their backlog ended
        self.held_above_zero = 0
        self.leaves = 0
        self.joins = 0

    def kept_set(self, backlog, share):
        return [bool(backlog[c]) and share[c] != 0 for c in range(self.carriers)]

    def share_sum(self, backlog, share):
        kept = self.kept_set(backlog, share)
        return sum(share[c] for c in range(self.carriers) if kept[c])

    def charge_sum(self, backlog, share):
        """The share sum that a charge of this cycle takes and its context stores."""
        if self.sum_of_cycle_before:
            return self.sum_before
        return self.share_sum(backlog, share)

    def idle_terms(self):
        """Stage 1 as reset leaves it: (kept, share nonzero, step, returns, charges)."""
        idle = [False] * self.carriers
        return idle, idle, [0] * self.carriers, [], []

    def select_cycle(self):
        return self.cycle % 2 == 0

    def deciding_select(self, cycle):
        """The select cycle that decides the update holding the terms of input cycle cycle."""
        return cycle + 2 if cycle % 2 == 0 else cycle + 3

    def landing(self, cycle):
        """The first cycle whose levels hold the terms of input cycle cycle."""
        return self.deciding_select(cycle) + 2

    def choose(self, backlog, share, steady):
        """The carrier that the pick register takes from the current levels, or None."""
        candidates = [c for c in range(self.carriers) if backlog[c]]
        if not candidates:
            return None
        weighted = [c for c in candidates if share[c]]
        if weighted:
            candidates = [c for c in weighted if steady[c] >= STEADY]
            if not candidates:
                return None
        elif self.share_zero_alone and len(candidates) > 1:
            return None
        rank = {c: index for index, c in enumerate(self.age)}
        return min(candidates, key=lambda c: (-self.level[c], share[c], rank[c]))

    def fresh(self, returns):
        """The returns whose epoch still matches; the others are counted and dropped."""
        kept = [event for event in returns if event[2] == self.epoch[event[0]]]
        self.returns_stale += len(returns) - len(kept)
        return kept

    def fold(self, earlier, later):
        """Stage 2 of an apply cycle: the steps of two input cycles, with a carrier kept and its
        share nonzero only where they are in both. A return of a carrier that the last select
        cleared passed its epoch compare before the clear and is dropped."""
        backlogged = [a and b for a, b in zip(earlier[0], later[0])]
        nonzero = [a and b for a, b in zip(earlier[1], later[1])]
        step = [a + b for a, b in zip(earlier[2], later[2])]
        returns = earlier[3] + later[3]
        charges = earlier[4] + later[4]
        passed = [event for event in returns if not self.cleared[event[0]]]
        self.returns_stale += len(returns) - len(passed)
        for carrier, amount, _ in passed:
            step[carrier] += amount
        return backlogged, nonzero, step, passed, charges

    def update(self):
        """(levels, kept bits, held bits, cleared carriers) that the select decides from the
        steps of stage 2."""
        carriers = range(self.carriers)
        if self.stage2 is None:
            return [0] * self.carriers, [False] * self.carriers, [False] * self.carriers, []
        backlogged, nonzero, step, returns, charges = self.stage2
        before = self.kept
        sums = {c: self.level[c] + step[c] for c in carriers if before[c]}

        staying = [c for c in carriers if before[c] and backlogged[c]]
        held = []
        if staying:
            held = [c for c in carriers if before[c] and not backlogged[c] and nonzero[c]
                    and all(sums[c] < sums[k] for k in staying)]
        continuing = staying + held
        level = [0] * self.carriers
        if continuing:
            floor = min(sums[c] for c in continuing)
            for c in continuing:
                level[c] = sums[c] - floor
                if level[c] > self.cap:
                    level[c] = self.cap
                    self.holds += 1

        joiners = [c for c in carriers if backlogged[c] and not before[c]]
        cleared = [c for c in carriers if before[c] and c not in continuing]
        kept = [c in continuing or c in joiners for c in carriers]
        for carrier, _, _ in returns:
            if carrier in continuing:
                self.returns_landed += 1
            else:
                self.returns_off += 1
        for charge, weighted in charges:
            if charge not in continuing:
                self.charges_dropped += 1
                self.charges_on_joiners += weighted and not before[charge]
        self.held_updates += len(held)
        self.leaves += len(cleared)
        self.joins += len(joiners)
        return level, kept, [c in held for c in carriers], cleared

    def step(self, backlog, share, gain=False, charge=None, returns=()):
        """One input cycle. returns holds (carrier, amount, epoch) per refund or skip that the
        unit receives."""
        backlogged = self.kept_set(backlog, share)
        nonzero = [share[c] != 0 for c in range(self.carriers)]

        # stage 1 terms
        step = [0] * self.carriers
        if gain:
            for c in range(self.carriers):
                step[c] += share[c]
        if charge is not None:
            step[charge] -= self.cost * self.charge_sum(backlog, share)
        stage1 = (backlogged, nonzero, step, self.fresh(list(returns)),
                  [] if charge is None else [(charge, share[charge] != 0)])

        # pick from the levels of this cycle
        steady = [self.steady[c] + 1 if backlogged[c] else 0 for c in range(self.carriers)]
        if any(self.charges) or charge is not None:
            pick = None
        else:
            pick = self.choose(backlog, share, steady)
        self.steady = steady

        # select or apply
        if self.select_cycle():
            level, kept, held, cleared = self.update()
            self.selected = (level, held, kept)
            self.cleared = [c in cleared for c in range(self.carriers)]
            for c in cleared:
                self.epoch[c] = (self.epoch[c] + 1) & self.epoch_mask
            self.stage2_held = self.stage1
        else:
            self.stage2 = self.fold(self.stage2_held, self.stage1)
            self.stage2_held = None
            self.level, self.held, self.kept = self.selected

        if charge is not None:
            self.age.remove(charge)
            self.age.append(charge)
        self.pick_valid, self.pick = pick is not None, pick or 0
        self.stage1 = stage1
        self.sum_before = self.share_sum(backlog, share)
        self.charges = [charge is not None] + self.charges[:3]
        self.cycle += 1

    def invariant_errors(self):
        """I1 on the level register: range, zero outside the kept set, lowest kept level zero.
        A held carrier above zero is only counted, because with two carriers held at once the
        one with the larger share gains on the other."""
        errors = []
        for c in range(self.carriers):
            if not self.kept[c] and self.level[c] != 0:
                errors.append(f"carrier {c} is not kept but holds {self.level[c]}")
            if not 0 <= self.level[c] <= self.cap:
                errors.append(f"carrier {c} holds {self.level[c]}, outside [0, {self.cap}]")
            if self.held[c] and self.level[c] != 0:
                self.held_above_zero += 1
        kept = [self.level[c] for c in range(self.carriers) if self.kept[c]]
        if kept and min(kept) != 0:
            errors.append(f"lowest kept level is {min(kept)}")
        return errors


class ServiceHistory:
    """Backlog, shares and issue cycles per cycle and the admissions, for the per-carrier share
    window.

    A carrier with a nonzero share that is backlogged in every cycle from the first to the last
    admission of a window, with every share unchanged over that span, must receive at least its
    share over the sum of all nonzero shares of the cycles issued from the first admission up to
    the last, less one subband. Its own product passes that are charged and not yet issued or
    returned at the last admission are allowed on top. On the exact path the window counts
    admissions, one unit each, and has no allowance.

    general_windows holds the same windows to the general window of the rule instead
    (model.sharing.window_floor), with all of the carrier's own owed cycles and, on the exact
    path, the subbands in chol at the last admission.
    """

    def __init__(self, carriers, counted="issued"):
        self.carriers = carriers
        self.counted = counted
        self.backlog = []
        self.share = []
        self.issued = [[0] for _ in range(carriers)]  # issue cycles per carrier before a cycle
        self.admissions = []  # (carrier, cycle, allowance per carrier, owed per carrier, in flight)

    def record(self, backlog, share, issued=None):
        self.backlog.append(tuple(bool(b) for b in backlog))
        self.share.append(tuple(share))
        for c in range(self.carriers):
            self.issued[c].append(self.issued[c][-1] + (issued == c))

    def admit(self, carrier, allowance=None, owed=None, in_flight=0):
        self.admissions.append((carrier, len(self.backlog) - 1,
                                allowance or [0] * self.carriers, owed or [0] * self.carriers,
                                in_flight))

    def _spans(self):
        """Last cycle at or before each cycle with the carrier out of the backlog, and with a
        share change."""
        out = [[-1] * len(self.backlog) for _ in range(self.carriers)]
        changed = [0] * len(self.share)
        last_out = [-1] * self.carriers
        last_change = 0
        for cycle, (backlog, share) in enumerate(zip(self.backlog, self.share)):
            if cycle and share != self.share[cycle - 1]:
                last_change = cycle
            changed[cycle] = last_change
            for c in range(self.carriers):
                if not backlog[c]:
                    last_out[c] = cycle
                out[c][cycle] = last_out[c]
        return out, changed

    def _held_windows(self):
        """Every window of WINDOW admissions with unchanged shares, and each carrier with a
        nonzero share kept through it: (start, run, carrier, shares, share sum, own count,
        count of all carriers), counted in issue cycles or in admissions."""
        out, changed = self._spans()
        for start in range(len(self.admissions) - WINDOW + 1):
            run = self.admissions[start:start + WINDOW]
            first, last = run[0][1], run[-1][1]
            if changed[last] > first:
                continue
            share = self.share[first]
            weight = sum(s for s in share if s)
            if self.counted == "issued":
                got = [self.issued[c][last] - self.issued[c][first] for c in range(self.carriers)]
            else:
                got = [sum(1 for admission in run if admission[0] == c)
                       for c in range(self.carriers)]
            for c in range(self.carriers):
                if share[c] and out[c][last] < first:
                    yield start, run, c, share, weight, got[c], sum(got)

    def _check_windows(self, floor_of):
        """(misses, windows checked per carrier, smallest margin per carrier) against the floor
        that floor_of gives for (run, carrier, share, share sum, count of all carriers)."""
        misses = []
        checked = [0] * self.carriers
        margins = {}
        for start, run, c, share, weight, got, total in self._held_windows():
            floor = floor_of(run, c, share[c], weight, total)
            checked[c] += 1
            margins[c] = min(margins.get(c, got - floor), got - floor)
            if got < floor:
                misses.append(f"admissions {start} to {start + WINDOW - 1} (cycles {run[0][1]} "
                              f"to {run[-1][1]}): carrier {c} at shares {share} received {got} of "
                              f"{total}, floor {floor:.2f}")
        return misses, checked, margins

    def windows(self, one_subband):
        """Windows against the rule of one subband and, on the array, the carrier's own product
        passes still owed at the last admission."""
        issued = self.counted == "issued"
        return self._check_windows(
            lambda run, c, share, weight, total:
            share * total / weight - one_subband - (run[-1][2][c] if issued else 0))

    def general_windows(self, cost):
        """Windows against the general window, in cycles on the array and in admissions on the
        exact path."""
        if self.counted == "issued":
            return self._check_windows(
                lambda run, c, share, weight, total:
                window_floor(share, weight, total, cost, run[-1][3][c]))
        return self._check_windows(
            lambda run, c, share, weight, total:
            window_floor(share, weight, WINDOW, 1, 0, run[-1][4]))


# GENERAL WINDOW OVER RANDOM SETTINGS
# Carriers, shares, costs and backlog patterns are drawn at random and run on a model of the
# work in flight, and every window of every held carrier is checked against the general
# window. Array: the oldest ready pass issues, passes after Gram wait for the path decision,
# the next admission waits for the Gram pass before it and a free context, and a subband with
# only its product pass left can go singular and return it. Exact path: chol holds two
# subbands, each for a random time, and counts one completion a cycle as the gain. A subband in
# flight there is one in chol, finished and not yet counted, or counted too late for the pick.

class ArrayWork:
    def __init__(self, rng, carriers, gram, step, product, contexts, singular):
        self.rng = rng
        self.carriers = carriers
        self.gram = gram
        self.product = product
        self.cost = gram + 3 * step + product
        self.contexts = contexts
        self.singular = singular
        self.items = []  # [cycles left, cycle the passes after Gram are ready, carrier, sum, epoch]
        self.charged_last = False

    def owed(self):
        owed = [0] * self.carriers
        for item in self.items:
            owed[item[2]] += item[0]
        return owed

    def in_flight(self):
        return 0

    def cycle(self, ref, cycle, ready, pick, backlog, share):
        gram_done = not self.items or self.items[-1][0] <= self.cost - self.gram
        charge = (ready and not self.charged_last and gram_done
                  and len(self.items) < self.contexts)
        returns = []
        for item in self.items:
            if item[0] == self.product and item[1] >= 0 and self.rng.random() < self.singular:
                item[0] = 0
                if item[4] == ref.epoch[item[2]]:
                    returns.append((item[2], self.product * item[3], item[4]))
                break
        issued = None
        waiting = [item for item in self.items
                   if item[0] > 0 and (item[0] > self.cost - self.gram or cycle >= item[1])]
        if waiting:
            item = waiting[0]
            item[0] -= 1
            issued = item[2]
            if item[0] == self.cost - self.gram:
                item[1] = cycle + self.rng.randint(0, 2 * self.gram)
        self.items = [item for item in self.items if item[0] > 0]
        if charge:
            self.items.append([self.cost, -1, pick, ref.charge_sum(backlog, share),
                               ref.epoch[pick]])
        self.charged_last = charge
        return issued is not None, charge, returns, issued


class ExactWork:
    def __init__(self, rng, carriers, chol):
        self.rng = rng
        self.carriers = carriers
        self.chol = chol
        self.cost = 1
        self.slots = []  # [cycles left, carrier]
        self.done = []  # carriers of finished subbands not yet counted
        self.counted = []  # cycles of the last gains, which the picks do not see yet
        self.now = 0
        self.charged_last = False

    def owed(self):
        owed = [0] * self.carriers
        for _, carrier in self.slots:
            owed[carrier] += 1
        for carrier in self.done:
            owed[carrier] += 1
        return owed

    def in_flight(self):
        unseen = sum(1 for cycle in self.counted if cycle > self.now - PICK_LAG)
        return len(self.slots) + len(self.done) + unseen

    def cycle(self, ref, cycle, ready, pick, backlog, share):
        self.now = cycle
        for slot in self.slots:
            slot[0] -= 1
        self.done += [carrier for left, carrier in self.slots if left == 0]
        self.slots = [slot for slot in self.slots if slot[0] > 0]
        issued = self.done.pop(0) if self.done else None
        if issued is not None:
            self.counted = [c for c in self.counted if c > cycle - PICK_LAG] + [cycle]
        charge = ready and not self.charged_last and len(self.slots) < 2
        if charge:
            self.slots.append([self.rng.randint(*self.chol), pick])
        self.charged_last = charge
        return issued is not None, charge, [], issued


class BacklogPlan:
    """The checked carrier is backlogged from the start or joins in the cycle of another
    carrier's admission. The others leave at random or right after their own admission, and
    come back at random, at an admission or a few cycles later. With no carrier backlogged,
    one waiting for an admission comes back at once."""

    def __init__(self, rng, carriers, checked, join, leave_rate, after_own, back):
        self.rng = rng
        self.carriers = carriers
        self.checked = checked
        self.join = join
        self.leave_rate = leave_rate
        self.after_own = after_own
        self.back = back
        self.left = {}

    def apply(self, cycle, backlog, admitted):
        rng = self.rng
        for c in range(self.carriers):
            idle = not any(backlog)
            if c == self.checked:
                if self.join is None or ((admitted is not None or idle) and cycle >= self.join):
                    backlog[c] = 1
                continue
            if cycle < 3:
                backlog[c] = 1
            elif backlog[c]:
                if ((admitted == c and rng.random() < self.after_own)
                        or rng.random() < self.leave_rate):
                    backlog[c] = 0
                    self.left[c] = cycle
            elif self.back == "admission":
                backlog[c] = int((admitted is not None or idle) and rng.random() < 0.7)
            else:
                backlog[c] = int(cycle - self.left.get(c, 0) > rng.randint(1, 6))


def general_run(seed, budget, carriers, shares, plan_options, work_options, admissions=100):
    """One run of the model: (history, reference, cost)."""
    rng = random.Random(seed)
    if budget == "array":
        work = ArrayWork(rng, carriers, **work_options)
        history = ServiceHistory(carriers, "issued")
    else:
        work = ExactWork(rng, carriers, **work_options)
        history = ServiceHistory(carriers, "admissions")
    contexts = work_options.get("contexts", 2 * carriers)
    ref = AdmissionReference(carriers, work.cost, contexts)
    plan = BacklogPlan(rng, carriers, **plan_options)
    backlog = [0] * carriers
    admitted = None
    cycle = 0
    slowest = work.cost if budget == "array" else work_options["chol"][1]
    while len(history.admissions) < admissions and cycle < 200 * admissions * slowest:
        cycle += 1
        plan.apply(cycle, backlog, admitted)
        ready = ref.pick_valid and bool(backlog[ref.pick])
        pick = ref.pick
        gain, charge, returns, issued = work.cycle(ref, cycle, ready, pick, backlog, shares)
        history.record(backlog, shares, issued)
        admitted = pick if charge else None
        if charge:
            history.admit(pick, owed=work.owed(), in_flight=work.in_flight())
        ref.step(list(backlog), list(shares), gain, admitted, returns)
    return history, ref, work.cost


def random_setting(rng, carriers=None):
    """(budget, carriers, shares, plan options, work options) drawn at random."""
    budget = rng.choice(["array", "exact"])
    carriers = carriers or rng.choice([2, 3, 4])
    shares = [rng.choice([1, 2, 3, 5, 20, 40, 80, 128, 255, rng.randint(1, 255)])
              for _ in range(carriers)]
    checked = rng.randrange(carriers)
    plan = {"checked": checked, "join": rng.choice([None, rng.randint(1, 60)]),
            "leave_rate": rng.choice([0.0, 0.0, 0.001, 0.01, 0.05]),
            "after_own": rng.choice([0.0, 0.0, 0.5]), "back": rng.choice(["admission", "soon"])}
    if budget == "array":
        work = {"gram": rng.choice([1, 2, 4, 8, 72]), "step": rng.choice([1, 2, 4, 32]),
                "product": rng.choice([1, 2, 4, 128]), "contexts": rng.choice([2, 4, 8, 16]),
                "singular": rng.choice([0.0, 0.0, 0.01, 0.2])}
    else:
        low = rng.choice([1, 5, 20, 200])
        work = {"chol": (low, low * rng.choice([1, 2, 3]))}
    return budget, carriers, shares, plan, work


def general_sweep(seed, runs):
    """(misses, windows checked, smallest margin in subbands, runs with a window checked)."""
    rng = random.Random(seed)
    misses = []
    windows = 0
    smallest = None
    used = 0
    for _ in range(runs):
        budget, carriers, shares, plan, work = random_setting(rng)
        history, _, cost = general_run(rng.randrange(1 << 30), budget, carriers, shares, plan,
                                       work)
        found, checked, margins = history.general_windows(cost)
        setting = f"{budget} shares {shares} plan {plan} work {work}"
        misses += [f"{setting}: {miss}" for miss in found]
        windows += sum(checked)
        used += any(checked)
        for margin in margins.values():
            unit = margin / (cost if budget == "array" else 1)
            smallest = unit if smallest is None else min(smallest, unit)
    return misses, windows, smallest, used


# STANDALONE CHECK OF THE REFERENCE
# A plain Python model of the harness around the unit: entries owe the cycles of one subband,
# gains issue them oldest first, the path decision refunds 1 to 3 steps, singular subbands
# return their product passes, and a return is passed on only while the entry's current bit is
# set, which the first clear of its carrier drops.

def soak(seed, carriers, in_flight, gram, step_cycles, product, cycles, shares_held, games=False,
         toggle=0.002):
    rng = random.Random(seed)
    cost = gram + 3 * step_cycles + product
    ref = AdmissionReference(carriers, cost, in_flight)
    share = [rng.choice([1, 7, 64, 128, 200, 255]) for _ in range(carriers)]
    backlog = [1] * carriers
    entries = []  # dicts: carrier, sum, epoch, owed, gram, decided
    errors = []
    charged_ago = 9
    top = 0
    for cycle in range(cycles):
        # stimulus
        for c in range(carriers):
            if rng.random() < toggle:
                backlog[c] ^= 1
        if not shares_held and rng.random() < 0.01:
            share[rng.randrange(carriers)] = rng.choice([0, 1, 7, 64, 255])
        if games:
            share = [255] + [1] * (carriers - 1)
            backlog = [1] * carriers

        # returns and issue
        returns = []
        for entry in entries:
            if not entry["decided"] and entry["gram"] == 0 and rng.random() < 0.3:
                steps = rng.randint(1, 3)
                entry["decided"] = True
                entry["owed"] -= steps * step_cycles
                if entry["current"]:
                    returns.append((entry["carrier"], steps * step_cycles * entry["sum"],
                                    entry["epoch"]))
                break
        for entry in entries:
            if (entry["decided"] and entry["owed"] == product and not entry.get("returned")
                    and rng.random() < 0.05):
                entry["returned"] = True
                entry["owed"] -= product
                if entry["current"]:
                    returns.append((entry["carrier"], product * entry["sum"], entry["epoch"]))
                break
        gain = False
        if rng.random() < 0.9:
            for entry in entries:
                if entry["owed"] and (entry["gram"] or entry["decided"]):
                    entry["owed"] -= 1
                    entry["gram"] = max(0, entry["gram"] - 1)
                    gain = True
                    break
        entries = [entry for entry in entries if entry["owed"] > 0]

        # admission
        charge = None
        gram_busy = any(entry["gram"] for entry in entries)
        if (ref.pick_valid and backlog[ref.pick] and charged_ago > 0
                and len(entries) < in_flight and not gram_busy and rng.random() < 0.5):
            charge = ref.pick
            if games:
                share = [1] * carriers
            entries.append({"carrier": charge, "sum": ref.charge_sum(backlog, share),
                            "epoch": ref.epoch[charge], "owed": cost, "gram": gram,
                            "decided": False, "current": True})
        charged_ago = 0 if charge is not None else charged_ago + 1

        epoch = list(ref.epoch)
        ref.step(list(backlog), list(share), gain, charge, returns)
        for entry in entries:
            if ref.epoch[entry["carrier"]] != epoch[entry["carrier"]]:
                entry["current"] = False
        top = max(top, max(ref.level))
        for error in ref.invariant_errors():
            errors.append(f"cycle {cycle}: {error}")
        if ref.charges_on_joiners:
            errors.append(f"cycle {cycle}: a charge landed on a carrier that was not kept")
        if shares_held and max(ref.level) > ref.bound:
            errors.append(f"cycle {cycle}: level {max(ref.level)} above the bound {ref.bound}")
        if len(errors) > 20:
            break
    return ref, errors, top


def main():
    builds = {"small": (2, 8, 72, 32, 128), "large": (4, 16, 136, 64, 256)}
    runs = ((1, True, False, 0.002), (2, False, False, 0.002), (3, True, False, 0.02),
            (4, False, True, 0.0))
    failed = False
    for name, (carriers, in_flight, gram, step_cycles, product) in builds.items():
        for seed, held, games, toggle in runs:
            ref, errors, top = soak(seed, carriers, in_flight, gram, step_cycles, product,
                                    400_000 if games else 200_000, held, games, toggle)
            print(f"{name} seed {seed} shares {'held' if held else 'free'}"
                  f"{' with games' if games else ''}: joins {ref.joins} leaves {ref.leaves} "
                  f"held {ref.held_updates} ({ref.held_above_zero} above 0) returns landed {ref.returns_landed} stale "
                  f"{ref.returns_stale} off {ref.returns_off} CAP holds {ref.holds} top level "
                  f"{top} bound {ref.bound} cap {ref.cap} errors {len(errors)}")
            for error in errors[:5]:
                print("  " + error)
            if errors or (held and ref.holds) or (games and not ref.holds):
                failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
