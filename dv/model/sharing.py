import math
from dataclasses import dataclass, field

WINDOW_SUBBANDS = 32


def subband_cycles(build):
    """Issue cycles of a four-term subband: Gram, three full series steps and the product.

    The diagonal first step does not take the array, so it is left out.
    """
    m, k = build.antennas, build.layers
    return math.ceil((m * k * (k + 1) // 2 + 3 * k ** 3 + m * k * k) / build.lanes)


def share_floor(shares, carrier, total, one_subband):
    """Issue cycles a held carrier must at least receive out of total.

    The sum runs over the nonzero shares of every carrier, backlogged or not.
    """
    weight = sum(share for share in shares.values() if share)
    return shares[carrier] * total / weight - one_subband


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


def check_windows(admissions, shares, one_subband, size=WINDOW_SUBBANDS, at_admission=False):
    """Holds every carrier that stays backlogged over size consecutive admissions to its share.

    A carrier is held in a window when its share is nonzero and it is
    backlogged in every cycle from the first admission to the last, and only
    where no share changed over the window. The other carriers are free. Its
    floor is its share over the sum of every carrier's nonzero share, of the
    service given between the first and the last admission, less one subband.
    With at_admission, backlog is only taken at the admissions, which also
    holds a carrier whose backlog empties between picks.

    The rule's allowance for a carrier's own product passes that singular
    subbands return late is not given, so the check is stricter than the rule
    where a held carrier's subbands go singular.
    """
    report = WindowReport()
    for start in range(len(admissions) - size + 1):
        run = admissions[start:start + size]
        first, last = run[0], run[-1]
        if first.epoch != last.epoch or first.epoch % 2:
            report.unsettled += 1
            continue
        in_force = first.shares if first.shares is not None else shares
        if at_admission:
            kept = frozenset.intersection(*(item.backlogged for item in run))
        else:
            kept = first.backlogged & frozenset.intersection(*(item.steady for item in run[1:]))
        kept = frozenset(c for c in kept if in_force.get(c, 0))
        if not kept:
            report.skipped += 1
            continue
        received = {c: last.issued[c] - first.issued[c] for c in range(len(first.issued))}
        total = sum(received.values())
        floors = {c: share_floor(in_force, c, total, one_subband) for c in kept}
        report.checked.append(Window(first=first.cycle, last=last.cycle, held=kept, total=total,
                                     received=received, floors=floors, shares=dict(in_force)))
    return report
