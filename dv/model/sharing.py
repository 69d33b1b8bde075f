import math
from dataclasses import dataclass, field

WINDOW_SUBBANDS = 32


def subband_cycles(build):
    """Issue cycles of the costliest subband: Gram, three series steps after the diagonal one, product."""
    return math.ceil(build.macs_per_subband(4, diagonal_first_step=True) / build.lanes)


def share_floors(shares, backlogged, total, one_subband):
    """Issue cycles each backlogged carrier must at least receive out of total.

    A carrier of share 0 is owed nothing while another carrier is backlogged.
    """
    weight = sum(shares[c] for c in backlogged)
    if weight == 0:
        return {c: 0.0 for c in backlogged}
    return {c: shares[c] * total / weight - one_subband for c in backlogged}


@dataclass
class Admission:
    """One subband admitted to a shared resource, with the counts up to its cycle."""
    cycle: int
    carrier: int
    issued: tuple                 # service per carrier since the start, up to this admission
    backlogged: frozenset         # carriers backlogged when the admission was made
    steady: frozenset = None      # carriers backlogged in every cycle since the previous admission
    touched: frozenset = None     # carriers backlogged in some cycle since the previous admission


@dataclass
class Window:
    first: int
    last: int
    backlogged: frozenset
    total: int
    received: dict
    floors: dict

    def margins(self):
        return {c: self.received[c] - self.floors[c] for c in self.backlogged}


@dataclass
class WindowReport:
    checked: list = field(default_factory=list)
    skipped: int = 0

    def misses(self):
        return [(window, c, margin) for window in self.checked
                for c, margin in window.margins().items() if margin < 0]

    def worst_margins(self):
        worst = {}
        for window in self.checked:
            for c, margin in window.margins().items():
                worst[c] = min(worst.get(c, math.inf), margin)
        return worst


def check_windows(admissions, shares, one_subband, size=WINDOW_SUBBANDS, at_admission=False):
    """Every run of size consecutive admissions during which one set of carriers stays backlogged.

    A carrier stays backlogged when it is backlogged in every cycle from the
    window's first admission to its last. With at_admission, backlog is only
    taken at the admissions, where the picks are made, which holds a carrier
    whose backlog empties between picks to its share as well. A window's
    service is what each carrier received between its first and its last
    admission. A window in which the set changes is not held to the rule.
    """
    report = WindowReport()
    for start in range(len(admissions) - size + 1):
        run = admissions[start:start + size]
        if at_admission:
            steady = frozenset.intersection(*(item.backlogged for item in run))
            touched = frozenset.union(*(item.backlogged for item in run))
        else:
            steady = frozenset.intersection(*(item.steady for item in run[1:]))
            touched = frozenset.union(*(item.touched for item in run[1:]))
        if steady != touched or not steady:
            report.skipped += 1
            continue
        first, last = run[0], run[-1]
        received = {c: last.issued[c] - first.issued[c] for c in range(len(first.issued))}
        total = sum(received.values())
        report.checked.append(Window(first=first.cycle, last=last.cycle, backlogged=steady, total=total,
                                     received=received,
                                     floors=share_floors(shares, steady, total, one_subband)))
    return report
