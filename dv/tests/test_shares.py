from dataclasses import dataclass

import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_families import flip_cycles
from bzf_isolation import ONE_MS, STROBE_PERIOD, isolation_shares, report_windows, start_carriers, wait_end
from env.base import scenario_test
from model import channels, regmap as rm

# Job sizes per build: carrier 0 outlasts the others at its share of 40
ZERO_SUBBANDS = {"large": 48, "small": 60}
OTHER_SUBBANDS = {"large": 16, "small": 24}
LEAST_WINDOWS = 8             # runs of 32 admissions over which each other carrier must be held
STEPPED_SHARES = (40, 60, 30)
STEP_ADMISSIONS = 40          # array admissions between steps of carrier 0's share
TOGGLED_SHARES = (40, 41)


@dataclass
class Rewriter:
    period: int
    value_of: object              # carrier 0's share for a write, from the write's number and the admissions
    writes: int = 0
    changes: int = 0
    running: bool = True


def share_word(share):
    return share | share << 8


def same_value(number, admissions):
    return STEPPED_SHARES[0]


def stepped_value(number, admissions):
    return STEPPED_SHARES[admissions // STEP_ADMISSIONS % len(STEPPED_SHARES)]


def toggled_value(number, admissions):
    return TOGGLED_SHARES[number % 2]


async def rewrite_shares(env, monitor, shares, rewriter):
    """Writes carrier 0's SHARES every period cycles with the value its schedule gives."""
    address = rm.carrier(0, rm.SHARES)
    current = shares[0][0]
    next_write = env.cycle
    while rewriter.running:
        await env.until(next_write)
        value = rewriter.value_of(rewriter.writes, len(monitor.array.admissions))
        if value != current:
            monitor.shares_changing()
            await env.write_ok(address, share_word(value))
            shares[0] = (value, value)
            monitor.shares_changed({c: shares[c][0] for c in shares}, {c: shares[c][1] for c in shares})
            current = value
            rewriter.changes += 1
        else:
            await env.write_ok(address, share_word(value))
        rewriter.writes += 1
        next_write += rewriter.period
    return current


async def shares_rewritten(env, seed, period, value_of, across_changes=False):
    """Series jobs on every carrier while carrier 0's software keeps writing its own SHARES."""
    rng = np.random.default_rng(seed)
    sizes = {c: ZERO_SUBBANDS[env.build.name] if c == 0 else OTHER_SUBBANDS[env.build.name]
             for c in range(env.carriers)}
    shares, monitor, cfgs = await start_carriers(env, sizes)
    monitor.shares_changed({c: shares[c][0] for c in shares}, {c: shares[c][1] for c in shares})
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    rewriter = Rewriter(period, value_of)
    writer = cocotb.start_soon(rewrite_shares(env, monitor, dict(shares), rewriter))

    submitted = []
    for c in range(env.carriers):
        subbands = [channels.with_ratio(env.build, rng, 0.02, 0.6) for _ in range(sizes[c])]
        job = await jobs.submit_job(env, c, cfgs[c], subbands, 0, tag=0xA100 + c,
                                    deadline=(env.cycle + ONE_MS) & 0xFFFFFFFF, bank=1)
        submitted.append((job, env.cycle))
    for job, _ in submitted:
        await wait_end(env, job.carrier, job.desc.tag, ONE_MS + 50_000)
    rewriter.running = False
    last_value = await writer
    monitor.running = False
    env.log.info("carrier 0 SHARES written %d times, every %d cycles, %d changes of value", rewriter.writes,
                 period, rewriter.changes)

    for job, handed in submitted:
        c = job.carrier
        label = f"carrier {c}: "
        await jobs.check_committed(env, job, label)
        flips = flip_cycles(env, c)
        if env.check(len(flips) == 1, f"{label}bank_sel_o flipped {len(flips)} times"):
            latency = flips[0] - handed
            env.log.info("%scommitted %d cycles after its descriptor", label, latency)
            env.check(latency <= ONE_MS, f"{label}committed {latency} cycles after its descriptor")
        error = await env.read_ok(rm.carrier(c, rm.ERROR))
        env.check(error == 0, f"{label}ERROR {error:#x}")
    stored = await env.read_ok(rm.carrier(0, rm.SHARES))
    env.check(stored == share_word(last_value), f"carrier 0 SHARES reads {stored:#x}")

    # Admission order, logged for reading the windows by
    order = "".join(str(admission.carrier) for admission in monitor.array.admissions)
    env.log.info("array admissions per carrier %s, in order %s",
                 [order.count(str(c)) for c in range(env.carriers)], order)
    report_windows(monitor, isolation_shares(env), required=("array",), must_hold=range(1, env.carriers),
                   least=LEAST_WINDOWS, across_changes=across_changes)


async def same_shares_every_10(env):
    await shares_rewritten(env, 91, 10, same_value)


async def same_shares_every_100(env):
    await shares_rewritten(env, 92, 100, same_value)


async def stepped_shares(env):
    await shares_rewritten(env, 93, 100, stepped_value)


async def toggled_shares(env):
    """Carrier 0's share changes at every write, so no window has its shares unchanged.

    The specification states no window rule over a change. Each carrier is held
    here to the smallest s/S of the settings in force over the window, a
    testbench rule, because the other carriers' shares never change.
    """
    await shares_rewritten(env, 94, 100, toggled_value, across_changes=True)


scenario_test(same_shares_every_10, 600_000)
scenario_test(same_shares_every_100, 600_000)
scenario_test(stepped_shares, 600_000)
scenario_test(toggled_shares, 600_000)
