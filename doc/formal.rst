Formal proofs
=============

We prove a few control properties with SymbiYosys at small sizes, where
simulation is least likely to reach the corner that breaks them.
Every job is a ``.sby`` file in ``formal/``, and ``make formal`` runs them all
from that folder.
A job passes only when SymbiYosys ends with ``DONE (PASS``, so a
counterexample, a time-out or an undecided proof is a failure.
The prover takes immediate assertions and clocked assertions of a single
expression, so every proved property sits in an ``ifdef FORMAL`` section in
that form, next to its concurrent twin that runs in simulation.

Writer commit
-------------

``formal/wr_commit.sby`` proves the bank flip rules of ``bzf_wr_commit`` in
the small build by k-induction of depth 12.
The only assumption is a reset in the first cycle.

Scheduler admission
-------------------

``bzf_sched_admit`` is proved inside ``formal/bzf_fv_admit.sv``, a harness
that models the scheduler and the array around it.
Every admission creates an entry that owes the array issue cycles of one
subband, and the entry is freed when its subband is done.
The harness drives the charge from the pick, as ``bzf_sched_ctx`` does.
Backlog and shares are free inputs, because the backlog register can take
any pattern and software can commit new shares at any time.

The costs are scaled down so that the proofs finish.
A subband costs G_STEPS = 1 Gram cycle, three series steps of S_STEPS = 1
cycle and P_STEPS = 1 product cycle, so COST = 5 and a path decision refunds
1 to 3 steps.
IN_FLIGHT is 2 instead of NUM_CTX.
Shares keep their full 8 bits, and the module keeps its own deficit width and
bound, which are derived from these parameters.

The harness makes these assumptions.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Assumption
     - Where the RTL guarantees it
   * - A charge is the registered pick, and that carrier is backlogged in the
       same cycle
     - ``bzf_sched_ctx.sv`` line 268 (``g_load`` needs ``arr_pick_valid_i``
       and ``arr_backlog_q[arr_pick_i]``) and lines 272 to 273
   * - No charge in the cycle after a charge, and at a charge every admitted
       subband but the latest has finished its Gram pass
     - ``bzf_sched_ctx.sv`` line 268 (``!g_valid_q``) with lines 546 to 547,
       and gram takes a subband only when its G stage is free, which is not
       proved here
   * - At most IN_FLIGHT admitted subbands hold charged work
     - ``bzf_sched_ctx.sv`` lines 462 to 463 move one held context to the G
       stage, and a context holds one subband (``IN_FLIGHT`` is ``NUM_CTX``
       in ``bzf_sched.sv``)
   * - A gain is an issue cycle of an admitted subband that still owes cycles
     - ``bzf_sched.sv`` line 167 (``arr_issue_fire_i``), and the issue counts
       of gram, neu and prod, which are not proved here
   * - A refund belongs to an admitted subband, comes once, is 1 to 3 steps of
       its share sum at admission and goes to the charged carrier
     - ``bzf_sched_ctx.sv`` lines 381 to 383 and 393 to 396, with the share
       sum stored at admission on line 465
   * - A refund comes after the Gram pass and leaves no more than the cycles
       the subband still owes
     - dom decides after the Gram pass, which is not proved here
   * - A subband leaves once it owes no more than its product cycles
     - gram and neu have no abort input, and prod skips only a singular
       subband (``bzf_sched_ctx.sv`` line 576) or an aborted one (line 315)

Results
-------

Every job below is run by ``make formal``, and the outcome is the one it
reported.
``sched_admit_window2`` ran there at depth 70, and its sby file alone at the
committed depth of 69 gave the same counterexample at step 68.
Only the proved rows count as proofs.
The assumptions of the ``sched_admit`` jobs are those of the table above.

.. list-table::
   :header-rows: 1
   :widths: 22 42 10 14 12

   * - Job
     - Properties
     - Carriers
     - Depth
     - Outcome
   * - wr_commit
     - ``f_flip_after_strobe``, ``f_flip_reported``, ``f_flip_conditions`` of ``bzf_wr_commit``
     - 2
     - 12 (k-induction)
     - proved
   * - sched_admit_pick2
     - ``f_pick_candidate``, ``f_pick_largest``, ``f_share_first``, ``f_charge_backlogged``, ``f_idle_deficit_clear`` of ``bzf_sched_admit``
     - 2
     - unbounded
     - proved
   * - sched_admit_pick3
     - as sched_admit_pick2
     - 3
     - unbounded
     - proved
   * - sched_admit_bound2
     - ``f_deficit_bounded``
     - 2
     - unbounded
     - counterexample
   * - sched_admit_bound3
     - ``f_deficit_bounded``
     - 3
     - unbounded
     - undecided after 300 s
   * - sched_admit_wait2
     - ``f_service_wait``
     - 2
     - unbounded
     - undecided after 300 s
   * - sched_admit_window2
     - ``f_service_window``
     - 2
     - 69
     - counterexample
   * - sched_admit_window3
     - ``f_service_window``
     - 3
     - unbounded
     - undecided after 300 s
   * - sched_admit_window2_cover
     - ``f_window_reached`` (cover)
     - 2
     - 70
     - reached

The unbounded jobs use the property-directed reachability engine, so a
proof holds at every depth.
The pick rule is proved for any backlog pattern and any share writes.

Deficit bound
-------------

``f_deficit_bounded`` requires every deficit to stay within
NUM_CARRIERS x (IN_FLIGHT + 2) x COST x 255 x NUM_CARRIERS, which is 20,400
for two carriers in the harness.
The prover finds a counterexample for two carriers, and the three-carrier job
ends undecided.
We see three ways in which the deficits leave the bound, and each of them
can repeat without limit.

- A carrier that leaves the backlog has its deficit cleared, which forgives
  the charge of a subband it still has in flight.
  When it joins again before that subband's path decision, it starts at the
  floor and then also receives the refund.
  A carrier that does this on every subband stays ahead of the others, so
  they are not admitted and their deficits grow until the bound fails.
- A charge that no issue cycles match lowers the deficits for good.
  A singular or aborted subband skips the product pass, but it is not
  refunded for it.
  The floor is taken from the carriers that were backlogged in the previous
  cycle, including one that leaves in this cycle, so while the backlogged set
  never empties the lowered level is handed on from carrier to carrier.
- A charge uses the share sum of the previous cycle, and gains use the
  current shares, so a share write or a backlog change between an admission
  and its issue cycles adds or removes credit that nothing returns.

The design has since changed on all three counts. The deficit unit counts
the clears of each carrier's deficit, every admitted subband keeps that
count, and a refund whose count no longer matches is dropped. A singular
subband gets back the product pass charged for it when chol reports it. The
floor is taken only from carriers that stay in the backlog. The charge still
uses the share sum of the previous cycle. With these changes the
two-carrier job finds no counterexample but ends undecided at its 300 s
limit, so the bound is still not proved.

Before the fix, the first case was enough to break the bound with fixed
shares.
In the small build (G_CYCLES 72, S_CYCLES 32, P_CYCLES 128, COST_TERMS4 296)
with two backlogged carriers of share 128, every round repeats these steps.

.. list-table::
   :header-rows: 1
   :widths: 10 55 35

   * - Cycle
     - Inputs
     - Deficits after the step
   * - 0
     - charge of the pick, carrier 0 (75,776)
     - d0 - 75,776
   * - 1
     - carrier 0 leaves the backlog
     - d0 = 0
   * - 2
     - carrier 0 is backlogged again
     - d0 = d1
   * - 3
     - 72 gain cycles (Gram pass)
     - both + 9,216
   * - 75
     - refund of 3 steps to carrier 0 (24,576)
     - d0 = d1 + 24,576
   * - 76
     - 128 gain cycles (product)
     - both + 16,384

Carrier 1 should be admitted every second time.
Instead carrier 0 has the larger deficit at every pick, carrier 1 is never
admitted, and d1 grows by 25,600 a round, so it passes the small build's
bound of 3,019,200 in round 118.
The second case also breaks the bound with fixed shares.
A carrier of share 128 that stays backlogged alone and whose subbands are all
singular is charged 37,888 and gets back 12,288 in refund and 9,216 in gains
per subband, so its deficit falls by 16,384 a subband (P_CYCLES x 128) and
passes the bound after 185 subbands.
The third case was seen only in counterexamples that also contain the other
two.
The figures of both cases follow from the update rules of the module and are
not measured by a make target.

Service bound
-------------

Both service properties use auxiliary counters in the harness, with shares
held constant (``STABLE_SHARES``).

- ``f_service_wait`` counts the admissions of other carriers while a carrier
  stays backlogged with a nonzero share s since its own last admission.
  Each admission of another carrier lowers that carrier's deficit by at least
  COST x s, it needs a deficit no lower than the waiting carrier's, and the
  array cycles between admissions are limited by the work in flight.
  With deficits within the bound B, the limit is
  ((NUM_CARRIERS - 1) x (2B + COST x SUM) + (SUM - s) x IN_FLIGHT x COST
  + 3 x S_STEPS x SUM x IN_FLIGHT) / (s x (G_STEPS + P_STEPS)) admissions,
  where SUM is 255 x NUM_CARRIERS.
  The derivation depends on the deficit bound, which does not hold, and the
  first case above keeps a carrier waiting for as long as the bound holds.
- ``f_service_window`` opens one window of 32 admissions at an admission
  that the prover chooses, while the backlogged set and the shares are
  unchanged.
  When every subband of the window has its path decision, each backlogged
  carrier with share s must have received at least s / S of the window's
  charged cost (charges less refunds) minus one subband's charge COST x S,
  where S is the backlogged share sum.
  ``f_window_reached`` covers the end of a window, to show that the check is
  reached.

``f_service_window`` fails for two carriers at the first step where a window
can end. It still fails at step 68 after the changes above, and that newer
counterexample has not been analyzed. The analysis below is of the design
before the changes.
In the counterexample the shares are 24 and 79 and never change, both
carriers stay backlogged, and nearly every subband takes the exact path and
turns out singular.
Each such admission is charged 5 x 103 = 515, gets 309 back at its path
decision and issues one Gram cycle, because the product pass is skipped.
The deficits then hardly see the shares, so the 32 admissions split 13 to
19, and the carrier of share 79 receives 4,120 of the 6,901 charged where
its share less one subband's charge is 4,778.
We expect the same in the full design whenever most subbands skip their
product pass, because the charge keeps P_CYCLES that are never issued, but
this has not been simulated.

The wait job and the three-carrier window job end without a result within
five minutes, so those properties are open.
For two carriers the limit in ``f_service_wait`` is 25,750 admissions at
share 1 and 96 at share 255, which is beyond a bounded search, and the
property does not close by induction without invariants that the failing
deficit bound would have to supply.

Not proved
----------

- The exact-path instance (COST 1, no refunds) has no job of its own.
- The issue cycles of gram, neu and prod and the path decision order are
  assumed from the unit contract, not proved.
- The concurrent twins of ``f_service_wait`` and ``f_service_window`` live in
  the harness, because they need its model of the work in flight, and no
  simulation compiles the harness.
- Nothing is proved for the large build or for four carriers.
