import bisect

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from sched_env import (CAUSE_BUS, CAUSE_DEADLINE, CAUSE_DISABLE, CAUSE_NONE, CAUSE_WINDOW,
                       CTX_PER_CAR, PATH_EXACT, PATH_SERIES, RES_STALE, SchedEnv)


async def start(dut, seed, **kwargs):
    cocotb.start_soon(Clock(dut.clk_i, 2.5, unit="ns").start())
    env = SchedEnv(dut, seed, **kwargs)
    await env.reset()
    cocotb.start_soon(env.run())
    return env


def enable(env, car, nsub, share_a=1, share_e=1):
    env.cfg[car].update(enable=1, nsub=nsub, share_a=share_a, share_e=share_e)


def finish(env):
    assert not env.errors, "\n".join(env.errors[:20])


def mixed_paths(env, exact_every=4):
    def path_of(job, sub):
        pick = (sub + job.desc["tag"]) % exact_every
        if pick == 0:
            return (PATH_EXACT, 0)
        return (PATH_SERIES, 2 + (pick - 1) % 3)
    return path_of


@cocotb.test()
async def test_intake_and_results(dut):
    """A job is copied, validated, taken and yields one result per subband."""
    env = await start(dut, seed=1)
    env.path_of = mixed_paths(env)
    env.singular_of = lambda job, sub: sub == 2
    enable(env, 0, nsub=7)
    env.cfg[0]["sigma2"] = 0x1234
    desc = env.descriptor(0)
    env.push(0, desc)
    await env.wait_for(lambda: env.takes, 200, "job take")

    # the intake copies the configuration of the take cycle
    env.cfg[0]["sigma2"] = 0x5555
    await env.cycles(2)
    sigma = int(dut.job_sigma2_o.value) >> (16 * 2 * 0) & 0xFFFF
    sigmas = [int(dut.job_sigma2_o.value) >> (16 * s) & 0xFFFF for s in range(2)]
    slot = env.takes[0][2]
    assert sigmas[slot] == 0x1234, f"sigma2 copy {sigma:#x}"
    nsubs = int(dut.job_nsub_o.value) >> (7 * slot) & 0x7F
    assert nsubs == 7

    await env.wait_for(lambda: env.jobs[0].ended, 40000, "job end")
    env.check_results()
    job = env.jobs[0]
    assert job.flipped, "job did not flip"
    results = [job.results[s]["result"] for s in range(7)]
    assert results[2] == 2 or env.path_of(job, 2)[0] == PATH_SERIES
    assert all(r in (1, 2) for r in results), f"results {results}"
    await env.wait_for(lambda: int(dut.status_idle_o.value) & 1, 50, "idle carrier")
    assert int(dut.status_busy_o.value) & 1 == 0
    assert int(dut.job_valid_o.value) & 3 == 0, "slot not freed at job end"
    finish(env)


@cocotb.test()
async def test_validation_rejects(dut):
    """Each validation rule rejects on its own, and a good descriptor is still taken."""
    env = await start(dut, seed=2)
    enable(env, 0, nsub=3)
    base = env.cfg[0]["win_base"] * 4096
    limit = env.cfg[0]["win_limit"] * 4096
    sub_bytes = env.build.sub_bytes
    cases = [
        ("count zero", dict(nsub=0), {}),
        ("count above 69", dict(nsub=70), {}),
        ("h_base alignment", {}, dict(h_base=base + 0x800)),
        ("exp_base alignment", {}, dict(exp_base=base + 0x40)),
        ("stat_base alignment", {}, dict(stat_base=base + 0x8)),
        ("bank0 alignment", dict(bank0=base + 0x100), {}),
        ("bank1 alignment", dict(bank1=base + 0x10), {}),
        ("h range past limit", dict(nsub=69), dict(h_base=limit - 4096)),
        ("h below base", {}, dict(h_base=base - 4096)),
        ("exp range", {}, dict(exp_base=limit)),
        ("stat range", {}, dict(stat_base=limit - 32)),
        ("bank0 range", dict(bank0=limit - 4096), {}),
        ("bank1 range", dict(bank1=limit - 4096 - sub_bytes), {}),
        ("bank1 below base", dict(bank1=base - 0x2000), {}),
    ]
    saved = dict(env.cfg[0])
    for name, cfg_over, desc_over in cases:
        env.cfg[0].update(saved)
        env.cfg[0].update(cfg_over)
        count = len(env.rejects)
        env.push(0, env.descriptor(0, **desc_over))
        ok = await env.wait_for(lambda: len(env.rejects) > count, 100, f"reject of {name}")
        assert ok, f"{name} was not rejected"
        await env.cycles(3)
    assert not env.takes, "a bad descriptor was taken"
    assert int(dut.job_valid_o.value) == 0

    # boundary cases that must be accepted, with the status range and bank 0 at the limit in
    # turn because the two may not overlap. The first job writes bank 1, which the apply
    # datapath then holds, so bank 0 is the one moved to the limit.
    env.cfg[0].update(saved)
    nsub = 2 * max(1, 4096 // sub_bytes)
    env.cfg[0].update(nsub=nsub, bank0=limit - 4096 - nsub * sub_bytes)
    env.push(0, env.descriptor(0, exp_base=limit - 128))
    await env.wait_for(lambda: env.takes, 100, "accepted descriptor")
    await env.wait_for(lambda: env.jobs and env.jobs[0].ended, 30000, "job end")
    env.cfg[0].update(saved)
    env.cfg[0].update(nsub=nsub)
    env.push(0, env.descriptor(0, stat_base=limit - 16 * nsub))
    await env.wait_for(lambda: len(env.takes) == 2, 100, "second accepted descriptor")
    await env.wait_for(lambda: env.jobs[-1].ended, 30000, "second job end")
    env.check_results()
    finish(env)


async def decide(env, car, desc, text):
    """Pushes a descriptor and returns True when it is taken, False when it is rejected."""
    takes, rejects = len(env.takes), len(env.rejects)
    env.push(car, desc)
    ok = await env.wait_for(lambda: len(env.takes) > takes or len(env.rejects) > rejects, 100,
                            f"decision on {text}")
    assert ok, f"no decision on {text}"
    return len(env.takes) > takes


async def results_in(env, job, limit, text):
    ok = await env.wait_for(lambda: len(job.results) == job.nsub, limit, text)
    assert ok, f"timed out waiting for {text}"


@cocotb.test()
async def test_status_held_bank(dut):
    """Status ranges against the held bank and the other job's banks, each case on its own."""
    env = await start(dut, seed=13)
    nsub = 3
    enable(env, 0, nsub=nsub)
    base = env.cfg[0]["win_base"] * 4096
    sub_bytes = env.build.sub_bytes
    size = 4096 + nsub * sub_bytes
    first, second = env.cfg[0]["bank0"], env.cfg[0]["bank1"]
    fresh0, fresh1 = base + 0xC0000, base + 0xD0000

    async def case(text, stat_base, accept, wait_end=True):
        taken = await decide(env, 0, env.descriptor(0, stat_base=stat_base), text)
        assert taken == accept, f"{text}: {'taken' if taken else 'rejected'}"
        if taken and wait_end:
            ok = await env.wait_for(lambda: env.jobs[-1].ended, 30000, f"job end of {text}")
            assert ok and env.jobs[-1].flipped, f"{text}: no flip"
        await env.cycles(3)

    # No bank is held before the first flip. The job writes bank 1, which is then held.
    env.cfg[0].update(bank0=fresh0, bank1=fresh1)
    await case("inside bank 1 of the defaults before any flip", second + 4096, True)

    # the held bank keeps its range after its base register moves
    env.cfg[0].update(bank0=first, bank1=second)
    await case("inside the held bank after it moved", fresh1 + 4096, False)
    await case("held bank touched from above", fresh1 + size, True)

    # the held bank is now bank 0 of the defaults
    env.cfg[0].update(bank0=fresh0, bank1=fresh1)
    await case("held bank start overlapped", first - 16 * nsub + 16, False)
    await case("held bank touched from below", first - 16 * nsub, True)

    # The held bank keeps the NUM_SUB of its job. It is now bank 1 at fresh1 with nsub 3.
    env.cfg[0]["nsub"] = 2
    await case("past the held bank's end at the new NUM_SUB", fresh1 + 4096 + 2 * sub_bytes,
               False)
    await case("held bank end touched", fresh1 + size, True)

    # the other job of the carrier, finished and kept from flipping
    env.cfg[0].update(nsub=nsub, bank0=first, bank1=second)
    env.hold_flip[0] = True
    await case("job for the other slot", base + 0x3e000, True, wait_end=False)
    waiting = env.jobs[-1]
    await results_in(env, waiting, 30000, "results of the waiting job")
    env.cfg[0].update(bank0=fresh0, bank1=fresh1)
    await case("inside bank 0 of the other job", first + 4096, False)
    await case("inside bank 1 of the other job", second + size - 16, False)
    await case("bank 1 of the other job touched", second + size, True, wait_end=False)
    env.hold_flip[0] = False
    ok = await env.wait_for(lambda: all(job.ended for job in env.jobs), 30000, "last jobs end")
    assert ok and all(job.flipped for job in env.jobs)
    assert len(env.takes) == 6 and len(env.rejects) == 5
    env.check_results()
    finish(env)


async def reject_around_flip(dut, env, nsub, place):
    """A waiting job flips at a strobe, and a descriptor is pushed from 5 cycles before to 2
    cycles after that flip, each of which must be rejected. place(sel, lower, size, waiting)
    gets the bank select before the flip and the waiting job, whose bank 0 is lower and whose
    bank 1 touches it from above, sets the new job's banks and returns its descriptor."""
    env.cfg[0]["win_limit"] = env.cfg[0]["win_base"] + 0x400
    base = env.cfg[0]["win_base"] * 4096
    size = 4096 + nsub * env.build.sub_bytes
    offsets = set()
    for push_at in range(-5, 3):
        sel = len(env.held[0]) % 2
        lower = base + 0x100000 + (push_at + 5) * 2 * size
        env.cfg[0].update(bank0=lower, bank1=lower + size)
        env.hold_flip[0] = True
        taken = await decide(env, 0, env.descriptor(0), "waiting job")
        assert taken, "the waiting job was rejected"
        waiting = env.jobs[-1]
        await results_in(env, waiting, 30000, "results of the waiting job")

        strobe = (env.cycle // env.strobe_period + 1) * env.strobe_period
        if strobe - env.cycle < 20:
            strobe += env.strobe_period
        while env.cycle < strobe - 10:
            await FallingEdge(dut.clk_i)
        env.hold_flip[0] = False
        while env.cycle < strobe + push_at:
            await FallingEdge(dut.clk_i)
        desc = place(sel, lower, size, waiting)
        taken = await decide(env, 0, desc, f"push at strobe {push_at:+d}")
        await env.wait_for(lambda: waiting.ended, 1000, "flip of the waiting job")
        assert waiting.flipped, "the waiting job did not flip"
        offset = desc["take_cycle"] - waiting.end_cycle
        offsets.add(offset)
        assert not taken, f"taken with its intake {offset:+d} cycles from the flip"
        await env.cycles(3)
    dut._log.info(f"intake cycles from the flip: {sorted(offsets)}")
    assert set(range(-2, 3)) <= offsets, f"intake offsets {sorted(offsets)}"


@cocotb.test()
async def test_status_held_bank_at_flip(dut):
    """A descriptor over the bank of a job that flips around its intake is rejected."""
    env = await start(dut, seed=14)
    nsub = 4
    enable(env, 0, nsub=nsub)
    fresh = env.cfg[0]["win_base"] * 4096 + 0x300000

    # the waiting job's banks touch, so that the status range overlaps both
    def place(sel, lower, size, waiting):
        env.cfg[0].update(bank0=fresh, bank1=fresh + size)
        return env.descriptor(0, stat_base=lower + size - 32)

    await reject_around_flip(dut, env, nsub, place)
    env.check_results()
    finish(env)


@cocotb.test()
async def test_write_bank_held(dut):
    """The bank that a job will write against the held bank and the other job's write bank."""
    env = await start(dut, seed=15)
    nsub = 4  # a multiple of 4096 / HBYTES in both builds, so that a bank can start at an end
    enable(env, 0, nsub=nsub)
    base = env.cfg[0]["win_base"] * 4096
    size = 4096 + nsub * env.build.sub_bytes
    first, second = env.cfg[0]["bank0"], env.cfg[0]["bank1"]
    fresh0, fresh1 = base + 0xC0000, base + 0xD0000

    async def case(text, accept, wait_end=True, **banks):
        env.cfg[0].update(banks)
        taken = await decide(env, 0, env.descriptor(0), text)
        assert taken == accept, f"{text}: {'taken' if taken else 'rejected'}"
        if taken and wait_end:
            ok = await env.wait_for(lambda: env.jobs[-1].ended, 30000, f"job end of {text}")
            assert ok and env.jobs[-1].flipped, f"{text}: no flip"
        await env.cycles(3)

    # Before the first flip bank 0 is applied, so equal bank registers are rejected. The next
    # job writes bank 1 at first, which is then held.
    await case("both bank registers equal before any flip", False, bank0=first, bank1=first)
    await case("bank 1 at first", True, bank0=second, bank1=first)
    await case("both bank registers equal after a flip", False, bank0=first, bank1=first)

    # bank 0 is the inactive bank now
    await case("inactive bank moved into the held bank", False, bank0=first + 4096,
               bank1=second)
    await case("inactive bank touching the held bank from above", True, bank0=first + size,
               bank1=second)

    # bank 1 is the inactive bank now, and bank 0 at first + size is held
    await case("inactive bank touching the held bank from below", True, bank0=second,
               bank1=first)

    # The other job writes its bank 0 while it waits for its strobe. The new job writes that
    # bank as its bank 1 if the other job flips first.
    env.hold_flip[0] = True
    await case("job for the other slot", True, wait_end=False, bank0=second, bank1=fresh0)
    waiting = env.jobs[-1]
    await results_in(env, waiting, 30000, "results of the waiting job")
    await case("bank 1 over the other job's write bank", False, wait_end=False, bank0=fresh1,
               bank1=second + 4096)
    await case("bank 1 touching the other job's write bank", True, wait_end=False,
               bank0=fresh1, bank1=second + size)
    env.hold_flip[0] = False
    ok = await env.wait_for(lambda: all(job.ended for job in env.jobs), 30000, "last jobs end")
    assert ok and all(job.flipped for job in env.jobs)
    assert len(env.takes) == 5 and len(env.rejects) == 4
    env.check_results()
    finish(env)


@cocotb.test()
async def test_write_bank_at_flip(dut):
    """A descriptor over a waiting job's write bank is rejected whichever side of the flip it
    is taken on."""
    env = await start(dut, seed=16)
    nsub = 4
    enable(env, 0, nsub=nsub)
    fresh = env.cfg[0]["win_base"] * 4096 + 0x300000

    # Before the flip the new job's bank S is over the waiting job's write bank, after it
    # its bank 1-S is over the held bank. Both are the same register.
    def place(sel, lower, size, waiting):
        env.cfg[0][f"bank{sel}"] = waiting.cfg[f"bank{1 - sel}"] + 4096
        env.cfg[0][f"bank{1 - sel}"] = fresh
        return env.descriptor(0)

    await reject_around_flip(dut, env, nsub, place)
    env.check_results()
    finish(env)


@cocotb.test()
async def test_two_slots_prefetch_and_commit_gate(dut):
    """The next job is taken and prefetched early but admitted only after the previous end."""
    env = await start(dut, seed=3, strobe_period=3000)
    enable(env, 0, nsub=3)
    for _ in range(3):
        env.push(0, env.descriptor(0))
    await env.wait_for(lambda: len(env.takes) >= 2, 2000, "two job takes")
    assert int(dut.job_valid_o.value) & 3 == 3, "both job slots should be in use"
    env.cfg[0]["nsub"] = 7
    first, second = env.jobs[0], env.jobs[1]
    await env.wait_for(lambda: first.ended, 20000, "first job end")
    assert second.fetched, "the second job was not prefetched before the first ended"
    assert len(env.takes) == 2, "a third job was taken while both slots were busy"
    await env.wait_for(lambda: len(env.takes) == 3, 200, "third take after the first end")
    assert env.takes[2][2] == first.jslot, "the freed slot was not reused"
    await env.wait_for(lambda: all(j.ended for j in env.jobs), 40000, "all jobs end")
    env.check_results()
    for job in env.jobs:
        assert job.flipped
    finish(env)


def log_unit_windows(env, shares, unit_backlog, unit_charges):
    """Logs the windows of share_windows as the admission unit sees them, opened at its charges
    and with the backlog of its port. Nothing here is checked."""
    log = env.dut._log
    trace = [(cycle, sum(1 << c for c in backlog)) for cycle, backlog in env.backlog_trace]
    same = [b for _, b in trace[1:]] == [b for _, b in unit_backlog[1:]]
    log.info(f"backlog changes: trace {len(trace) - 1}, unit port {len(unit_backlog) - 1}, "
             f"same sets {same}")
    if same:
        lags = [u[0] - t[0] for t, u in zip(trace[1:], unit_backlog[1:])]
        log.info(f"port change {min(lags)} to {max(lags)} cycles after the trace")
    else:
        apart = [f"trace {t[1]}@{t[0]} port {u[1]}@{u[0]}" for t, u in zip(trace, unit_backlog)
                 if t[1] != u[1]]
        log.info("first changes that differ: " + ", ".join(apart[:6]))

    adm = env.admissions
    if [car for _, car in unit_charges] != [a["car"] for a in adm]:
        log.info("the charges and the G takes differ in order, no windows at the charges")
        return
    leads = [a["cycle"] - cycle for a, (cycle, _) in zip(adm, unit_charges)]
    log.info(f"charge {min(leads)} to {max(leads)} cycles before its G take")

    changes = [cycle for cycle, _ in unit_backlog]
    traced = [cycle for cycle, _ in trace]
    checked = 0
    worst = None
    for start in range(len(adm) - 31):
        first_charge, last_charge = unit_charges[start][0], unit_charges[start + 31][0]
        first = bisect.bisect_right(changes, first_charge) - 1
        last = bisect.bisect_right(changes, last_charge) - 1

        # windows that share_windows checks across a change at the port
        if (bisect.bisect_right(traced, adm[start]["cycle"])
                == bisect.bisect_right(traced, adm[start + 31]["cycle"]) and first != last):
            log.info(f"window of G takes {adm[start]['cycle']} to {adm[start + 31]['cycle']}: "
                     f"charges {first_charge} to {last_charge}, port backlog "
                     + " ".join(f"{b}@{c}" for c, b in unit_backlog[first:last + 1]))
        if first != last or first < 0:
            continue

        weighted = [c for c in range(len(shares)) if unit_backlog[first][1] >> c & 1
                    and shares[c]]
        if len(weighted) < 2:
            continue
        window = adm[start:start + 32]
        total_share = sum(shares[c] for c in weighted)
        total = sum(a["cost"] for a in window)
        for c in weighted:
            got = sum(a["cost"] for a in window if a["car"] == c)
            slack = got - (shares[c] / total_share * total - env.build.cost4)
            worst = slack if worst is None else min(worst, slack)
        checked += 1
    log.info(f"windows at the charges {checked}, smallest margin "
             f"{'none' if worst is None else round(worst, 1)} cycles")


def share_windows(env, shares, min_windows):
    """Checks every run of 32 admissions during which the backlogged set never changed."""
    changes = [cycle for cycle, _ in env.backlog_trace]
    sets = [backlog for _, backlog in env.backlog_trace]
    adm = env.admissions
    checked = 0
    worst = None
    stretches = {}
    for start in range(0, len(adm) - 31):
        window = adm[start:start + 32]
        first = bisect.bisect_right(changes, window[0]["cycle"]) - 1
        last = bisect.bisect_right(changes, window[-1]["cycle"]) - 1
        if first != last or first < 0:
            continue
        backlog = sets[first]
        weighted = [c for c in backlog if shares[c]]
        if len(weighted) < 2:
            continue
        stretches[first] = stretches.get(first, 0) + 1
        total_share = sum(shares[c] for c in weighted)
        total = sum(a["cost"] for a in window)
        for c in weighted:
            got = sum(a["cost"] for a in window if a["car"] == c)
            want = shares[c] / total_share * total
            slack = got - (want - env.build.cost4)
            worst = slack if worst is None else min(worst, slack)
            if slack < 0:
                env.dut._log.info("window " + " ".join(
                    f"{a['car']}:{a['cost']}@{a['cycle']}" for a in window))
                env.fail(f"carrier {c} got {got} of {total} cycles, share {want:.0f}")
        checked += 1
    env.dut._log.info(f"windows per unchanged backlog stretch: {sorted(stretches.values())}")
    runs = [b[0] - a[0] for a, b in zip(env.backlog_trace, env.backlog_trace[1:])]
    env.dut._log.info(f"backlog changes {len(runs)}, longest unchanged run "
                      f"{max(runs, default=0)} cycles")
    assert checked >= min_windows, f"only {checked} share windows were checked"
    return checked, worst


@cocotb.test()
async def test_share_window(dut):
    """Shares 40/20/20/20 over 32-subband windows, with one carrier held at its flip."""
    env = await start(dut, seed=4, fetch_latency=8, chol_latency=200, strobe_period=500)
    nc = env.build.cars
    shares = [40, 20, 20, 20][:nc]
    env.path_of = mixed_paths(env, exact_every=5)
    held = nc - 1
    for c in range(nc):
        enable(env, c, nsub=69 if c != held else 2, share_a=shares[c])
        env.push(c, env.descriptor(c))
        if c != held:
            env.push(c, env.descriptor(c))

    # level peaks, read from the level register and compared with the stated bound
    bound = nc * nc * (nc * CTX_PER_CAR + 2) * env.build.cost4 * 255
    width = bound.bit_length()
    peak = [0]

    async def watch_deficits():
        counters = dut.u_sched.u_admit_array.level_q
        while True:
            await env.cycles(1)
            word = int(counters.value)
            for c in range(nc):
                peak[0] = max(peak[0], word >> (c * width) & ((1 << width) - 1))

    cocotb.start_soon(watch_deficits())

    # backlog and charges at the admission unit's ports
    unit_backlog = []
    unit_charges = []

    async def watch_unit():
        admit = dut.u_sched.u_admit_array
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            backlog = int(admit.backlog_i.value)
            if not unit_backlog or unit_backlog[-1][1] != backlog:
                unit_backlog.append((env.cycle, backlog))
            if int(admit.charge_valid_i.value):
                unit_charges.append((env.cycle, int(admit.charge_idx_i.value)))

    cocotb.start_soon(watch_unit())

    # the held carrier finishes a short job and then waits at its flip
    env.hold_flip[held] = True
    await env.wait_for(lambda: any(j.car == held for j in env.jobs), 1000, "held carrier take")
    env.cfg[held]["nsub"] = 69
    env.push(held, env.descriptor(held))
    env.push(held, env.descriptor(held))
    await env.wait_for(lambda: len(env.admissions) >= 48, 400000, "48 admissions")
    held_jobs = [j for j in env.jobs if j.car == held]
    assert held_jobs and not held_jobs[0].ended, "held carrier flipped while held"
    assert len(held_jobs[0].results) == 2, "held carrier did not finish its short job"
    env.hold_flip[held] = False
    await env.wait_for(lambda: len(env.jobs) == 2 * nc + 1 and all(j.ended for j in env.jobs),
                       900000, "all jobs end")
    env.check_results()
    log_unit_windows(env, shares, unit_backlog, unit_charges)
    checked, worst = share_windows(env, shares, min_windows=40)
    dut._log.info(f"share windows checked {checked}, smallest margin {worst} cycles")
    dut._log.info(f"largest level {peak[0]}, bound {bound}")
    assert 0 < peak[0] <= bound
    finish(env)


@cocotb.test()
async def test_share_zero(dut):
    """A carrier with share 0 is admitted only while no other carrier is backlogged."""
    env = await start(dut, seed=9, fetch_latency=8, strobe_period=300)
    enable(env, 0, nsub=30, share_a=10)
    enable(env, 1, nsub=30, share_a=0)
    env.push(0, env.descriptor(0))
    env.push(1, env.descriptor(1))
    await env.wait_for(lambda: len(env.jobs) == 2 and all(j.ended for j in env.jobs), 200000,
                       "both jobs end")
    env.check_results()
    zero = [a for a in env.admissions if a["car"] == 1]
    assert len(zero) == 30
    for adm in zero:
        if 0 in adm["backlog"]:
            env.fail(f"share-0 carrier admitted at {adm['cycle']} while carrier 0 was backlogged")
    finish(env)


@cocotb.test()
async def test_reset_mid_job(dut):
    """A reset in mid-traffic empties every port, and the next job runs normally."""
    env = await start(dut, seed=10, strobe_period=200)
    env.path_of = mixed_paths(env)
    env.fill_ready_prob = 0.6
    env.rec_ready_prob = 0.5
    enable(env, 0, nsub=20)
    env.push(0, env.descriptor(0))
    env.push(0, env.descriptor(0))
    await env.wait_for(lambda: len(env.admissions) >= 5, 20000, "work in flight")
    finish(env)
    env.stop()
    dut.rst_ni.value = 0
    for _ in range(4):
        await env.cycles(1)
        for name in ("fill_valid_o", "g_valid_o", "c_valid_o", "p_valid_o", "rec_valid_o",
                     "job_take_valid_o", "ring_pop_o", "ring_flush_o", "job_valid_o",
                     "status_enabled_o", "err_rejected_o", "err_deadline_o"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"

    env = SchedEnv(dut, 11, strobe_period=200)
    await env.reset()
    run = cocotb.start_soon(env.run())
    enable(env, 0, nsub=6)
    env.push(0, env.descriptor(0))
    await env.wait_for(lambda: env.jobs and env.jobs[0].ended, 20000, "job after reset")
    assert env.jobs[0].flipped
    env.check_results()
    run.cancel()
    finish(env)


@cocotb.test()
async def test_deadline_abort_in_every_stage(dut):
    """A deadline abort leaves exactly one result per subband and holds the slot until job end."""
    env = await start(dut, seed=5, fetch_latency=30, chol_latency=600, strobe_period=400)
    env.rec_ready_prob = 0.4
    env.path_of = mixed_paths(env, exact_every=3)
    enable(env, 0, nsub=40)
    deadline = 3000
    env.push(0, env.descriptor(0, deadline=deadline))
    for _ in range(2):
        env.push(0, env.descriptor(0))
    seen = set()

    async def watch():
        while not env.deadline_pulses:
            await env.cycles(1)
            for owner in env.ctx_owner.values():
                seen.add(owner[2])
        return seen

    watcher = cocotb.start_soon(watch())
    await env.wait_for(lambda: env.deadline_pulses, 5000, "deadline pulse")
    await watcher
    first = env.jobs[0]
    assert env.deadline_pulses[0] == (deadline + 1, 0), f"pulse {env.deadline_pulses[0]}"
    await env.wait_for(lambda: first.ended, 20000, "aborted job end")
    assert not first.flipped and first.end_cause == CAUSE_DEADLINE
    stale = [s for s, r in first.results.items() if r["result"] == RES_STALE]
    assert stale and all(first.results[s]["cause"] == CAUSE_DEADLINE for s in stale)
    third_takes = [t for t in env.takes if t[3] == env.jobs[0].desc["tag"] + 2]
    if third_takes:
        assert third_takes[0][0] > first.end_cycle, "slot reused before job end"
    await env.wait_for(lambda: len(env.jobs) == 3 and all(j.ended for j in env.jobs), 80000,
                       "later jobs end")
    env.check_results()
    dut._log.info(f"stages held at the deadline: {sorted(seen)}")
    for stage in ("fill", "held", "gram", "series", "cwait", "chol", "pwait", "prod"):
        assert stage in seen, f"no subband in {stage} when the deadline came"
    finish(env)


@cocotb.test()
async def test_disable_mid_job(dut):
    """Clearing the enable aborts both jobs, flushes the ring and waits for idle."""
    env = await start(dut, seed=6, strobe_period=5000)
    env.path_of = mixed_paths(env)
    enable(env, 0, nsub=20)
    for _ in range(4):
        env.push(0, env.descriptor(0))
    await env.wait_for(lambda: len(env.admissions) >= 4 and len(env.takes) == 2, 20000,
                       "work in flight")
    env.cfg[0]["enable"] = 0
    await env.wait_for(lambda: env.flushes, 10, "ring flush")
    await env.cycles(2)
    assert int(dut.job_aborted_o.value) & 3 == 3, "both jobs should be aborted"
    causes = int(dut.job_cause_o.value)
    assert causes & 7 == CAUSE_DISABLE and causes >> 3 & 7 == CAUSE_DISABLE
    assert int(dut.status_enabled_o.value) & 1, "enable dropped before the carrier was idle"
    await env.wait_for(lambda: all(j.ended for j in env.jobs), 40000, "aborted jobs end")
    await env.wait_for(lambda: not int(dut.status_enabled_o.value) & 1, 100, "disabled")
    env.check_results()
    for job in env.jobs:
        assert not job.flipped and job.end_cause == CAUSE_DISABLE

    # dropped descriptors give no results, and the carrier runs again after enable
    takes = len(env.takes)
    env.cfg[0]["enable"] = 1
    env.push(0, env.descriptor(0))
    await env.wait_for(lambda: len(env.takes) == takes + 1, 200, "take after enable")
    await env.wait_for(lambda: env.jobs[-1].ended, 40000, "job after enable")
    assert env.jobs[-1].flipped
    env.check_results()
    finish(env)


@cocotb.test()
async def test_all_deadlines_same_cycle(dut):
    """Every carrier's deadline in one cycle gives one independent abort each."""
    env = await start(dut, seed=7, strobe_period=0)
    nc = env.build.cars
    deadline = 2500
    for c in range(nc):
        enable(env, c, nsub=12)
        env.push(c, env.descriptor(c, deadline=deadline))
    await env.wait_for(lambda: len(env.deadline_pulses) >= nc, 4000, "deadline pulses")
    cycles = {cyc for cyc, _ in env.deadline_pulses}
    assert cycles == {deadline + 1}, f"deadline pulses at {env.deadline_pulses}"
    assert sorted(c for _, c in env.deadline_pulses) == list(range(nc))
    await env.wait_for(lambda: all(j.ended for j in env.jobs), 40000, "job ends")
    env.check_results()
    for job in env.jobs:
        assert not job.flipped and job.end_cause == CAUSE_DEADLINE
    finish(env)


@cocotb.test()
async def test_window_and_bus_aborts(dut):
    """A failed fill aborts its job with the fill's cause, a write error with cause bus."""
    env = await start(dut, seed=8, strobe_period=300)
    env.fill_ready_prob = 0.5
    nc = env.build.cars
    enable(env, 0, nsub=10)
    enable(env, 1 % nc, nsub=10)
    env.fill_cause = lambda job, sub: CAUSE_WINDOW if (job.car == 0 and sub == 5) else CAUSE_NONE
    env.push(0, env.descriptor(0))
    env.push(0, env.descriptor(0))
    await env.wait_for(lambda: env.jobs and env.jobs[0].ended, 40000, "window abort end")
    assert env.jobs[0].end_cause == CAUSE_WINDOW
    assert env.jobs[0].results[5]["cause"] == CAUSE_WINDOW
    env.fill_cause = lambda job, sub: CAUSE_NONE
    await env.wait_for(lambda: len(env.jobs) == 2 and env.jobs[1].ended, 40000, "next job")
    assert env.jobs[1].flipped, "the job after a window abort should run normally"

    env.push(0, env.descriptor(0))
    await env.wait_for(lambda: len(env.jobs) == 3 and len(env.admissions) > 22, 40000,
                       "third job running")
    env.err_bus[0] = 1
    await env.wait_for(lambda: env.jobs[2].ended, 40000, "bus abort end")
    assert env.jobs[2].end_cause == CAUSE_BUS and not env.jobs[2].flipped
    env.check_results()
    finish(env)


@cocotb.test()
async def test_status_bank_overlap(dut):
    """A status range overlapping a weight bank is rejected at each edge, touching is accepted."""
    env = await start(dut, seed=12)
    nsub = 3
    enable(env, 0, nsub=nsub)
    stat_bytes = 16 * nsub
    bank_bytes = 4096 + nsub * env.build.sub_bytes
    cases = []
    for name in ("bank0", "bank1"):
        lo = env.cfg[0][name]
        hi = lo + bank_bytes
        cases += [
            (f"{name} touched from below", lo - stat_bytes, True),
            (f"{name} start overlapped", lo - stat_bytes + 16, False),
            (f"{name} inside", lo + 4096, False),
            (f"{name} end overlapped", hi - 16, False),
            (f"{name} touched from above", hi, True),
        ]
    for name, stat_base, accept in cases:
        takes, rejects = len(env.takes), len(env.rejects)
        env.push(0, env.descriptor(0, stat_base=stat_base))
        ok = await env.wait_for(lambda: len(env.takes) > takes or len(env.rejects) > rejects, 100,
                                f"decision on {name}")
        assert ok, f"no decision on {name}"
        if accept:
            assert len(env.takes) > takes, f"{name} was rejected"
            await env.wait_for(lambda: env.jobs[-1].ended, 30000, f"job end of {name}")
        else:
            assert len(env.rejects) > rejects, f"{name} was taken"
        await env.cycles(3)
    assert len(env.takes) == 4 and len(env.rejects) == 6
    env.check_results()
    finish(env)


class ReturnWatch:
    """Charged product passes that never issue, from the ports, against the returns seen.

    A pass is charged when G is loaded and issues when prod takes it with nonzero weights. One
    that is never issued must come back once through the skip port, with P_CYCLES times the
    share of its carrier (one carrier is active in these tests) and the epoch of its charge,
    within the bound after its job's abort or its singular report.
    """

    def __init__(self, env, car, bound):
        self.env, self.car, self.bound = env, car, bound
        self.charges = {}
        self.issued = set()
        self.singular_at = {}
        self.abort_at = {}
        self.returns = []
        self.stopped = False

    async def run(self):
        dut = self.env.dut
        ep_w = 4
        prev_epoch = epoch = 0
        prev_g = 0
        while not self.stopped:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            cycle = self.env.cycle
            u = dut.u_sched
            if int(u.arr_charge.value):
                epoch = int(u.arr_epoch.value) >> (ep_w * self.car) & 0xF
            aborted = int(dut.job_aborted_o.value)
            for (car, jslot), job in list(self.env.live.items()):
                if car == self.car and aborted >> (2 * car + jslot) & 1:
                    self.abort_at.setdefault(id(job), cycle)
            g_valid = int(dut.g_valid_o.value)
            if g_valid and not prev_g and int(dut.g_car_o.value) == self.car:
                job = self.env.live[(self.car, int(dut.g_jslot_o.value))]
                self.charges[(id(job), int(dut.g_sub_o.value))] = (job, prev_epoch)
            prev_g = g_valid
            if int(dut.p_valid_o.value) and int(dut.p_ready_i.value) and int(dut.p_car_o.value) == self.car:
                job = self.env.live[(self.car, int(dut.p_jslot_o.value))]
                if not int(dut.p_zero_o.value):
                    self.issued.add((id(job), int(dut.p_sub_o.value)))
            if int(dut.c_done_valid_i.value) and int(dut.c_singular_i.value):
                owner = self.env.ctx_owner.get(int(dut.c_done_ctx_i.value))
                if owner and owner[0].car == self.car:
                    self.singular_at.setdefault((id(owner[0]), owner[1]), cycle)
            if int(u.arr_skip.value):
                self.returns.append((cycle, int(u.arr_skip_car.value),
                                     int(u.arr_skip_amount.value), int(u.arr_skip_epoch.value)))
            prev_epoch = epoch

    def check(self, share):
        env = self.env
        amount = env.build.p_cycles * share
        want = []
        for key, (job, epoch) in self.charges.items():
            if key in self.issued:
                continue
            times = [t for t in (self.singular_at.get(key), self.abort_at.get(id(job)))
                     if t is not None]
            if not times:
                env.fail(f"charged subband {key[1]} of job {job.desc['tag']} neither issued, "
                         "singular nor aborted")
                continue
            want.append((min(times), epoch))
        got = [(cycle, epoch) for cycle, car, value, epoch in self.returns]
        for cycle, car, value, epoch in self.returns:
            if car != self.car or value != amount:
                env.fail(f"return at {cycle} to carrier {car} of {value}, expected carrier "
                         f"{self.car} and {amount}")
        if sorted(e for _, e in want) != sorted(e for _, e in got):
            env.fail(f"returned epochs {sorted(e for _, e in got)}, charged and never issued "
                     f"{sorted(e for _, e in want)}")
        known = sorted(t for t, _ in want)
        seen = sorted(t for t, _ in got)
        for k, s in zip(known, seen):
            if s > k + self.bound:
                env.fail(f"a return came {s - k} cycles after the pass was known not to issue")
        return len(want)


async def watch_returns(env, car=0):
    watch = ReturnWatch(env, car, bound=2 * env.build.cars * CTX_PER_CAR + 8)
    cocotb.start_soon(watch.run())
    return watch


@cocotb.test()
async def test_returns_after_abort_in_every_stage(dut):
    """Every charged pass that a deadline abort or a singular subband leaves unissued returns once."""
    env = await start(dut, seed=13, fetch_latency=30, chol_latency=600, strobe_period=400)
    env.rec_ready_prob = 0.4
    env.path_of = mixed_paths(env, exact_every=3)
    env.singular_of = lambda job, sub: sub % 5 == 1
    share = 7
    enable(env, 0, nsub=40, share_a=share)
    watch = await watch_returns(env)
    env.push(0, env.descriptor(0, deadline=3000))
    env.push(0, env.descriptor(0, deadline=9000))
    env.push(0, env.descriptor(0))
    seen = set()

    async def stages():
        while not env.deadline_pulses:
            await env.cycles(1)
            for owner in env.ctx_owner.values():
                seen.add(owner[2])

    cocotb.start_soon(stages())
    await env.wait_for(lambda: len(env.jobs) == 3 and all(j.ended for j in env.jobs), 120000,
                       "all jobs end")
    await env.cycles(50)
    watch.stopped = True
    env.check_results()
    count = watch.check(share)
    dut._log.info(f"stages at the first deadline {sorted(seen)}, passes returned {count}")
    for stage in ("gram", "series", "cwait", "chol", "pwait"):
        assert stage in seen, f"no subband in {stage} when the deadline came"
    assert count >= 6, f"only {count} passes returned"
    finish(env)


@cocotb.test()
async def test_returns_after_disable(dut):
    """Clearing the enable returns every charged pass of both aborted jobs once."""
    env = await start(dut, seed=14, strobe_period=5000, chol_latency=400)
    env.path_of = mixed_paths(env)
    share = 3
    enable(env, 0, nsub=20, share_a=share)
    watch = await watch_returns(env)
    for _ in range(3):
        env.push(0, env.descriptor(0))
    await env.wait_for(lambda: len(env.admissions) >= 6 and len(env.takes) == 2, 40000,
                       "work in flight")
    env.cfg[0]["enable"] = 0
    await env.wait_for(lambda: all(j.ended for j in env.jobs), 40000, "aborted jobs end")
    await env.cycles(50)
    watch.stopped = True
    env.check_results()
    count = watch.check(share)
    dut._log.info(f"passes returned after the disable {count}")
    assert count >= 1, "no pass was in flight at the disable"
    finish(env)


@cocotb.test()
async def test_returns_of_singular_subbands(dut):
    """Singular subbands of a job that runs to its flip return their product pass once each."""
    env = await start(dut, seed=15, chol_latency=100)
    env.path_of = mixed_paths(env, exact_every=2)
    env.singular_of = lambda job, sub: sub % 3 != 2
    share = 200
    enable(env, 0, nsub=12, share_a=share)
    watch = await watch_returns(env)
    env.push(0, env.descriptor(0))
    await env.wait_for(lambda: env.jobs and env.jobs[0].ended, 60000, "job end")
    await env.cycles(50)
    watch.stopped = True
    env.check_results()
    assert env.jobs[0].flipped
    count = watch.check(share)
    singular = sum(1 for r in env.jobs[0].results.values() if r["result"] == 2)
    assert count == singular and count > 0, f"{count} returns for {singular} singular subbands"
    finish(env)


@cocotb.test()
async def test_waiting_job_aborted_while_running_job_fetched(dut):
    """A waiting job aborted by its deadline gets no fill while the running job is fully fetched."""
    env = await start(dut, seed=16, chol_latency=2500, strobe_period=300)
    env.path_of = lambda job, sub: (PATH_EXACT, 0) if job.order == 0 else (PATH_SERIES, 3)
    enable(env, 0, nsub=2)
    env.push(0, env.descriptor(0))
    await env.wait_for(lambda: env.takes, 200, "first take")
    env.cfg[0]["nsub"] = 9
    env.push(0, env.descriptor(0, deadline=env.cycle + 400))
    await env.wait_for(lambda: env.deadline_pulses, 1000, "deadline of the waiting job")
    first, second = env.jobs
    assert not first.ended and first.fetched == {0, 1}, "the running job should be fully fetched"
    assert second.fetched and len(second.fetched) < second.nsub
    fetched = set(second.fetched)
    await env.wait_for(lambda: second.ended, 20000, "aborted job end")
    assert second.fetched == fetched, "the aborted waiting job was fetched after its abort"
    assert all(r["result"] == RES_STALE for r in second.results.values())
    await env.wait_for(lambda: first.ended, 20000, "running job end")
    assert first.flipped
    env.check_results()
    finish(env)


@cocotb.test()
async def test_next_job_prefetched_while_aborted_job_drains(dut):
    """A job taken behind an aborted job that still waits for chol is prefetched at once."""
    env = await start(dut, seed=17, chol_latency=3000, strobe_period=300)
    env.path_of = lambda job, sub: (PATH_EXACT, 0) if job.order == 0 else (PATH_SERIES, 3)
    enable(env, 0, nsub=2)
    env.push(0, env.descriptor(0, deadline=1500))
    await env.wait_for(lambda: env.deadline_pulses, 2000, "deadline of the first job")
    first = env.jobs[0]
    held = sorted(owner[2] for owner in env.ctx_owner.values() if owner[0] is first)
    assert held == ["chol", "chol"], f"first job holds {held} at its abort"
    env.cfg[0]["nsub"] = 6
    env.push(0, env.descriptor(0))
    await env.wait_for(lambda: len(env.takes) == 2, 200, "take behind the aborted job")
    second = env.jobs[1]
    await env.cycles(100)
    assert not first.ended, "the aborted job ended before chol returned"
    assert len(second.fetched) >= 2, f"only {sorted(second.fetched)} prefetched behind the abort"
    await env.wait_for(lambda: second.ended, 40000, "second job end")
    assert first.end_cause == CAUSE_DEADLINE and second.flipped
    env.check_results()
    finish(env)


class DeficitModel:
    """Steps of the array levels by the accounting rule, with clears counted without wrap.

    Each cycle reads the inputs of the array admission and the returns that the context table
    makes. A carrier is kept while it is backlogged with a nonzero share, and it is cleared when
    it leaves the kept set. A return is credited only when its carrier has not been cleared
    since the charge it belongs to, however many clears that were. The only returns of these
    tests are those of one tracked subband, the first admission of its carrier. An update
    folds the inputs of an apply cycle and the select cycle after it, a carrier counts as kept
    in it only when kept in both, and its levels are seen four cycles after that select cycle.
    A leaver holds zero, a joiner enters at zero, two carriers that stay kept move apart by the
    difference of their folded steps, and no level moves between updates. The phase is read
    from the unit and checked to alternate.
    """

    STEP_LATENCY = 5  # cycles from the earlier input of an update to its levels

    def __init__(self, env, car):
        self.env, self.car = env, car
        b = env.build
        nc = b.cars
        self.nc = nc
        bound = nc * nc * (nc * CTX_PER_CAR + 2) * b.cost4 * 255
        self.width = bound.bit_length()
        self.clears = [0] * nc
        self.backlog_prev = [0] * nc
        self.keep_prev = [False] * nc
        self.charge = None  # (clears at the charge, share sum) of the tracked subband
        self.updates = {}  # cycle in which the levels show the update: (keep, carry, delta)
        self.pending = None  # keep and delta of the apply cycle input, folded with the next
        self.apply_prev = None
        self.cycle = 0
        self.deficits = []
        self.returns = []  # (kind, credited, clears since the charge, design epoch match)
        self.checked = 0
        self.stopped = False

    def unpack(self, value, width, signed=False):
        word = int(value)
        fields = []
        for c in range(self.nc):
            field = word >> (c * width) & ((1 << width) - 1)
            if signed and field >> (width - 1):
                field -= 1 << width
            fields.append(field)
        return fields

    def cleared_since_charge(self):
        return self.clears[self.car] - self.charge[0]

    def step(self):
        env = self.env
        u = env.dut.u_sched
        a = u.u_admit_array
        nc = self.nc
        backlog = self.unpack(a.backlog_i.value, 1)
        share = self.unpack(a.share_i.value, 8)
        gain = int(a.gain_i.value)
        charge = int(a.charge_valid_i.value)
        charge_car = int(a.charge_idx_i.value)
        keep = [bool(backlog[c]) and share[c] != 0 for c in range(nc)]
        share_sum = sum(share[c] for c in range(nc) if keep[c])
        delta = [share[c] if gain else 0 for c in range(nc)]
        if charge:
            delta[charge_car] -= env.build.cost4 * share_sum
            if charge_car == self.car and self.charge is None:
                self.charge = (self.clears[self.car], share_sum)

        epochs = self.unpack(a.epoch_q.value, 4)
        for kind, steps in (("refund", 3 * env.build.s_cycles), ("skip", env.build.p_cycles)):
            if not int(getattr(u, f"arr_{kind}").value):
                continue
            car = int(getattr(u, f"arr_{kind}_car").value)
            amount = int(getattr(u, f"arr_{kind}_amount").value)
            epoch = int(getattr(u, f"arr_{kind}_epoch").value)
            if car != self.car or self.charge is None:
                env.fail(f"{kind} to carrier {car} outside the tracked subband")
                continue
            want = steps * self.charge[1]
            if amount != want:
                env.fail(f"{kind} of {amount}, expected {want}")
            credited = self.cleared_since_charge() == 0
            self.returns.append((kind, credited, self.cleared_since_charge(),
                                 epoch == epochs[car], keep[car]))
            if credited:
                delta[car] += want

        self.backlog_prev = backlog
        if int(a.apply_q.value):
            self.pending = (keep, delta)
            return
        if self.pending is None:
            # the model started between the two inputs of this update
            self.updates[self.cycle + 4] = None
        else:
            keep = [keep[c] and self.pending[0][c] for c in range(nc)]
            delta = [delta[c] + self.pending[1][c] for c in range(nc)]
        carry = [keep[c] and self.keep_prev[c] for c in range(nc)]
        if self.pending is not None:
            self.updates[self.cycle + 4] = (keep, carry, delta)
        self.pending = None
        for c in range(nc):
            if self.keep_prev[c] and not keep[c]:
                self.clears[c] += 1
        self.keep_prev = keep

    def check(self):
        env = self.env
        self.deficits.append(self.unpack(env.dut.u_sched.u_admit_array.level_q.value,
                                         self.width))
        apply = int(env.dut.u_sched.u_admit_array.apply_q.value)
        if self.apply_prev is not None and apply == self.apply_prev:
            env.fail(f"admission phase {apply} in two cycles running")
        self.apply_prev = apply
        self.cycle += 1
        if len(self.deficits) < 2:
            return
        now, before = self.deficits[-1], self.deficits[-2]
        if self.cycle not in self.updates:
            if self.cycle > 8:
                if now != before:
                    env.fail(f"levels moved from {before} to {now} outside an update")
                self.checked += 1
            return
        update = self.updates.pop(self.cycle)
        if update is None:
            return
        keep, carry, delta = update
        for c in range(self.nc):
            if not keep[c] and now[c] != 0:
                env.fail(f"carrier {c} is not kept but holds {now[c]}")
            if keep[c] and not carry[c] and now[c] != 0:
                env.fail(f"carrier {c} joined at {now[c]}, expected 0")
        kept = [c for c in range(self.nc) if carry[c]]
        for a, b in zip(kept, kept[1:]):
            seen = (now[a] - now[b]) - (before[a] - before[b])
            if seen != delta[a] - delta[b]:
                env.fail(f"carriers {a} and {b} moved apart by {seen}, "
                         f"expected {delta[a] - delta[b]}")
        self.checked += 1

    async def run(self):
        while not self.stopped:
            await FallingEdge(self.env.dut.clk_i)
            await ReadOnly()
            self.check()
            self.step()


async def clears_in_flight(dut, clears, seed):
    """Carrier 0 takes the exact path for its first subband, which chol holds and then reports
    singular. While it is held, carrier 0's share is written to 0 and back until it has been
    cleared the given number of times, so its product pass comes back after that many clears.
    Carrier 1's share is rewritten in between, which clears nothing."""
    env = await start(dut, seed=seed, fetch_latency=8, chol_latency=100000, strobe_period=0)
    tracked = 0
    env.path_of = lambda job, sub: ((PATH_EXACT, 0) if job.car == tracked and sub == 0
                                    else (PATH_SERIES, 4))
    env.singular_of = lambda job, sub: job.car == tracked and sub == 0
    enable(env, 0, nsub=60, share_a=1)
    enable(env, 1, nsub=60, share_a=200)
    model = DeficitModel(env, tracked)
    cocotb.start_soon(model.run())

    # G is held busy until every context is fetched, so that carrier 0 stays backlogged after
    # its first admission
    env.gram = dict(blocked=True)
    env.push(0, env.descriptor(0))
    env.push(1, env.descriptor(1))
    await env.wait_for(lambda: sum(o[2] == "held" for o in env.ctx_owner.values())
                       == 2 * CTX_PER_CAR, 500, "every context fetched")
    env.gram = None

    await env.wait_for(lambda: any(c["job"].car == tracked for c in env.chol), 20000,
                       "tracked subband in chol")
    first = next(j for j in env.jobs if j.car == tracked)
    assert first.admitted[0] == 0, f"carrier 0 admitted {first.admitted} before its subband 0"
    await env.cycles(50)
    assert model.charge is not None and model.cleared_since_charge() == 0, \
        f"carrier 0 cleared {model.cleared_since_charge()} times before the share writes"

    writes = 0
    for write in range(4):
        env.cfg[1]["share_a"] = 200 + (write + 1) % 2
        await env.cycles(20)
    assert model.cleared_since_charge() == 0, "a share write of carrier 1 cleared carrier 0"
    while model.cleared_since_charge() < clears:
        env.cfg[0]["share_a"] = 0
        writes += 1
        await env.wait_for(lambda: model.cleared_since_charge() >= min(clears, writes), 200,
                           f"clear {writes}")
        await env.cycles(20)
        env.cfg[0]["share_a"] = 1
        await env.cycles(20)
        assert writes < 4 * clears + 4, f"only {model.cleared_since_charge()} clears"
    held = next(c for c in env.chol if c["job"].car == tracked)
    held["due"] = env.cycle
    await env.wait_for(lambda: any(r[0] == "skip" for r in model.returns), 500,
                       "return of the tracked product pass")
    await env.cycles(DeficitModel.STEP_LATENCY + 20)
    model.stopped = True
    await env.cycles(2)

    kinds = [r[0] for r in model.returns]
    assert kinds == ["refund", "skip"], f"returns {model.returns}"
    skip = model.returns[1]
    dut._log.info(f"clears before the return {skip[2]}, credited {skip[1]}, "
                  f"epoch of the charge current {skip[3]}, carrier kept {skip[4]}, "
                  f"steps checked {model.checked}")
    assert skip[2] == clears, f"{skip[2]} clears before the return, {clears} wanted"
    assert skip[4], "carrier 0 was not backlogged when its pass came back"
    assert model.checked > 150
    finish(env)
    return skip


@cocotb.test()
async def test_return_without_clear(dut):
    """A product pass returned with no clear since its charge is credited."""
    skip = await clears_in_flight(dut, clears=0, seed=21)
    assert skip[1] and skip[3]


@cocotb.test()
async def test_return_after_15_clears(dut):
    """A product pass returned after 15 clears of its carrier is dropped."""
    await clears_in_flight(dut, clears=15, seed=22)


@cocotb.test()
async def test_return_after_16_clears(dut):
    """After 16 clears the four-bit epoch is back at the charge's value, and the pass is still
    dropped."""
    skip = await clears_in_flight(dut, clears=16, seed=23)
    assert skip[3], "the epoch did not come round to the charge's value"


@cocotb.test()
async def test_return_after_17_clears(dut):
    """A product pass returned after 17 clears of its carrier is dropped."""
    await clears_in_flight(dut, clears=17, seed=24)


class CholWaitWatch:
    """Checks the chol wait of an aborted job against the rule of the specification.

    A subband that waits in the chol handshake register (valid, chol not ready) in the first
    cycle t in which its job shows aborted is never offered to chol again from t + 1 on. It
    completes in the first cycle from t + 1 on without a chol done, so that the exact
    admission sees exactly one gain per cycle with a chol done or a drop, and no other gain.
    """

    def __init__(self, env, car):
        self.env, self.car = env, car
        self.aborted_prev = [0, 0]
        self.wait_cycles = 0  # cycles in a row with a subband of the carrier waiting
        self.withdrawn = None  # (car, jslot, sub) waiting at the abort
        self.abort_cycle = None
        self.on_abort = None
        self.dones = set()
        self.gains = set()
        self.stopped = False

    def _read(self, name):
        return int(getattr(self.env.dut, name).value)

    async def run(self):
        env, dut = self.env, self.env.dut
        while not self.stopped:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            cycle = env.cycle
            aborted = self._read("job_aborted_o")
            valid = self._read("job_valid_o")
            c_valid, c_ready = self._read("c_valid_o"), self._read("c_ready_i")
            offered = (self._read("c_car_o"), self._read("c_jslot_o"), self._read("c_sub_o"))
            if self._read("c_done_valid_i"):
                self.dones.add(cycle)
            if int(dut.u_sched.u_admit_exact.gain_i.value):
                self.gains.add(cycle)

            waiting = c_valid and not c_ready and offered[0] == self.car
            self.wait_cycles = self.wait_cycles + 1 if waiting else 0

            # first cycle of an abort
            for slot in range(2):
                bit = 2 * self.car + slot
                now = (aborted >> bit & 1) and (valid >> bit & 1)
                if now and not self.aborted_prev[slot] and self.abort_cycle is None:
                    self.abort_cycle = cycle
                    if waiting and offered[1] == slot:
                        self.withdrawn = offered
                    if self.on_abort:
                        self.on_abort(cycle)
                self.aborted_prev[slot] = now

            if self.withdrawn and cycle > self.abort_cycle and c_valid and \
                    offered == self.withdrawn:
                env.fail(f"withdrawn subband {offered} offered to chol {cycle - self.abort_cycle}"
                         f" cycles after the abort, taken {bool(c_ready)}")

    def drop_cycle(self):
        cycle = self.abort_cycle + 1
        while cycle in self.dones:
            cycle += 1
        return cycle

    def check(self):
        assert self.withdrawn, "no subband waited for chol when its job was aborted"
        want = self.dones | {self.drop_cycle()}
        missing = sorted(want - self.gains)
        extra = sorted(self.gains - want)
        assert not missing and not extra, (
            f"exact gains differ from chol dones and the drop (abort in {self.abort_cycle}, "
            f"drop due in {self.drop_cycle()}): missing {missing[:8]}, extra {extra[:8]}")


async def chol_wait_setup(dut, seed, deadline=None):
    """Carrier 0 sends exact subbands to a chol held busy, so one waits in the register."""
    env = await start(dut, seed=seed, chol_latency=3000, strobe_period=400)
    env.path_of = lambda job, sub: (PATH_EXACT, 0)
    enable(env, 0, nsub=6)
    watch = CholWaitWatch(env, car=0)
    cocotb.start_soon(watch.run())
    env.push(0, env.descriptor(0, deadline=deadline))
    return env, watch


async def chol_wait_end(env, watch, cause):
    job = env.jobs[0]
    await env.wait_for(lambda: job.ended, 20000, "aborted job end")
    await env.wait_for(lambda: int(env.dut.status_idle_o.value) & 1, 100, "idle carrier")
    watch.stopped = True
    env.check_results()
    assert not job.flipped and job.end_cause == cause
    bad = {s: r for s, r in job.results.items() if (r["result"], r["cause"]) != (RES_STALE, cause)}
    assert not bad, f"results other than stale with cause {cause}: {bad}"
    sub = watch.withdrawn[2]
    assert job.results[sub]["source"] == "sched", "the withdrawn subband was not recorded stale"
    finish(env)
    watch.check()


@cocotb.test()
async def test_chol_wait_dropped_at_disable(dut):
    """A subband waiting for a busy chol when its job is disabled is never taken and completes."""
    env, watch = await chol_wait_setup(dut, seed=25)
    await env.wait_for(lambda: watch.wait_cycles >= 20, 3000, "a subband waiting for chol")
    env.cfg[0]["enable"] = 0
    await env.wait_for(lambda: watch.abort_cycle is not None, 50, "abort")
    await chol_wait_end(env, watch, CAUSE_DISABLE)


@cocotb.test()
async def test_chol_wait_dropped_with_chol_done(dut):
    """A drop that meets a chol done waits a cycle, so each cycle has one exact completion."""
    env, watch = await chol_wait_setup(dut, seed=26, deadline=2000)

    def done_next_cycle(cycle):
        if env.chol:
            env.chol[0]["due"] = cycle + 1

    watch.on_abort = done_next_cycle
    await env.wait_for(lambda: watch.abort_cycle is not None, 2500, "deadline abort")
    await env.cycles(3)
    assert watch.abort_cycle + 1 in watch.dones, "no chol done in the cycle after the abort"
    await chol_wait_end(env, watch, CAUSE_DEADLINE)


class StageWaitWatch:
    """Takes by gram (G) or prod (P) of a subband that waited there when its job was aborted."""

    def __init__(self, env, car, stage):
        self.env, self.car, self.stage = env, car, stage
        self.wait_cycles = 0
        self.abort_cycle = None
        self.withdrawn = None
        self.takes = []  # (cycle, (car, jslot, sub)) after the abort
        self.stopped = False
        self.at_abort = None

    async def run(self):
        env, dut = self.env, self.env.dut
        s = self.stage.lower()
        while not self.stopped:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            cycle = env.cycle
            valid = int(getattr(dut, f"{s}_valid_o").value)
            ready = int(getattr(dut, f"{s}_ready_i").value)
            offered = (int(getattr(dut, f"{s}_car_o").value), int(getattr(dut, f"{s}_jslot_o").value),
                       int(getattr(dut, f"{s}_sub_o").value))
            waiting = valid and not ready and offered[0] == self.car
            self.wait_cycles = self.wait_cycles + 1 if waiting else 0
            aborted = int(dut.job_aborted_o.value) & int(dut.job_valid_o.value)
            if self.abort_cycle is None and aborted >> (2 * self.car) & 3:
                self.abort_cycle = cycle
                self.at_abort = (valid, ready, offered, self.wait_cycles)
                if waiting:
                    self.withdrawn = offered
            if self.abort_cycle is not None and valid and ready and offered == self.withdrawn:
                self.takes.append((cycle, offered))


async def stage_wait_abort(dut, stage, seed, exact=False, wait=10):
    env = await start(dut, seed=seed, chol_latency=60 if exact else 300)
    if exact:
        # chol finishes subbands while prod holds the array
        env.path_of = lambda job, sub: (PATH_EXACT, 0)
    enable(env, 0, nsub=8)
    watch = StageWaitWatch(env, 0, stage)
    cocotb.start_soon(watch.run())
    env.push(0, env.descriptor(0))
    await env.wait_for(lambda: watch.wait_cycles >= wait, 20000, f"a subband waiting for {stage}")
    assert not env.errors, env.errors[0]
    env.cfg[0]["enable"] = 0
    await env.wait_for(lambda: watch.abort_cycle is not None, 50, "abort")
    job = env.jobs[0]
    await env.wait_for(lambda: job.ended, 20000, "aborted job end")
    watch.stopped = True
    assert watch.withdrawn, f"no subband waited for {stage} when its job was aborted: {watch.at_abort}"
    late = [(cycle - watch.abort_cycle, token) for cycle, token in watch.takes if cycle > watch.abort_cycle]
    dut._log.info("%s wait at the abort in cycle %d: %s, taken after the abort %s", stage, watch.abort_cycle,
                  watch.withdrawn, late)
    assert not late, (f"{stage} took subband {watch.withdrawn} of the job aborted in cycle {watch.abort_cycle}"
                      f" {late[0][0]} cycles after the abort")
    finish(env)


@cocotb.test()
async def test_gram_wait_at_abort(dut):
    """A subband waiting for a busy gram when its job is disabled is not computed."""
    await stage_wait_abort(dut, "G", seed=27)


@cocotb.test()
async def test_prod_wait_at_abort(dut):
    """A subband waiting for a busy prod when its job is disabled is not computed."""
    await stage_wait_abort(dut, "P", seed=28, exact=True)



class AccountWatch:
    """Charges of the array admission against the array's issue cycles and the returns.

    A subband is charged COST_TERMS4 times the share sum of its charge in the cycle before G
    shows it. The share sum is computed from the programmed shares of the carriers that are
    backlogged at the admission's input, and it must be steady around the charge. Issue cycles
    are counted by pass owner in the array model. Returns are read at the refund and skip ports
    of u_admit_array, as they arrive (before the gate of the current bit) and as they are
    offered (refund_valid_i, skip_valid_i). A clear of a carrier shows as a change of its epoch.
    """

    STEADY = 8  # cycles before and after a charge with unchanged backlog and shares

    def __init__(self, env):
        self.env = env
        self.nc = env.build.cars
        self.history = []  # (cycle, backlog, shares)
        self.charges = []  # dict(cycle, car, epoch, key, sum)
        self.loading = None
        self.fires = {}  # key: issue cycles
        self.fire_cycles = set()
        self.gain_cycles = set()
        self.issued = set()  # keys taken by prod with nonzero weights
        self.gram_taken = set()
        self.decisions = []  # (cycle, key, path, terms)
        self.arrivals = dict(refund=[], skip=[])
        self.clears = [[] for _ in range(self.nc)]
        self.epochs = None
        self.stopped = False
        array_step = env._array_step

        def counted_step(out):
            before = env.array_pass
            array_step(out)
            if out["fire"]:
                owner = (env.array_pass or before)["owner"]
                key = (id(owner["job"]), owner["sub"])
                self.fires[key] = self.fires.get(key, 0) + 1
                self.fire_cycles.add(env.cycle)

        env._array_step = counted_step

    def _field(self, value, index, width):
        return int(value) >> (index * width) & ((1 << width) - 1)

    def _read(self, name):
        return int(getattr(self.env.dut, name).value)

    async def run(self):
        env, dut = self.env, self.env.dut
        admit = dut.u_sched.u_admit_array
        sched = dut.u_sched
        prev_g = 0
        while not self.stopped:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            cycle = env.cycle
            backlog = int(admit.backlog_i.value)
            shares = tuple(env.cfg[c]["share_a"] for c in range(self.nc))
            self.history.append((cycle, backlog, shares))
            epochs = [self._field(admit.epoch_o.value, c, 4) for c in range(self.nc)]
            if self.epochs is not None:
                for c in range(self.nc):
                    if epochs[c] != self.epochs[c]:
                        self.clears[c].append(cycle)
            self.epochs = epochs
            if int(admit.gain_i.value):
                self.gain_cycles.add(cycle)

            # charge, then the subband that G shows a cycle later
            g_valid = self._read("g_valid_o")
            if g_valid and not prev_g:
                car = self._read("g_car_o")
                job = env.live.get((car, self._read("g_jslot_o")))
                if self.loading is None or self.loading["car"] != car or job is None:
                    env.fail(f"G shows carrier {car} without a charge of that carrier")
                else:
                    self.loading["key"] = (id(job), self._read("g_sub_o"))
                    self.loading["job"] = job
                    self.loading["sub"] = self._read("g_sub_o")
                self.loading = None
            prev_g = g_valid
            if int(admit.charge_valid_i.value):
                if self.loading is not None:
                    env.fail(f"second charge in cycle {cycle} before G showed the first")
                car = int(admit.charge_idx_i.value)
                self.loading = dict(cycle=cycle, car=car, epoch=epochs[car], key=None)
                self.charges.append(self.loading)

            if g_valid and self._read("g_ready_i"):
                job = env.live.get((self._read("g_car_o"), self._read("g_jslot_o")))
                if job is not None:
                    self.gram_taken.add((id(job), self._read("g_sub_o")))

            # path decisions and product issues
            if self._read("dec_valid_i"):
                owner = env.ctx_owner.get(self._read("dec_ctx_i"))
                if owner is not None:
                    self.decisions.append((cycle, (id(owner[0]), owner[1]),
                                           self._read("dec_path_i"), self._read("dec_terms_i")))
            if self._read("p_valid_o") and self._read("p_ready_i") and not self._read("p_zero_o"):
                job = env.live.get((self._read("p_car_o"), self._read("p_jslot_o")))
                if job is not None:
                    self.issued.add((id(job), self._read("p_sub_o")))

            # returns at the admission's ports
            for kind in ("refund", "skip"):
                if not int(getattr(sched, f"arr_{kind}").value):
                    continue
                car = int(getattr(admit, f"{kind}_idx_i").value)
                epoch = int(getattr(admit, f"{kind}_epoch_i").value)
                valid = int(getattr(admit, f"{kind}_valid_i").value)
                self.arrivals[kind].append(dict(
                    cycle=cycle, car=car, amount=int(getattr(admit, f"{kind}_i").value),
                    epoch=epoch, valid=valid, taken=bool(valid) and epoch == epochs[car]))

    def share_sum(self, charge):
        """Share sum of a charge from the programmed shares, or None when the shares or the
        backlog of another carrier change near it."""
        car = charge["car"]
        others = ((1 << self.nc) - 1) & ~(1 << car)
        around = [h for h in self.history
                  if charge["cycle"] - self.STEADY <= h[0] <= charge["cycle"] + self.STEADY]
        if len(set((b & others, s) for _, b, s in around)) != 1:
            return None
        _, backlog, shares = around[0]
        return shares[car] + sum(shares[c] for c in range(self.nc)
                                 if c != car and backlog >> c & 1 and shares[c])

    def check_fires(self):
        """Every issue cycle of the array model was counted for a subband."""
        span = {h[0] for h in self.history}
        fires = {t for t in self.fire_cycles if t in span}
        assert fires == self.gain_cycles, (
            "issue cycles counted by subband and gains differ in "
            f"{sorted(fires ^ self.gain_cycles)[:8]}")

    def clears_between(self, car, first, last):
        return sum(1 for t in self.clears[car] if first < t <= last)

    def of_carrier(self, kind, car):
        return [a for a in self.arrivals[kind] if a["car"] == car]

    def check_taken(self, car):
        """A return is taken exactly when its carrier had no clear since the charge. The charge
        is the last one of the carrier before the arrival with the arrival's epoch, and the
        charges of one epoch have no clear between them."""
        for kind in ("refund", "skip"):
            for a in self.of_carrier(kind, car):
                charge = [c for c in self.charges if c["car"] == car and c["cycle"] < a["cycle"]
                          and c["epoch"] == a["epoch"]]
                if not charge:
                    self.env.fail(f"{kind} in cycle {a['cycle']} with epoch {a['epoch']} of no "
                                  "charge")
                    continue
                want = self.clears_between(car, charge[-1]["cycle"], a["cycle"]) == 0
                if a["taken"] != want:
                    self.env.fail(f"{kind} of {a['amount']} in cycle {a['cycle']} taken "
                                  f"{a['taken']}, expected {want}")

    def ledger(self, car):
        """Subbands charged to the carrier, each with its share sum and issue cycles."""
        b = self.env.build
        rows = []
        for charge in self.charges:
            if charge["car"] != car:
                continue
            total = self.share_sum(charge)
            if charge["key"] is None or total is None:
                self.env.fail(f"charge in cycle {charge['cycle']} without a subband or with an "
                              "unsteady share sum")
                continue
            rows.append(dict(charge, sum=total, cost=b.cost4 * total,
                             fires=self.fires.get(charge["key"], 0)))
        return rows


def returns_once(env, watch, car, kind, want, epoch, after):
    """The arrivals of one kind to the carrier from cycle after on carry exactly the amounts in
    want, each with the epoch of the charge."""
    got = [a for a in watch.of_carrier(kind, car) if a["cycle"] > after]
    amounts = sorted(a["amount"] for a in got)
    if amounts != sorted(want):
        env.fail(f"{kind} arrivals to carrier {car} after cycle {after}: {amounts}, expected "
                 f"{sorted(want)}")
    for a in got:
        if a["epoch"] != epoch:
            env.fail(f"{kind} of {a['amount']} in cycle {a['cycle']} with epoch {a['epoch']}, "
                     f"charge epoch {epoch}")
    return got


async def account_gram_wait(dut, seed, share, clear_first):
    """Carrier 0's subband waits in G for a busy gram when its job is disabled. Carrier 1 runs
    a long job with a high share, so carrier 0 leaves with debt and is not cleared, unless
    clear_first writes carrier 0's share to 0 before the disable, which clears it at once."""
    env = await start(dut, seed=seed, chol_latency=300)
    env.path_of = lambda job, sub: (PATH_SERIES, 4)
    b = env.build
    enable(env, 0, nsub=8, share_a=share)
    enable(env, 1, nsub=40, share_a=200)
    watch = AccountWatch(env)
    cocotb.start_soon(watch.run())
    stage = StageWaitWatch(env, 0, "G")
    cocotb.start_soon(stage.run())

    # carrier 1 fills G and its other contexts before carrier 0 joins, then gram takes it
    env.gram = dict(blocked=True)
    env.push(1, env.descriptor(1))
    await env.wait_for(lambda: sum(o[2] == "held" and o[0].car == 1
                                   for o in env.ctx_owner.values()) == CTX_PER_CAR - 1, 2000,
                       "carrier 1 backlogged")
    env.push(0, env.descriptor(0))
    await env.wait_for(lambda: any(o[2] == "held" and o[0].car == 0
                                   for o in env.ctx_owner.values()), 2000, "carrier 0 backlogged")
    await env.cycles(AccountWatch.STEADY + 2)
    env.gram = None
    await env.wait_for(lambda: stage.wait_cycles >= 10, 4000, "carrier 0 waiting for gram")
    assert not env.errors, env.errors[0]
    charge = next(c for c in reversed(watch.charges) if c["car"] == 0)
    if clear_first:
        env.cfg[0]["share_a"] = 0
        await env.wait_for(lambda: watch.clears_between(0, charge["cycle"], env.cycle), 40,
                           "clear of carrier 0")
        await env.cycles(2)
    env.cfg[0]["enable"] = 0
    await env.wait_for(lambda: stage.abort_cycle is not None, 50, "abort")
    job = next(j for j in env.jobs if j.car == 0)
    await env.wait_for(lambda: job.ended, 20000, "aborted job end")
    await env.cycles(40)
    watch.stopped = stage.stopped = True
    await env.cycles(2)

    assert stage.withdrawn and stage.withdrawn[0] == 0, f"no subband of carrier 0 waited: " \
        f"{stage.at_abort}"
    assert not [t for t in stage.takes if t[0] > stage.abort_cycle], "gram took the subband"
    rows = watch.ledger(0)
    assert len(rows) == 1, f"carrier 0 charged {len(rows)} times, expected its one admission"
    row = rows[0]
    assert row["key"] == (id(job), stage.withdrawn[2]), "the charge is not the waiting subband's"
    assert row["sum"] == share + 200, f"share sum {row['sum']} at the charge, expected both"
    assert row["fires"] == 0, f"the array issued {row['fires']} cycles for the withdrawn subband"
    total = row["sum"]
    refunds = returns_once(env, watch, 0, "refund", [3 * b.s_cycles * total, b.g_cycles * total],
                           row["epoch"], row["cycle"])
    skips = returns_once(env, watch, 0, "skip", [b.p_cycles * total], row["epoch"], row["cycle"])
    cleared = [watch.clears_between(0, row["cycle"], a["cycle"]) for a in refunds + skips]
    offered = sum(a["amount"] for a in refunds + skips if a["valid"])
    watch.check_taken(0)
    dut._log.info(f"carrier 0 charged {row['cost']} (share sum {total}) in cycle {row['cycle']}, "
                  f"withdrawn in {stage.abort_cycle}, returns "
                  f"{[(a['cycle'], a['amount'], a['valid']) for a in refunds + skips]}, "
                  f"clears before them {cleared}")
    if clear_first:
        assert all(cleared), "a return arrived before the clear"
        assert offered == 0, f"returns of {offered} offered after the clear"
    else:
        assert not any(cleared), f"carrier 0 was cleared before its returns ({cleared})"
        assert offered == row["cost"], f"returned {offered} of the charge {row['cost']}"
        assert all(a["taken"] for a in refunds + skips), "a return was not taken"
    assert len(refunds) + len(skips) == 3
    watch.check_fires()
    finish(env)


@cocotb.test()
async def test_gram_wait_returns(dut):
    """The withdrawn subband's Gram pass, series steps and product pass come back once each."""
    await account_gram_wait(dut, seed=31, share=3, clear_first=False)


@cocotb.test()
async def test_gram_wait_returns_after_clear(dut):
    """Returns of a withdrawn subband whose carrier was cleared arrive and are not offered."""
    await account_gram_wait(dut, seed=32, share=5, clear_first=True)


@cocotb.test()
async def test_prod_wait_returns(dut):
    """The product pass of a subband withdrawn from the prod wait comes back once as a skip."""
    env = await start(dut, seed=33, chol_latency=60)
    env.path_of = lambda job, sub: (PATH_EXACT, 0)
    b = env.build
    share = 6
    enable(env, 0, nsub=8, share_a=share)
    watch = AccountWatch(env)
    cocotb.start_soon(watch.run())
    stage = StageWaitWatch(env, 0, "P")
    cocotb.start_soon(stage.run())
    env.push(0, env.descriptor(0))
    await env.wait_for(lambda: stage.wait_cycles >= 10, 20000, "a subband waiting for prod")
    assert not env.errors, env.errors[0]
    env.cfg[0]["enable"] = 0
    await env.wait_for(lambda: stage.abort_cycle is not None, 50, "abort")
    job = env.jobs[0]
    await env.wait_for(lambda: job.ended, 20000, "aborted job end")
    await env.cycles(40)
    watch.stopped = stage.stopped = True
    await env.cycles(2)

    assert stage.withdrawn, f"no subband waited for prod: {stage.at_abort}"
    assert not [t for t in stage.takes if t[0] > stage.abort_cycle], "prod took the subband"
    rows = watch.ledger(0)
    withdrawn = (id(job), stage.withdrawn[2])
    row = next((r for r in rows if r["key"] == withdrawn), None)
    assert row is not None, f"no charge of the withdrawn subband: {env.errors[:4]}"
    assert all(r["sum"] == share for r in rows), "share sum other than the carrier's share"
    assert row["fires"] == b.g_cycles, f"the array issued {row['fires']} cycles for the " \
        f"withdrawn subband, expected its Gram pass of {b.g_cycles}"
    assert withdrawn not in watch.issued

    # every decision of the exact path returns three series steps, a subband that the same
    # disable withdraws from the gram wait returns its series steps and its Gram pass, and
    # nothing else comes back through the refund port, so the withdrawn subband adds none
    decided = [d for d in watch.decisions if d[1] in {r["key"] for r in rows}]
    want = [3 * b.s_cycles * share] * len(decided)
    for r in rows:
        if r["key"] not in watch.gram_taken:
            want += [3 * b.s_cycles * share, b.g_cycles * share]
    refunds = watch.of_carrier("refund", 0)
    if sorted(a["amount"] for a in refunds) != sorted(want):
        env.fail(f"refunds {[a['amount'] for a in refunds]}, expected {sorted(want)}")
    mine = [d for d in decided if d[1] == withdrawn and d[0] > row["cycle"]]
    assert len(mine) == 1, f"{len(mine)} decisions of the withdrawn subband"

    # one skipped product pass for each charged subband that prod did not take
    unissued = [r for r in rows if r["key"] not in watch.issued]
    skips = watch.of_carrier("skip", 0)
    if sorted((a["amount"], a["epoch"]) for a in skips) != \
            sorted((b.p_cycles * share, r["epoch"]) for r in unissued):
        env.fail(f"skips {[(a['amount'], a['epoch']) for a in skips]}, expected one of "
                 f"{b.p_cycles * share} for each of {len(unissued)} unissued subbands")
    after = [a for a in skips if a["cycle"] > stage.abort_cycle]
    watch.check_taken(0)

    # charges against issue cycles and every return that arrived
    charged = sum(r["cost"] for r in rows)
    spent = sum(r["fires"] * r["sum"] for r in rows)
    back = sum(a["amount"] for a in refunds + skips)
    dut._log.info(f"withdrawn {stage.withdrawn} in {stage.abort_cycle}, {len(rows)} charges of "
                  f"{charged}, {len(rows) - len(decided)} withdrawn from the gram wait, issued "
                  f"{spent}, returned {back}, skips after the abort "
                  f"{[(a['cycle'], a['amount'], a['taken']) for a in after]}")
    assert charged == spent + back, f"charged {charged}, issued {spent} and returned {back}"
    watch.check_fires()

    # the only carrier leaves without debt, so the disable clears it, and a return is taken
    # only when it arrives before that clear
    assert after, "no skip after the disable"
    last = max(r["cycle"] for r in rows)
    assert watch.clears_between(0, last, watch.history[-1][0]), "the disable cleared nothing"
    finish(env)


@cocotb.test()
async def test_returns_balance_charges(dut):
    """Without an abort every charge is matched by issue cycles and returns."""
    env = await start(dut, seed=34, chol_latency=100)
    env.path_of = mixed_paths(env, exact_every=3)
    env.singular_of = lambda job, sub: sub % 5 == 1
    b = env.build
    share = 9
    enable(env, 0, nsub=20, share_a=share)
    watch = AccountWatch(env)
    cocotb.start_soon(watch.run())
    balances = []

    def quiet():
        return not (env.gram or env.dom or env.neu or env.chol or env.prod or env.array_pass
                    or env.array_pending or int(env.dut.g_valid_o.value))

    async def balance_at_job_ends():
        ended = 0
        while not watch.stopped:
            await env.cycles(1)
            now = sum(1 for j in env.jobs if j.ended)
            if now == ended:
                continue
            ended = now
            await env.cycles(20)
            if not quiet():
                continue
            rows = watch.ledger(0)
            returned = sum(a["amount"] for k in ("refund", "skip")
                           for a in watch.of_carrier(k, 0))
            issued = sum(r["fires"] * r["sum"] for r in rows)
            balances.append((env.cycle, sum(r["cost"] for r in rows), issued, returned))

    cocotb.start_soon(balance_at_job_ends())
    for _ in range(3):
        env.push(0, env.descriptor(0))
    await env.wait_for(lambda: len(env.jobs) == 3 and all(j.ended for j in env.jobs), 120000,
                       "all jobs end")
    await env.cycles(60)
    watch.stopped = True
    await env.cycles(2)
    env.check_results()
    assert all(j.flipped for j in env.jobs)

    rows = watch.ledger(0)
    assert len(rows) == 60 and len({r["key"] for r in rows}) == 60, \
        f"{len(rows)} charges for 60 subbands"
    assert all(r["sum"] == share for r in rows)
    path = {d[1]: (d[2], d[3]) for d in watch.decisions}
    assert len(path) == 60 and len(watch.decisions) == 60

    # decision refunds, in decision order
    want = []
    for _, key, p, terms in watch.decisions:
        steps = 3 if p == PATH_EXACT else 4 - terms
        if steps:
            want.append(steps * b.s_cycles * share)
    got = [a["amount"] for a in watch.of_carrier("refund", 0)]
    assert got == want, f"refunds {got[:10]}, expected {want[:10]} ({len(got)}, {len(want)})"

    # each subband's charge is its issue cycles, its decision's refund and its skipped pass
    by_key = {d[1]: 4 - d[3] if d[2] == PATH_SERIES else 3 for d in watch.decisions}
    for r in rows:
        issued = r["key"] in watch.issued
        back = by_key[r["key"]] * b.s_cycles * share + (0 if issued else b.p_cycles * share)
        if r["cost"] != r["fires"] * share + back:
            env.fail(f"subband {r['sub']} charged {r['cost']}, issued {r['fires'] * share} and "
                     f"returned {back}")
    singular = sum(1 for j in env.jobs for x in j.results.values() if x["result"] == 2)
    skips = watch.of_carrier("skip", 0)
    assert len(skips) == singular == sum(1 for r in rows if r["key"] not in watch.issued)
    assert all(a["amount"] == b.p_cycles * share for a in skips)
    watch.check_taken(0)

    # totals at the quiet points after job ends and at the end
    rows_total = (sum(r["cost"] for r in rows), sum(r["fires"] * r["sum"] for r in rows),
                  sum(a["amount"] for k in ("refund", "skip") for a in watch.of_carrier(k, 0)))
    balances.append((env.cycle,) + rows_total)
    dut._log.info(f"balances (cycle, charged, issued, returned) {balances}, singular {singular}")
    assert len(balances) >= 2
    for cycle, charged, issued, returned in balances:
        assert charged == issued + returned, f"cycle {cycle}: charged {charged}, issued " \
            f"{issued}, returned {returned}"
    watch.check_fires()
    finish(env)
