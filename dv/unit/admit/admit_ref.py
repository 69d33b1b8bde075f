import random
import sys

WINDOW = 32  # admissions per service window


def level_bound(carriers, in_flight, cost, share_max=255):
    return carriers * carriers * (in_flight + 2) * cost * share_max


def level_cap(carriers, in_flight, cost, share_max=255):
    """The bound rounded up to a power of two less one."""
    return (1 << level_bound(carriers, in_flight, cost, share_max).bit_length()) - 1


class AdmissionReference:
    """Levels, kept bits, epochs and the registered pick of one admission unit.

    Terms of input cycle t are registered with the kept set of t at t+1, the steps at t+2, and
    the update shows in the level register from t+3. The pick register is loaded at t+1 from
    the levels and the backlog and shares of cycle t, and holds no pick in the three cycles
    after a charge.
    """

    def __init__(self, carriers, cost, in_flight, epoch_bits=4, share_max=255,
                 share_zero_alone=True, sum_of_cycle_before=False):
        self.carriers = carriers
        self.cost = cost
        self.cap = level_cap(carriers, in_flight, cost, share_max)
        self.bound = level_bound(carriers, in_flight, cost, share_max)
        self.epoch_mask = (1 << epoch_bits) - 1
        self.share_zero_alone = share_zero_alone
        self.sum_of_cycle_before = sum_of_cycle_before
        self.sum_before = 0

        self.level = [0] * carriers
        self.kept = [False] * carriers
        self.epoch = [0] * carriers
        self.age = list(range(carriers))  # oldest first
        self.pick_valid = False
        self.pick = 0
        self.stage1 = None  # (kept, kept before, step) of the last input cycle
        self.stage2 = None
        self.kept_input = [False] * carriers
        self.charges = [False] * 3  # charge in the last three input cycles, newest first

        # counts for the tests to show what a run exercised
        self.returns_landed = 0
        self.returns_stale = 0  # epoch no longer matches
        self.returns_off = 0  # epoch matches but the term meets a leaver or joiner
        self.charges_dropped = 0
        self.holds = 0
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

    def choose(self, backlog, share):
        """The carrier that the pick register takes from the current levels, or None."""
        candidates = [c for c in range(self.carriers) if backlog[c]]
        if not candidates:
            return None
        weighted = [c for c in candidates if share[c]]
        if weighted:
            candidates = weighted
        elif self.share_zero_alone and len(candidates) > 1:
            return None
        rank = {c: index for index, c in enumerate(self.age)}
        return min(candidates, key=lambda c: (-self.level[c], share[c], rank[c]))

    def update(self):
        if self.stage2 is None:
            return [0] * self.carriers, [False] * self.carriers
        kept, before, step = self.stage2
        continuing = [c for c in range(self.carriers) if kept[c] and before[c]]
        level = [0] * self.carriers
        if continuing:
            sums = {c: self.level[c] + step[c] for c in continuing}
            floor = min(sums.values())
            for c in continuing:
                level[c] = sums[c] - floor
                if level[c] > self.cap:
                    level[c] = self.cap
                    self.holds += 1
        return level, list(kept)

    def step(self, backlog, share, gain=False, charge=None, returns=()):
        """One input cycle. returns holds (carrier, amount, epoch) per refund or skip."""
        kept = self.kept_set(backlog, share)
        before = self.kept_input
        continuing = [kept[c] and before[c] for c in range(self.carriers)]

        # terms
        step = [0] * self.carriers
        if gain:
            for c in range(self.carriers):
                step[c] += share[c]
        if charge is not None:
            step[charge] -= self.cost * self.charge_sum(backlog, share)
            if not continuing[charge]:
                self.charges_dropped += 1
        for carrier, amount, epoch in returns:
            if epoch != self.epoch[carrier]:
                self.returns_stale += 1
                continue
            step[carrier] += amount
            if continuing[carrier]:
                self.returns_landed += 1
            else:
                self.returns_off += 1

        # registers
        level, kept_q = self.update()
        if any(self.charges[:2]) or charge is not None:
            pick = None
        else:
            pick = self.choose(backlog, share)
        for c in range(self.carriers):
            if before[c] and not kept[c]:
                self.epoch[c] = (self.epoch[c] + 1) & self.epoch_mask
                self.leaves += 1
            if kept[c] and not before[c]:
                self.joins += 1
        if charge is not None:
            self.age.remove(charge)
            self.age.append(charge)

        self.level, self.kept = level, kept_q
        self.pick_valid, self.pick = pick is not None, pick or 0
        self.stage2 = self.stage1
        self.stage1 = (kept, before, step)
        self.kept_input = kept
        self.sum_before = self.share_sum(backlog, share)
        self.charges = [charge is not None] + self.charges[:2]

    def invariant_errors(self):
        """I1 on the level register: range, zero outside the kept set, lowest kept level zero."""
        errors = []
        for c in range(self.carriers):
            if not self.kept[c] and self.level[c] != 0:
                errors.append(f"carrier {c} is not kept but holds {self.level[c]}")
            if not 0 <= self.level[c] <= self.cap:
                errors.append(f"carrier {c} holds {self.level[c]}, outside [0, {self.cap}]")
        kept = [self.level[c] for c in range(self.carriers) if self.kept[c]]
        if kept and min(kept) != 0:
            errors.append(f"lowest kept level is {min(kept)}")
        return errors


class ServiceHistory:
    """Backlog and shares per cycle and the admissions, for the per-carrier share window.

    A carrier with a nonzero share that is backlogged in every cycle from the first to the last
    admission of a window, with every share unchanged over that span, must receive at least its
    share over the sum of all nonzero shares of the window's issue cycles, less one subband.
    The issue cycles of an admission are those its subband issues in the end.
    """

    def __init__(self, carriers):
        self.carriers = carriers
        self.backlog = []
        self.share = []
        self.admissions = []  # [carrier, cycle, issue cycles, skipped cycles]

    def record(self, backlog, share):
        self.backlog.append(tuple(bool(b) for b in backlog))
        self.share.append(tuple(share))

    def admit(self, carrier, cycles):
        self.admissions.append([carrier, len(self.backlog) - 1, cycles, 0])
        return len(self.admissions) - 1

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

    def windows(self, one_subband):
        """(misses, windows checked per carrier, smallest margin per carrier). A carrier's own
        skipped passes in the window are allowed on top."""
        out, changed = self._spans()
        misses = []
        checked = [0] * self.carriers
        margins = {}
        for start in range(len(self.admissions) - WINDOW + 1):
            run = self.admissions[start:start + WINDOW]
            first, last = run[0][1], run[-1][1]
            if changed[last] > first:
                continue
            share = self.share[first]
            weight = sum(s for s in share if s)
            total = sum(admission[2] for admission in run)
            for c in range(self.carriers):
                if not share[c] or out[c][last] >= first:
                    continue
                received = sum(admission[2] for admission in run if admission[0] == c)
                extra = sum(admission[3] for admission in run if admission[0] == c)
                checked[c] += 1
                margin = received + one_subband + extra - share[c] * total / weight
                margins[c] = min(margins.get(c, margin), margin)
                if (received + one_subband + extra) * weight < share[c] * total:
                    misses.append(f"admissions {start} to {start + WINDOW - 1}: carrier {c} "
                                  f"received {received} of {total} cycles, floor "
                                  f"{share[c] * total / weight - one_subband - extra:.1f}")
        return misses, checked, margins


# STANDALONE CHECK OF THE REFERENCE
# A plain Python model of the harness around the unit: entries owe the cycles of one subband,
# gains issue them oldest first, the path decision refunds 1 to 3 steps, singular and aborted
# subbands return their passes, and clears that would bring an epoch round are put off.

def soak(seed, carriers, in_flight, gram, step_cycles, product, cycles, shares_held, games=False):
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
            if rng.random() < 0.002:
                backlog[c] ^= 1
        if not shares_held and rng.random() < 0.01:
            share[rng.randrange(carriers)] = rng.choice([0, 1, 7, 64, 255])
        if games:
            share = [255] + [1] * (carriers - 1)
            backlog = [1] * carriers

        # put off a clear that would bring an epoch round to a charge in flight
        for entry in entries:
            c = entry["carrier"]
            leaving = ref.kept_input[c] and not (backlog[c] and share[c])
            if leaving and (ref.epoch[c] + 1) & ref.epoch_mask == entry["epoch"]:
                backlog[c] = 1
                share[c] = share[c] or 1

        # returns and issue
        returns = []
        for entry in entries:
            if not entry["decided"] and entry["gram"] == 0 and rng.random() < 0.3:
                steps = rng.randint(1, 3)
                entry["decided"] = True
                entry["owed"] -= steps * step_cycles
                returns.append((entry["carrier"], steps * step_cycles * entry["sum"],
                                entry["epoch"]))
                break
        for entry in entries:
            if (entry["decided"] and entry["owed"] == product and not entry.get("returned")
                    and rng.random() < 0.05):
                entry["returned"] = True
                entry["owed"] -= product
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
                            "decided": False})
        charged_ago = 0 if charge is not None else charged_ago + 1

        ref.step(list(backlog), list(share), gain, charge, returns)
        top = max(top, max(ref.level))
        for error in ref.invariant_errors():
            errors.append(f"cycle {cycle}: {error}")
        if shares_held and max(ref.level) > ref.bound:
            errors.append(f"cycle {cycle}: level {max(ref.level)} above the bound {ref.bound}")
        if len(errors) > 20:
            break
    return ref, errors, top


def main():
    builds = {"small": (2, 8, 72, 32, 128), "large": (4, 16, 136, 64, 256)}
    failed = False
    for name, (carriers, in_flight, gram, step_cycles, product) in builds.items():
        for seed, held, games in ((1, True, False), (2, False, False), (3, True, False),
                                  (4, False, True)):
            ref, errors, top = soak(seed, carriers, in_flight, gram, step_cycles, product,
                               400_000 if games else 200_000, held, games)
            print(f"{name} seed {seed} shares {'held' if held else 'free'}"
                  f"{' with games' if games else ''}: joins {ref.joins} leaves {ref.leaves} "
                  f"returns landed {ref.returns_landed} stale {ref.returns_stale} "
                  f"off {ref.returns_off} holds {ref.holds} top level {top} cap {ref.cap} "
                  f"errors {len(errors)}")
            for error in errors[:5]:
                print("  " + error)
            if errors or (held and ref.holds) or (games and not ref.holds):
                failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
