import math

import numpy as np
from pyuvm import uvm_analysis_port, uvm_component

from model import engine, numerics as nm

LEAKAGE_LIMIT_DB = -40.0
CONDITION_LIMIT = 100.0
POWER_TOLERANCE = 2.0 ** -10
ACCURACY_MARGIN = 2.0 ** -11
MISMATCHES_SHOWN = 4


class Scoreboard(uvm_component):
    """Compares records, weight blocks and bank flips with the reference model."""

    def __init__(self, name, parent, env):
        super().__init__(name, parent)
        self.env = env
        self.records = uvm_analysis_port("records", self)
        self.jobs = {}
        self.series_results = {}
        self.series_limits = {}

    def expect(self, job):
        """A job whose records the final check compares; a later job at the same records replaces it."""
        self.jobs[job.desc.stat_base] = job
        if job.submitted is None:
            job.submitted = self.env.cycle

    def record(self, job, index):
        record = self.env.record(job.desc, index)
        self.records.write(record)
        return record

    # RECORDS

    def check_records(self, job, label=""):
        failures = 0
        for expect in job.expect:
            record = self.record(job, expect.index)
            errors = engine.check_record(record, expect, job.cfg, job.desc.tag)
            for text in errors:
                self.env.error(f"{label}subband {expect.index} record: {text}")
            failures += bool(errors)
        return failures

    def check_stale_record(self, record, job, expect, cause, where):
        """A stale record: the abort's cause, its own index and tag, and the model's path and
        term count where the record has them."""
        env = self.env
        env.check(record.cause == cause, f"{where}: stale cause {record.cause}, expected {cause}")
        env.check(record.index == expect.index and record.tag == job.desc.tag & 0xFFFF,
                  f"{where}: stale record index {record.index} tag {record.tag:#x}")
        if record.terms or record.path:
            env.check(record.path == expect.sub.path and record.terms == expect.sub.terms,
                      f"{where}: stale record path {record.path} terms {record.terms},"
                      f" model {expect.sub.path} {expect.sub.terms}")
            env.check(nm.r_code_ok(record.r_code, expect.sub.ratio),
                      f"{where}: stale record r {record.r_code:#06x}, exact {expect.sub.ratio_float * 4096:.1f}")
        else:
            env.check(record.r_code == 0, f"{where}: stale record without a path reports r {record.r_code:#06x}")

    def check_aborted(self, job, cause, label=""):
        """Records of an aborted job: the model's result or stale with the abort's cause."""
        env = self.env
        stale = []
        for expect in job.expect:
            record = self.record(job, expect.index)
            if record.result == nm.RESULT_STALE:
                stale.append(expect.index)
                self.check_stale_record(record, job, expect, cause, f"{label}subband {expect.index}")
                continue
            for text in engine.check_record(record, expect, job.cfg, job.desc.tag):
                env.error(f"{label}subband {expect.index} record: {text}")
        env.check(bool(stale), f"{label}no subband is stale after an abort")
        env.log.info("%sstale subbands: %s", label, stale)
        return stale

    # SERIES SUBBANDS
    # The series inverse is read at the series unit's output. Each subband is held there to the
    # hard limit of every column, and its weights at the ports bit for bit against the product
    # of that inverse.

    @staticmethod
    def series_key(job, expect):
        # A copy of a job with fewer subbands (dataclasses.replace) keeps the key of the job
        return job.carrier, job.desc.tag, job.desc.stat_base, job.submitted, expect.index

    def series_result(self, job, expect, where):
        """The series unit's output for a subband of job, read once and kept for later checks."""
        key = self.series_key(job, expect)
        if key not in self.series_results:
            probe = self.env.series_probe
            if probe is None:
                return None
            slot = job.slot if job.slot is not None else self.env.job_slots.get((job.carrier, job.desc.tag))
            result = probe.take(job.carrier, slot, expect.index, job.submitted or 0)
            self.env.check(result is not None, f"{where}: the series unit wrote no inverse for it")
            self.series_results[key] = result
        return self.series_results[key]

    def check_series_limit(self, job, expect, where):
        """Every column of the series inverse within its hard limit; returns the errors and limits."""
        key = self.series_key(job, expect)
        if key in self.series_limits:
            return self.series_limits[key]
        result = self.series_result(job, expect, where)
        if result is None:
            return None
        sub = expect.sub
        errors = nm.series_column_errors(sub, result.columns)
        limits = nm.series_limits(sub)
        for column, (error, limit) in enumerate(zip(errors, limits)):
            self.env.check(error <= limit, f"{where}: column {column} of the series inverse is {error:.3e} from"
                           f" A^-1, over its hard limit {limit:.3e} (r {sub.ratio_float:.5f} N {sub.terms}, carrier"
                           f" {job.carrier} job {job.desc.tag:#x})")
        self.series_limits[key] = (errors, limits)
        return errors, limits

    def check_product(self, job, expect, w_re, w_im, where):
        """W mantissas equal to the product of the probed series inverse; returns the mismatch count."""
        result = self.series_result(job, expect, where)
        if result is None:
            return None
        sub = expect.sub
        build = self.env.build
        want_re, want_im = nm.product_weights(sub.h_re, sub.h_im, result.columns, sub.shifts, build.lanes,
                                              job.cfg.target)
        wrong = (want_re != w_re) | (want_im != w_im)
        count = int(wrong.sum())
        if count:
            places = list(zip(*wrong.nonzero()))[:MISMATCHES_SHOWN]
            shown = "; ".join(f"W[{m}][{k}] {w_re[m, k]:+d}{w_im[m, k]:+d}j, expected {want_re[m, k]:+d}"
                              f"{want_im[m, k]:+d}j" for m, k in places)
            self.env.error(f"{where}: {count} of {wrong.size} weights differ from the product of the series"
                           f" inverse (carrier {job.carrier} job {job.desc.tag:#x}), first {shown}")
        return count

    def check_series(self, job, expect, w_re, w_im, where):
        """The hard limit at the series unit and the product bit for bit, for one series subband."""
        if self.env.series_probe is None:
            return
        figures = self.check_series_limit(job, expect, where)
        mismatches = self.check_product(job, expect, w_re, w_im, where)
        if figures is not None and mismatches is not None:
            errors, limits = figures
            column = int(np.argmax(errors / limits))
            self.env.log.info("%s: series inverse at most %.3f of its hard limit (column %d, %.3e of %.3e), %d of %d"
                              " weights differ from its product", where, errors[column] / limits[column], column,
                              errors[column], limits[column], mismatches, w_re.size)

    # WEIGHTS

    def check_weights(self, job, label=""):
        """Weights of every subband against float64 and the verification figures."""
        env = self.env
        build = env.build
        base = job.cfg.banks[job.bank]
        power = job.cfg.power
        e_out = job.cfg.e_out
        exponents = env.memory.read(base, 128)
        misses = []
        series_count = 0
        for expect in job.expect:
            sub = expect.sub
            index = expect.index
            record = env.record(job.desc, index)
            where = f"{label}subband {index}"
            e_hw = nm.signed8(exponents[index])
            env.check(e_hw == e_out, f"{where}: exponent block holds {e_hw}, expected {e_out}")
            w_re, w_im = engine.read_weights(build, env.memory, base, index)
            if record.result == nm.RESULT_SINGULAR:
                env.check(not w_re.any() and not w_im.any(), f"{where}: singular subband has nonzero weights")
                continue
            if record.result != nm.RESULT_WEIGHTS:
                continue
            w = nm.weights_value(w_re, w_im, e_hw)
            power_error = nm.column_power_error(w, power)
            env.check(power_error <= POWER_TOLERANCE, f"{where}: layer power off by {power_error:.2e} relative")
            if sub.path == nm.PATH_SERIES:
                self.check_series(job, expect, w_re, w_im, where)
                series_count += 1
                accuracy = nm.series_accuracy(sub, w, power)
                rounding = nm.output_rounding_bound(sub, power, e_hw, w_re, w_im)
                bound = nm.truncation_bound(sub.ratio_float, sub.terms) + ACCURACY_MARGIN + rounding
                env.log.info("%s: N %d r %.4f accuracy %.3e bound %.3e (output rounding %.3e)", where, sub.terms,
                             sub.ratio_float, accuracy, bound, rounding)
                if not accuracy <= bound:
                    misses.append((index, accuracy, bound))
            else:
                condition = nm.gram_condition(sub.h0)
                leakage = nm.leakage_db(sub.h0, w)
                # The inverse of an exact subband has no accuracy figure, so it is only reported
                accuracy = nm.series_accuracy(sub, w, power) if condition < 1e6 else float("nan")
                env.log.info("%s: exact, condition %.1f leakage %.1f dB accuracy %.3e", where, condition,
                             leakage, accuracy)
                if job.cfg.sigma2[0] == 0 and condition <= CONDITION_LIMIT:
                    env.check(leakage <= LEAKAGE_LIMIT_DB,
                              f"{where}: leakage {leakage:.1f} dB at condition {condition:.1f}")
        allowed = math.floor(0.01 * series_count)
        if misses:
            env.log.info("%saccuracy misses: %s", label,
                         ", ".join(f"{i} ({a:.2e} > {b:.2e})" for i, a, b in misses))
        env.check(len(misses) <= allowed, f"{label}{len(misses)} of {series_count} series subbands miss the"
                  f" accuracy target (allowed {allowed})")
        if series_count and env.series_probe is None:
            env.log.warning("%s%d series subbands not checked at the series unit nor bit for bit: no probe", label,
                            series_count)
        return misses, series_count

    def check_written_records(self):
        """Every record written for an expected job: its own index and tag, and the model's result.

        A stale record may carry any abort cause here, because the cause depends on the
        scenario, which checks it where it matters.
        """
        env = self.env
        for job in self.jobs.values():
            for expect in job.expect:
                if not any(env.memory.read(job.desc.stat_base + 16 * expect.index, 16)):
                    continue
                record = env.record(job.desc, expect.index)
                where = f"job {job.desc.tag:#x} subband {expect.index} record"
                if not env.check(record.index == expect.index and record.tag == job.desc.tag & 0xFFFF,
                                 f"{where}: index {record.index} tag {record.tag:#x}"):
                    continue
                if record.result == nm.RESULT_STALE:
                    env.check(engine.CAUSE_DEADLINE <= record.cause <= engine.CAUSE_DISABLE,
                              f"{where}: stale with cause {record.cause}")
                    continue
                for text in engine.check_record(record, expect, job.cfg, job.desc.tag):
                    env.error(f"{where}: {text}")

    # BANK FLIPS

    def check_flips(self):
        """Every change of bank_sel_o follows a strobe by one cycle."""
        strobe_cycles = {cycle for cycle, _ in self.env.strobes}
        for cycle, value in self.env.bank_changes:
            self.env.check(cycle - 1 in strobe_cycles,
                           f"bank_sel became {value:#x} at cycle {cycle}, not after a strobe")
