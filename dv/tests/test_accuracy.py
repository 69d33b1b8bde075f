from fractions import Fraction

import cocotb
import numpy as np

import bzf_jobs as jobs
from env.base import scenario_test
from model import channels, engine, numerics as nm

STROBE_PERIOD = 2000
EXACT_SIGMAS = ((1, 2), (5, 3))          # sigma^2 of 4 and 40 against a Gram diagonal near M
THRESHOLD_SIGMA = (1, -5)                # 1/32 against a Gram diagonal of 1/2
THRESHOLD_RATIOS = (0.2, 0.4, 0.6)


def exact_channels(build, rng):
    makers = (channels.rayleigh, channels.correlated, channels.line_of_sight, channels.rank_deficient,
              lambda b, r: channels.weaken_user(channels.rayleigh(b, r)))
    return [channels.quantize(make(build, rng)) for make in makers for _ in range(2)]


def threshold_channel(build, leak, seed, sigma2):
    """A channel with sigma^2 whose worst row meets a threshold code exactly, and that code."""
    sig = nm.align_sigma(sigma2[0], sigma2[1], 0)
    subband = channels.power_of_two_diagonal(build, np.random.default_rng(seed), leak, sig=sig)
    sub = nm.analyse(*subband, sigma2, (0, 0, 0))
    worst = max(range(build.layers), key=lambda i: Fraction(sub.rowsum[i], sub.diag[i]))
    assert (sub.rowsum[worst] << 16) % sub.diag[worst] == 0
    return subband, (sub.rowsum[worst] << 16) // sub.diag[worst]


def threshold_channels(build, sigma2, seed):
    placed = []
    for index, ratio in enumerate(THRESHOLD_RATIOS):
        low, high = 1, 8000
        while high - low > 1:
            middle = (low + high) // 2
            if threshold_channel(build, middle, seed + index, sigma2)[1] < ratio * 65536:
                low = middle
            else:
                high = middle
        placed.append(threshold_channel(build, high, seed + index, sigma2))
    return placed


def check_regularized(env, job, label=""):
    """Exact subbands with sigma^2 against the float64 weights of the same sigma^2."""
    sigma2 = job.cfg.sigma2
    base = job.cfg.banks[job.bank]
    misses = []
    held = 0
    for expect in job.expect:
        sub = expect.sub
        record = env.record(job.desc, expect.index)
        if sub.path != nm.PATH_EXACT or record.result != nm.RESULT_WEIGHTS:
            continue
        w_re, w_im = engine.read_weights(env.build, env.memory, base, expect.index)
        w = nm.weights_value(w_re, w_im, job.cfg.e_out)
        condition = nm.regularized_condition(sub, sigma2)
        accuracy = nm.regularized_accuracy(sub, w, job.cfg.power, sigma2)
        env.log.info("%ssubband %d: exact, sigma^2 %s, condition of A %.1f, column error %.2e (figure %.2e)",
                     label, expect.index, sigma2, condition, accuracy, nm.EXACT_ACCURACY)
        if condition <= nm.EXACT_CONDITION_LIMIT:
            held += 1
            if not accuracy <= nm.EXACT_ACCURACY:
                misses.append((expect.index, condition, accuracy))
    if misses:
        env.log.info("%smisses of the exact-path figure: %s", label,
                     ", ".join(f"{index} (condition {condition:.1f}, {accuracy:.2e})"
                               for index, condition, accuracy in misses))
    env.check(not misses, f"{label}{len(misses)} of {held} exact subbands miss {nm.EXACT_ACCURACY:.2e}")
    env.check(held > 0, f"{label}no exact subband with sigma^2 and a condition of A up to 100")
    return held, misses


async def run_job(env, c, subbands, tag, **changes):
    cfg = jobs.job_config(env, c, len(subbands), **changes)
    await jobs.prepare_carrier(env, c, cfg)
    job = await jobs.submit_job(env, c, cfg, subbands, tag & 3, tag=tag, bank=None)
    return job


async def exact_accuracy_with_sigma(env):
    c = 0
    rng = np.random.default_rng(97)
    model = engine.CarrierModel()
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    await env.enable(c)

    placed = threshold_channels(env.build, THRESHOLD_SIGMA, seed=300)
    codes = [code for _, code in placed]
    thresholds = tuple(codes)
    terms = [nm.analyse(*subband, THRESHOLD_SIGMA, thresholds).terms for subband, _ in placed]
    assert terms == [3, 4, 0], f"threshold channels give term counts {terms}"

    plan = [(f"sigma^2 {sigma2}: ", exact_channels(env.build, rng), dict(sigma2=sigma2)) for sigma2 in EXACT_SIGMAS]
    plan.append((f"thresholds {thresholds} with sigma^2 {THRESHOLD_SIGMA}: ", [subband for subband, _ in placed],
                 dict(sigma2=THRESHOLD_SIGMA, thresholds=thresholds)))
    for number, (label, subbands, changes) in enumerate(plan):
        job = await run_job(env, c, subbands, 0x900 + number, **changes)
        job.bank = model.write_bank()
        await env.wait_job(c, job.desc.tag)
        jobs.check_records(env, job, label)
        jobs.check_weights(env, job, label)
        await jobs.check_slot_record(env, job, engine.STATE_COMMITTED, label=label)
        check_regularized(env, job, label)
        model.flip(job.desc.tag, 0)


scenario_test(exact_accuracy_with_sigma, 200_000)
