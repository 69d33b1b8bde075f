import importlib.util
from fractions import Fraction
from pathlib import Path

import numpy as np
import pytest
import scipy.linalg

from model import channels, engine, numerics as nm, sharing
from model.build import LARGE, SMALL


@pytest.fixture(params=[LARGE, SMALL], ids=["large", "small"])
def build(request):
    return request.param


def test_rounding_ties_away_from_zero():
    assert [nm.rnd_shift(v, 1) for v in (3, -3, 1, -1, 2)] == [2, -2, 1, -1, 1]
    assert [nm.rnd_shift(v, 2) for v in (5, -5, 6, -6, 7)] == [1, -1, 2, -2, 2]
    assert nm.rnd_shift(-3, -2) == -12


def test_gram_matches_numpy(build):
    rng = np.random.default_rng(1)
    re, im, _ = channels.quantize(channels.rayleigh(build, rng))
    g_re, g_im = nm.gram(re, im)
    h = re + 1j * im
    reference = h @ h.conj().T
    assert np.array_equal(g_re, reference.real.astype(np.int64))
    assert np.array_equal(g_im, reference.imag.astype(np.int64))


def test_sigma_alignment():
    assert nm.align_sigma(3, 0, 15) == 3
    assert nm.align_sigma(3, -1, 15) == 2
    assert nm.align_sigma(3, -31, 0) == 2
    assert nm.align_sigma(0xFFFF, 127, -128) == nm.SIGMA_LIMIT
    assert nm.align_sigma(0xFFFF, -128, 127) == 0
    assert nm.align_sigma(1, 0, 15) == 1


def test_equilibration_ranges(build):
    rng = np.random.default_rng(2)
    h = channels.weaken_user(channels.rayleigh(build, rng), user=3)
    re, im, e = channels.quantize(h)
    sub = nm.analyse(re, im, e, (100, -10), (0, 0, 0))
    t_max = max(sub.shifts)
    for i, t in enumerate(sub.shifts):
        if t == nm.ceil_half(int(sub.a_re[i, i]).bit_length() - 17) and t >= t_max - 15:
            assert 2 ** 15 <= sub.n_re[i][i] <= 2 ** 17 - 1
    restored = np.array(sub.n_re, dtype=float) * 2.0 ** np.add.outer(sub.shifts, sub.shifts)
    assert np.allclose(restored, sub.a_re, rtol=0, atol=2.0 ** (2 * t_max))


def test_ratio_against_float(build):
    rng = np.random.default_rng(3)
    re, im, e = channels.with_ratio(build, rng, 0.3, 0.6)
    sub = nm.analyse(re, im, e, (0, 0), (0, 0, 0))
    a = sub.a_float
    magnitude = np.abs(a.real) + np.abs(a.imag)
    ratio = max((magnitude[i].sum() - magnitude[i, i]) / a[i, i].real for i in range(len(a)))
    assert abs(sub.ratio_float - ratio) < 1e-3


def test_path_choice_at_thresholds():
    rowsum, diag = [3, 1], [8, 8]
    t = 3 * 65536 // 8
    assert nm.choose_path(rowsum, diag, (t, t + 1, t + 2)) == (nm.PATH_SERIES, 3)
    assert nm.choose_path(rowsum, diag, (t + 1, t + 2, t + 3)) == (nm.PATH_SERIES, 2)
    assert nm.choose_path(rowsum, diag, (t - 2, t - 1, t)) == (nm.PATH_EXACT, 0)
    assert nm.choose_path([8, 0], diag, (65535, 65535, 65535)) == (nm.PATH_EXACT, 0)
    assert nm.choose_path([0, 0], [0, 8], (1, 1, 1)) == (nm.PATH_EXACT, 0)
    assert nm.choose_path(rowsum, diag, (t + 5, t, t + 9)) == (nm.PATH_SERIES, 2)
    assert nm.choose_path(rowsum, diag, (t, t + 9, t + 5)) == (nm.PATH_SERIES, 3)


def test_power_of_two_diagonal_hits_threshold_exactly(build):
    rng = np.random.default_rng(4)
    for leak in (300, 900, 1500):
        re, im, e = channels.power_of_two_diagonal(build, rng, leak)
        sub = nm.analyse(re, im, e, (0, 0), (0, 0, 0))
        worst = max(range(build.layers), key=lambda i: Fraction(sub.rowsum[i], sub.diag[i]))
        assert (sub.rowsum[worst] << 16) % sub.diag[worst] == 0
        threshold = (sub.rowsum[worst] << 16) // sub.diag[worst]
        assert nm.choose_path(sub.rowsum, sub.diag, (threshold, 1 << 16, 1 << 16)) == (nm.PATH_SERIES, 3)
        assert nm.choose_path(sub.rowsum, sub.diag, (threshold + 1, 1 << 16, 1 << 16)) == (nm.PATH_SERIES, 2)


def test_series_truncation_bound(build):
    rng = np.random.default_rng(5)
    for low, high in ((0.05, 0.2), (0.2, 0.4), (0.4, 0.7)):
        re, im, e = channels.with_ratio(build, rng, low, high)
        sub = nm.analyse(re, im, e, (0, 0), (0, 0, 0))
        scale = np.diag(2.0 ** np.array(sub.shifts, dtype=float))
        a = scale @ sub.norm_float @ scale
        inverse = np.linalg.inv(a)
        for terms in (2, 3, 4):
            approx = np.linalg.inv(scale) @ nm.series_inverse(sub.norm_float, terms) @ np.linalg.inv(scale)
            error = nm.inf_norm(approx - inverse) / nm.inf_norm(inverse)
            assert error <= nm.truncation_bound(sub.ratio_float, terms) * (1 + 1e-9)


def test_reference_weights_are_zero_forcing(build):
    rng = np.random.default_rng(6)
    re, im, e = channels.quantize(channels.rayleigh(build, rng))
    sub = nm.analyse(re, im, e, (0, 0), (0, 0, 0))
    w = nm.reference_weights(sub, 2.0)
    assert nm.leakage_db(sub.h0, w) < -100
    assert nm.column_power_error(w, 2.0) < 1e-12
    assert nm.series_accuracy(sub, w, 2.0) < 1e-9


def test_quantized_weights_meet_power_and_accuracy(build):
    rng = np.random.default_rng(7)
    re, im, e = channels.with_ratio(build, rng, 0.1, 0.3)
    sub = nm.analyse(re, im, e, (0, 0), (1 << 16, 1 << 16, 1 << 16))
    cfg = engine.JobConfig(target=(1, 0))
    w_re, w_im = nm.quantize_weights(nm.series_weights(sub, cfg.power), cfg.e_out)
    w = nm.weights_value(w_re, w_im, cfg.e_out)
    assert nm.column_power_error(w, cfg.power) < 2.0 ** -10
    assert nm.series_accuracy(sub, w, cfg.power) <= nm.truncation_bound(sub.ratio_float, 2) + 2.0 ** -11


def test_output_exponent_brute_force():
    for mant in (0, 1, 2, 3, 4, 5, 100, 0xFFFF):
        for texp in (-128, -40, -3, -1, 0, 1, 2, 7, 60, 127):
            expected = -128
            if mant:
                power = Fraction(mant) * Fraction(2) ** texp
                expected = next(e for e in range(-200, 200) if power <= Fraction(2) ** (2 * e))
                expected = max(-128, min(127, expected))
            assert nm.output_exponent(mant, texp) == expected


def test_pivots_match_cholesky(build):
    rng = np.random.default_rng(8)
    re, im, e = channels.quantize(channels.correlated(build, rng))
    sub = nm.analyse(re, im, e, (0, 0), (0, 0, 0))
    lower = scipy.linalg.cholesky(sub.norm_float, lower=True)
    assert np.allclose(nm.ldl_pivots(sub.norm_float), np.abs(np.diag(lower)) ** 2, rtol=1e-9)


def test_rank_deficient_is_singular(build):
    rng = np.random.default_rng(9)
    re, im, e = channels.quantize(channels.rank_deficient(build, rng))
    sub = nm.analyse(re, im, e, (0, 0), (0, 0, 0))
    assert sub.path == nm.PATH_EXACT
    assert nm.singular_class(sub) == nm.RESULT_SINGULAR
    re[1] = re[0]
    im[1] = im[0]
    sub = nm.analyse(re, im, e, (0, 0), (0, 0, 0))
    assert nm.singular_class(sub) == nm.RESULT_SINGULAR


def test_saturated_estimates(build):
    rng = np.random.default_rng(10)
    for exponent, sigma2 in ((-128, (0xFFFF, 127)), (127, (0xFFFF, -128)), (127, (0, 0))):
        re, im, e = channels.saturated(build, rng, exponent)
        sub = nm.analyse(re, im, e, sigma2, (0, 0, 0))
        assert sub.sig == (nm.SIGMA_LIMIT if exponent == -128 else 0)
        assert max(abs(v) for row in sub.n_re for v in row) <= nm.NORM_LIMIT


def test_r_code_tolerance():
    ratio = Fraction(1, 2)
    assert nm.r_code_ok(2048, ratio)
    assert nm.r_code_ok(2051, ratio)
    assert not nm.r_code_ok(2052, ratio)
    assert nm.r_code_ok(0xFFFF, Fraction(17))
    assert nm.r_code_ok(0xFFFF, None)
    assert not nm.r_code_ok(0xFFF0, None)


def test_validation_rules(build):
    page = 4096
    cfg = engine.JobConfig(num_sub=4, window=(16, 64), banks=(32 * page, 48 * page))
    good = engine.Descriptor(h_base=16 * page, exp_base=30 * page, stat_base=31 * page, deadline=0, tag=1)
    assert engine.validate(build, good, cfg) == []
    assert "num_sub" in engine.validate(build, good, engine.JobConfig(num_sub=70, window=cfg.window, banks=cfg.banks))
    assert "exponent alignment" in engine.validate(build, engine.Descriptor(16 * page, 30 * page + 64, 31 * page, 0, 1), cfg)
    assert "record alignment" in engine.validate(build, engine.Descriptor(16 * page, 30 * page, 31 * page + 8, 0, 1), cfg)
    assert "page alignment" in engine.validate(build, engine.Descriptor(16 * page + 128, 30 * page, 31 * page, 0, 1), cfg)
    assert "window" in engine.validate(build, engine.Descriptor(15 * page, 30 * page, 31 * page, 0, 1), cfg)
    assert "window" in engine.validate(build, good, engine.JobConfig(num_sub=4, window=(16, 49), banks=cfg.banks))


def test_status_overlap_rule(build):
    page = 4096
    num_sub = 4
    banks = (32 * page, 48 * page)
    cfg = engine.JobConfig(num_sub=num_sub, window=(16, 64), banks=banks)
    records = 16 * num_sub
    bank_end = banks[0] + page + num_sub * build.subband_bytes

    def reasons(stat_base):
        return engine.validate(build, engine.Descriptor(16 * page, 30 * page, stat_base, 0, 1), cfg)

    for bank in banks:
        assert reasons(bank - records + 16) == ["status overlap"]
        assert reasons(bank + page + num_sub * build.subband_bytes - 16) == ["status overlap"]
        assert reasons(bank + 1024) == ["status overlap"]
        assert reasons(bank - records) == []
    assert reasons(bank_end) == []
    assert reasons(banks[1] + page + num_sub * build.subband_bytes) == []


def test_status_overlap_other_job_and_held_bank(build):
    page = 4096
    hbytes = build.subband_bytes
    banks = (32 * page, 48 * page)
    moved = (32 * page, 56 * page)
    cfg = engine.JobConfig(num_sub=2, window=(16, 64), banks=banks)

    def reasons(stat_base, job_cfg=cfg, **state):
        return engine.validate(build, engine.Descriptor(16 * page, 30 * page, stat_base, 0, 1), job_cfg, **state)

    # Held bank filled with three subbands, descriptor with two
    held = (banks[1], 3)
    past_own = banks[1] + page + 2 * hbytes
    assert reasons(past_own) == []
    assert reasons(past_own, held=held) == ["status overlap"]
    assert reasons(banks[1] + page + 3 * hbytes - 16, held=held) == ["status overlap"]
    assert reasons(banks[1] + page + 3 * hbytes, held=held) == []

    # Held bank's register moved away after its flip
    moved_cfg = engine.JobConfig(num_sub=2, window=(16, 64), banks=moved)
    assert reasons(banks[1] + page, moved_cfg) == []
    assert reasons(banks[1] + page, moved_cfg, held=(banks[1], 2)) == ["status overlap"]
    assert reasons(banks[1] - 16, moved_cfg, held=(banks[1], 2)) == ["status overlap"]
    assert reasons(banks[1] - 32, moved_cfg, held=(banks[1], 2)) == []

    # The carrier's other job in its slot, before and after the registers change
    running = engine.JobConfig(num_sub=3, window=(16, 64), banks=banks)
    assert reasons(past_own, others=[running]) == ["status overlap"]
    assert reasons(banks[1] + page, moved_cfg, others=[running]) == ["status overlap"]
    assert reasons(banks[1] + page + 3 * hbytes, others=[running], held=(banks[0], 3)) == []


def test_bank_overlap_rule(build):
    page = 4096
    hbytes = build.subband_bytes
    banks = (32 * page, 48 * page)
    window = (16, 64)
    span = page + 4 * hbytes                # a bank of four subbands, whole pages in both builds

    def reasons(bank_bases, num_sub=4, **state):
        cfg = engine.JobConfig(num_sub=num_sub, window=window, banks=bank_bases)
        return engine.validate(build, engine.Descriptor(16 * page, 30 * page, 31 * page, 0, 1), cfg, **state)

    # Both bank registers equal: rejected whatever the bank select, before the first flip too
    same = (banks[1], banks[1])
    assert reasons(same, select=0) == ["bank overlap"]
    assert reasons(same, select=1, held=(banks[1], 4)) == ["bank overlap"]
    assert reasons(same, held=(banks[1], 4)) == ["bank overlap"]
    assert reasons((banks[0], banks[0] + span - page)) == ["bank overlap"]
    assert reasons((banks[0], banks[0] + span)) == []
    assert reasons(banks, select=1, held=(banks[1], 4)) == []

    # Bank 1 - S moved into, or next to, the held range
    held = (banks[1], 4)
    assert reasons((banks[1] + page, banks[1]), select=1, held=held) == ["bank overlap"]
    assert reasons((banks[1] + span - page, banks[1]), select=1, held=held) == ["bank overlap"]
    assert reasons((banks[1] + span, banks[1]), select=1, held=held) == []
    assert reasons((banks[1] - span + page, banks[1]), select=1, held=held) == ["bank overlap"]
    assert reasons((banks[1] - span, banks[1]), select=1, held=held) == []
    assert reasons((banks[0], banks[1] + page), select=1, held=held) == []

    # The held range has the NUM_SUB of the job that filled it
    assert reasons((banks[1] + span, banks[0]), num_sub=8, select=1, held=held) == []
    assert reasons((banks[1] + span - page, banks[1]), num_sub=1, select=1, held=held) == ["bank overlap"]

    # Bank S against the write bank 1 - S of the other job in its slot
    other = engine.JobConfig(num_sub=4, window=window, banks=banks)
    assert reasons((banks[1], banks[1]), select=0, others=[other]) == ["bank overlap"]
    assert reasons((banks[1] + span - page, banks[1]), select=0, others=[other]) == ["bank overlap"]
    assert reasons((banks[1] + span, banks[1]), select=0, others=[other]) == []
    assert reasons((banks[1] - span, banks[1]), select=0, others=[other]) == []
    assert reasons((banks[1] - span + page, banks[1]), select=0, others=[other]) == ["bank overlap"]
    assert reasons(banks, select=0, others=[other]) == []
    assert reasons((banks[0], banks[0]), select=1, others=[other]) == ["bank overlap"]
    assert reasons((banks[0], banks[1] + span), select=1, others=[other]) == []
    assert reasons((banks[1] + page, banks[0]), select=0, others=[other]) == ["bank overlap"]
    assert reasons((banks[1] + page, banks[0]), select=0, others=[]) == []
    assert reasons((banks[1] + page, banks[0]), others=[other]) == []

    # Both rules at once
    cfg = engine.JobConfig(num_sub=4, window=window, banks=same)
    desc = engine.Descriptor(16 * page, 30 * page, banks[1] + page, 0, 1)
    assert engine.validate(build, desc, cfg, select=1, held=held) == ["status overlap", "bank overlap"]


def admissions_of(order, issued_per_admission, carriers, backlogged=None, epochs=None):
    counts = [0] * carriers
    items = []
    for number, carrier in enumerate(order):
        counts[carrier] += issued_per_admission
        backlog = frozenset(range(carriers)) if backlogged is None else backlogged(number)
        items.append(sharing.Admission(cycle=number * issued_per_admission, carrier=carrier,
                                       issued=tuple(counts), backlogged=backlog, steady=backlog,
                                       epoch=0 if epochs is None else epochs(number)))
    return items


def test_share_window_rule(build):
    shares = {0: 40, 1: 20, 2: 20, 3: 20}
    one = sharing.subband_cycles(build)
    assert one == {"large": 584, "small": 296}[build.name]
    fair = admissions_of([0, 1, 0, 2, 3] * 20, one, 4)
    report = sharing.check_windows(fair, shares, one)
    assert len(report.checked) == 100 - 31 and not report.misses() and report.skipped == 0
    starved = admissions_of([0, 1, 0, 2] * 25, one, 4)
    misses = sharing.check_windows(starved, shares, one).misses()
    assert misses and {c for _, c, _ in misses} == {3}


def test_share_window_per_carrier(build):
    shares = {0: 40, 1: 20, 2: 20, 3: 20}
    one = sharing.subband_cycles(build)

    # Carrier 3 leaves the backlog for five admissions, and only its own windows are dropped
    partial = admissions_of([0, 1, 0, 2, 3] * 20, one, 4,
                            backlogged=lambda n: frozenset({0, 1, 2}) if 40 <= n < 45 else frozenset(range(4)))
    report = sharing.check_windows(partial, shares, one)
    assert report.skipped == 0 and not report.misses()
    assert report.held() == {0: 69, 1: 69, 2: 69, 3: 69 - 31 - 5}

    # The sum runs over every nonzero share, so carrier 1 alone is owed a fifth, not all
    alone = admissions_of([1, 0, 0, 0, 0] * 20, one, 4, backlogged=lambda n: frozenset({1}))
    report = sharing.check_windows(alone, shares, one)
    assert report.held() == {1: 69} and not report.misses()
    greedy = admissions_of([1, 0, 0, 0, 0, 0] * 20, one, 4, backlogged=lambda n: frozenset({1}))
    assert {c for _, c, _ in sharing.check_windows(greedy, shares, one).misses()} == {1}

    # A share of zero is never held
    report = sharing.check_windows(fair_order(), {0: 0, 1: 20, 2: 20, 3: 20}, one)
    assert 0 not in report.held()

    # No window is held across a share change, or while a changing write is in flight
    changed = admissions_of([0, 1, 0, 2, 3] * 20, one, 4, epochs=lambda n: 0 if n < 50 else 1 if n < 52 else 2)
    report = sharing.check_windows(changed, shares, one)
    assert report.unsettled == 31 + 2 and len(report.checked) == (50 - 31) + (48 - 31)


def test_share_late_returns(build):
    shares = {0: 40, 1: 20, 2: 20, 3: 20}
    one = sharing.subband_cycles(build)
    product = sharing.product_pass_cycles(build)
    assert 4 * product == {"large": 1024, "small": 512}[build.name]

    # Every subband of carrier 3 goes singular and issues no product pass
    order = [0, 1, 0, 2, 3] * 20
    counts = [0] * 4
    items = []
    for number, carrier in enumerate(order):
        counts[carrier] += one - product if carrier == 3 else one
        items.append(sharing.Admission(cycle=number * one, carrier=carrier, issued=tuple(counts),
                                       backlogged=frozenset(range(4)), steady=frozenset(range(4))))
    assert {c for _, c, _ in sharing.check_windows(items, shares, one).misses()} == {3}

    # Its own passes still owed lift it over the floor, at most one per context
    late = [sharing.LateReturn(admission=number, cycle=10 ** 9, carrier=3)
            for number, carrier in enumerate(order) if carrier == 3]
    assert not sharing.check_windows(items, shares, one, late=late, pass_cycles=product).misses()
    assert sharing.late_allowance(late, 3, 0, 99, 0, product) == 4 * product

    # Another carrier's passes, or passes returned before the window, give it nothing
    other = [sharing.LateReturn(admission=item.admission, cycle=item.cycle, carrier=1) for item in late]
    returned = [sharing.LateReturn(admission=item.admission, cycle=-1, carrier=3) for item in late]
    for given in (other, returned):
        assert sharing.check_windows(items, shares, one, late=given, pass_cycles=product).misses()


def fair_order():
    return admissions_of([0, 1, 0, 2, 3] * 20, 100, 4)


def test_share_least_fraction(build):
    assert sharing.least_fraction([{0: 0, 1: 20}], 1) == 1
    assert sharing.least_fraction([{0: 40, 1: 20, 2: 0}, {0: 10, 1: 20, 2: 0}], 1) == 20 / 60
    assert sharing.least_fraction([{0: 40, 1: 20}, {0: 40, 1: 0}], 1) == 0

    # Across changes, each window is held to the least favourable setting in force over it
    shares = {0: 40, 1: 20, 2: 20, 3: 20}
    one = sharing.subband_cycles(build)
    order = admissions_of([0, 1, 0, 2, 3] * 20, one, 4, epochs=lambda n: 0 if n < 50 else 2)
    order[50].settings = ({0: 80, 1: 20, 2: 20, 3: 20},)
    report = sharing.check_windows(order, shares, one, across_changes=True)
    assert report.unsettled == 31 and len(report.checked) == 69 and not report.misses()
    crossing = [window for window in report.checked if window.first < 50 * one <= window.last]
    assert all(window.floors[1] == window.total / 7 - one for window in crossing)


def test_regularized_accuracy_figure(build):
    rng = np.random.default_rng(11)
    sigma2 = (1, 1)
    cfg = engine.JobConfig(target=(1, 0), sigma2=sigma2)
    for h in (channels.rayleigh(build, rng), channels.correlated(build, rng), channels.line_of_sight(build, rng)):
        re, im, e = channels.quantize(h)
        sub = nm.analyse(re, im, e, sigma2, (0, 0, 0))
        assert nm.regularized_condition(sub, sigma2) <= nm.EXACT_CONDITION_LIMIT
        scale = np.diag(2.0 ** -np.array(sub.shifts, dtype=np.float64))
        inverse = scale @ np.linalg.inv(sub.norm_float) @ scale
        w, _ = nm.normalize_columns(sub.h0.conj().T @ inverse, cfg.power)
        w_re, w_im = nm.quantize_weights(w, cfg.e_out)
        w_hw = nm.weights_value(w_re, w_im, cfg.e_out)
        assert nm.regularized_accuracy(sub, w_hw, cfg.power, sigma2) <= nm.EXACT_ACCURACY
        unregularized = nm.reference_weights(nm.analyse(re, im, e, (0, 0), (0, 0, 0)), cfg.power)
        assert nm.regularized_accuracy(sub, unregularized, cfg.power, sigma2) > nm.EXACT_ACCURACY


def test_threshold_channel_with_sigma(build):
    rng = np.random.default_rng(12)
    sigma2 = (1, -5)
    sig = nm.align_sigma(*sigma2, 0)
    re, im, e = channels.power_of_two_diagonal(build, rng, 900, sig=sig)
    sub = nm.analyse(re, im, e, sigma2, (0, 0, 0))
    assert all(value == 1 << 15 for value in (sub.n_re[i][i] for i in range(build.layers)))
    worst = max(range(build.layers), key=lambda i: Fraction(sub.rowsum[i], sub.diag[i]))
    assert (sub.rowsum[worst] << 16) % sub.diag[worst] == 0


def test_ring_rules():
    ring = engine.Ring()
    assert not ring.tail_write(5)
    assert ring.tail_write(4)
    assert not ring.tail_write(3)
    assert ring.tail_write(4)
    assert all(ring.entry_owned(e) for e in range(4))
    ring.take()
    assert not ring.entry_owned(0) and ring.entry_owned(3)
    assert ring.tail_write(5)
    assert ring.entry_owned(0)


def test_ring_ownership_wraps():
    for head in range(8):
        for count in range(engine.RING_ENTRIES + 1):
            ring = engine.Ring(head=head, tail=head)
            assert ring.tail_write(head + count)
            pointers = [(head + step) & engine.POINTER_MASK for step in range(count)]
            owned = {pointer % engine.RING_ENTRIES for pointer in pointers}
            assert {entry for entry in range(engine.RING_ENTRIES) if ring.entry_owned(entry)} == owned
    assert all(engine.Ring(head=5, tail=1).entry_owned(entry) for entry in range(4))
    assert [engine.Ring(head=3, tail=5).entry_owned(entry) for entry in range(4)] == [True, False, False, True]
    assert [engine.Ring(head=2, tail=5).entry_owned(entry) for entry in range(4)] == [True, False, True, True]


def test_records_round_trip():
    word0 = 1 | 1 << 2 | 3 << 3 | 0x0800 << 16
    word1 = 0xFE | 5 << 8 | 0xBEEF << 16
    data = word0.to_bytes(4, "little") + word1.to_bytes(4, "little") + bytes(8)
    record = engine.Record.decode(data)
    assert (record.result, record.path, record.terms, record.r_code) == (1, 1, 3, 0x800)
    assert (record.e_out, record.index, record.tag, record.tail) == (-2, 5, 0xBEEF, 0)
    words = engine.result_words([1, 2, 3] + [1] * 66)
    assert engine.decode_results(words, 69) == [1, 2, 3] + [1] * 66


def test_channels_placed_by_sigma(build):
    rng = np.random.default_rng(20)
    sigma2 = (0x8000, 0)
    for make in (channels.rayleigh, channels.correlated, channels.line_of_sight, channels.rank_deficient):
        for low, high in ((0.0005, 0.01), (0.27, 0.48)):
            re, im, e = channels.with_ratio_sigma(build, rng, make, sigma2, low, high)
            assert low <= nm.analyse(re, im, e, sigma2, (0, 0, 0)).ratio_float < high


def test_block_round_keeps_column_blocks():
    rng = np.random.default_rng(21)
    x = (rng.standard_normal((8, 8)) + 1j * rng.standard_normal((8, 8))) * 2.0 ** rng.integers(-30, 30, 8)
    rounded = nm.block_round(x)
    mantissas, exponents = nm.block_mantissas(x)
    for k in range(8):
        peak = max(np.max(np.abs(x[:, k].real)), np.max(np.abs(x[:, k].imag)))
        assert np.max(np.abs(rounded[:, k] - x[:, k])) <= peak * 2.0 ** -16
        parts = np.concatenate([mantissas[:, k].real, mantissas[:, k].imag])
        assert np.array_equal(parts, np.round(parts))
        assert 2 ** 16 <= np.max(np.abs(parts)) <= nm.BLOCK_MANT_LIMIT
        assert np.allclose(rounded[:, k], mantissas[:, k] * 2.0 ** -exponents[k], rtol=0, atol=0)


def test_probe_accuracy_ignores_column_exponents(build):
    rng = np.random.default_rng(22)
    re, im, e = channels.with_ratio(build, rng, 0.2, 0.4)
    sub = nm.analyse(re, im, e, (0, 0), nm_thresholds())
    columns = nm.series_steps(sub.norm_float, sub.terms, nm.block_round)[-1]
    scale = np.diag(2.0 ** -np.array(sub.shifts, dtype=float))
    expected = nm.relative_error(scale @ columns @ scale, np.linalg.inv(sub.a_float))
    shifted = columns * 2.0 ** rng.integers(-24, 24, build.layers)[np.newaxis, :]
    assert abs(nm.probe_accuracy(sub, shifted) - expected) <= 1e-12
    assert expected <= nm.truncation_bound(sub.ratio_float, sub.terms) + 2.0 ** -11
    shifted[:, 1] *= -1
    assert nm.probe_accuracy(sub, shifted) == float("inf")
    shifted[:, 1] *= -1.5
    assert nm.probe_accuracy(sub, shifted) > 0.2


def test_step_report_finds_the_step_that_loses_precision(build):
    rng = np.random.default_rng(23)
    re, im, e = channels.with_ratio(build, rng, 0.55, 0.7)
    sub = nm.analyse(re, im, e, (0, 0), nm_thresholds())
    assert sub.terms == 4
    steps = nm.series_steps(sub.norm_float, sub.terms, nm.block_round)
    captured = {j: nm.block_mantissas(steps[j])[0] for j in range(1, sub.terms + 1)}
    clean = nm.step_report(sub, captured)
    assert all(row["format_error"] <= 1e-12 for row in clean)
    assert all(row["local_error"] < 2.0 ** -14 for row in clean)
    assert all(not np.any(row["lsb_offsets"]) for row in clean)
    # Step 2 loses precision, and the later steps go on from its result
    norm = sub.norm_float
    d_inv = np.diag(1.0 / np.diag(norm).real)
    off = norm - np.diag(np.diag(norm))
    damaged = nm.block_round(steps[2] * (1 + 2.0 ** -9 * rng.standard_normal(steps[2].shape)))
    captured[2] = nm.block_mantissas(damaged)[0]
    for j in (3, 4):
        damaged = nm.block_round(d_inv - d_inv @ off @ damaged)
        captured[j] = nm.block_mantissas(damaged)[0]
    damaged = nm.step_report(sub, captured)
    local = [row["local_error"] for row in damaged]
    assert local[1] > 2.0 ** -12 and local[2] < 2.0 ** -12


def nm_thresholds():
    return tuple(nm.threshold_code(value) for value in (0.25, 0.5, 0.75))


# OUTPUT ROUNDING AT THE PORTS

PORT_CHANNELS = (("rayleigh", channels.rayleigh), ("correlated", channels.correlated),
                 ("line of sight", channels.line_of_sight),
                 ("weak user", lambda b, r: channels.weaken_user(channels.rayleigh(b, r))))
PORT_SIGMAS = ((0x8000, 0), (0xB504, -7), (0x1235, 9))
PORT_BANDS = ((0.0005, 0.01), (0.02, 0.22), (0.27, 0.48), (0.52, 0.72))
PORT_TARGETS = ((1, 0), (3, 0), (60206, -6))


def port_bound(sub, power, e_out, w_re=None, w_im=None):
    return (nm.truncation_bound(sub.ratio_float, sub.terms) + 2.0 ** -11
            + nm.output_rounding_bound(sub, power, e_out, w_re, w_im))


def worst_aligned_error(sub, e_out, parts):
    """W error of parts LSB in each real and imaginary part, signed against the worst row of the recovery.

    For a row R of the recovery the largest |R d| over such errors d is the largest over theta of
    parts * sum |Re(e^(i theta) R_m)| + |Im(e^(i theta) R_m)|, whose mean over theta is 4/pi
    times parts * sum |R_m|, so the error found reaches at least 2 sqrt(2) / pi (0.90) of the bound.
    """
    h0 = sub.h0
    recovery = np.linalg.solve(h0 @ h0.conj().T, h0)
    row = recovery[int(np.argmax(np.sum(np.abs(recovery), axis=1)))]
    turns = np.exp(1j * np.linspace(0.0, np.pi / 2, 721))[:, np.newaxis] * row[np.newaxis, :]
    turned = turns[int(np.argmax(np.sum(np.abs(turns.real) + np.abs(turns.imag), axis=1)))]
    step = parts * (np.sign(turned.real) - 1j * np.sign(turned.imag))
    return np.repeat(step[:, np.newaxis], h0.shape[0], axis=1) * 2.0 ** (e_out - 15)


def test_rounded_weights_meet_the_port_rule(build):
    rng = np.random.default_rng(31)
    held = 0
    for number, ((name, make), sigma2) in enumerate((c, s) for c in PORT_CHANNELS for s in PORT_SIGMAS):
        band = PORT_BANDS[number % len(PORT_BANDS)]
        re, im, e = channels.with_ratio_sigma(build, rng, make, sigma2, *band)
        sub = nm.analyse(re, im, e, sigma2, nm_thresholds())
        if sub.path != nm.PATH_SERIES or nm.gram_condition(sub.h0) > 1e6:
            continue
        for target in PORT_TARGETS:
            cfg = engine.JobConfig(target=target, sigma2=sigma2)
            w_re, w_im = nm.quantize_weights(nm.series_weights(sub, cfg.power), cfg.e_out)
            error = nm.series_accuracy(sub, nm.weights_value(w_re, w_im, cfg.e_out), cfg.power)
            assert error <= port_bound(sub, cfg.power, cfg.e_out, w_re, w_im), (name, sigma2, target)
            held += 1
    assert held >= 30


def test_output_rounding_bound_is_nearly_reached_by_half_an_lsb(build):
    rng = np.random.default_rng(32)
    re, im, e = channels.with_ratio(build, rng, 0.3, 0.4)
    sub = nm.analyse(re, im, e, (0, 0), (1 << 16, 1 << 16, 1 << 16))
    cfg = engine.JobConfig(target=(1, 0))
    term = nm.output_rounding_bound(sub, cfg.power, cfg.e_out)
    assert sub.terms == 2 and term < nm.truncation_bound(sub.ratio_float, sub.terms)

    # A rounding error within half an LSB that reaches 90% of the term
    delta = worst_aligned_error(sub, cfg.e_out, 0.5)
    inverse = np.linalg.inv(sub.a_float)
    _, scale = nm.normalize_columns(sub.h0.conj().T @ inverse, cfg.power)
    x_delta = np.linalg.solve(sub.h0 @ sub.h0.conj().T, sub.h0 @ delta)
    reached = nm.inf_norm(x_delta) / nm.inf_norm(inverse * scale)
    assert 0.9 * term <= reached <= term


def test_saturated_part_gets_a_whole_lsb(build):
    rng = np.random.default_rng(33)
    re, im, e = channels.with_ratio(build, rng, 0.1, 0.3)
    sub = nm.analyse(re, im, e, (0, 0), nm_thresholds())
    shape = (build.antennas, build.layers)
    w_re = np.zeros(shape, dtype=int)
    w_im = np.zeros(shape, dtype=int)
    half = nm.output_rounding_bound(sub, 1.0, 0, w_re, w_im)
    assert half == nm.output_rounding_bound(sub, 1.0, 0)
    w_re[:] = nm.MANT_LIMIT
    w_im[:] = -nm.MANT_LIMIT
    assert abs(nm.output_rounding_bound(sub, 1.0, 0, w_re, w_im) - 2.0 * half) <= 1e-12 * half


def test_port_rule_catches_a_few_lsb(build):
    rng = np.random.default_rng(34)
    for sigma2, band in (((0x8000, 0), (0.0005, 0.01)), ((0x1235, 9), (0.02, 0.22))):
        re, im, e = channels.with_ratio_sigma(build, rng, channels.rayleigh, sigma2, *band)
        sub = nm.analyse(re, im, e, sigma2, nm_thresholds())
        cfg = engine.JobConfig(target=(60206, -6), sigma2=sigma2)
        w_re, w_im = nm.quantize_weights(nm.series_weights(sub, cfg.power), cfg.e_out)
        w = nm.weights_value(w_re, w_im, cfg.e_out)
        bound = port_bound(sub, cfg.power, cfg.e_out, w_re, w_im)
        assert nm.series_accuracy(sub, w, cfg.power) <= bound
        assert nm.series_accuracy(sub, w + worst_aligned_error(sub, cfg.e_out, 2), cfg.power) > bound


# SERIES UNIT LIMIT AND PRODUCT

UNIT_MODELS = Path(__file__).resolve().parent.parent / "unit"


def unit_model(unit, name):
    spec = importlib.util.spec_from_file_location(name, UNIT_MODELS / unit / f"{name}.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def format_series(sub, fault_column=None):
    """X'_N as the format of the series path gives it: D^-1 rounded to 18 bits, each step rounded to
    18-bit column blocks. With fault_column, that column of the last step takes an exponent one too
    high, so its largest part saturates."""
    norm = sub.norm_float
    diagonal = np.diag(norm).real
    exponents = np.floor(np.log2(1.0 / diagonal))
    d_inv = np.diag(np.round(2.0 ** (17 - exponents) / diagonal) * 2.0 ** (exponents - 17))
    off = norm - np.diag(np.diag(norm))
    x = d_inv.astype(np.complex128)
    for j in range(sub.terms):
        step = d_inv - d_inv @ off @ x
        mantissas, shifts = nm.block_mantissas(step)
        if fault_column is not None and j == sub.terms - 1:
            column = step[:, fault_column] * 2.0 ** (shifts[fault_column] + 1)
            mantissas[:, fault_column] = [complex(nm.saturate(nm.rnd_float(v.real), nm.BLOCK_MANT_LIMIT),
                                                  nm.saturate(nm.rnd_float(v.imag), nm.BLOCK_MANT_LIMIT))
                                          for v in column]
        x = mantissas * 2.0 ** -shifts[np.newaxis, :]
    return mantissas


def test_reciprocal_square_root_matches_the_unit_model():
    recip_model = unit_model("recip", "recip_model")
    for mant in range(1, 1 << 18, 7):
        for exp in (-61, -60, 0, 1):
            error, ours, power = nm.reciprocal_sqrt(mant, exp)
            assert (int(error), ours, power) == recip_model.recip(recip_model.OP_RSQRT, mant, exp)[:3]
            assert abs(ours * 2.0 ** power * np.sqrt(mant * 2.0 ** exp) - 1.0) <= 2.0 ** -17
    assert nm.reciprocal_sqrt(0, 5)[0]


def test_product_matches_the_unit_model(build):
    recip_model = unit_model("recip", "recip_model")
    prod_model = unit_model("prod", "prod_model")
    rng = np.random.default_rng(40)
    for target in ((1, 0), (40000, -30), (3, 7), (65535, 20), (12345, -5), (0, 4)):
        h_scale = int(rng.choice((2 ** 15 - 1, 2 ** 12, 2 ** 8)))
        x_scale = int(rng.choice((2 ** 17 - 1, 2 ** 14, 2 ** 9)))
        k, m = build.layers, build.antennas
        h_re, h_im = rng.integers(-h_scale, h_scale + 1, (2, k, m))
        x = rng.integers(-x_scale, x_scale + 1, (k, k)) + 1j * rng.integers(-x_scale, x_scale + 1, (k, k))
        x[:, 3] = 0
        shifts = [int(t) for t in rng.integers(-20, 40) + rng.integers(0, 16, k)]
        expected = prod_model.prod_model((h_re + 1j * h_im).tolist(), x.tolist(), shifts, build.lanes, target,
                                         lambda mant, exp: recip_model.recip(recip_model.OP_RSQRT, mant, exp))
        w_re, w_im = nm.product_weights(h_re, h_im, x, shifts, build.lanes, target)
        weights = np.array(expected.weights)
        assert np.array_equal(w_re, weights.real) and np.array_equal(w_im, weights.imag), target
        assert not w_re[:, 3].any() and not w_im[:, 3].any()


def test_product_of_the_series_meets_the_layer_power(build):
    rng = np.random.default_rng(41)
    sigma2 = (0x8000, 0)
    re, im, e = channels.with_ratio_sigma(build, rng, channels.rayleigh, sigma2, 0.02, 0.22)
    sub = nm.analyse(re, im, e, sigma2, nm_thresholds())
    for target in ((1, 0), (60206, -6), (4661, 9)):
        cfg = engine.JobConfig(target=target, sigma2=sigma2)
        w_re, w_im = nm.product_weights(re, im, format_series(sub), sub.shifts, build.lanes, target)
        w = nm.weights_value(w_re, w_im, cfg.e_out)
        assert nm.column_power_error(w, cfg.power) <= 2.0 ** -10
        ideal = nm.series_weights(sub, cfg.power) * 2.0 ** (15 - cfg.e_out)
        assert np.max(np.abs(w * 2.0 ** (15 - cfg.e_out) - ideal)) <= 4.0


def test_series_limit_holds_for_the_format(build):
    rng = np.random.default_rng(42)
    held = 0
    for number, ((name, make), sigma2) in enumerate((c, s) for c in PORT_CHANNELS for s in PORT_SIGMAS):
        for band in PORT_BANDS:
            re, im, e = channels.with_ratio_sigma(build, rng, make, sigma2, *band)
            sub = nm.analyse(re, im, e, sigma2, nm_thresholds())
            if sub.path != nm.PATH_SERIES:
                continue
            limits = nm.series_limits(sub)
            assert np.all(limits > nm.truncation_bound(sub.ratio_float, sub.terms)), (name, sigma2, band)
            errors = nm.series_column_errors(sub, format_series(sub))
            assert np.all(errors <= limits), (name, sigma2, band, np.max(errors / limits))
            held += 1
    assert held >= 20


def test_series_limit_catches_a_saturated_part(build):
    rng = np.random.default_rng(43)
    sigma2 = (0x8000, 0)
    caught = 0
    for band in ((0.0005, 0.01), (0.02, 0.22), (0.27, 0.48)):
        re, im, e = channels.with_ratio_sigma(build, rng, channels.rayleigh, sigma2, *band)
        sub = nm.analyse(re, im, e, sigma2, nm_thresholds())
        errors = nm.series_column_errors(sub, format_series(sub, fault_column=2))
        limits = nm.series_limits(sub)
        assert errors[2] > limits[2], band
        assert np.all(np.delete(errors <= limits, 2))
        caught += 1
    assert caught == 3
