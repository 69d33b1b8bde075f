from dataclasses import dataclass

import cocotb
import numpy as np

import bzf_jobs as jobs
from bzf_series_probe import load_cases
from env.base import scenario_test
from env.scoreboard import ACCURACY_MARGIN, POWER_TOLERANCE
from model import channels, engine, numerics as nm

REQUIRED_SHARE = 0.99
STROBE_PERIOD = 600
JOB_SUBBANDS = 63
GRAM_CONDITION_LIMIT = 1e6
THRESHOLDS = (0.25, 0.5, 0.75)
# r bands in subband order: sigma^2 in charge, then two, three and four terms
BANDS = ((0.0005, 0.01), (0.02, 0.22), (0.27, 0.48), (0.52, 0.72))
SPREADS = (1.0, 2.0)
RUN_SEED = 41
CASE_WATCHDOG = 60_000


def separated(build, rng):
    return channels.separated_beams(build, rng, rng.uniform(*SPREADS))


def weak_rayleigh(build, rng):
    return channels.weaken_user(channels.rayleigh(build, rng), user=int(rng.integers(build.layers)))


FAMILIES = {"rayleigh": channels.rayleigh, "correlated": channels.correlated,
            "line of sight": channels.line_of_sight, "rank deficient": channels.rank_deficient,
            "separated beams": separated, "weak user": weak_rayleigh}

# One job per entry: sigma^2 (mantissa, exponent) and the families its subbands take in turn.
# sigma^2 zero leaves r above 1 for the four families of the requirements, so those jobs use
# users on separated beams, placed in each band by their scattered part.
RUN = (((0, 0), ("separated beams",)),
       ((0, 0), ("weak separated beams",)),
       ((0x8000, 0), ("rayleigh", "correlated", "line of sight", "rank deficient")),
       ((0xB504, -7), ("correlated", "line of sight", "rank deficient", "rayleigh")),
       ((0x1235, 9), ("line of sight", "rank deficient", "rayleigh", "correlated")),
       ((0xFFFF, -3), ("rank deficient", "rayleigh", "correlated", "line of sight")),
       ((0x4001, 2), ("separated beams", "weak user", "rayleigh")),
       ((0x7FFF, -12), ("weak user", "separated beams", "line of sight")))


@dataclass
class Measured:
    family: str
    sigma2: tuple
    index: int
    r: float
    terms: int
    bound: float
    probe: float
    port: float = None
    model: float = None
    rounding: float = None
    limit_ratio: float = None
    limit_column: int = None

    @property
    def port_bound(self):
        return None if self.rounding is None else self.bound + self.rounding


def run_subband(build, rng, family, sigma2, band):
    low, high = band
    if sigma2[0] == 0:
        return channels.with_ratio(build, rng, low, high, weak=family.startswith("weak"))
    return channels.with_ratio_sigma(build, rng, FAMILIES[family], sigma2, low, high)


def plan_job(build, rng, sigma2, families):
    subbands, names = [], []
    for index in range(JOB_SUBBANDS):
        family = families[index % len(families)]
        subbands.append(run_subband(build, rng, family, sigma2, BANDS[index % len(BANDS)]))
        names.append(family)
    return subbands, names


def measure_job(env, job, names, slot, submitted):
    """Both figures of every subband of a finished job, with the records, exponents and layer power, the
    hard limit of every column at the series unit and the weights bit for bit."""
    jobs.check_records(env, job, f"job {job.desc.tag:#x}: ")
    job.slot, job.submitted = slot, submitted
    base = job.cfg.banks[job.bank]
    exponents = env.memory.read(base, 128)
    measured = []
    for expect, family in zip(job.expect, names):
        sub = expect.sub
        where = f"job {job.desc.tag:#x} subband {expect.index}"
        env.check(sub.path == nm.PATH_SERIES, f"{where}: the model puts r {sub.ratio_float:.4f} on the exact path")
        record = env.record(job.desc, expect.index)
        if not env.check(record.result == nm.RESULT_WEIGHTS, f"{where}: result {record.result}"):
            continue
        result = env.scoreboard.series_result(job, expect, where)
        if result is None:
            continue
        bound = nm.truncation_bound(sub.ratio_float, sub.terms) + ACCURACY_MARGIN
        entry = Measured(family=family, sigma2=job.cfg.sigma2, index=expect.index, r=sub.ratio_float,
                         terms=sub.terms, bound=bound, probe=nm.probe_accuracy(sub, result.columns))
        env.check(nm.signed8(exponents[expect.index]) == job.cfg.e_out, f"{where}: exponent block")
        w_re, w_im = engine.read_weights(env.build, env.memory, base, expect.index)
        env.scoreboard.check_series(job, expect, w_re, w_im, where)
        errors, limits = env.scoreboard.check_series_limit(job, expect, where)
        entry.limit_column = int(np.argmax(errors / limits))
        entry.limit_ratio = float(errors[entry.limit_column] / limits[entry.limit_column])
        w = nm.weights_value(w_re, w_im, job.cfg.e_out)
        power_error = nm.column_power_error(w, job.cfg.power)
        env.check(power_error <= POWER_TOLERANCE, f"{where}: layer power off by {power_error:.2e}")
        # Above this Gram condition the recovery through (H0 H0^H)^-1 bounds nothing at the ports
        if nm.gram_condition(sub.h0) <= GRAM_CONDITION_LIMIT:
            entry.port = nm.series_accuracy(sub, w, job.cfg.power)
            entry.rounding = nm.output_rounding_bound(sub, job.cfg.power, job.cfg.e_out, w_re, w_im)
            # The model's own weights, rounded to the output format, tell a rounding limit from a fault
            model_w = nm.quantize_weights(nm.series_weights(sub, job.cfg.power), job.cfg.e_out)
            entry.model = nm.series_accuracy(sub, nm.weights_value(*model_w, job.cfg.e_out), job.cfg.power)
        env.log.info("%s (%s, sigma^2 %s): r %.4f N %d, series unit %.3e, bound %.3e, hard limit %.3f of column %d,"
                     " ports %s", where, family, job.cfg.sigma2, entry.r, entry.terms, entry.probe, bound,
                     entry.limit_ratio, entry.limit_column,
                     "-" if entry.port is None else f"{entry.port:.3e}, bound {entry.port_bound:.3e}")
        measured.append(entry)
    return measured


def report_figure(env, name, entries, error_of, bound_of, rule):
    held = [entry for entry in entries if error_of(entry) is not None]
    misses = [entry for entry in held if not error_of(entry) <= bound_of(entry)]
    share = 1.0 - len(misses) / len(held) if held else 0.0
    env.log.info("%s: %d of %d series subbands within %s, share %.2f%%", name,
                 len(held) - len(misses), len(held), rule, 100.0 * share)
    for entry in misses:
        env.log.info("%s miss: r %.5f N %d error %.3e bound %.3e (%s, sigma^2 %s, subband %d, the model's rounded"
                     " weights %s)", name, entry.r, entry.terms, error_of(entry), bound_of(entry), entry.family,
                     entry.sigma2, entry.index, "-" if entry.model is None else f"{entry.model:.3e}")
    worst = max(held, key=lambda entry: error_of(entry) / bound_of(entry), default=None)
    if worst is not None:
        env.log.info("%s: worst error over bound %.3f (r %.5f N %d error %.3e bound %.3e)", name,
                     error_of(worst) / bound_of(worst), worst.r, worst.terms, error_of(worst), bound_of(worst))
    env.check(held and share >= REQUIRED_SHARE, f"{name}: share {100.0 * share:.2f}% of {len(held)} series"
              f" subbands, under {100.0 * REQUIRED_SHARE:.0f}%")
    return share, misses


def check_span(env, entries):
    """The run must take every family with sigma^2 set, sigma^2 zero, and every term count."""
    with_sigma = {entry.family for entry in entries if entry.sigma2[0]}
    for family in ("rayleigh", "correlated", "line of sight", "rank deficient"):
        env.check(family in with_sigma, f"no series subband of {family} with sigma^2 set")
    env.check(any(not entry.sigma2[0] for entry in entries), "no series subband with sigma^2 zero")
    for terms in (2, 3, 4):
        for sigma_set in (False, True):
            env.check(any(entry.terms == terms and bool(entry.sigma2[0]) == sigma_set for entry in entries),
                      f"no series subband of {terms} terms with sigma^2 {'set' if sigma_set else 'zero'}")
    counts = {}
    for entry in entries:
        key = (entry.family, "sigma^2 set" if entry.sigma2[0] else "sigma^2 zero", entry.terms)
        counts[key] = counts.get(key, 0) + 1
    for key, count in sorted(counts.items()):
        env.log.info("run: %s, %s, N %d: %d subbands", *key, count)


async def run_carrier(env, c, planned, entries):
    model = engine.CarrierModel()
    for number, (sigma2, subbands, names) in planned:
        cfg = jobs.job_config(env, c, len(subbands), sigma2=sigma2, thresholds=jobs.series_thresholds(*THRESHOLDS))
        await jobs.prepare_carrier(env, c, cfg)
        submitted = env.cycle
        job = await jobs.submit_job(env, c, cfg, subbands, number & 1, tag=0xA00 + number)
        job.bank = model.write_bank()
        slot, summary = await env.wait_job(c, job.desc.tag)
        env.check(summary.state == engine.STATE_COMMITTED, f"job {job.desc.tag:#x} ended in state {summary.state}")
        entries += measure_job(env, job, names, slot, submitted)
        model.flip(job.desc.tag, 0)


async def series_accuracy_run(env):
    """Over 500 series subbands, the series inverse at the series unit and the weights at the ports."""
    rng = np.random.default_rng(RUN_SEED)
    env.check(env.series_probe is not None, "no probe at the series unit")
    cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
    carriers = min(2, env.carriers)
    planned = [[] for _ in range(carriers)]
    for number, (sigma2, families) in enumerate(RUN):
        subbands, names = plan_job(env.build, rng, sigma2, families)
        planned[number % carriers].append((number, (sigma2, subbands, names)))
    for c in range(carriers):
        await env.enable(c)
    entries = []
    tasks = [cocotb.start_soon(run_carrier(env, c, planned[c], entries)) for c in range(carriers)]
    for task in tasks:
        await task
    env.log.info("run: %d series subbands in %d cycles", len(entries), env.cycle)
    check_span(env, entries)
    report_figure(env, "series inverse at the series unit", entries, lambda entry: entry.probe,
                  lambda entry: entry.bound, "r^(N+1)/(1-r) + 2^-11")
    worst = max(entries, key=lambda entry: entry.limit_ratio, default=None)
    if worst is not None:
        within = sum(entry.limit_ratio <= 1.0 for entry in entries)
        env.log.info("hard limit at the series unit: %d of %d series subbands within it on every column, the worst"
                     " at %.3f of its limit (subband %d column %d, r %.5f N %d, sigma^2 %s)", within, len(entries),
                     worst.limit_ratio, worst.index, worst.limit_column, worst.r, worst.terms, worst.sigma2)
    report_figure(env, "weights at the ports", entries, lambda entry: entry.port, lambda entry: entry.port_bound,
                  "r^(N+1)/(1-r) + 2^-11 + output rounding")
    roundings = [entry.rounding for entry in entries if entry.rounding is not None]
    if roundings:
        env.log.info("output rounding term at the ports: %.3e to %.3e, median %.3e", min(roundings),
                     max(roundings), float(np.median(roundings)))
    model_misses = [entry for entry in entries if entry.model is not None and not entry.model <= entry.port_bound]
    env.log.info("the model's own weights rounded to the output format (not held): %d of %d miss the rule at"
                 " the ports, at subbands %s", len(model_misses), sum(entry.model is not None for entry in entries),
                 [(entry.sigma2, entry.index) for entry in model_misses])
    plain = [entry for entry in entries if entry.port is not None and not entry.port <= entry.bound]
    env.log.info("weights at the ports against r^(N+1)/(1-r) + 2^-11 alone (not held): %d of %d miss",
                 len(plain), sum(entry.port is not None for entry in entries))


scenario_test(series_accuracy_run, 1_500_000)


# DIRECTED CASES
# Each case under dv/tests/cases is one subband of its build, run alone so that the probe can
# also read the X' operands of every series step.

def lsb_difference(w, other, lsb):
    """Differences of the real and imaginary parts in output LSB."""
    return np.concatenate([np.abs(w.real - other.real).ravel(), np.abs(w.imag - other.imag).ravel()]) / lsb


def case_report(env, case, sub, result, mantissas, cfg):
    """Logs the stimulus, expected and seen values and the step where unit and model part."""
    bound = nm.truncation_bound(sub.ratio_float, sub.terms) + ACCURACY_MARGIN
    w = nm.weights_value(*mantissas, cfg.e_out)
    x_hw, x_ref, offsets = nm.probe_inverse(sub, result.columns)
    scale = np.diag(2.0 ** -np.array(sub.shifts, dtype=np.float64))
    x_series = scale @ nm.series_inverse(sub.norm_float, sub.terms) @ scale
    x_format = scale @ nm.series_steps(sub.norm_float, sub.terms, nm.block_round)[-1] @ scale
    probe_error = nm.relative_error(x_hw, x_ref)
    log = env.log.info
    log("case %s: %s", case["name"], case["source"])
    log("stimulus: H exponent %d, sigma^2 %s, thresholds %s, target %s; r %.6f, N %d, shifts %s",
        sub.exponent, cfg.sigma2, cfg.thresholds, cfg.target, sub.ratio_float, sub.terms, sub.shifts)
    log("expected: ||A^-1||_inf %.6e, bound %.3e; float64 series on A' %.3e from A^-1, the series in 18-bit"
        " column blocks %.3e", nm.inf_norm(x_ref), bound, nm.relative_error(x_series, x_ref),
        nm.relative_error(x_format, x_ref))
    log("seen: series unit %.3e from A^-1 (%.3e from the float64 series on A'), column fits off a power of two"
        " by at most %.2e in log2", probe_error, nm.relative_error(x_hw, x_series), float(np.max(np.abs(offsets))))
    worst_row = int(np.argmax(np.sum(np.abs(x_hw - x_ref), axis=1)))
    log("seen: worst row %d, error row sum %.6e against ||A^-1||_inf %.6e", worst_row,
        float(np.sum(np.abs(x_hw - x_ref)[worst_row])), nm.inf_norm(x_ref))
    steps = dict(result.steps)
    steps[sub.terms] = result.columns
    for j in sorted(steps):
        peaks = np.max(np.maximum(np.abs(steps[j].real), np.abs(steps[j].imag)), axis=0)
        log("step %d: largest mantissa part of each column %d to %d (the stated 18 bits reach %d)", j,
            int(peaks.min()), int(peaks.max()), nm.BLOCK_MANT_LIMIT)
    for row in nm.step_report(sub, steps):
        log("step %d: %.3e from the float64 step, %.3e from the 18-bit step (whose own rounding is %.3e),"
            " %s for the step alone", row["step"], row["float_error"], row["format_error"], row["format_floor"],
            "-" if row["local_error"] is None else f"{row['local_error']:.3e}")
        if row["lsb_offsets"] is not None:
            parts = np.concatenate([row["lsb_offsets"].real.ravel(), row["lsb_offsets"].imag.ravel()])
            diagonal = np.diag(row["lsb_offsets"])
            log("step %d alone: mantissas less the nearest rounding, in LSB of their column: %s; mean %.3f,"
                " on the diagonal %s", row["step"], {int(v): int(n) for v, n in zip(*np.unique(parts, return_counts=True))},
                float(parts.mean()), sorted({int(v) for v in np.concatenate([diagonal.real, diagonal.imag])}))
    power = cfg.power
    port = port_bound = None
    if nm.gram_condition(sub.h0) <= GRAM_CONDITION_LIMIT:
        port = nm.series_accuracy(sub, w, power)
        port_bound = bound + nm.output_rounding_bound(sub, power, cfg.e_out, *mantissas)
    model_w = nm.weights_value(*nm.quantize_weights(nm.series_weights(sub, power), cfg.e_out), cfg.e_out)
    from_unit, _ = nm.normalize_columns(sub.h0.conj().T @ x_hw, power)
    from_unit = nm.weights_value(*nm.quantize_weights(from_unit, cfg.e_out), cfg.e_out)
    from_format, _ = nm.normalize_columns(sub.h0.conj().T @ x_format, power)
    from_format = nm.weights_value(*nm.quantize_weights(from_format, cfg.e_out), cfg.e_out)
    if port is not None:
        log("ports: design %.3e, the model's rounded weights %.3e, the weights of the unit's own X'"
            " normalized and rounded %.3e, of the series in 18-bit column blocks %.3e, bound %.3e with the output"
            " rounding (%.3e without)", port, nm.series_accuracy(sub, model_w, power),
            nm.series_accuracy(sub, from_unit, power), nm.series_accuracy(sub, from_format, power), port_bound, bound)
    lsb = 2.0 ** (cfg.e_out - 15)
    unrounded, _ = nm.normalize_columns(sub.h0.conj().T @ x_hw, power)
    log("ports: W mantissas against the unit's own X' normalized, largest difference %.2f LSB before rounding"
        " and %.0f LSB after (%d parts off by one or more), against the model's rounded weights %.0f LSB",
        lsb_difference(w, unrounded, lsb).max(), lsb_difference(w, from_unit, lsb).max(),
        np.count_nonzero(lsb_difference(w, from_unit, lsb) >= 0.5), lsb_difference(w, model_w, lsb).max())
    return probe_error, bound, port, port_bound


def case_scenario(case):
    async def run(env):
        probe = env.series_probe
        if not env.check(probe is not None, "no probe at the series unit"):
            return
        probe.steps = True
        cocotb.start_soon(env.strobe_every(STROBE_PERIOD))
        c = 0
        await env.enable(c)
        subband = (case["h_re"], case["h_im"], case["exponent"])
        cfg = jobs.job_config(env, c, 1, sigma2=tuple(case["sigma2"]), thresholds=tuple(case["thresholds"]),
                              target=tuple(case["target"]))
        await jobs.prepare_carrier(env, c, cfg)
        submitted = env.cycle
        job = await jobs.submit_job(env, c, cfg, [subband], 0, tag=0xC00)
        job.bank = 1
        slot, _ = await env.wait_job(c, job.desc.tag)
        jobs.check_records(env, job)
        sub = job.expect[0].sub
        env.check(sub.path == nm.PATH_SERIES and sub.terms == case["terms"],
                  f"the model gives path {sub.path} N {sub.terms}, the case says series N {case['terms']}")
        job.slot, job.submitted = slot, submitted
        result = env.scoreboard.series_result(job, job.expect[0], "case")
        if result is None:
            return
        mantissas = engine.read_weights(env.build, env.memory, cfg.banks[1], 0)
        env.scoreboard.check_series(job, job.expect[0], *mantissas, "case")
        probe_error, bound, port, port_bound = case_report(env, case, sub, result, mantissas, cfg)
        env.check(probe_error <= bound, f"series unit: error {probe_error:.3e} over the bound {bound:.3e}")
        env.check(port is None or port <= port_bound, f"ports: error {port:.3e} over the bound {port_bound:.3e}")
    run.__name__ = case["name"]
    return run


for _case in load_cases("large" if len(cocotb.top.m_axi_wdata) == 256 else "small"):
    scenario_test(case_scenario(_case), CASE_WATCHDOG)
