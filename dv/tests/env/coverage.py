from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db
from pyuvm import uvm_subscriber

from model import numerics as nm

RESULTS = [nm.RESULT_WEIGHTS, nm.RESULT_SINGULAR, nm.RESULT_STALE]
REJECT_REASONS = ["num_sub", "page alignment", "exponent alignment", "record alignment", "window",
                  "status overlap", "bank overlap"]
DEADLINE_CASES = ["before", "at", "after", "none"]
MEETINGS = ["register and intake", "ring entry and intake", "window commit and intake", "disable at flip"]


@CoverPoint("top.record.result", xf=lambda record: record.result, bins=RESULTS)
@CoverPoint("top.record.terms", xf=lambda record: record.terms, bins=[0, 2, 3, 4])
@CoverPoint("top.record.cause", xf=lambda record: record.cause, bins=[0, 1, 2, 3, 4])
# A singular result exists only on the exact path, whose records report no term count
@CoverCross("top.record.result_by_terms", items=["top.record.result", "top.record.terms"],
            ign_bins=[(nm.RESULT_SINGULAR, terms) for terms in (2, 3, 4)])
def cover_record(record):
    pass


@CoverPoint("top.threshold.equal", xf=lambda which: which, bins=[1, 2, 3])
def cover_threshold(which):
    pass


@CoverPoint("top.reject.reason", xf=lambda reason: reason, bins=REJECT_REASONS)
def cover_reject(reason):
    pass


@CoverPoint("top.deadline.case", xf=lambda case: case, bins=DEADLINE_CASES)
def cover_deadline(case):
    pass


@CoverPoint("top.meeting", xf=lambda meeting: meeting, bins=MEETINGS)
def cover_meeting(meeting):
    pass


class RecordCoverage(uvm_subscriber):
    """Samples every record that the scoreboard reads."""

    def write(self, record):
        cover_record(record)


def export(filename):
    coverage_db.export_to_xml(filename=filename)


def summary():
    for name in sorted(coverage_db):
        item = coverage_db[name]
        if isinstance(item, (CoverPoint, CoverCross)):
            yield name, item.coverage, item.size
