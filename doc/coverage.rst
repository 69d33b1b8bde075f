Coverage
========

We measure line, branch and cover-point coverage of the RTL with Verilator
5.052, running the same cocotb tests that ``make test`` runs in the simulator.
``make coverage`` builds every harness it needs once, with assertions on, and
runs each test module against it on seed ``SEED`` (1 unless given). The data
of all runs is merged with ``verilator_coverage`` and reported per RTL file by
``scripts/coverage_report.py``.

The target fails when any of these holds:

* the total line or branch coverage is below 90% (``COV_TARGET``),
* a run left no coverage data (crash, time-out or a model that did not build),
* a row of the exclusion file no longer matches the RTL,
* a test failed that is not in ``dv/known_failures.txt``,
* a SystemVerilog cover property or a cocotb-coverage bin was never hit in
  any run and is not listed in ``dv/known_failures.txt``.

A missed cover point is listed as ``cover::<point>:<bin>``, with the spaces
of the bin's name left out inside parentheses and written as underscores
elsewhere (``cover::top.record.result_by_terms:(3,4)``,
``cover::top.reject.reason:page_alignment``). A cover property is listed as
``cover::<file>:<name>``. The cross of record result and term count leaves
out a singular result with a term count, because a singular result only
comes from the exact path, whose records report no term count.

Every build folder, log and report is placed in ``build/coverage/``. The
report itself is ``build/coverage/report.txt``.

What runs
---------

Coverage runs the small build only, and every test module of it but the
series accuracy and isolation runs:

=================== ======= ==============================================
Harness             Build   Test modules
=================== ======= ==============================================
``bzf_tb``          small   every ``dv/tests/test_*.py`` but the gate
                            tests, ``test_series_accuracy`` and
                            ``test_isolation`` (24 runs,
                            ``top-<module>-small``)
``tb_<unit>``       small   every ``dv/unit/<unit>/test_<unit>.py``
                            (12 runs, ``unit-<unit>-small``)
=================== ======= ==============================================

These are the 36 runs of ``COV_RUNS``, on 13 models. The series accuracy
module measures a figure over 504 subbands on paths that the other runs
already take, and is the longest run of the small build, so it stays out.
The isolation module runs three phases of 0.5 ms slots, about 790,000
cycles, which the coverage model took over half an hour to simulate, so it
stays out too and runs in the simulator under ``make test``. Taken out of
the coverage runs of the ``.ci/run`` on 77f6263, it left the totals at
98.4% of lines and 96.5% of branches, with every cover property and cocotb
bin still hit. The large build's runs
are left out of coverage. They run in ``make test`` (and the full-size ones
in ``make test-release``), but under Verilator they would add the largest
model to compile and the longest runs, which .ci/run cannot afford within
its time. The generate branches that only the large build takes are
therefore not counted, and the figures below are over the small build's
runs alone. ``COV_UNIT_RUNS`` and ``COV_TOP_RUNS`` take other run lists in
the names that ``make test`` uses (for example ``top-test_carrier-large``).

A module with its own simulator time-out (``TOP_TIMEOUT_<module>``) gets the
same time-out here in place of ``COV_TIMEOUT``, so that a busy machine does
not stop it at 1500 s.

In ``.ci/run`` the top-level coverage runs also give the small build's
results of ``make test`` for the same modules, and the simulator does not
run those modules again. ``make ci-test-report`` reads the test results of
the 23 runs of ``CI_SHARED_RUNS`` from ``build/coverage/run/`` under the same
run and test names as ``make test-report``, against the same lines of
``dv/known_failures.txt``, and a run without results fails there as it does
here. ``test_random_init`` keeps its simulator run, because it starts from
zero here. Outside ``.ci/run``, ``make test`` still runs every module of both
builds in the simulator.

The models are compiled with ``-O1`` for the evaluation code and ``-O0`` for
the initial code. With Verilator's default of ``-Os`` the small top-level
model took 471 s to compile, against 97 s with ``-O1``. With ``-O0`` it
compiled in 84 s but ran ``test_carrier`` four times slower than with
``-O1``.

Differences from the simulator runs
-----------------------------------

* Verilator stops at the first ``$error`` by default. The runs raise the error
  limit so that the later tests of a module still run. Any ``%Error`` in the
  log then sets the run's exit code to 1, so the failure is still reported.
* ``test_random_init`` runs from zero initial values here. A random start
  in Verilator also randomizes the clock and reset inputs at time zero, so
  assertions fire before the test drives ``rst_ni`` low. The random register
  start is exercised by the simulator runs of ``make test``.
* Verilator has two states, so an unknown value never reaches the testbench.
  The check that every output is 0 in reset, and any read that would fail on
  an unknown value, can only see a wrong 0 or 1 here. Because ``.ci/run``
  takes the small build's top-level results from these runs, it checks
  unknown values at the top-level ports in the large build only, and
  ``make test`` checks them in both.

How the figures are counted
---------------------------

* A line is covered when a Verilator line point that spans it was counted in
  any run. Points are merged over instances, harnesses and builds.
* The branches are both arms of every ``if`` and of every ``?:``, and every
  ``case`` item.
* Only files under ``rtl/`` count. The SRAM macro models in ``rtl/common/sim/``
  and the harnesses do not.
* Verilator 5.052 never counts an ``if`` arm or a ``case`` item whose body is
  a ``return`` statement, even when it runs. We checked this on a small probe
  module. Such arms stay in the figures as misses and are marked
  ``(return)`` in the report, so the branch figure is a lower bound.

Exclusions
----------

Code is excluded only when it cannot run by design. The rows are kept in
``dv/coverage/exclusions.txt``, one line or one span per row, each with its
reason. A row names a piece of text that must be found exactly once in the
file, so a row never drifts onto other code when the file is edited.

======================================= =========================================================
Code                                    Reason
======================================= =========================================================
``bzf_recip_table`` default item        select bit 6 is ``rsqrt_i & odd_i``, so 64 to 127 never occur
``bzf_ram_1p`` macro choice functions   constant functions, evaluated only at elaboration
``bzf_gram`` pair table functions       constant functions, evaluated only at elaboration
``bzf_fifo`` flush branch               every instance ties ``flush_i`` low
``bzf_sched`` ``one_running``           used only by an assertion and its formal form
state machine defaults                  ``state_q`` of ``bzf_gram``, ``bzf_dom`` and ``bzf_chol_slot``
                                        is reset and only loaded with listed states
======================================= =========================================================

Cover points
------------

The SystemVerilog cover properties (``BZF_COVER``) are built with
``--coverage-user`` and reported by name with their hit counts. The
cocotb-coverage points are defined in ``dv/tests/bzf_env.py``. Each top-level
run exports them to ``coverage.xml`` in its run folder, and the report adds up
the bins over all runs. The unit tests define no cover points. A bin or
property that no run hit is listed in the report and fails the target,
unless ``dv/known_failures.txt`` lists it with its reason.

Three cover properties of the product were once never hit. Two
are now reached by unit-prod, which holds the writer or the reciprocal unit
off for several hundred cycles from the dispatch of a subband:

* ``c_col_bank_full`` in ``bzf_prod_col``: every column bank is full while a
  lane result waits, so the array's result register is held,
* ``c_pow_stall`` in ``bzf_prod_pow``: the column power step stalls because
  its request FIFO is full.

The coverage run of unit-prod alone (``make coverage
COV_UNIT_RUNS=unit-prod-small COV_TOP_RUNS=``) counted them 3591 and 1292
times. That run also took every branch of ``bzf_prod_pow``, including the
three ``else`` arms of the power pipeline. With the one-cycle lane capture
the same run counted ``c_col_bank_full`` 3555 times and ran all 92 lines of
``bzf_prod_col``. Its three missed branches are the two ``return`` arms of
``round_output`` and the slot compare of the output beat (below).

The third, ``c_scale_rounds_up`` in ``bzf_prod_scale``, could not be hit. The
column scale is rounded from the product of two 18-bit mantissas, which is at
most (2^18 - 1)^2 = 2^36 - 2^19 + 1. Its top 19 bits are then at most
2^19 - 4, and rounding them gives at most 2^18 - 2, so the scale never rounds
up to 2^18. The renormalizing arm and the cover property were removed from
the RTL, and ``a_scale_fits`` asserts the bound in every simulation.
``test_largest_column_scale`` sets both factors to the largest values that
the target and the reciprocal unit can give (2^18 - 2 for sqrt(P) from a
TARGET mantissa of 65535, 2^18 - 1 for a column power just above 2^38) and
checks every W mantissa against the model.

Results
-------

In ``.ci/run`` on a clean clone of d8de483, ``make coverage`` gave 98.3% of
lines and 96.6% of branches, with all 22 cover properties and every cocotb bin hit. The
counts below are from an earlier tree, which had 18 cover properties,
measured over the 29 runs of ``COV_RUNS`` on 13 models, each run started as
its own ``make cov-<run>`` with up to three at a time on the shared machine
(load average about 18 on 8 cores), and reported by
``make coverage-report``:

=================== ============================ ===============
Figure              Measured                     Target
=================== ============================ ===============
Lines               2624 of 2677 (98.0%)         90%
Branches            1560 of 1610 (96.9%)         90%
Cover properties    18 of 18 hit                 every one
cocotb bins         38 of 38 hit                 every one
=================== ============================ ===============

The longest runs under Verilator were ``top-test_soak-small`` (557 s),
``top-test_errors-small`` (410 s) and ``top-test_isolation-small`` (399 s),
and the top-level model took 15 minutes to compile on one job and
2 minutes on three. ``.ci/run`` starts these first.

Some files are below 90% on their own, and ``build/coverage/report.txt``
lists every file with its missed lines and branches. In ``bzf_regs_car.sv``
(87.3% of lines, 86.4% of branches) and ``bzf_chol_scale.sv`` (83.3% of
branches) the misses are ``return`` arms that Verilator cannot count. In
``bzf_sched_admit.sv`` the four missed lines are the set-back of a deficit
that leaves a quarter of its register, which no deficit within its bound
reaches.


What is not covered
-------------------

* ``bzf_regs_car`` ``ring_word`` and ``job_word``: every case item is a
  ``return``, so none is counted although the function bodies are counted
  as run. Assigning a result and returning once would make them
  countable.
* ``return`` arms of the saturation and range helpers in ``bzf_chol_scale``,
  ``bzf_chol_slot``, ``bzf_chol_wb``, ``bzf_gram``, ``bzf_neu``, ``bzf_prod``,
  ``bzf_prod_col`` and ``bzf_sched_admit`` (19 branches). Whether the tests
  reach them is not known.
* ``bzf_chol_pivot``: positive saturation of the updated pivot and an error
  response from the reciprocal unit. A unit test with a pivot update above
  the ``D_W`` range and one with a reciprocal error would cover them.
* ``bzf_chol_slot``: a wait in ``ST_DONE`` for ``done_ack_i``, the last column
  reached while the slot is still busy, and an output short enough to need
  no shift.
* ``bzf_neu``: a column exponent outside the range of the delta shift, and
  the exponent clamp below the diagonal.
* ``bzf_prod_col``: the output beat compares the chunk's slot with each slot
  of the beat. The small build has one chunk per beat, so the slot is always
  0 and the false branch of that compare cannot run there. The coverage run
  is the small build, so the branch counts as missed. This comes from the
  change that keeps every beat index within range.
* ``bzf_prod_scale``: the renormalization of a column scale that rounds up
  to 2^18 cannot run (see Cover points). The renormalization of sqrt(P) runs
  only for a TARGET mantissa of 65535 with an even exponent when the
  reciprocal square root comes back one LSB above its rounded value, and no
  test gives that.
* ``bzf_sched_jobs``: the abort of a running job by a write that fails the
  window check is never reached. A top-level test that shrinks the window
  while weights are written would cover it.
* cocotb cross ``top.record.result_by_terms``: result 2 (singular) with two
  to four terms cannot occur, because only the exact path reports a singular
  subband. Result 3 (stale) after three or four series terms was not seen.
