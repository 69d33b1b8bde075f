from model import aborts, engine, numerics as nm, regmap as rm
from model.build import PAGE

# The failing read check is not seen at the ports. The fetch places a fill's next burst
# within CHECK_LAG cycles of the previous AR transfer while ARREADY is high and fewer than
# 16 reads are outstanding, so the check is taken to come by then.
CHECK_LAG = 2


# BUS HISTORY

def placed_writes(env):
    """Every AW burst as (placed, issued, address, bytes), placed being its first AWVALID cycle."""
    monitor = env.bus_monitor
    placed = {burst.issued: burst.valid_since for burst in monitor.responses + monitor.waiting["write"]
              if burst.kind == "write"}
    beat = env.build.beat_bytes
    return [(placed.get(cycle, cycle), cycle, address, (length + 1) * beat) for cycle, address, length in env.aw_log]


def bank_span(env, job):
    base = job.cfg.banks[job.bank]
    return base, base + PAGE + job.cfg.num_sub * env.build.subband_bytes


def late_bank_writes(env, job, last_allowed, since=0):
    low, high = bank_span(env, job)
    return [(placed, address) for placed, _, address, _ in placed_writes(env)
            if low <= address < high and since <= placed and placed > last_allowed]


class StoreLog:
    """Every byte run that a write burst stores, as (cycle, address, length)."""

    def __init__(self, env):
        self.runs = []
        port = env.ram.write_if
        store = port.write

        def logged(address, data):
            self.runs.append((env.cycle, address, len(data)))
            store(address, data)

        port.write = logged


def record_placements(env, job, index, since=0):
    """For each store into a record of the job, the first AWVALID cycle of its burst."""
    low = job.desc.stat_base + 16 * index
    placements = []
    bursts = placed_writes(env)
    for cycle, address, length in env.store_log.runs:
        if cycle < since or not (address < low + 16 and address + length > low):
            continue
        covering = [(issued, placed) for placed, issued, start, size in bursts
                    if start <= address < start + size and issued <= cycle]
        placements.append(max(covering)[1] if covering else cycle)
    return placements


def check_job_records(env, job, abort, label, since=0, must_be_stale=()):
    """Each record written once; a record placed later than the cycle after the abort is stale with its cause."""
    stale = []
    for expect in job.expect:
        where = f"{label}subband {expect.index}"
        placed = record_placements(env, job, expect.index, since)
        if not env.check(len(placed) == 1, f"{where}: record written {len(placed)} times, placed in {placed}"):
            continue
        record = env.record(job.desc, expect.index)
        wanted = aborts.record_expected(placed[0], abort, expect.result)
        if record.result == nm.RESULT_STALE:
            stale.append(expect.index)
        may_keep = wanted is not None and wanted[0] != nm.RESULT_STALE and expect.index not in must_be_stale
        if record.result == nm.RESULT_STALE and not may_keep:
            env.scoreboard.check_stale_record(record, job, expect, abort.cause, where)
            continue
        if not may_keep and not (wanted is None and expect.index not in must_be_stale):
            env.error(f"{where}: record placed in cycle {placed[0]}"
                      f", after cycle {abort.last_write} (abort in {abort.cycle}), has"
                      f" result {record.result} cause {record.cause}, expected stale with cause {abort.cause}")
            continue
        for text in engine.check_record(record, expect, job.cfg, job.desc.tag):
            env.error(f"{where} record: {text}")
    return stale


async def check_aborted_job(env, job, abort, must_be_stale, label, bank=None, since=0):
    """Weight bursts, records and job end of an aborted job, and with bank, that the carrier's
    bank select still reads bank. Returns the stale subbands."""
    late = late_bank_writes(env, job, abort.last_write, since)
    env.check(not late, f"{label}{len(late)} weight or exponent bursts"
                        f" placed after cycle {abort.last_write} (abort in {abort.cycle}),"
                        f" first in cycle {late[0][0] if late else 0} at {late[0][1] if late else 0:#x}")
    stale = check_job_records(env, job, abort, label, since=since, must_be_stale=must_be_stale)
    env.log.info("%sstale subbands %s", label, stale)
    await check_job_end(env, job, abort, label)
    if bank is not None:
        seen = int(env.dut.bank_sel_o.value) >> job.carrier & 1
        env.check(seen == bank, f"{label}bank flipped for a stale job")
    return stale


async def check_slot_end(env, job, abort, label):
    """Job slot record and ERROR of a stale job end; False when no job slot holds the job."""
    c = job.carrier
    slot = await env.job_slot(c, job.desc.tag)
    if not env.check(slot is not None, f"{label}no job slot holds tag {job.desc.tag:#x}"):
        return False
    summary, _, _ = await env.job_record(c, slot)
    env.check(summary.state == engine.STATE_STALE and summary.cause == abort.cause,
              f"{label}job state {summary.state} cause {summary.cause}, expected stale with cause {abort.cause}")
    env.check(summary.with_result == job.cfg.num_sub,
              f"{label}{summary.with_result} subbands with a result of {job.cfg.num_sub}")
    error = await env.read_ok(rm.carrier(c, rm.ERROR))
    env.check(error & abort.error_set == abort.error_set, f"{label}ERROR {error:#x} lacks {abort.error_set:#x}")
    env.check(not error & abort.error_clear, f"{label}ERROR {error:#x} has {abort.error_clear:#x} set")
    return True


async def check_job_end(env, job, abort, label):
    if not await check_slot_end(env, job, abort, label):
        return
    status = await env.read_ok(rm.carrier(job.carrier, rm.STATUS))
    env.check(status & rm.STATUS_STALE, f"{label}STATUS.stale not set ({status:#x})")


def first_read_error(env, label):
    errors = env.bus_monitor.read_errors
    env.check(len(errors) == 1, f"{label}{len(errors)} read error responses seen, one injected")
    return errors[0][0] if errors else None


async def end_of(env, job, label):
    await env.wait_job(job.carrier, job.desc.tag, states=(engine.STATE_STALE, engine.STATE_COMMITTED))
    await env.cycles(32)
    while not await env.read_ok(rm.carrier(job.carrier, rm.STATUS)) & rm.STATUS_IDLE:
        await env.cycles(32)
