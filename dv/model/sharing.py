import math
from dataclasses import dataclass, field

WINDOW_SUBBANDS = 32
CONTEXTS_PER_CARRIER = 4


def subband_cycles(build):
    """Issue cycles of a four-term subband: Gram, three full series steps and the product.

    The diagonal first step does not take the array, so it is left out.
    """
    m, k = build.antennas, build.layers
    return math.ceil((m * k * (k + 1) // 2 + 3 * k ** 3 + m * k * k) / build.lanes)


def product_pass_cycles(build):
    return math.ceil(build.antennas * build.layers ** 2 / build.lanes)


def owed_product_cycles(build):
    """Product passes a carrier can owe at once, one for each of its contexts."""
    return CONTEXTS_PER_CARRIER * product_pass_cycles(build)


# GENERAL WINDOW
# A held carrier with fraction w = s/S of the shares receives at least w x counted less
# (2 - w) x cost, its own cycles owed at the last admission and w x the subbands in chol.
# counted is the issue cycles of the window on the array and its 32 admissions on the
# exact path, where cost is 1 and the subbands in chol stand in for the gains still to come.

def window_allowance(share, share_sum, cost, owed=0, in_flight=0):
    fraction = share / share_sum
    return (2 - fraction) * cost + owed + fraction * in_flight


def window_floor(share, share_sum, counted, cost, owed=0, in_flight=0):
    return share * counted / share_sum - window_allowance(share, share_sum, cost, owed, in_flight)


@dataclass
class LateReturn:
    """The product pass of a singular subband, charged at its admission and returned later."""
    admission: int                # index of the subband's admission
    cycle: int                    # cycle by which the pass was returned
    carrier: int


@dataclass
class Admission:
    """One subband admitted to a shared resource, with the counts up to its cycle."""
    cycle: int
    carrier: int
    issued: tuple                 # service per carrier since the start, up to this admission
    backlogged: frozenset         # carriers backlogged when the admission was made
    steady: frozenset = None      # carriers backlogged in every cycle since the previous admission
    shares: dict = None           # shares in force, where they can change during the run
    epoch: int = 0                # odd while a write that changes a share is in flight
    settings: tuple = ()          # every share setting in force since the previous admission


@dataclass
class Window:
    first: int
    last: int
    held: frozenset               # carriers held to the rule in this window
    total: int
    received: dict
    floors: dict
    shares: dict

    def margins(self):
        return {c: self.received[c] - self.floors[c] for c in self.held}


@dataclass
class WindowReport:
    checked: list = field(default_factory=list)
    skipped: int = 0              # windows in which no carrier is held
    unsettled: int = 0            # windows over which a share changed

    def misses(self):
        return [(window, c, margin) for window in self.checked
                for c, margin in window.margins().items() if margin < 0]

    def held(self):
        counts = {}
        for window in self.checked:
            for c in window.held:
                counts[c] = counts.get(c, 0) + 1
        return counts

    def worst_margins(self):
        worst = {}
        for window in self.checked:
            for c, margin in window.margins().items():
                worst[c] = min(worst.get(c, math.inf), margin)
        return worst


def least_fraction(settings, carrier):
    """The smallest s/S of a carrier over several share settings, 0 where any gives it no share."""
    fractions = [setting.get(carrier, 0) / max(1, sum(share for share in setting.values() if share))
                 for setting in settings]
    return min(fractions, default=0)


def late_allowance(late, carrier, start, end, first_cycle, pass_cycles):
    """Product passes of a carrier's own singular subbands that can still be owed in a window."""
    owed = sum(1 for item in late if item.carrier == carrier and item.admission <= end and item.cycle > first_cycle)
    return min(owed, CONTEXTS_PER_CARRIER) * pass_cycles


def check_windows(admissions, shares, one_subband, size=WINDOW_SUBBANDS, at_admission=False,
                  across_changes=False, late=(), pass_cycles=0, allowance=None):
    """Holds every carrier that stays backlogged over size consecutive admissions to its share.

    A carrier is held in a window when its share is nonzero and it is
    backlogged in every cycle from the first admission to the last, and only
    where no share changed over the window. The other carriers are free. Its
    floor is its share over the sum of every carrier's nonzero share, of the
    service given between the first and the last admission, less one subband.
    With at_admission, backlog is only taken at the admissions, which also
    holds a carrier whose backlog empties between picks.

    With across_changes a window over which the shares change is held as
    well, each carrier to the smallest s/S of every setting in force over it.
    The specification states no rule for such a window, so this is a check
    the testbench derives and says so where it is used.

    A held carrier's floor is lowered by its own singular subbands' product
    passes (late) that were charged by the last admission and returned after
    the first, at most one per context, which is the rule's allowance for singular subbands.
    Passes owed by subbands waiting in chol, which the rule also allows, are not allowed here.
    """
    report = WindowReport()
    for start in range(len(admissions) - size + 1):
        run = admissions[start:start + size]
        first, last = run[0], run[-1]
        in_force = first.shares if first.shares is not None else shares
        settings = [in_force] + [setting for item in run[1:] for setting in item.settings]
        if first.epoch != last.epoch or first.epoch % 2:
            report.unsettled += 1
            if not across_changes:
                continue
        if at_admission:
            kept = frozenset.intersection(*(item.backlogged for item in run))
        else:
            kept = first.backlogged & frozenset.intersection(*(item.steady for item in run[1:]))
        kept = frozenset(c for c in kept if least_fraction(settings, c))
        if not kept:
            report.skipped += 1
            continue
        received = {c: last.issued[c] - first.issued[c] for c in range(len(first.issued))}
        total = sum(received.values())
        if allowance is None:
            extra = {c: late_allowance(late, c, start, start + size - 1, first.cycle, pass_cycles) for c in kept}
        else:
            extra = {c: allowance for c in kept}
        floors = {c: least_fraction(settings, c) * total - one_subband - extra[c] for c in kept}
        report.checked.append(Window(first=first.cycle, last=last.cycle, held=kept, total=total,
                                     received=received, floors=floors, shares=dict(in_force)))
    return report
