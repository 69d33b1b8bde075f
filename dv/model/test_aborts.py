from model import aborts
from model.engine import CAUSE_BUS, CAUSE_DEADLINE, CAUSE_DISABLE, CAUSE_NONE, CAUSE_WINDOW
from model.numerics import RESULT_STALE, RESULT_WEIGHTS


def test_read_error_before_deadline():
    abort = aborts.first_abort([aborts.read_error(98), aborts.deadline(100, 0)])
    assert (abort.cycle, abort.cause) == (99, CAUSE_BUS)
    assert abort.error_set == aborts.ERROR_BUS and abort.error_clear == aborts.ERROR_DEADLINE


def test_read_error_meets_deadline():
    # The R transfer one cycle before the deadline takes part in the deadline's cycle
    abort = aborts.first_abort([aborts.read_error(99), aborts.deadline(100, 0)])
    assert (abort.cycle, abort.cause) == (100, CAUSE_BUS)
    assert abort.error_clear == aborts.ERROR_DEADLINE


def test_read_error_at_deadline():
    abort = aborts.first_abort([aborts.read_error(100), aborts.deadline(100, 0)])
    assert (abort.cycle, abort.cause) == (100, CAUSE_DEADLINE)
    assert abort.error_set == aborts.ERROR_DEADLINE and abort.error_clear == 0


def test_window_failure_before_write_failure():
    abort = aborts.first_abort([aborts.write_failure(51, CAUSE_BUS), aborts.read_window_failure(50)])
    assert (abort.cycle, abort.cause) == (51, CAUSE_WINDOW)


def test_read_window_before_read_error():
    abort = aborts.first_abort([aborts.read_error(40), aborts.read_window_failure(40)])
    assert (abort.cycle, abort.cause) == (41, CAUSE_WINDOW)


def test_deadline_before_disable():
    abort = aborts.first_abort([aborts.disable(198), aborts.deadline(200, 0)])
    assert (abort.cycle, abort.cause) == (200, CAUSE_DEADLINE)
    abort = aborts.first_abort([aborts.disable(197)])
    assert (abort.cycle, abort.cause, abort.error_set) == (199, CAUSE_DISABLE, 0)
    assert abort.chol_leave == 200
    assert abort.last_write == 200


def test_deadline_is_signed():
    # A deadline already passed aborts at once, and one across the wrap waits
    assert aborts.deadline(10, 50).cycle == 50
    assert aborts.deadline(5, 0xFFFFFFF0).cycle == 0xFFFFFFF0 + 21


def test_no_abort():
    assert aborts.first_abort([]) is None
    assert aborts.record_expected(500, None, RESULT_WEIGHTS) == (RESULT_WEIGHTS, CAUSE_NONE)


def test_records_around_the_abort():
    abort = aborts.first_abort([aborts.read_error(99)])
    assert aborts.record_expected(99, abort, RESULT_WEIGHTS) == (RESULT_WEIGHTS, CAUSE_NONE)
    assert aborts.record_expected(100, abort, RESULT_WEIGHTS) is None
    assert aborts.record_expected(101, abort, RESULT_WEIGHTS) is None
    assert aborts.record_expected(102, abort, RESULT_WEIGHTS) == (RESULT_STALE, CAUSE_BUS)
