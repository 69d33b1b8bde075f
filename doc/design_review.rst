Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second set of cases was found by reading
the plan later. Each case below is stated in the project's terms with the
fix that is now in the design and the test or run that covers it. Unit tests
are named ``unit-<unit>`` and top-level tests ``top-<module>``, each with
the test function. Every unit and top-level module runs in both builds under
``make test``, except the large build of ``test_isolation``,
``test_isolation_windows``, ``test_isolation_reject``, ``test_refresh``,
``test_soak``, ``test_series_accuracy`` and ``test_shares``, which runs in
``make test-release``. A proof that ends undecided is named where it was
tried, and it covers nothing until it passes (``dv/known_failures.txt``).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Every named channel model gives r above 1 in the large build, so most
       subbands take the exact path, and one subband per 1,500 cycles makes
       a four-carrier refresh miss 1 ms.
     - high
     - bzf_chol has eight complex MACs and keeps two subbands in flight.
       Series figures are measured on channels built to land r in each term
       count's band.
     - unit-chol ``test_two_in_flight`` (cycles per subband, held to the
       target in the large build), top-test_refresh
       ``test_refresh_all_carriers`` (every carrier refreshes 69 subbands
       of the four channel families within 1 ms), top-test_isolation
       ``test_isolation_full`` (carriers 1 to C-1 on the four families,
       i.i.d. Rayleigh among them, each job within 1 ms). The refresh logs
       its path mix and does not hold it. The large refresh run was not
       made on this tree. Its figure in the README is from an earlier
       tree, and the run in the verification notes (Run times) reached the
       1,800 s time-out it then had, unfinished.
   * - A carrier waiting for its previous flip, or for chol, counted as
       backlogged, so its deficit grew without bound and it then starved the
       others.
     - high
     - Backlogged means holding a fetched subband that may be computed now.
       Any other carrier is left out of the pick, and it keeps its debt but
       not its credit (specification, Scheduling).
     - unit-sched ``test_share_window`` (one carrier held at its flip);
       top-test_isolation_windows ``test_held_at_flip`` (carrier 0 waits at
       its flip with its next job fetched, and every carrier is held to its
       share windows after it returns); the deficit-bound proofs of
       ``make formal``, proved for the exact-path budget
       (``sched_admit_exact_bound2``) and undecided for the array budget
       (``sched_admit_bound2``, ``sched_admit_bound3``; formal notes,
       Results)
   * - A job aborted at its deadline with a subband in chol. The next job
       started at once, and the old subband's late weights overwrote the new
       job's bank and got a second record.
     - high
     - An aborted job writes no more weights, each of its subbands gets
       exactly one record, and the next job starts only after every subband
       and write of the aborted job is done. Enable takes effect only when
       the carrier is idle.
     - unit-sched ``test_deadline_abort_in_every_stage``,
       ``test_disable_mid_job``; top-test_errors
       ``test_deadline_abort_on_exact_path`` (deadlines before and after the
       path decision of exact subbands, the next job waiting in the other
       slot with the same bank, one write of every record),
       ``test_disable_and_enable_mid_job`` (enable written again while the
       aborted job drains), ``test_deadline_aborts_running_job`` and
       ``test_disable_mid_job`` (series subbands)
   * - Taking the next descriptor early replaced the only job copy, so the
       last subbands of the running job used the next job's parameters.
     - high
     - Two job slots per carrier, and every subband carries its slot.
     - top-test_jobs ``test_back_to_back_jobs``; unit-sched
       ``test_two_slots_prefetch_and_commit_gate``
   * - A window moved by two register writes briefly covered another
       carrier's bank. Writes issued just before a shrink landed after the
       region was handed over.
     - high
     - Shadow window registers applied whole by WIN_COMMIT, bursts checked
       against the intake window intersected with the current one, and a
       window-quiescent status bit.
     - unit-regs ``test_window_commit``; unit-fetch ``window_failures``;
       unit-wr ``test_window_drop``; top-test_regs ``test_window_commit``;
       top-test_errors ``test_window_shrink_aborts``; top-test_meetings
       ``test_intake_meetings`` (WIN_COMMIT against an intake) and
       ``test_quiescent_under_traffic`` (the quiescent bit)
   * - A write error, or a status record outside the window, left a job
       unable to finish or lost a subband's result.
     - high
     - Any write error aborts the job with a bus cause. Records that fail
       the window check are dropped, never retried. Every subband's result
       and a job summary are kept in the registers.
     - unit-wr ``test_bus_error_and_quiet``, ``test_window_drop``;
       top-test_errors ``test_write_error_aborts`` (weights),
       ``test_exponent_and_record_errors`` (the other carrier commits in
       the same span), ``test_record_window_drop`` (records cut off by a
       window shrink) and ``test_descriptor_rejection`` (a status range
       outside the window at intake)
   * - The apply datapath sampled bank select at the strobe and saw the old
       bank for the whole slot, while the next job was already writing it.
     - high
     - The flip happens on the strobe's clock edge, the apply datapath
       samples in the cycle after, the next job starts only after the flip,
       and an assertion checks that no write goes to the held bank.
     - the apply-datapath model in every top-level test; unit-wr
       assertions; proof ``wr_commit`` of ``make formal``
   * - A job finished just before its deadline, but no strobe came in time,
       so old weights went live late with no stale flag. With no strobes the
       job waited for ever.
     - medium
     - The deadline is a commit deadline. A finished job that has not
       flipped by then has its flip cancelled and is flagged stale.
     - unit-wr ``test_flip_against_deadline``; top-test_errors
       ``test_deadline_cases``, ``test_deadline_every_carrier_together``
   * - The wait for the slot strobe was never budgeted, and a carrier with a
       20% share fell short at about 656 cycles per subband.
     - medium
     - The first series step is a diagonal scaling off the array, and
       dependent passes are released per column group.
     - top-test_throughput ``test_series_throughput``, which holds the rate
       between outputs to 680 and 350 cycles and logs the rate over the
       whole job and the array use
   * - With WREADY held low, the W buffer filled and a lane result was
       overwritten, or the whole array stalled for every carrier.
     - medium
     - A product pass is requested only when the writer has room for the
       whole subband, the array stops issuing while a holding register is
       full, and an assertion guards the holding register.
     - top-test_traffic ``test_backpressure_all_carriers``; unit-array
       ``test_lane_mode``
   * - The product's column buffer became one single-port RAM that needed
       four writes and four reads a cycle.
     - medium
     - The column buffer is a set of rotating per-column banks.
     - unit-prod ``test_weights_against_float64``; top-test_throughput
       ``test_series_throughput``; ``make synth-bzf_prod-large``, whose
       buffer mapping no check reads
   * - A layer of W was described as a 2 KiB run, where 64 entries of four
       bytes are 256 bytes.
     - low
     - Corrected in the specification.
     - top-test_carrier ``test_full_job`` (W read back from memory by
       layout)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A job aborted while its subband is in chol frees its slot at once. The
       next descriptor is copied into that slot, and the late subband is
       then written under the new job.
     - high
     - A job slot is freed only at the job's end, which the writer reports
       once every record of the job is written or dropped and every write
       has its response.
     - unit-sched ``test_deadline_abort_in_every_stage`` (slot not reused
       before the job end); top-test_errors ``test_deadline_aborts_running_job``
   * - One exponent for the whole of A loses the series accuracy when one
       layer is much weaker than the others.
     - high
     - Before rounding, index i of A is scaled by 2^-t_i chosen from its
       diagonal, so every diagonal keeps 15 to 17 bits. The product applies
       the row scales, and r is computed from the unscaled ratios.
     - unit-gramdom ``test_equilibration_clamp``; unit-neu
       ``test_series_accuracy_weak_diagonal``
   * - Two live jobs of one carrier share one set of result registers, so an
       aborted prefetched job overwrites the running job's results.
     - high
     - Results and the summary are kept per job slot with the descriptor's
       tag, until that slot takes a new descriptor.
     - unit-regs ``test_job_records``; top-test_jobs
       ``test_back_to_back_jobs``

Third review
------------

These cases were found after the first build, by the prover, by the
top-level tests and by reading the units against the specification.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Shares are written to zero in the cycle before every admission, so
       every charge is zero while the gains keep adding, and the deficits
       pass any bound.
     - high
     - At the time, a share write cleared every deficit and advanced its
       epoch. The admission rebuild replaced that (S1 below). A share write
       now clears nothing, a carrier whose share is written to 0 leaves the
       kept set and is cleared at once, and every level stays within its
       register whatever the shares do.
     - unit-admit ``test_share_write_before_each_admission`` and
       ``test_share_zero_and_back``; I1 proved with the shares free
       (``sched_admit_pick2``, ``sched_admit_pick3``); the level bound
       ``sched_admit_bound2`` is undecided
   * - A carrier joins or leaves the backlog between an admission and its
       issue cycles, so the share sum behind the gains differs from the one
       behind the charge, and the deficits of the others drift.
     - high
     - The lowest deficit of the carriers that are kept is subtracted from
       all of them. A joiner starts from its debt, or level with the
       carrier served least, and a leaver stays in the accounting while it
       has received more (rebuild review, case 1).
     - unit-admit ``test_leave_after_each_admission``,
       ``test_leave_to_clear_own_charge``
   * - A subband is aborted or its job disabled after its admission, so the
       product pass charged for it never issues and its carrier falls behind
       for good.
     - medium
     - Every charged pass that is known never to issue is returned through
       the epoch-checked skip path when it is known.
     - unit-sched ``test_returns_after_abort_in_every_stage``,
       ``test_returns_after_disable``, ``test_returns_of_singular_subbands``
   * - Most subbands of two carriers are singular, so each admission keeps
       credit for a product pass until chol reports it, and the picks see
       the full charge. One carrier gets less than its share less one
       subband over 32 admissions.
     - medium
     - Kept as specified. The full cost stays charged at admission,
       because a later charge would let a carrier whose subbands sit in
       chol hold array cycles that the others are owed. Only the carrier
       whose own subbands go singular or wait in chol can fall short, by at
       most its product passes waiting for chol (specification,
       Scheduling), and every other carrier keeps the rule.
     - unit-admit ``test_window_late_skips`` (the carrier that falls short,
       held within the allowance for its own product passes) and
       ``test_window_late_skips_other_carriers`` (every window of the other
       carrier)
   * - Four carriers at 40/20/20/20 are backlogged from the first cycle.
       The exact-path deficits come back to all equal every five
       admissions, and round-robin ties give the tie to a carrier admitted
       after one that has waited longer, so carrier 3 gets 5 of its first
       31 exact admissions against 5.2.
     - medium
     - Equal deficits go to the smaller share and then to the carrier
       admitted least recently.
     - unit-admit ``test_join_four_array``, ``test_join_four_exact``;
       top-test_isolation (large, in ``make test-release``)
   * - The scratchpad's read grants, the reciprocal unit's ready, the
       array's issue ready, the window commit, the ring pop and dom's
       decision pulse are
       combinational on both sides of their unit boundary, so the path
       through them is longer than either unit's port budget and no unit
       layout times it.
     - medium
     - One side of each is registered, and ``make border-<build>``
       checks every unit input bit by static timing. The window commit
       leaves regs from a flop, and the specification applies a
       WIN_COMMIT write one cycle after a register write of the same
       cycle. The ring pop leaves sched from a flop, and the specification
       advances the ring head in the cycle after the take. Every unit input
       bit passes the check in both builds.
     - ``make border-small``, ``make border-large``; unit-scratch,
       unit-recip, unit-array, unit-gramdom, unit-regs
       ``test_commit_cycle``; unit-sched; top-test_meetings
       ``test_intake_meetings``; top-test_throughput
   * - One carrier's deficit is cleared sixteen times (its backlog empties
       and refills, or shares are written) while one of its exact subbands
       is in chol. The four-bit epoch comes round, and the product pass
       that the singular subband returns is credited after the clears.
     - medium
     - Each context keeps a bit that the first clear of its carrier after
       the charge drops, and a return reaches the deficit only with that
       bit set. The epoch compare covers the clears between that read and
       the deficit step.
     - unit-sched ``test_return_after_15_clears``,
       ``test_return_after_16_clears``, ``test_return_after_17_clears``
   * - The writer stalls while the first zero beats of a singular subband
       wait at prod's output. The output exponent in the beat's record
       fields settles three cycles after prod takes the subband, so a held
       beat changes while valid. The writer reads record fields from the
       last beat only, so no record was wrong.
     - low
     - Each beat carries its own subband and record fields through prod's
       output FIFO, and the record fields are zero on all but the last.
     - unit-prod ``test_w_held_under_stall``; top-test_soak
   * - A status range placed over a weight bank lets a record land in the
       bank that the apply datapath holds.
     - high
     - Intake rejects a status range that overlaps a bank of the
       descriptor or of the carrier's other job, or the bank that the apply
       datapath holds, and a write bank that overlaps a bank held while the
       job writes (interface, Validation). The writer's held-bank assertion
       covers records.
     - unit-sched ``test_status_bank_overlap``, ``test_status_held_bank``,
       ``test_status_held_bank_at_flip``, ``test_write_bank_held`` and
       ``test_write_bank_at_flip``; top-test_intake ``test_status_overlap``,
       the ``test_held_*``, ``test_other_job_*`` and ``test_write_bank_*``
       tests
   * - A Gram matrix whose inverse is far larger than its largest pivot
       reciprocal saturates X, and the saturated values are written as
       valid weights.
     - high
     - A clipped U or X entry marks the subband singular with zero weights.
     - unit-chol ``test_range``
   * - Product lane sums are truncated toward minus infinity before
       normalization, which biases every weight downward by up to one unit.
     - low
     - Every step on the path to the output rounds to nearest, ties away
       from zero.
     - unit-prod rounding tie tests
   * - The reset net reaches every flop unbuffered, so synthesis reports the
       reset release as the worst path before the layout has buffered it.
     - low
     - The release is left out of synthesis timing and timed in the layout
       from the clock tree on.
     - ``make synth``; ``make pnr``

Review of the admission rebuild
-------------------------------

Three faults were found in the admission as it stood, before the rule was
rewritten:

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A SHARES write restarted the accounting of both resources, clearing
       every deficit and dropping every return in flight. At 40/20/20/20
       with carrier 0's software writing its own SHARES between
       admissions, carrier 0 took nearly every admission, or none. The RTL
       restarted only where the written value differed from the one held,
       so a rewrite of the same value left the accounting alone, and a
       share that changes at every write (40 and 41 every 100 cycles) gave
       carrier 0 four of every five admissions.
     - high
     - A SHARES write restarts nothing. Gains use the new shares, and each
       charge and its returns keep the share sum stored at admission.
     - ``top-test_shares-<build>`` (``test_toggled_shares`` failed on the
       RTL before the rebuild and passes on it), ``unit-admit-<build>``
       ``test_share_rewrite_every_10``, ``test_share_rewrite_every_100``
       and ``test_share_games_hold_at_cap``; I1 proved with the shares free
       (``sched_admit_pick2``, ``sched_admit_pick3``)
   * - S2
     - The proved window opened only while the backlogged set and the
       shares were unchanged. In the isolation run carrier 0 leaves and
       rejoins every few admissions, so no window qualified where the
       requirement binds.
     - high
     - The window is held per carrier, over the sum of all nonzero shares,
       with every other carrier's backlog free.
     - the window check of ``dv/model/sharing.py`` in
       ``top-test_isolation_windows-<build>``, ``top-test_isolation-<build>``
       and ``top-test_shares-<build>``; ``sched_admit_window2`` and
       ``sched_admit_window3`` (undecided, known issues)
   * - S3
     - One update with an add, a search for the lowest kept deficit and a
       subtract in series takes about 3.3 ns for 29-bit deficits.
     - medium
     - The event terms are registered, and the lowest kept value is
       selected from pairwise differences formed in parallel.
     - ``make run-synth TOP=bzf_sched BUILD=<build>``

The rule was then written down and reviewed once more before its RTL, by a
reviewer who had no part in it.

This review read only the written rule (architecture notes, Admission
accounting; specification, Scheduling; formal notes, Scheduler admission)
before its RTL. Each case was worked through a cycle model of the rule
written from those sections, with entries that owe a Gram pass, series
steps and a product pass, gains on issue cycles, refunds at the path
decision, product passes returned at abort or late from chol, a registered
pick and a three-cycle update. The model is not part of the project, so
these figures have no make target. The large sizes are 4 carriers, 16
entries and COST 584, and the harness sizes are 2 or 3 carriers, 2
entries, COST 5 and shares of at most 3.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A leaver is cleared and the floor is then taken over the carriers
       that continue, so a carrier that leaves right after its own charge
       has landed gets the charge forgiven and rejoins level with the
       carrier served least. At 40/20/20/20 with four-term subbands, carrier
       0's backlog off for two cycles after each of its admissions and
       carriers 1 to 3 always backlogged (and an abort of carrier 0 every
       5,000 cycles), carriers 1 to 3 stand about one charge (58,400) above
       carrier 0 once its charge lands, and all four are zero after the
       leave. Carrier 0 then gains 40 a cycle against 20 and is the largest
       at every pick. It takes 148,243 of 150,000 issue cycles, and
       carriers 1 to 3 get one subband each (0 of 16,888 cycles in a window
       that needs 2,793.6). With two carriers
       at 3 and 1 (harness sizes) whose share-1 carrier is away from its
       admission until the next pick, both levels are zero at the pick, the
       tie goes to the smaller share, and carrier 0 is never admitted (600
       admissions of carrier 1 against a wait bound of 84). The same at 255
       and 1 in the large build.
     - high
     - A carrier whose backlog ends stays in the update, not offered to the
       pick, gaining its share and taking its returns, while its sum is
       below the sum of every continuing backlogged carrier. It leaves
       (cleared, epoch advanced, current bits dropped) in the first update
       where that no longer holds, or at once if its share is written to
       zero or no backlogged carrier continues. Only credit is then lost at
       a leave, never debt. The test uses the signs of the pair sums that
       the update forms anyway. In the model both cases then hold (37.4% to
       carrier 0, least window margin 212 cycles, and admissions 3 to 1 at
       the harness sizes). I1 must then name the held carrier, and I4 must
       add one charge, COST x S_max, because the model reached a spread of
       111 against B_s = 105 at the harness sizes.
     - ``unit-admit-<build>`` ``test_leave_after_own_charge_four`` and
       ``test_leave_to_clear_own_charge``; on a copy that clears a leaver
       one update late (a deliberate test bug), ``sched_admit_bound2``
       and ``sched_admit_window2`` fail at step 7
   * - 2
     - The late-return allowance covers only singular subbands, but the
       product pass of every exact subband issues after chol, so a carrier
       with exact subbands waiting in its own contexts is short in the same
       way. At 40/20/20/20, every carrier always backlogged, 30% exact
       subbands and none singular, carrier 2 gets 2,408 of 15,033 issue
       cycles between two admissions 31 apart (cycles 222,080 to 237,122),
       where 2,422.6 is needed.
     - medium
     - The allowance covers the carrier's own product passes still owed at
       the window's last admission, whether they wait for chol or come back
       as returns. It stays at most CTX_PER_CAR passes (1,024 cycles large,
       512 small), and the case then holds by 1,009 cycles.
     - ``unit-admit-<build>`` ``test_window_late_skips`` and
       ``test_window_singular_exact_path``; no top-level run holds such a
       carrier to an array window
   * - 3
     - The share window with one subband's allowance is not a property of
       the rule for all shares. With every carrier always backlogged, no
       leave and no return, four-term subbands at 80/20/20/20 give carrier
       0 9,928 of 18,551 issue cycles between two admissions 31 apart, where
       10,016.6 is needed (cycles 106,654 to 125,221). At 255/1/1/1 with
       three-term subbands carrier 0 is 793 cycles short in the first
       window and 273 short when carriers 1 to 3 rejoin together after an
       idle spell, because each joiner enters level with carrier 0 and
       takes a subband before its gains count (the same with ties by age
       alone). Counted as the formal property counts (charged cost of the
       32 admissions), 40/20/20/20 with mixed two-, three- and four-term
       and exact subbands leaves carrier 2 144 cycles short.
     - medium
     - Open. The specification and the formal notes must state the window
       that the rule keeps and count the same quantity. Apart from case 1,
       the shortfall stayed under NUM_CAR - 1 subbands in every run of the
       model (worst 1,377 cycles against 1,752), and 40/20/20/20 held in
       issue cycles with one subband whenever no carrier but carrier 0 had
       exact subbands, as in the series jobs of
       ``top-test_isolation_windows``. A general allowance needs
       its own derivation before it is written down.
     - ``unit-admit-<build>`` ``test_window_joiner_array`` and
       ``test_window_joiner_exact`` at the harness sizes, which fail as
       listed in the known failures; ``top-test_isolation_windows-<build>``
       and ``top-test_shares-<build>`` hold 40/20/20/20
   * - 4
     - The reason given for I5 says that the floor only lowers a level. It
       raises every other carrier whenever the lowest continuing carrier is
       charged. Two carriers at level 0 with shares 3 and 3 (harness sizes),
       carrier 0 takes the tie and its charge of 30 lands in an update with
       no gain, so the sums are -30 and 0 and carrier 1 goes to 30. Its
       potential rises by 45 in one update, against the s x COST = 15 that
       the reason allows.
     - low
     - I5 holds as a corollary of I1 and I4, not by its own step. The
       lowest continuing level is zero, so every kept level is at most B_s,
       and the potential is at most B_s + M x N x COST + N x (COST - G) x
       S_max. That is 168 and 207 against B = 240 and 540 (two and three
       carriers, harness sizes), 12,970,320 against 42,888,960 (large) and
       2,423,520 against 3,019,200 (small). While the shares hold, every
       level is also within B_s (3,276,240 in the large build).
     - ``doc/formal.rst``, I5 rewritten; ``a_level_bounded`` in every
       unit-admit run
   * - 5
     - The notes give levels of 29 bits and a three-operand add of about 31
       bits. B is 42,888,960, so CAP is 2^26 - 1, and a pair sum (a 27-bit
       level difference plus a step difference within +-1,052,895) fits 28
       bits.
     - low
     - Write 26-bit levels and a 28-bit add. The loop is then about 1.8 ns
       of 2.5 ns at the slow corner: register and fanout 0.1, the 3:2
       compression 0.1, the add 1.05, the sign decode 0.1, the select
       fanout to about 100 multiplexer inputs 0.15, the one-hot multiplexer
       and the hold 0.15, and setup with margin 0.15.
     - netlist slack +37 ps and layout estimate +10 ps large (``make
       synth`` on 00e005c), +262 ps and +206 ps small (the synthesis step
       of ``make pnr`` on 2c30e3e), README Measured results

Checked with no fault shown (model only, same sizes): I1, I3 (entries), I4
and I5 with their formulas, the window and the wait bound at 40/20/20/20
with random backlog toggles, aborts every 1,700 cycles and exact subbands
that go singular late (chol 2,500 and 3,000 cycles), the isolation shares
(carrier 0 all exact and leaving after each admission, with aborts,
carriers 1 to 3 on the series path), random held shares up to 255, all
carriers tied at 20/20/20/20, share 0 on one and on every carrier (one
window short by 166 cycles, within the allowance of case 2, with the
carrier's own exact subbands in chol), and the exact-path budget (COST 1, no refunds) at 40/20/20/20 and 255/1/1/1. SHARES
written with the same value every 10 and every 100 cycles are no event by
the rule, so these runs only confirm the bounds. I1 held with shares
written every 3 to 100 cycles, including 1 and 255 in turn, and I2 holds as
a bound on the step's size, where a refund and a product return of one
carrier can land in the same cycle. The largest values seen with the shares
held were a level of 492,571, a spread of 493,055 and a potential of
1,401,662 in the large build (B_s 3,276,240 and B 42,888,960), a level of
1,798 and a potential of 5,172 in the small build, and at the harness sizes
a spread of 57 and a potential of 88 for two carriers (90 and 240) and a
spread of 96 and a potential of 132 for three (105 and 540). The exact-path
budget reached a spread of 767 against 5,610.

Review of the one-cycle lane capture
------------------------------------

In the small build ``bzf_prod_col`` takes a lane result in one cycle into
``sums_q`` (block ``g_lane_copy``, built where ``PROD_LANE_COPY`` is set) and
writes it into its bank two cycles later, and its lane ready is the register
``cap_ready_q``. The change was read against the rest of the module,
``bzf_prod``, ``bzf_prod_pow`` and the array's holding register. No fault was
found that the product can reach. The cases below are what was checked, and
the last column says whether a test shows it or only the reading does.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Case
     - Result
     - Shown by
   * - ``start_i`` in a take or in the two cycles after it
     - ``bzf_prod`` accepts a subband only in ``ST_IDLE``, which it enters on
       the last W beat, after all K x SEGS lane results of the subband were
       taken and written, so its ports cannot reach this case. The unit
       still gives ``start_i`` priority on its own.

       - In the small build a take in the cycle of ``start_i`` is the first
         result of the new subband. The ready stays a register and no
         cycle is lost.
       - A result taken one or two cycles before ``start_i`` belongs to the
         subband that ends. Its capture is dropped, and its bank write in
         the cycle of ``start_i`` does not move the restarted counters.
       - In the large build the take is the bank write, so a write in the
         cycle of ``start_i`` goes to bank 0, segment 0 and counts as the
         first result. A result held across ``start_i`` was never taken
         and is captured as the first.

       ``start_i`` is kept out of the lane ready in both builds, because
       ``bzf_prod`` forms it from ``p_valid_i`` and it would add a path from
       the admission to the array. ``a_col_lane_counted`` compares the lane
       handshakes since the last ``start_i`` with the counters and the
       results in flight, and fires on a dropped take. Note that
       ``start_i`` clears neither ``scale_valid_q`` nor the drain pipeline,
       and a drain step in its cycle wins over the restart of the drain
       counters. A subband ended with a column scale written would leave
       it behind (known issues), so the test writes none for it.
     - unit-prod ``test_column_restart`` (both builds), on a bare
       ``bzf_prod_col`` in the harness. The last take of the old subband
       lies one to three cycles before ``start_i``, and the first result
       of the new one is offered in the cycle of ``start_i`` and in each of
       the two after it, in the large build also from one and two cycles
       before it. Every W mantissa of the new subband is checked against
       the model. Run on the unit before this change, the test fails in
       both builds.
   * - ``run_i`` falls while the ready is high
     - The ready is formed from ``run_i`` one cycle earlier, so it stays high
       for the first cycle in ``ST_IDLE``. No lane result can be offered
       then, for the same reason, and ``a_col_take_room`` would fire.
     - reading only
   * - Room against the drain
     - The ready compares the column count after this cycle's bank write
       (``cap_col_d``) with ``drain_col_q``, which only grows, so a take always
       has room and the bank it is written to was read out by the drain.
       ``a_col_take_room`` checks this in every run.
     - unit-prod ``test_recip_stall_holds_power`` (mutant M46)
   * - Column count
     - ``cap_col_d`` is the counter's next value, and is zero after
       ``start_i`` as the counter is. ``cap_col_o`` still steps with the
       bank write, so ``bzf_prod_pow`` reads only whole columns.
     - unit-prod, every mantissa against the model
   * - Tag order
     - ``a_col_lane_order`` now checks the tag at the take, and a take in
       the cycle of ``start_i`` must carry the first tag. The ready is low
       in the two cycles after a take (``a_col_take_alone``), so the write of
       the previous result has moved the counters by then.
     - ``a_col_lane_order`` and ``a_col_take_alone`` in every simulation
       (mutant M45)
   * - Every column bank full
     - The ready stays low until the drain frees a bank, one cycle later
       than ``cap_room`` because it is registered. The array keeps the
       result in its holding register and holds back the next lane-mode
       last. ``c_col_bank_full`` is still reached (3555 times in the
       coverage run of unit-prod-small).
     - unit-prod ``test_writer_stall_fills_banks``,
       ``test_recip_stall_holds_power``
   * - Sums held while a result is written
     - ``sums_q`` and ``cap_or_q`` load whenever the ready is high, with
       or without a valid, and are held in the two cycles after a take.
     - unit-prod ``test_writer_stall_fills_banks`` (mutant M44)
   * - Reset
     - ``cap_ready_q``, ``cap_or_valid_q`` and ``cap_armed_q`` are reset, and
       ``lane_ready_o`` is low in reset. ``sums_q`` and ``cap_or_q`` are
       not reset and are always loaded before they are used.
     - unit-prod reset check, top-test_random_init-small

``sums_q`` adds 2 x L x ACC_W flip-flops, 1,792 in the small build, all
enabled by ``cap_ready_q``. The array's lane result bus is shared by its
three clients, so these registers also load the Gram and series results
while the ready is high. With the copy in the large build as well (7,168
flip-flops), the global route of ``make pnr-bzf_prod-large`` ended in
congestion, so the large build keeps the capture that holds the array's
register for its three cycles, which its longer passes allow.

Review of the release decisions
-------------------------------

The decisions for the release and the plan of the per-layer noise vector
were read once more by a reviewer who had no part in them. The five cases
below were worked through a cycle model or the specification, and the
sixth was found while the third was checked.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - Large build at 40/20/20/20 with exact-path channels on carriers 1
       to 3. At the last admission of a window of 32, three of carrier 1's
       subbands wait in chol with their product passes (256 issue cycles
       each) charged and not issued, so a figure of its share less one
       subband falls short by 768 to 1,024 issue cycles.
     - high
     - The isolation configuration's window keeps the allowance for the
       carrier's own product passes still owed (1,024 issue cycles in the
       large build and 512 in the small). README lists that window as short
       of the requirements' share less one subband (Release, Known
       issues).
     - ``top-test_isolation_windows-<build>`` ``test_array_windows``
       (array, series jobs only, which owe no product pass) and
       ``top-test_isolation-<build>`` (exact path, at least
       eight windows of each of carriers 1 to C-1), ``unit-admit-<build>``
       ``test_window_late_skips``. The proofs of this window fail at the
       proof sizes (V7).
   * - V2
     - Small build at 40/20, carrier 0 exact and singular. Most of its
       charge (296 x 60) is returned after its admission, and it gains at
       twice carrier 1's rate, so after the returns land it stands further
       above the waiting carrier 1 than before it was admitted. The bare
       levels have no fixed decrement per admission, and a bounded run
       from reset covers only windows that open near reset.
     - high
     - The wait is tied to a potential that counts the returns still
       pending and the share-weighted gains of the cycles owed in flight.
       A bounded check starts from any state that meets the proved
       invariants.
     - ``sched_admit_exact_wait2`` (proved). ``sched_admit_wait2`` and
       ``sched_admit_wait3`` and the bounded check
       ``sched_admit_exact_window2_free`` end undecided (known issues).
   * - V3
     - The large exact path ran at 553.0 cycles per subband with two in
       flight, bound by latency on the per-column chain. An accumulator
       stage and a scaling stage to fix the netlist slack would add about
       48 latency cycles there and push the rate near 570, while a carrier
       at a 20% exact share must finish 69 subbands within about 200,000
       cycles.
     - medium
     - The chol paths are fixed by register copies, prefix adders and
       selects loaded from the next state, with no cycle on the per-column
       chain. The exact path's rate is raised by a new MAC order in the
       arbitration, a reciprocal request that leaves the pivot from flops
       and passes the arbitration unregistered, and a faster write of X.
       The rate measured over whole slot periods is 555.7 cycles per
       subband, within the 560 plan but short of the 520 that the
       estimate asked for.
     - ``unit-chol-<build>`` ``test_steady_rate`` and
       ``test_two_in_flight``, ``make run-synth TOP=bzf_chol
       BUILD=<build>`` (89 ps large, 177 ps small), V6
   * - V4
     - The noise vector was sized by L, the lane count (64 in the large
       build), so NOISE[32] would fall at 0x200, the next carrier's CTRL.
       The plan also offered the scratchpad's aux area for the snapshot,
       which the last job's A' or X may still hold.
     - medium
     - The vector has K entries in 0x180 to 0x1FC, and the snapshot is
       held in flops beside each job slot.
     - Not built: the noise vector is later work, and its tests come with
       it.
   * - V5
     - The bit-exact check of W takes its expected values from the X that
       the probe reads at the series unit's output, so it cannot see a
       series unit fault, and a fault that strikes well under 1% of the
       series subbands passes the 99% figure.
     - medium
     - Every series subband is held, column by column, to a hard limit
       derived from the format at the series unit's output. The W check
       is documented as a check of the product alone.
     - ``top-test_series_accuracy-<build>`` and the scoreboard of every
       top-level test that checks weights. Mutant M47 strikes 2 of 504
       series subbands, passes the 99% figure and the W check, and fails
       the hard limit.
   * - V6
     - The isolation run strobed every 2,000 cycles, which hid the wait
       for the slot. A carrier of 273 PRBs at 30 kHz has slots of 0.5 ms
       (200,000 cycles), and a job that finishes just after a strobe waits
       a whole slot, so the large build's commits at 208,139 cycles after
       the descriptor meant finishes past 200,000 and commits past 1 ms at
       the worst phase.
     - high
     - The specification states the 0.5 ms slot that the target assumes.
       The isolation and refresh runs strobe every 200,000 cycles and hold
       every job of carriers 1 to C-1 to a finish within 200,000 cycles
       and a commit within 400,000, at three slot phases, the last placed
       just before the finishes seen in the phase before.
     - ``top-test_isolation-<build>`` ``test_isolation_slot_worst``,
       ``test_isolation_slot_start`` and ``test_isolation_slot_middle``,
       ``top-test_refresh-<build>``
   * - V7
     - Found while V1 was proved: at the proof sizes the window of one
       subband and the carrier's own product passes fails for a carrier
       whose share is not above any other, at shares 3 and 3 (53 of 121
       issue cycles against 53.5), 3, 3 and 3 (30 of 110 against 30.7),
       0 and 1 (99 of 107 against 100), and on the exact path at 3, 2 and
       1 (4 of 31 against 4.2).
     - medium
     - None in the rule. The specification states the general window,
       with an allowance of (2 - s/S) subbands and the cycles owed, which
       holds on every case, and the window of one subband and 4 x P for the
       isolation configuration at the build sizes, where it is measured on
       series jobs only.
     - ``unit-admit-<build>`` ``test_window_equal_array`` and
       ``test_window_zero_share_array`` (general window, pass),
       ``test_isolation_window_equal_array`` and
       ``test_isolation_window_zero_share_array`` (fail, listed),
       ``sched_admit_window2``, ``window3`` and ``exact_window3`` (known
       issues)

Review of the two-cycle admission update
----------------------------------------

The admission update was split into a select and an apply cycle, folding
the events of two input cycles into one update, to meet 400 MHz. The new
rule (architecture notes, One update) was read by a reviewer who had no
part in it, with the requirements and the plan alone, and worked through a
cycle model of the rule as written. The fixes below are in the rule, the
RTL, the reference and the proofs.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Small build at 40/20. Carrier 1 is first backlogged in the first
       input cycle of a fold, is picked at the end of that cycle on a tie
       at zero and is charged in the second. The select sees it as a
       joiner and drops its terms, so the charge is lost and a refund of
       that subband later lifts carrier 1 above the carrier that stayed.
       The same loss follows when a carrier with credit misses one cycle
       and is picked on the credit that the next select clears. With such
       joins at every admission carrier 0 fell 908 issue cycles short of
       its window in the model.
     - high
     - A carrier with a nonzero share is offered to the pick only after
       six kept input cycles, so its join or leave is in the levels before
       its charge lands.
     - ``unit-admit-<build>`` ``test_gaps_around_folds_array`` and
       ``test_gaps_around_folds_exact``, the reference's check that no
       charge lands on a joiner, ``a_charge_not_joining``
   * - T2
     - A carrier that misses only the first input cycle of a fold was seen
       as backlogged, because the fold took the kept set of the later
       cycle, so it kept credit that a one-cycle gap clears.
     - medium
     - A carrier counts as backlogged in an update only when it was
       backlogged in both input cycles, and its share as nonzero only when
       it was nonzero in both.
     - ``unit-admit-<build>`` ``test_gaps_around_folds_array`` and
       ``test_gaps_around_folds_exact``, and the cycle compare with the
       reference in every unit-admit test
   * - T3
     - A chol completion now reaches the offered pick up to six cycles
       after its input cycle, while Q of the exact-path window counted the
       completions of the last four cycles only.
     - medium
     - The specification counts in Q the completions that have not reached
       the offered pick (five or six cycles), and the window checks count
       six.
     - ``unit-admit-<build>`` (the reference's pick lag) and
       ``top-test_abort_window-<build>``
   * - T4
     - With picks at least six cycles apart, a window of 32 admissions
       spans at least 187 cycles, so the bounded window check from a free
       start at its depth of 130 covered no window. Several sentences of
       the formal notes still gave the old pick spacing.
     - medium
     - The bounded check runs to a depth of 190, and the formal notes give
       the new spacing.
     - ``sched_admit_exact_window2_free`` (formal notes, Results)
   * - T5
     - Loaded in the select cycle, the kept set dropped a cleared carrier
       one cycle before its level went to zero, so "a carrier outside the
       kept set holds zero" was false for a cycle after every clear.
     - low
     - The new kept set loads together with the levels in the apply cycle.
       Only the clear bits and the epochs take effect from the select.
     - ``a_level_rest`` (``f_level_rest`` in the proofs), the cycle compare
       of the kept bits in unit-admit

Checked with no fault shown: the timing of charges and picks at both
phases, returns compared around a clear from four cycles before it to five
after, a clear and a rejoin within one fold, a share write between the two
input cycles of a fold, two carriers leaving in one fold, the hold with two
folded steps, and the level bound, which stays below CAP with the longer
delay of the gains (a fold's step is at most 718,590 in the large build).

Rules at the ports
------------------

The rules below are stated in the interface specification, which the
reference model and the tests follow.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rule
     - Covered by
   * - A SHARES write restarts nothing, whether or not it changes the value.
     - as S1
   * - The share window is held per carrier over the sum of all nonzero
       shares, and only the carrier's own product passes still owed lower
       its floor.
     - as S2, and top-test_isolation_windows ``test_held_at_flip``
   * - A WIN_COMMIT write is applied one cycle after a register write of
       the same cycle, so an intake in the cycle after the commit still
       uses the old window.
     - top-test_meetings ``test_intake_meetings``, which places the
       WIN_COMMIT boundary one cycle before the NUM_SUB boundary. The
       intake cycle is not visible at the ports, so the check is relative.
       unit-regs ``test_commit_cycle``
   * - A descriptor taken in the first cycle in which ``bank_sel_o`` shows
       the other job's flip is checked against the new select, with the
       flipped job's bank as the held bank.
     - top-test_intake ``test_intake_after_flip_edge``, which takes such
       descriptors one cycle before, in and one cycle after that cycle
       (passes in both builds)
   * - A subband of an aborted job that waits for gram, chol or prod is
       taken only up to the cycle after the abort takes part. Otherwise it
       leaves the wait uncomputed and gets a stale record.
     - unit-sched ``test_gram_wait_at_abort`` and
       ``test_prod_wait_at_abort`` (they pass in both builds),
       ``test_chol_wait_dropped_at_disable`` and
       ``test_chol_wait_dropped_with_chol_done``; top-test_read_abort
       (the chol wait)
   * - The series figure is held on the series inverse. The weights at the
       ports are held to it plus the output rounding term of each subband.
     - top-test_series_accuracy ``test_series_accuracy_run`` (both places)
       and its directed cases. The scoreboard's check of series weights
       and the soak's own check use the same bound.
