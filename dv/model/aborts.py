from dataclasses import dataclass

from . import numerics as nm
from .engine import CAUSE_BUS, CAUSE_DEADLINE, CAUSE_DISABLE, CAUSE_NONE, CAUSE_WINDOW
from .regmap import ERROR_BUS, ERROR_DEADLINE, ERROR_WINDOW

# Abort sources, in the order in which one cycle's causes are taken
READ_WINDOW = 0
READ_BUS = 1
WRITE_FAILURE = 2
DEADLINE = 3
DISABLE = 4

ERROR_OF_CAUSE = {CAUSE_WINDOW: ERROR_WINDOW, CAUSE_BUS: ERROR_BUS, CAUSE_DEADLINE: ERROR_DEADLINE,
                  CAUSE_DISABLE: 0}


@dataclass(frozen=True)
class AbortEvent:
    cycle: int                    # cycle in which the event takes part
    source: int
    cause: int


@dataclass(frozen=True)
class Abort:
    cycle: int
    cause: int
    error_set: int                # ERROR bits that the abort sets
    error_clear: int              # ERROR bits that must stay clear

    @property
    def chol_leave(self):
        """Last cycle in which chol may still take a waiting subband of the job."""
        return self.cycle + 1

    @property
    def last_write(self):
        """Last cycle in which the job may still place a weight, exponent or non-stale record burst."""
        return self.cycle + 1


def read_error(r_cycle):
    """An error response on a read beat transferred in r_cycle."""
    return AbortEvent(r_cycle + 1, READ_BUS, CAUSE_BUS)


def read_window_failure(check_cycle):
    return AbortEvent(check_cycle + 1, READ_WINDOW, CAUSE_WINDOW)


def write_failure(cycle, cause):
    return AbortEvent(cycle, WRITE_FAILURE, cause)


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def deadline(value, since):
    """First cycle from since on in which TIME - DEADLINE >= 0 (signed 32-bit)."""
    late = signed32(since - value)
    return AbortEvent(since if late >= 0 else since - late, DEADLINE, CAUSE_DEADLINE)


def disable(write_cycle):
    """A CTRL write whose later AW or W transfer was sampled in write_cycle.

    The write takes effect in the cycle after its transfers, and the disable takes part in the
    cycle after that.
    """
    return AbortEvent(write_cycle + 2, DISABLE, CAUSE_DISABLE)


def first_abort(events):
    """The abort that a job takes from its events, or None when none reaches it.

    The earliest cycle wins, and within a cycle the first source in the order above.
    ERROR.deadline is set only when the deadline is that abort.
    """
    if not events:
        return None
    first = min(events, key=lambda event: (event.cycle, event.source))
    clear = 0 if first.cause == CAUSE_DEADLINE else ERROR_DEADLINE
    return Abort(cycle=first.cycle, cause=first.cause, error_set=ERROR_OF_CAUSE[first.cause], error_clear=clear)


def record_expected(placed, abort, result):
    """Result and cause of a status record placed on AW in cycle placed.

    A record placed after the abort's last write cycle is stale with the abort's cause. One
    placed in the abort's own cycle or its last write cycle may carry either, and None is
    returned for it.
    """
    if abort is None or placed < abort.cycle:
        return result, CAUSE_NONE
    if placed <= abort.last_write:
        return None
    return nm.RESULT_STALE, abort.cause
