Formal proofs
=============

We prove a few control properties with SymbiYosys at small sizes, where
simulation is least likely to reach the corner that breaks them.
Every job is a ``.sby`` file in ``formal/``, ``make formal-<job>`` runs one
(log in ``build/formal/<job>.log``) and ``make formal`` runs them all.
A job passes only when SymbiYosys ends with ``DONE (PASS``, so a
counterexample, a time-out or an undecided proof is a failure.
The prover takes immediate assertions and clocked assertions of a single
expression, so every proved property sits in an ``ifdef FORMAL`` section in
that form, next to its concurrent twin that runs in simulation.

TIME counter
------------

``formal/regs_time.sby`` proves by PDR that the TIME register of
``bzf_regs``, held as two 16-bit halves with the upper half's carry
registered a cycle ahead, equals a plain 32-bit count of cycles since reset
in every cycle, the wrap at 2^32 included.
The only assumption is a reset in the first cycle.
The properties are ``f_time_low_last`` (the carry flag is set exactly when
the lower half is all ones) and ``f_time_plain_count`` (the count against a
plain 32-bit counter of the proof's own).
Their concurrent twins are ``a_time_low_last`` and ``a_time_step``, and
``unit-regs`` reads TIME across the half carry.

Writer commit
-------------

``formal/wr_commit.sby`` proves the bank flip rules of ``bzf_wr_commit`` in
the small build by k-induction of depth 12.
The only assumption is a reset in the first cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Rule
   * - ``f_flip_after_strobe``
     - A bank select changes only in the cycle after a slot strobe.
   * - ``f_flip_after_responses``
     - A bank select of carrier c changes only after a cycle with a slot
       strobe in which every record of the ending job was done and every
       write of it had its response (``job_responded``).
   * - ``f_flip_reported``
     - Every change of a bank select is reported as a flipped job end.
   * - ``f_flip_conditions``
     - A flip needs a strobe, a drained and finished job that is not
       aborted, and a deadline still ahead.

The concurrent twins are ``a_flip_after_strobe``,
``a_flip_after_responses``, ``a_flip_reported``, ``a_flip_drained``,
``a_flip_not_aborted`` and ``a_flip_before_deadline`` in the same module,
which every simulation of the writer compiles.
With the drain condition taken out of ``drained`` on a copy of the module,
the job fails ``f_flip_conditions`` at step 3 and, with that property
deleted, ``f_flip_after_responses`` at step 4.

Scheduler admission
-------------------

``bzf_sched_admit`` keeps one level per carrier, an unsigned deficit
measured from the carrier served least, and picks the backlogged carrier
with the largest one. Equal levels go to the smaller share and then to the
carrier admitted least recently. The architecture notes (Admission
accounting) give the rule. In short, every event of an input cycle is
registered once with the kept set of that cycle (stage 1), each carrier's
step and the step differences of every ordered pair are registered
(stage 2), and one update applies them: a continuing carrier takes its
level plus its step less the lowest such sum over the continuing carriers,
a carrier whose backlog ends below every continuing backlogged carrier is
held in the update until it catches up, a leaver is cleared, a joiner
enters at zero, terms that land on a leaver or a joiner are dropped, and a
level is held at CAP.

We write N for NUM_CTX (entries in flight), COST for the cost of one
admission (COST_TERMS4, or 1 on the exact path), M for SHARE_MAX and
S_max = NUM_CAR x M. R is the largest single return, REFUND_CYCLES x
S_max, and an entry is one admitted subband that still owes cycles.

Invariants
~~~~~~~~~~

These are the invariants the proofs rest on, each with the reason one
update keeps it. The first three hold with the shares and every backlog
free. The last two hold while the shares are held.

* I1, level range. A carrier that is not kept (backlogged with a nonzero
  share, or held) holds zero. Every kept carrier's level lies in
  [0, CAP]. When any carrier is kept, at least one kept level is zero, and
  a held carrier's level is zero. The update keeps it by construction: continuing
  levels are pair sums against the lowest continuing sum, which is zero
  for that carrier and not negative for the others, joiners and leavers
  are set to zero, and the hold caps every level at CAP.
* I2, pipeline. The stage-2 step of carrier c equals its gain plus its
  returns less its charge, as registered in stage 1, and the stored pair
  difference of (c, k) equals step(c) less step(k). Every step lies
  within M + R + COST x S_max. Both registers are loaded from stage 1 in
  every cycle, so the update keeps them.
* I3, entries. Every live entry owes at most COST cycles, its carrier's
  charge was COST x S_e for its stored share sum S_e, and its issued
  cycles, its owed cycles and its returned cycles add up to COST. At most
  N entries are live, so at most N x COST cycles are owed. A gain takes
  one cycle from one entry, a return takes its cycles from its own entry,
  and an admission adds an entry only where one is free.
* I4, spread. For any two continuing carriers a and b,
  level(a) - level(b) plus the gains and returns of a still on their way
  in stages 1 and 2 is at most B_s = 2 x COST x S_max + (N + 2) x COST x M.
  The second charge covers a held carrier, which sits one charge below the
  others until its gains catch up.
  A pick goes to the largest visible level and its charge of COST times
  the kept share sum lands before the next pick, and between two picks at
  most the owed cycles, N x COST, can issue, each moving the difference by
  less than M. Returns only give back what a charge took beyond the cycles
  the entry issues.
* I5, potential. For every kept carrier c, its level plus s_c times the
  cycles owed by all live entries plus the returns still possible to its
  own current entries (S_e times the cycles they owe outside their Gram
  pass) is at most B = NUM_CAR^2 x (N + 2) x COST x M. A gain moves s_c
  from the owed cycles into the level, a return moves its amount from the
  last term into the level and removes at least as much from the owed
  cycles, and an admission of another carrier adds at most s_c x COST.
  The floor does not only lower a level: when the lowest continuing
  carrier is charged, the others rise by that charge. I5 therefore rests on
  I1 and I4 (every level is within B_s of the lowest), which give the
  potential at most B_s + M x N x COST + N x (COST - G) x S_max, under B.

B is under CAP, so the hold never acts while the shares are held. With the
shares free I1 is the whole bound: a carrier whose software sets a low
share at each of its admissions and a high one in between can push its
level to CAP, where the hold keeps it.

Service properties
~~~~~~~~~~~~~~~~~~

* Service wait. While a carrier stays backlogged with a nonzero share s
  and the shares hold, the admissions of other carriers since its own last
  admission are at most (NUM_CAR - 1) x (B / (G_STEPS x s) + N + 2).
* Share window, per carrier. A carrier with a nonzero share s that stays
  backlogged over 32 admissions (of any carriers), with the shares held,
  receives at least s / S_all of the array cycles issued between the first
  and the last of them, less one subband's cycles (COST), where S_all is
  the sum of the nonzero shares of all carriers. Every other carrier's
  backlog and returns are free. The product passes of the carrier's own
  subbands that are charged and not yet issued or returned at the last
  admission are allowed on top (the late-return allowance). The cycles are
  counted as issued, not as charged cost less returns.

The unit is proved inside ``formal/bzf_fv_admit.sv``, a harness that models
the scheduler and the array around it.
Every admission creates an entry that owes the array issue cycles of one
subband, and cycles leave the entry by issue (a gain), by the path decision
(a refund) or as a pass that is known never to issue (a skip).
The entry also counts the Gram cycles it has still to issue, because the
Gram pass issues first and no return ever takes a Gram cycle.
The entry is freed when it owes nothing.
Backlog and shares are free inputs, because the backlog register can take
any pattern and software can write shares at any time.
The costs are scaled down for the proofs: G_STEPS = 1 Gram
cycle, three series steps of S_STEPS = 1 cycle and P_STEPS = 1 product
cycle, so COST = 5, IN_FLIGHT = 2 entries, 2-bit epochs and shares of at
most SHARE_MAX = 3.
The module takes SHARE_MAX as a parameter (255 by default) and derives its
deficit width and bound from it.

Each rule of the harness is one bit, and all of them are assumed in one
clocked assumption (``r_rules_kept``).
The wait and window jobs also hold the shares (``r_shares_held``).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Assumption
     - Where the RTL guarantees it
   * - ``rule_charge``: a charge is the registered pick of a carrier that is
       backlogged in the same cycle, never in the cycle after a charge, with a
       free context and the previous Gram pass done
     - ``bzf_sched_ctx``: ``g_load`` needs ``arr_pick_valid_i``,
       ``arr_backlog_q[arr_pick_i]``, a free context (``g_sel``) and
       ``!g_valid_q``, and ``arr_charge_car_o`` is ``arr_pick_i``.
       ``bzf_sched_admit`` offers no pick for four cycles after a charge.
       That gram takes a subband only after the previous Gram pass is not
       proved here.
   * - ``rule_gain``: a gain is an issue cycle of an admitted subband that
       still owes cycles, and the first G_STEPS gains of a subband are its
       Gram cycles
     - ``bzf_sched``: ``arr_issue_fire_i``, with the issue counts of gram, neu
       and prod, which are not proved here
   * - ``rule_refund``: the path decision comes once per subband, after its
       Gram cycles have issued, returns 1 to 3 steps of the share sum stored
       at admission and leaves no more than the cycles still owed
     - ``bzf_sched_return`` (in ``bzf_sched_ctx``): ``refund_valid_q`` needs
       the context in ``CTX_GRAM`` (``gram_i``), and ``refund_amount_q`` and
       ``refund_epoch_q`` come from ``share_sum_q`` and ``epoch_q`` stored at
       the admission. That dom decides after the Gram pass is not proved
       here (``a_dec_expected`` checks the state in simulation).
   * - ``rule_skip``: a pass that is known never to issue can be returned at
       any time after its charge, also while the Gram pass of its subband
       still runs, never more than the cycles still owed outside the Gram
       pass, with the epoch of its charge
     - ``bzf_sched_return``: ``owed_q`` is set at ``g_load`` and cleared when
       prod issues the pass or the return is taken, ``due_q`` is set once the
       job is aborted or chol finds the subband singular, and the return
       (``skip_valid_q``) is the product pass alone, ``share_sum_q`` times
       P_CYCLES with ``epoch_q`` of the admission. An abort or a disable
       during the Gram pass returns the product pass of a subband that is
       still in ``CTX_GRAM``. ``a_due_owed``, ``a_take_owed`` and
       ``a_issue_not_due`` check the owed bit in simulation. The rule also
       allows returns larger than the product pass, which the RTL never
       makes.
   * - ``rule_drop``: an entry leaves when it owes nothing
     - model bookkeeping only
   * - ``rule_epoch``: a carrier's epoch never comes round to the epoch of a
       charge that can still be returned
     - ``bzf_sched``: ``bzf_sched_return`` drops a context's current bit at
       the first clear of its carrier after the charge, and ``bzf_sched``
       passes a return to the admission only with the bit set. The epoch
       compare covers the few clears between that read and the deficit step
       (``a_refund_taken_if_fresh``, ``a_skip_taken_if_fresh``). The
       harness keeps the rule as an assumption.
   * - ``rule_share``: shares are at most SHARE_MAX
     - a reduction of the proof, not a property of the RTL
   * - ``r_shares_held`` (wait and window jobs): shares do not change
     - software, which may write shares at any time

The unit testbench ``dv/unit/admit`` (``make unit-admit-<build>``) runs the
same harness at the build's sizes (COST_TERMS4 split into G_CYCLES,
S_CYCLES and P_CYCLES, NUM_CTX entries, full shares, 4-bit epochs).
It drives the harness's rules from random and directed stimulus, checks
every rule bit as an assertion (``a_rule_*``), runs the service properties
and the step limit as concurrent assertions (``a_service_wait``,
``a_service_window``, ``a_step_fits``) and
compares every deficit step with a reference written from the admission
rule in Python.
The reference checks that a carrier that leaves holds zero, that a joiner
holds exactly its first step, and that two carriers that keep their deficits
move apart by exactly the difference of their steps.
A clear that would break ``rule_epoch`` is put off by the stimulus.
On a copy of the module whose refunds skip the epoch check (a deliberate
test bug), ``test_random_traffic`` fails at cycle 89 of the small build.

Results
-------

Every outcome below is the one that ``make formal-<job>`` reported.
Only the proved rows count as proofs.
The jobs run in parallel, and ``make formal FORMAL_PARALLEL=3`` took 732 s
on three cores, most of it in the six jobs that run to their 300 s limit.

.. list-table::
   :header-rows: 1
   :widths: 24 40 8 14 14

   * - Job
     - Properties
     - Carriers
     - Depth
     - Outcome
   * - wr_commit
     - ``f_flip_after_strobe``, ``f_flip_after_responses``,
       ``f_flip_reported``, ``f_flip_conditions`` of ``bzf_wr_commit``
     - 2
     - 12 (k-induction)
     - proved
   * - regs_time
     - ``f_time_low_last``, ``f_time_plain_count`` of ``bzf_regs``
     - 2
     - unbounded
     - proved
   * - sched_admit_pick2
     - ``f_pick_candidate``, ``f_pick_single``, ``f_pick_any``,
       ``f_pick_largest``, ``f_share_first``, ``f_charge_backlogged``,
       ``f_idle_deficit_clear`` of ``bzf_sched_admit``
     - 2
     - unbounded
     - proved
   * - sched_admit_pick3
     - as sched_admit_pick2
     - 3
     - unbounded
     - proved
   * - sched_admit_bound2
     - ``f_deficit_bounded``, ``f_step_fits``
     - 2
     - unbounded
     - undecided after 300 s
   * - sched_admit_bound3
     - ``f_deficit_bounded``, ``f_step_fits``
     - 3
     - unbounded
     - undecided after 300 s
   * - sched_admit_wait2
     - ``f_service_wait``
     - 2
     - unbounded
     - undecided after 300 s
   * - sched_admit_wait3
     - ``f_service_wait``
     - 3
     - unbounded
     - undecided after 300 s
   * - sched_admit_window2
     - ``f_service_window``
     - 2
     - unbounded
     - undecided after 300 s
   * - sched_admit_window3
     - ``f_service_window``
     - 3
     - unbounded
     - undecided after 300 s
   * - sched_admit_window2_cover
     - ``f_window_reached`` (cover), windows of 4 admissions
     - 2
     - 45
     - reached

The unbounded jobs use the property-directed reachability engine, so a
proof holds at every depth.
The deficit bound, wait and window jobs end undecided, with no
counterexample, on the admission with the tie order by share and age.
No bounded job stands in for them either.
A bounded proof would count if its depth covered two whole service windows,
which is 2 x WINDOW admissions at one per five cycles after reset, 320
cycles at this size.
A bounded search of ``sched_admit_bound2`` with ABC's BMC engine reached 18
cycles in 133 s, with each further cycle taking longer than the one before.
A run of ``sched_admit_bound2`` with a 40-minute limit, outside the make
flow, also ended undecided.
The bounded trials below looked for a size at which a search reaches two
windows, and found none.
A trial with one entry in flight found that the harness let an entry index
point past the last entry, where the prover read free values, and the
rules now keep every entry index in range.
The pick rule is proved for any backlog pattern and any share writes.
The end of a 32-admission window takes more than 160 cycles, beyond a
covering search, so the cover job uses windows of 4 admissions, and
``test_window_singular_exact_path`` reaches and checks a 32-admission window
in simulation.

Bounded trials
--------------

We ran bounded searches of the bound, wait and window properties outside
the make flow, at the harness's sizes and at smaller ones, with the SMT
solvers Bitwuzla and Yices behind ``smtbmc`` and with ABC's ``bmc3``.
The sizes below are those that differ from the harness's own (IN_FLIGHT 2,
SHARE_MAX 3, EPOCH_W 2, one cycle per step, so COST = 5).
Every trial ran beside other work on a machine with a load of about 20 on
8 cores, and every one was stopped before its depth, so none of them proves
anything.

.. list-table::
   :header-rows: 1
   :widths: 20 30 16 12 22

   * - Properties
     - Sizes
     - Engine
     - Cycles of two windows
     - Last step checked
   * - bound, 2 carriers
     - WINDOW 4
     - ``abc bmc3``
     - 40
     - 17 after 49 s
   * - bound, 2 carriers
     - WINDOW 4
     - Yices
     - 40
     - 17 after 25 s
   * - window, 2 carriers
     - WINDOW 4
     - Yices
     - 40
     - 20 after 6 s
   * - bound, 2 carriers
     - WINDOW 2, SHARE_MAX 1
     - Yices
     - 20
     - 18 after 50 s
   * - bound, 2 carriers
     - WINDOW 2, SHARE_MAX 1
     - Bitwuzla
     - 20
     - 20 after 92 s
   * - window, 2 carriers
     - WINDOW 2, SHARE_MAX 2
     - Yices
     - 20
     - 13 after 42 s
   * - bound, 2 carriers
     - WINDOW 4, IN_FLIGHT 1, SHARE_MAX 1, EPOCH_W 1
     - Bitwuzla
     - 40
     - 25 after 218 s
   * - bound, 2 carriers
     - as above
     - Yices
     - 40
     - 20 after 129 s
   * - bound, 2 carriers
     - as above
     - ``abc bmc3``
     - 40
     - 17 after 31 s
   * - bound, 3 carriers
     - as above
     - Bitwuzla
     - 40
     - 20 after 65 s
   * - window, 3 carriers
     - as above
     - Bitwuzla
     - 40
     - 23 after 106 s
   * - window, 2 carriers
     - as above
     - Yices
     - 40
     - 25 after 117 s
   * - window, 3 carriers
     - as above
     - Yices
     - 40
     - 22 after 71 s

In every trial each step took about 1.5 to 2 times as long as the one
before, so the last ten steps to a depth of 40 are out of reach in any of
them.
A smaller window does not help, because a window of 4 admissions is the
smallest in which the rule asks anything of three carriers of equal share.
With two carriers of equal share, a window of 2 admissions is met by any
order, because the rule then asks for no more than zero cycles, and with
three carriers of equal share the same holds for a window of 3.
A covering search at the reduced sizes reaches the check of one window at
step 21, so two windows need a depth of about 45.
A bounded search of ``f_service_wait`` to 45 steps at the reduced sizes
passed within a minute, but it is not kept as a job, because it cannot
fail: the wait limit of the reduced harness (63 admissions for two
carriers) is far beyond the 9 admissions that fit in 45 cycles.
k-induction with Yices at the reduced sizes, with no strengthening
invariants, left a counterexample to induction at depth 24 for both the
wait and the window of two carriers, within a minute each.

PDR at the same reduced sizes (IN_FLIGHT 1, SHARE_MAX 1, EPOCH_W 1) ran for
about 15 minutes on each of the bound, wait and window properties for two
carriers, three runs at once on the same loaded machine, and was stopped
undecided, with no counterexample.

Deficit bound
-------------

``f_deficit_bounded`` (and its twin ``a_deficit_bounded``) requires every
deficit to stay within
B = NUM_CARRIERS x (IN_FLIGHT + 2) x COST x SHARE_MAX x NUM_CARRIERS.
This is 3,019,200 for the array in the small build, 42,888,960 in the large
build and 240 in the two-carrier harness.
The deficit register is two bits wider than B needs, so a deficit that
stays within B is never set back and no credit is lost.

``f_step_fits`` (and its twin ``a_step_fits``) requires every delta that
reaches the deficit register to lie within a quarter of the register's
range, 2^(DEFICIT_W - 2), which is 256 in the two-carrier harness.
A deficit that takes a delta lies inside the quarter, because one outside
it is set back instead, so a step within the limit cannot carry it past the
sign and the set-back sees every overflow.
The delta holds the floor subtraction, which is a deficit itself, so the
limit follows from the bound only where B plus a charge and the largest
returns stays under a quarter of the register.
That holds in both builds and for three carriers, but not in the
two-carrier harness (B = 240 against 256), so the limit is a property of
its own.
It is proved in the same jobs as the bound, so it is not proved today
either.

We tried to close the two-carrier bound by k-induction with strengthening
invariants written as assertions in the harness: the range of every pipeline
register, the level that each deficit reaches once the steps on their way
have landed, a lower limit on those levels, and an upper potential per
carrier (its level plus the most that the cycles still owed can add to it,
by issue or by return to its own charges).
Every set left a counterexample to induction at depth 10 (depth 14 did not
finish within 600 s), most of them starting from deficits outside the range
that a random simulation of the harness reached (below).
Each came from one of three things that the admission does by design.

- A carrier that joins is subtracted the lowest deficit of the others,
  because the floor is taken from ``deficit_q``, where the joiner is not
  held yet, and applied to every carrier that keeps its deficit.
- A carrier that leaves stays in ``deficit_q`` for four cycles, so a floor
  taken then raises the carriers that stay by the leaver's deficit, which
  can be negative.
- A pick is made on ``deficit_q`` while returns and floor subtractions are
  still on their way, so it can go to a carrier that is not the largest once
  they land.

A random simulation of the two-carrier harness, run outside the make flow
(18 seeds of 200,000 cycles, backlog toggled in up to half the cycles),
never saw a deficit outside -60 to 63 or a potential above 75, far inside
B.
The same invariants with those limits were given to the PDR engine beside
the bound, and the run was stopped undecided at 1,500 s.
The invariants are not kept in the harness, because none of them is proved.
These trials, and the bounded search above, ran on the admission before
the tie order by share and age, whose ties went round-robin.

The run of the landed design that ended with a counterexample at step 78
was not available here, and our run of that design ended undecided after
300 s.
The step fits the first of the cases below.
With both shares at 255 and written to zero in the cycle before each
admission, every charge is zero and every issue cycle adds 255 to both
deficits, so the landed harness's bound of 20,400 (full 8-bit shares) is
passed at the 81st issue cycle.
A simulation of the landed module alone with that stimulus, run outside the
make flow, passed the bound at that cycle.
The landed design had three ways in which deficits left any bound, each of
which can repeat without limit.

- A charge uses the backlogged share sum of the previous cycle and a gain
  uses the shares of its own cycle, so a share write between an admission
  and its issue cycles adds or removes credit that nothing returns.
  A share write now clears every deficit and advances every epoch, so the
  refunds and skips of charges made at the old shares are dropped.
- A carrier that joins or leaves the backlog between an admission and its
  issue cycles changes the share sum that the gains hand out, but not the
  charge, so the deficits of the carriers that stay drift up or down.
  The floor subtraction now holds the lowest kept deficit near zero, which
  leaves the picks unchanged.
- A carrier with share 0 gains nothing and can be charged, so its deficit
  only falls. It now keeps zero.

The directed tests ``test_share_write_before_each_admission``,
``test_leave_after_each_admission`` and ``test_leave_to_clear_own_charge``
repeat these cases at both build sizes with ``a_deficit_bounded`` armed.

Service bound
-------------

Both service properties count in the harness.

- ``f_service_wait`` counts the admissions of other carriers while a carrier
  stays backlogged with a nonzero share s and the shares hold, since its
  own last admission. An admission of another carrier needs a deficit no
  lower than the waiting carrier's, and once its Gram pass has issued it
  lowers that deficit against the waiting one by at least 2 x G_STEPS x s.
  With deficits within B, the limit is
  (NUM_CARRIERS - 1) x (B / (G_STEPS x s) + IN_FLIGHT + 2) admissions.
- ``f_service_window`` opens one window of 32 admissions at an admission
  that the prover chooses, while the backlogged set and the shares are
  unchanged. When every subband of the window owes nothing, each backlogged
  carrier with share s must have received at least s / S of the window's
  charged cost (charges less refunds and skips) minus one subband's charge
  COST x S, where S is the backlogged share sum.

The landed design's counterexample to ``f_service_window`` at step 68 is a
real shortfall, not a gap in the harness.
Its shares are 254 and 53, both
carriers stay backlogged, and nearly every subband is decided for the exact
path (a refund of three steps) and turns out singular (its product pass is
skipped and returned).
Each admission is charged 5 x 307 = 1,535, gets 921 back at its path
decision and 307 with its skip, and issues only its Gram cycle.
The pick sees the full charge until those returns arrive, so carrier 1 was
admitted in four of the first eight admissions.
Over the window carrier 0 received 7,675 of the 11,359 charged, where its
share less one subband's charge is 7,863.

The new pipeline does not remove the cause, which is credit held in returns
that have not yet come back.
``test_window_singular_exact_path`` replays the trace at the build's sizes,
with every return as early as the rules allow, and passes in both builds.
``test_window_late_skips`` differs only in that the product pass of a
singular subband comes back at a random time after its series, as chol
reports it, and it fails in the small build: carrier 0 receives 1,142,040
of 1,532,544, where its share is 1,267,968 and one subband is 90,872, so it
is short by about 1.4 subbands.
With the same seed the large build's window ends fair, so the test passes
there, and the failure stays listed for the small build.
The shortfall grows with the returns in flight, which are bounded by the
contexts and not by one subband, so the window rule as the specification
states it can fail whenever many subbands return a pass late.
Charging the product pass when prod takes the subband, instead of at
admission, would remove the late returns, but that moves a charge into
``bzf_sched_ctx`` and has not been done.

Not proved
----------

- The exact-path instance (COST 1, no refunds) has no job of its own.
- The issue cycles of gram, neu and prod and the path decision order are
  assumed from the unit contract, not proved.
- ``rule_epoch`` is kept by ``bzf_sched`` and checked in simulation, not proved.
- Nothing is proved for the large build or for four carriers.
- The deficit bound, the largest step, the service wait and the share
  window are not proved for two or three carriers, neither unbounded nor to
  the depth of two service windows, at the harness's sizes or at the reduced
  ones of the bounded trials.
