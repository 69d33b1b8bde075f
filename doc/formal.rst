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
registered once with the kept set of that cycle (stage 1). A phase bit
alternates select and apply cycles, the first cycle after reset being a
select cycle. The stage-1 terms of a select cycle are held (the fold), and
in the apply cycle after it each carrier's step and the step differences
of every ordered pair are loaded from the held and the current terms, with
a carrier taken as kept only when it was kept in both input cycles (stage
2). The next select cycle forms the pair sums and decides the update, and
the apply cycle after it loads the levels and the kept set. A carrier with
a share is offered to the pick only after six kept input cycles. A
continuing carrier takes its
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
  [0, CAP]. When any carrier is kept, at least one kept level is zero. A
  held carrier is below every backlogged one, so a lone held carrier is at
  zero. With two or more held in the same update only the lowest of them
  is at zero, and the others can stay above it (the unit testbench's
  reference soak shows such updates), so I1 does not claim more. The update
  keeps it by construction: continuing
  levels are pair sums against the lowest continuing sum, which is zero
  for that carrier and not negative for the others, joiners and leavers
  are set to zero, and the hold caps every level at CAP.
* I2, pipeline. The stage-2 step of carrier c equals the gains of its two
  input cycles plus its returns that passed the epoch compare of stage 1
  and were not dropped by a clear since, less its charge, and the stored
  pair difference of (c, k) equals step(c) less step(k). At most one
  charge is on its way, because no pick is offered in the cycle of a
  charge or the four after it. Every step lies within -COST x S_max and
  2 x (M + 2 x (COST - G) x S_max). Both registers are loaded together in
  every apply cycle, so the update keeps them.
* I3, entries. Every live entry owes at most COST cycles, its carrier's
  charge was COST x S_e for its stored share sum S_e, and its issued
  cycles, its owed cycles and its returned cycles add up to COST. At most
  N entries are live, so at most N x COST cycles are owed. A gain takes
  one cycle from one entry, a return takes its cycles from its own entry,
  and an admission adds an entry only where one is free.
* I4, spread. For any two continuing carriers a and b,
  level(a) - level(b) plus the gains and returns of a still on their way
  in the stages is at most B_s = 2 x COST x S_max + (N + 2) x COST x M.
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

B is under CAP, so the hold never acts while the shares are held, once I4
and I5 hold (not proved, Results). With the
shares free I1 is the whole bound: a carrier whose software sets a low
share at each of its admissions and a high one in between can push its
level to CAP, where the hold keeps it.

Service properties
~~~~~~~~~~~~~~~~~~

* Service wait. While a carrier stays backlogged with a nonzero share s
  and the shares hold, the admissions of other carriers since its own last
  admission are at most (NUM_CAR - 1) x (B / (G_STEPS x s) + N + 2).
* Share window, customer's case. A carrier with a nonzero share s that
  stays backlogged over 32 admissions (of any carriers), with the shares
  held, and whose share is not above that of any other carrier with a
  nonzero share, receives at least s / S_all of the issue cycles between
  the first and the last of them, less one subband's cycles (COST), where
  S_all is the sum of the nonzero shares of all carriers. Every other
  carrier's backlog and returns are free. The product passes of the
  carrier's own subbands that are charged and not yet issued or returned
  at the last admission are allowed on top (the late-return allowance,
  P_STEPS cycles each, one cycle each on the exact path). The cycles are
  counted as issued, not as charged cost less returns.
* Share window, any share. Under the same conditions but for any share,
  S_all x (own + O_c) + (2 x S_all - s) x COST >= s x T, where own is the
  carrier's issue cycles, T every issue cycle of the window and O_c every
  cycle still owed by the carrier's own subbands at the last admission,
  that admission's own COST included. This is the formula derived for
  the specification's window of the rule, one subband scaled by
  2 - s / S_all, with every own cycle still owed on top.

The customer's case is stated against every other carrier with a nonzero
share, kept or not, because the shares are held and every other backlog is
free, so any of them can be kept at some point of a window. The exact path
counts chol completions as its issue cycles, so both window properties
hold it to completions as well.

On the one-cycle update the customer's case was false at the harness's
sizes for the array budget with two and three carriers and for the exact
path with three carriers (Customer's window counterexamples, below), and
the window with any share held in every window that the random probes
checked. Those traces are not traces of the two-cycle update. The first
version of the two-cycle update broke the window with any share and the
level bound on the exact path with two carriers, and the present unit,
which takes a carrier as backlogged only over both folded input cycles and
offers it to the pick only after six kept cycles, keeps both in those cases
(Counterexamples of the two-cycle update, below).

The unit is proved inside ``formal/bzf_fv_admit.sv``, a harness that models
the scheduler and the array around it.
Every admission creates an entry that owes the array issue cycles of one
subband, and cycles leave the entry by issue (a gain), by the path decision
(a refund) or as a pass that is known never to issue (a skip).
The entry also counts the Gram cycles it has still to issue, because the
Gram pass issues first and no return ever takes a Gram cycle.
The entry is freed when it owes nothing.
Each entry keeps a current bit from its charge, which drops in the update
that clears its carrier, and a return reaches the unit only with the bit
set, as ``bzf_sched`` passes it.
Backlog and shares are free inputs, because the backlog register can take
any pattern and software can write shares at any time.
The costs are scaled down for the proofs: G_STEPS = 1 Gram
cycle, three series steps of S_STEPS = 1 cycle and P_STEPS = 1 product
cycle, so COST = 5, IN_FLIGHT = 2 entries, 2-bit epochs and shares of at
most SHARE_MAX = 3.
The window is checked at its last admission, and the carrier's own product
passes still owed there, that admission's own included, are the late-return
allowance (one cycle each at these sizes).
With ``EXACT`` set the harness is the exact-path budget: COST 1, one cycle
per entry that always issues, no returns and no wait for the previous
entry.
The module takes SHARE_MAX as a parameter (255 by default) and derives its
level width and bound from it.

Each rule of the harness is one bit, and all of them are assumed in one
clocked assumption (``r_rules_kept``).
The order, bound, wait and window jobs also hold the shares from reset
(``r_shares_held``), because the bound is stated for held shares and a
level pushed to CAP before a hold does not come back at once.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Assumption
     - Where the RTL guarantees it
   * - ``rule_charge``: a charge is the registered pick of a carrier that is
       backlogged in the same cycle, never in the cycle after a charge, with a
       free context and the previous Gram pass done (array budget only)
     - ``bzf_sched_ctx``: ``g_load`` needs ``arr_pick_valid_i``,
       ``arr_backlog_q[arr_pick_i]``, a free context (``g_sel``) and
       ``!g_valid_q``, and ``arr_charge_car_o`` is ``arr_pick_i``.
       ``bzf_sched_admit`` offers no pick in the cycle of a charge or the
       four cycles after it.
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
       pass
     - ``bzf_sched_return``: ``owed_q`` is set at ``g_load`` and cleared when
       prod issues the pass or the return is taken, ``due_q`` is set once the
       job is aborted or chol finds the subband singular, and the return
       (``skip_valid_q``) is the product pass alone, ``share_sum_q`` times
       P_CYCLES with ``epoch_q`` of the admission. ``a_due_owed``,
       ``a_take_owed`` and ``a_issue_not_due`` check the owed bit in
       simulation. The rule also allows returns larger than the product pass,
       which the RTL never makes.
   * - ``rule_drop``: an entry leaves when it owes nothing
     - model bookkeeping only
   * - ``rule_share``: shares are at most SHARE_MAX
     - a reduction of the proof, not a property of the RTL
   * - ``r_shares_held`` (order, bound, wait and window jobs): shares do not change
     - software, which may write shares at any time

sched_admit_bound2 takes proved assertions as assumptions, so that its
induction does not prove them again. It assumes exactly the assertions of
sched_admit_order2 (``f_entries_sound``, ``f_stages_sound``,
``f_returns_tied``, ``f_terms_held``, ``f_steps_tied``, ``f_level_rest``,
``f_level_floor``, ``f_step_pairs``, ``f_pairs_tied``, ``f_order_sound`` and
``f_rest_bounded``), which that job proves with the same parameters while
it assumes nothing but the rules and the held shares. The chain therefore
has no loop, and a pass of sched_admit_bound2 counts only while
sched_admit_order2 passes. A job may assume only what a passing job proves
at its own sizes and with its own assumptions. sched_admit_pick2 proves the
first eight of these with the shares free, which is not the setting of the
bound job, so it is not part of the chain. ``f_window_counted`` is left out
of both jobs, as the bound does not use it.

sched_admit_wait2 assumes the same assertions of sched_admit_order2 as
sched_admit_bound2, ``f_pairs_tied`` included, and proves the bound's goals with its own.
sched_admit_exact_wait2 and the bounded check from a free start assume
exactly the assertions that sched_admit_exact_bound2 proves with the same
parameters (``f_entries_sound``, ``f_stages_sound``, ``f_returns_tied``,
``f_terms_held``, ``f_steps_tied``, ``f_window_counted``,
``f_level_rest``, ``f_level_floor``, ``f_step_pairs``,
``f_pair_bounded`` and ``f_level_bounded``). The bounded check also assumes
the unit's ``f_level_pairs``, ``f_clears_epoched``, ``f_select_single``,
``f_drop_copied``, ``f_clear_rule``, ``f_charge_not_joining`` and
``f_sums_tied``, which sched_admit_exact_bound2 proves as well, and leaves
out ``f_phase_alternates``, which reads the cycle before and so needs a
reset in the first cycle.

The harness models the current bit exactly, so it needs no rule on epochs.
In the RTL the bit is read a few cycles before the return reaches the unit,
and the epoch compare of stage 1 with the registered clear bits of the last
select (``cleared_q``) covers the clears in between
(``a_refund_taken_if_fresh`` and ``a_skip_taken_if_fresh`` in simulation).

The unit testbench ``dv/unit/admit`` (``make unit-admit-<build>``) runs the
same harness at the build's sizes, where every assertion below runs as its
concurrent twin (``a_entries_sound``, ``a_stages_sound``,
``a_returns_tied``, ``a_terms_held``, ``a_steps_tied``,
``a_window_counted``, ``a_pair_bounded``, ``a_level_bounded``,
``a_wait_tied``, ``a_service_wait``, ``a_service_window``,
``a_share_window`` and the ``a_rule_*`` checks of the stimulus), and
compares the levels, kept bits, epochs and picks with a reference of the rule
in every cycle (verification notes).
Note that in the unit runs an assertion error of the simulator does not
fail the cocotb test that was running. It fails only the run's simulator
exit code, which the summary counts as a failure of its own. Before the
bound invariants were added, ``make unit-admit-small`` and
``make unit-admit-large`` each passed all 18 tests with a simulator exit
code of 0, so none of these twins fired there. With the twins of the bound
invariants compiled in, ``make unit-admit-small`` passed 18 of 18 tests in
557 s, and its simulator log holds no assertion message. With the two
replayed cases of Share window counterexamples added, ``make
unit-admit-small`` (267 s) and ``make unit-admit-large`` (542 s) each pass
the 18 earlier tests and fail the two cases as listed, with a simulator exit
code of 0 and no assertion message in either log.
With the twin of ``f_pairs_tied`` (``a_pairs_tied``) compiled in, ``make
unit-admit-small`` passed 30 of 32 tests and failed the two isolation
window cases as listed, with a simulator exit code of 0 and no assertion
message in its log.
With the twins of the wait tie, the customer's window and the window for
any share compiled in, ``make unit-admit-small`` passed 18 of 20 tests in
375 s and failed the two joiner cases as listed, with a simulator exit code
of 0 and no assertion message in its log, on the one-cycle update. Its
runs on the two-cycle update are listed under Not proved.

Assertions of the proofs
~~~~~~~~~~~~~~~~~~~~~~~~

Every invariant that a job rests on is an assertion of the job, so k-induction
proves it together with the property.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - What it states
   * - ``f_level_rest``, ``f_level_floor`` (unit)
     - I1: a carrier outside ``kept_q`` holds zero, and some kept level is
       zero, for the levels that the apply cycle loads (``level_d``) in an
       apply cycle and for ``level_q`` in a select cycle
   * - ``f_step_pairs`` (unit)
     - I2: every stored pair difference is the difference of the two
       stored steps
   * - ``f_level_pairs`` (unit)
     - every stored level difference is the difference of the two levels
   * - ``f_clears_epoched`` (unit)
     - a refund or skip in stage 1 or among the held terms carries its
       carrier's epoch less the clear bit of the last select where that
       select came after its epoch compare
   * - ``f_entries_sound``
     - I3: a free entry holds nothing, a live one owes at most COST with at
       most G Gram cycles, no more than COST - G outside them, a share sum
       of at most S_max, a current bit only while its epoch is its
       carrier's, and, with the shares held, a share sum no smaller than its
       own carrier's share
   * - ``f_stages_sound``
     - the stage-1 and the held terms each hold at most one charge, refund
       and skip, the stage-1 charge is COST times the newest entry's share
       sum, a return is at most (COST - G) x S_max, and every stage-2 step
       lies within the range of I2
   * - ``f_returns_tied``
     - every return on its way is followed with its entry and cycles: the
       stage-1 and the held terms are exactly the returns passed on one and
       two cycles before, each of them the cycles times the share sum of
       an entry of the carrier, a charge on its way is the newest entry's
       and the only one, the unit's charge timer holds the charges of the
       last four cycles, and an entry's owed cycles outside the Gram pass
       plus its cycles on their way are at most COST - G, also after the
       entry is freed. A return in the step keeps its carrier and share
       sum, because its entry can be freed and charged again before the
       levels take it. The unit's kept bits of stage 1, the held terms, the
       step and the last five input cycles match the harness's own history
       of the kept set, a carrier kept in both input cycles of the step of
       the last select is in the kept set after it, and a charge of a
       carrier offered as steady keeps the kept history of its pick on its
       way to the update.
   * - ``f_terms_held``
     - with the shares held, every share sum and return is within the sum
       of all shares, and a stage-1 or held gain is the shares themselves
   * - ``f_steps_tied``
     - with the shares held, every stage-2 step is the gains of its two
       input cycles, the returns landing in it and the newest entry's charge
   * - ``f_pairs_tied``
     - the gain and charge pair registers of stage 1 are the differences of
       the stage-1 gains and charges they pair (the charge of the higher
       carrier as the cost, of the lower one as its complement), and a
       steady charge of stage 1 is exactly a charge whose carrier was kept
       in the five input cycles before it
   * - ``f_window_counted``
     - the window's counts are empty before it opens, the carriers' own
       cycles add up to the total, the cycles issued in the window and those
       still owed are within COST x (admissions since it opened + N - 1),
       and every carrier in the window's set was kept in stage 1
   * - ``f_pair_bounded``
     - the pair potential below, at most
       COST x (S_max + M) + N x COST x S_max + 4 x M
   * - ``f_order_sound``
     - with the shares held, every kept or weighted bit of the stages and
       the kept set has a nonzero share, the unit's charge timer matches the
       charges of the last four cycles, an offered pick has no charge on its
       way,
       and a carrier kept after an update was backlogged, held or entered at
       zero in it
   * - ``f_rest_bounded`` (two carriers)
     - with no charge on its way, the pair potential less the level
       difference is at most N x COST x S_max + 4 x M
   * - ``f_tier_bounded`` (two carriers)
     - the pair potential by the stage of carrier a (below), and a carrier
       held in the last update is below every carrier backlogged in it
   * - ``f_level_bounded``
     - every level is at most B while the shares have been held since reset
   * - ``f_wait_tied``
     - an offered pick was kept in its own cycle whenever any carrier was,
       and for two carriers with the shares held, for a waiting carrier c
       and the other carrier k, the wait potential of k over c (below) plus
       G x (s_c + min(s_k, s_c)) per admission of k since c's own is at
       most the pair limit plus N x COST x M, a carrier without a share
       is admitted past c at most once, and c is kept in every stage of the
       unit once two admissions have passed it
   * - ``f_service_wait``
     - the service wait
   * - ``f_service_window``
     - the share window, customer's case
   * - ``f_share_window``
     - the share window, any share

In a select cycle the harness reads the levels, the kept set and the
stage-2 steps as registered. In an apply cycle the steps are already in the
registered pair sums, so it reads the levels and the kept set that the cycle
loads (``level_d`` and ``select_kept_q``) and, in place of the steps, what
the step register loads in that cycle. Both views give the levels with
every term on its way, and the update itself falls between a select and its
apply cycle.

The front end of the prover leaves the diagonal of ``step_diff_q``, which
only the reset writes, undefined, and the prover would take it as a free
value in every cycle, which breaks ``f_step_pairs`` from reset at step 2.
Every scheduler job therefore sets the undefined bits in the fan-in of that
check to zero (``setundef -zero`` on the fan-in of ``step_pairs``), which is
their value in simulation. No other check reads them.

The pair potential replaces I4 in the harness. For a carrier a that is kept
and backlogged in every stage on its way (stage 1, the held terms in an
apply cycle and both input cycles of the step) and any kept carrier b it
is level(a) less level(b), plus the difference of their terms on their way,
plus for
every live entry its Gram cycles times (s_a - s_b) and its other owed cycles
times the larger of s_a - s_b and what a return of the cycle would add: the
entry's share sum if it is a's and current, minus it if it is b's and
current, and nothing otherwise. A gain, a return and a charge of a only
lower it. A charge of b raises it by at most COST x (S_max + M), and b is
picked only when its level is no lower than a's or when a is not
backlogged, in which case a is held below b or leaves, and the pair is
checked again only after a has been backlogged through every stage. I4 as
written counts only the cycles in flight in the stages, so it is not kept
by the update on its own: every admission of a third carrier adds owed
cycles that move a against b, and nothing in I4 bounds how many come before
a is picked. The pair potential is not kept on its own for three carriers
either, for the same reason.

For two carriers ``f_tier_bounded`` limits the pair potential at every
stage of carrier a, not only while a is backlogged in every stage:

* While a is backlogged in the step, the limit above holds also after its
  backlog has ended in stage 1. Every charge of b on its way was picked
  while a was still a candidate.
* In the update that holds or clears a after its backlog ended, one charge
  of b more is allowed, COST x (S_max + M) on top of the limit.
* Against the carrier of an offered pick, with a a candidate of that pick
  (kept in each of the six input cycles up to it), the potential is at most
  N x COST x S_max + 4 x M. The pick saw no
  lower level of b, and with no charge on its way the rest of the potential
  is within that limit (``f_rest_bounded``), so the charge that follows
  still fits under the limit of the first item.
* A carrier held in the last update is below every carrier backlogged in
  it, so of two carriers the held one is at zero, and a carrier that entered
  is at zero too.

The ghost bits ``updated_backlogged_q`` and ``updated_held_q`` hold the
unit's backlogged and held bits of the last select for these checks, and
``kept_hist_q`` the kept bits of the last six input cycles.

Wait potential
~~~~~~~~~~~~~~

The wait is tied to a potential and not to the bare levels, because a
return can land after an admission and lift the admitted carrier above the
waiting one again. In the small build at 40/20 with carrier 0 on the exact
path and singular, most of its charge of 296 x 60 comes back after its
admission.

For a waiting carrier c and another carrier k, the wait potential of k over
c is built from the pair potential (above) so that no term can land as more
than it is counted:

* level(k) less level(c), k's returns and the charges of both in stages 1
  and 2,
* every gain on its way at max(s_k - s_c, 0),
* every Gram cycle owed at max(s_k - s_c, 0), and every other owed cycle at
  the larger of that and S_e for a current entry of k,
* and nothing for c's own returns on their way.

A carrier that is alone in the kept set is held at the floor, and one
outside it drops the terms that land on it, so a gain or a cycle that
issues in such an update moves the difference by no more than it is
counted, and a return of c only lowers it.

* A gain, a return, a clear, a join and the floor do not raise the
  potential.
* An admission of k charges COST x S_e and adds an entry worth at most
  G x max(s_k - s_c, 0) + (COST - G) x S_e, so the potential falls by
  G x (S_e - max(s_k - s_c, 0)). S_e counts both shares while c is kept,
  so the decrement per admission of k is at least
  G_STEPS x (s_c + min(s_k, s_c)), which is 2 x G_STEPS x s_c in the
  customer's case.
* k is picked only when its level is no lower than c's, so at each
  admission of k the potential is at least the negated rest of the pair.

``f_wait_tied`` states the first two items as an invariant for two
carriers: the wait count times the decrement plus the potential stays
within the pair limit plus N x COST x M (WAIT_LIMIT). It also states
three facts that the induction needs to rule out states no trace reaches:
a carrier without a share is admitted past c at most once, on a pick made
before c was kept, c is kept in every stage of the unit once two
admissions have passed it, and an offered pick was kept in its own cycle
whenever any carrier was. The third item is not asserted, and the induction, which sees
the pick in the cycle before each charge, needs no more. On the exact path sched_admit_exact_wait2 proves
both with the invariants of sched_admit_exact_bound2, so there the wait is
proved at every depth. On the array the potential rests on the pair limit,
which sched_admit_bound2 does not decide.

For three carriers no such pair potential exists: an admission of a third
carrier j adds COST x max(s_k - s_c, 0) to the potential of k over c, and
for shares such as 1, 3 and 3 the two pair potentials of the larger
carriers can rise together without bound.

Every job but the wait jobs deletes ``f_wait_tied``, and every job but the
window jobs deletes ``f_share_window``.

Results
-------

Every outcome below is the one that ``make formal-<job>`` reported on the
tree as it stands. The scheduler jobs use k-induction with Bitwuzla
(``smtbmc bitwuzla``) at the depth given and a limit of 300 s (600 s for
sched_admit_pick2 and sched_admit_order2, passing proofs), so a ``PASS``
holds at every depth, except the bounded check from a free start
(``_free``), which uses Bitwuzla in mode bmc. sched_admit_pick2 and
sched_admit_order2 give Bitwuzla the model after gate-level mapping
(``smtbmc --syn bitwuzla``), which halves their induction step. Only the
proved rows count as proofs. The jobs were last run on the present two-cycle update, up to
three at a time at a raised nice level, while other work kept the machine
at a load of 7 to 11 on 8 cores. The times are the SymbiYosys clock times. The limit
is in wall-clock time, so under such a load it can end a job that passes on
a quieter machine. ``.ci/run`` therefore starts sched_admit_pick2 and
sched_admit_order2 first, beside the lint and elaboration checks and the
short proofs, before any simulation. wr_commit and regs_time were run again on this tree
with the rest.
After ``f_pairs_tied`` was added, sched_admit_pick2, pick3, order2, bound2,
wait2, exact_bound2 and exact_wait2 were run again, two at a time at a
load of about 4. The other jobs delete the new assertion and were not run
again, so their rows and outcome lines are those of the runs before, whose
line numbers in the harness have since moved.

.. list-table::
   :header-rows: 1
   :widths: 26 36 8 10 20

   * - Job
     - Properties
     - Carriers
     - Depth
     - Outcome
   * - wr_commit
     - ``f_flip_after_strobe``, ``f_flip_after_responses``,
       ``f_flip_reported``, ``f_flip_conditions`` of ``bzf_wr_commit``
     - 2
     - 12
     - proved in under 1 s
   * - regs_time
     - ``f_time_low_last``, ``f_time_plain_count`` of ``bzf_regs``
     - 2
     - unbounded (PDR)
     - proved in 2 s
   * - sched_admit_pick2
     - ``f_pick_candidate``, ``f_pick_single``, ``f_pick_any``,
       ``f_pick_largest``, ``f_share_first``, ``f_charge_backlogged``,
       ``f_age_order``, ``f_level_rest``, ``f_level_floor``,
       ``f_step_pairs``, ``f_level_pairs``, ``f_clears_epoched``,
       ``f_select_single``, ``f_phase_alternates``, ``f_drop_copied``,
       ``f_clear_rule``, ``f_charge_not_joining``, ``f_sums_tied``,
       ``f_pick_kept_first``,
       ``f_entries_sound``, ``f_stages_sound``,
       ``f_returns_tied``, ``f_terms_held``, ``f_steps_tied``,
       ``f_window_counted``, shares free
     - 2
     - 4
     - proved in 363 s at a load of 10 to 14, and in 295 s in the first
       phase of ``.ci/run``, with the limit of 600 s of a passing proof. Scratch runs of the same job file took 245 to 258 s
       at a load of about 5, and 544 s on the word-level model
   * - sched_admit_pick3
     - as sched_admit_pick2
     - 3
     - 4
     - undecided, base case passed, time-out in the induction step at 300 s. A
       run with the limit raised to 600 s timed out as well, also with
       ``f_pairs_tied``. With it, runs at depth 2 (induction step breaks
       ``f_entries_sound`` and ``f_returns_tied``, 5 s) and at depth 3
       (time-out at 600 s) did not close either.
   * - sched_admit_order2
     - ``f_order_sound``, ``f_rest_bounded``, ``f_entries_sound``,
       ``f_stages_sound``, ``f_returns_tied``, ``f_terms_held``,
       ``f_steps_tied``, ``f_pairs_tied``, ``f_level_rest``,
       ``f_level_floor``, ``f_step_pairs``, ``f_level_pairs``,
       ``f_clears_epoched``, shares held
     - 2
     - 2
     - proved in 455 s at a load of 10 to 14, and in 391 s in the first
       phase of ``.ci/run``, with the limit of 600 s of a passing proof. A scratch run of the same job file took 303 s at a
       load of about 5, and 756 s on the word-level model
   * - sched_admit_bound2
     - ``f_level_bounded``, ``f_pair_bounded``, ``f_tier_bounded``, the
       assertions of sched_admit_order2 assumed
     - 2
     - 3
     - undecided, base case passed, induction step breaks ``f_tier_bounded``
       (11 s), also in a run at depth 6 (30 s). The job keeps the 300 s of an
       undecided job.
   * - sched_admit_bound3
     - ``f_level_bounded``, ``f_pair_bounded`` and the invariants of the
       pick job
     - 3
     - 8
     - undecided, base case passed, induction step breaks ``f_pair_bounded``
       (186 s)
   * - sched_admit_exact_bound2
     - ``f_level_bounded``, ``f_pair_bounded`` and the invariants of the
       pick job, exact-path budget
     - 2
     - 8
     - proved in 12 s
   * - sched_admit_wait2
     - ``f_service_wait``, ``f_wait_tied``, the pick rule and the goals of
       sched_admit_bound2, the assertions of sched_admit_order2 assumed
     - 2
     - 4
     - undecided, base case passed, induction step breaks ``f_wait_tied`` (14 s)
   * - sched_admit_wait3
     - ``f_service_wait``, ``f_wait_tied`` (its pick rule alone with three
       carriers), ``f_level_bounded``, ``f_pair_bounded`` and the
       invariants of the pick jobs
     - 3
     - 8
     - undecided, base case passed, induction step breaks ``f_service_wait``
       (96 s)
   * - sched_admit_exact_wait2
     - ``f_service_wait``, ``f_wait_tied``, the pick rule, the assertions
       of sched_admit_exact_bound2 assumed, exact-path budget
     - 2
     - 8
     - proved in 37 s
   * - sched_admit_window2
     - ``f_service_window``, ``f_share_window``, ``f_level_bounded``,
       ``f_pair_bounded`` and the invariants of the pick jobs
     - 2
     - 8
     - undecided, base case passed, induction step breaks ``f_share_window``
       (20 s)
   * - sched_admit_window3
     - as sched_admit_window2
     - 3
     - 8
     - undecided, base case passed, induction step breaks ``f_service_window``
       (49 s)
   * - sched_admit_exact_window2
     - as sched_admit_window2, exact-path budget
     - 2
     - 8
     - undecided, base case passed, induction step breaks ``f_service_window``
       (18 s)
   * - sched_admit_exact_window3
     - as sched_admit_window2, exact-path budget
     - 3
     - 8
     - undecided, base case passed, induction step breaks ``f_pair_bounded``
       (34 s)
   * - sched_admit_exact_window2_free
     - ``f_service_window`` and ``f_share_window`` from a free start, the
       assertions of sched_admit_exact_bound2 assumed, exact-path budget
     - 2
     - 190 (bmc)
     - undecided, time-out at 300 s with steps 0 to 68 checked
   * - sched_admit_window2_cover
     - ``f_window_reached`` (cover), windows of 4 admissions
     - 2
     - 30
     - reached at step 21 (14 s)

The outcome lines that ``make formal-report`` printed after these runs,
with the worktree's path taken out of the log names:

.. code-block:: text

   PASS  formal regs_time
   FAIL  formal sched_admit_bound2: SBY  1:35:33 [build/formal/sched_admit_bound2] DONE (UNKNOWN, rc=4) SBY  1:35:33 [build/formal/sched_admit_bound2] summary:   failed assertion bzf_fv_admit.\g_tier_bounded.f_tier_bounded at formal/bzf_fv_admit.sv:1142.5-1143.64
   FAIL  formal sched_admit_bound3: SBY  1:07:58 [build/formal/sched_admit_bound3] DONE (UNKNOWN, rc=4) SBY  1:07:58 [build/formal/sched_admit_bound3] summary:   failed assertion bzf_fv_admit.f_pair_bounded at formal/bzf_fv_admit.sv:1122.3-1123.73
   PASS  formal sched_admit_exact_bound2
   PASS  formal sched_admit_exact_wait2
   FAIL  formal sched_admit_exact_window2: SBY  1:11:39 [build/formal/sched_admit_exact_window2] DONE (UNKNOWN, rc=4) SBY  1:11:39 [build/formal/sched_admit_exact_window2] summary:   failed assertion bzf_fv_admit.f_service_window at formal/bzf_fv_admit.sv:1130.3-1131.80
   FAIL  formal sched_admit_exact_window2_free: SBY  1:16:00 [build/formal/sched_admit_exact_window2_free] DONE (TIMEOUT, rc=8) 
   FAIL  formal sched_admit_exact_window3: SBY  1:10:42 [build/formal/sched_admit_exact_window3] DONE (UNKNOWN, rc=4) SBY  1:10:42 [build/formal/sched_admit_exact_window3] summary:   failed assertion bzf_fv_admit.f_pair_bounded at formal/bzf_fv_admit.sv:1122.3-1123.73
   PASS  formal sched_admit_order2
   PASS  formal sched_admit_pick2
   FAIL  formal sched_admit_pick3: SBY  1:21:30 [build/formal/sched_admit_pick3] DONE (TIMEOUT, rc=8) 
   FAIL  formal sched_admit_wait2: SBY  1:44:31 [build/formal/sched_admit_wait2] DONE (UNKNOWN, rc=4) SBY  1:44:31 [build/formal/sched_admit_wait2] summary:   failed assertion bzf_fv_admit.f_wait_tied at formal/bzf_fv_admit.sv:1149.3-1150.59
   FAIL  formal sched_admit_wait3: SBY  1:09:49 [build/formal/sched_admit_wait3] DONE (UNKNOWN, rc=4) SBY  1:09:49 [build/formal/sched_admit_wait3] summary:   failed assertion bzf_fv_admit.f_service_wait at formal/bzf_fv_admit.sv:1128.3-1129.65
   FAIL  formal sched_admit_window2: SBY  1:10:28 [build/formal/sched_admit_window2] DONE (UNKNOWN, rc=4) SBY  1:10:28 [build/formal/sched_admit_window2] summary:   failed assertion bzf_fv_admit.f_share_window at formal/bzf_fv_admit.sv:1132.3-1133.83
   PASS  formal sched_admit_window2_cover
   FAIL  formal sched_admit_window3: SBY  1:11:19 [build/formal/sched_admit_window3] DONE (UNKNOWN, rc=4) SBY  1:11:19 [build/formal/sched_admit_window3] summary:   failed assertion bzf_fv_admit.f_service_window at formal/bzf_fv_admit.sv:1130.3-1131.80
   PASS  formal wr_commit

The pick job for two carriers proves I1, I2, the entry and stage
invariants, the returns, gains and charges on their way through the
two-cycle update, the kept history behind the pick, the stage-2 steps, the
window's counts and the whole pick rule with the shares and every backlog
free. The exact-path bound job proves the pair potential and the level
bound for two carriers, and the exact-path wait job proves the service
wait and its tie to the wait potential on those invariants, so on that
budget the bound and the wait hold at every depth on the present unit. The
cover job reaches the end of a window of 4 admissions with a checked
carrier.

sched_admit_order2 is proved with ``f_pairs_tied``, which ties
the pair registers of stage 1 to the gains and charges they pair and the
steady charge bit to the kept history. Without it the induction step did
not finish within 600 s. sched_admit_pick3 proves the same tie, and its
induction step did not finish within 600 s with it either, so the job
keeps the limit of 300 s of an undecided job. On the version before it,
which had
neither the check of the pick's kept history nor the kept set loaded with
the levels, sched_admit_order2 was proved in 474 s with a limit of 600 s,
sched_admit_pick2 in 163 s, and sched_admit_pick3 timed out at 600 s as
well. On the first version of the two-cycle update the three took 28 s,
48 s and 120 s. The unit's stage registers grew with each version (the pair
registers of stage 1, the summed returns, the kept history), and the
induction step grew with them.

No other scheduler job closed. The base cases of the k-induction jobs found
no counterexample in the steps they checked before the induction step
failed. The invariants that sched_admit_bound2 and sched_admit_wait2
assume are proved by sched_admit_order2, and both still break their own
induction step. In the step that breaks ``f_tier_bounded``, carrier a
leaves the backlog for one cycle while it is still kept in both input
cycles of the pending update, b is picked at the lower level and charged,
and the potential of a over b passes the pair limit. The leave limit
covers that charge only for a carrier outside the update's kept bits, and
no limit for this case was found. The first
version of the two-cycle update broke the level bound and the window for
any share on the exact path (Counterexamples of the two-cycle update), and
the present unit keeps both in those cases. The customer's window has no
known counterexample on the two-cycle update.

We probed the windows on the two-cycle update with the harness under
Verilator and random stimulus that keeps every rule (outside the project,
so these figures have no make target), each run with one window. On the
first version, 10,000 runs of 2,000 cycles for each budget with two
carriers and 5,000 for each budget with three found no window below the
customer's window or the window for any share (5,414 and 5,587 checked
windows with two carriers on the array and the exact path, 2,913 and 3,069
with three). The earlier probe needed 150,000 runs to find the cases of the
one-cycle update, so these runs do not show that the window holds.
On the present unit, 6,000 runs of 2,000 cycles for each budget with two
carriers and 3,000 for each budget with three found none either (3,160 and
3,308 checked windows with two carriers on the array and the exact path,
1,757 and 1,865 with three), and the generators that found the cases of the
first version found no level above the bound (ten runs of 3,000 cycles for
each budget) and no window below either window (3,000 runs for each
budget).

The open service jobs had a first attempt on an earlier tree (Earlier
attempts, below) and a second on the one-cycle update, after which a bounded check from a free start stood in for
sched_admit_exact_window2. The second attempt, on the one-cycle update:

* Window jobs: the customer's case and the window for any share were
  added to the window jobs, and the exact path with three carriers got its
  own job. All four induction steps fail within 60 s on a window that is
  open with counts the levels do not explain. The second attempt was an
  invariant that ties twice the window's margin to the change, since the
  window opened, of the level difference plus S_all times the difference
  of the owed cycles (exact path, two carriers). With both carriers kept
  and every charge at S_all it is an identity, and a leave, a join or a
  charge at a smaller kept sum only adds to it. The probe showed the
  invariant as we wrote it falling by up to 6 from one cycle to the next
  (20,000 runs), so it never reached the prover.
* Wait jobs: the first attempt tied the wait count to the pair potential
  itself, and the induction step of sched_admit_exact_wait2 broke it in
  24 s from a state with a share-0 carrier admitted eight times past a
  kept one. The second clipped every owed cycle at zero and added the
  share-0 rule, and its induction step broke it in an update in which a
  carrier joined: the gains of a carrier that is alone are taken by the
  floor, which the potential had counted. A bounded check of the wait from
  a free start, to 210 cycles (the stated wait of 52 admissions for share
  1 at one admission in four cycles), reached step 29 in 300 s. The third
  is ``f_wait_tied`` as it stands, with the gains on their way at the
  clipped rate, c's own returns left out and c kept in every stage after
  two admissions past it, and sched_admit_exact_wait2 proves it, so the
  free-start check of the wait was dropped. A probe of the
  harness with two carriers (30,000 runs for each budget) found the
  invariant with a margin of at least 29 on the exact path and 81 on the
  array.

A bounded check from a free start starts from any state that the proved
assertions allow, with no window open, no carrier waiting and the shares
held, and never resets. With the two-cycle update no pick is offered in
the cycle of a charge or the four after it, so a window of 32 admissions
spans at least 31 x 6 + 1 = 187 cycles. At its earlier depth of 130,
sched_admit_exact_window2_free would have covered no window even if it had
reached that depth, so its depth is now 190, which covers the windows that
open within its first three cycles and admit at the highest rate. On the
one-cycle update a window spanned at least 125 cycles. Note
that the proved assertions allow a level spread of the pair limit, 33 on
the exact path, which is 5.5 issue cycles at S_all = 6, so a
counterexample from a free start could also come from a state that no
trace reaches. The same check for the array budget and for three carriers
would also need 187 cycles, and the array wait up to 1,464 cycles (244
admissions of another carrier at share 1, six cycles apart). They were not
written, because
the customer's window is false there and the array wait rests on the
undecided pair limit.

Earlier attempts on the open jobs, before the second:

* The bound invariants of the harness (``f_order_sound``,
  ``f_rest_bounded`` and ``f_tier_bounded``) were added for two carriers,
  and sched_admit_order2 proves the first two. The induction step of
  sched_admit_bound2, which then only has to prove the pair limits and the
  level bound, ran out of its 300 s at depth 3 (Bitwuzla, ``make
  formal-sched_admit_bound2``), in both series of runs that tried it. At
  first sched_admit_order2 took the invariants of sched_admit_pick2 as
  assumptions. That job proves them with the shares free, a wider set of
  traces than the held shares of the order and bound jobs, but not at
  their own settings, so sched_admit_order2 now proves them itself (201 s
  against 125 s before, on the same machine). On a scratch copy with every property
  written as an immediate assertion, so that each is checked in its own
  cycle, Bitwuzla had not decided the step at depth 1 after 300 s. ABC's PDR
  with the same assumptions had reached frame 8 after 285 s when it was
  stopped, and on the harness before the split into two jobs it ran out of
  900 s.
* The prover checks a clocked assertion through a register, so the value of
  one cycle is checked in the next. An induction of depth d therefore
  assumes the properties in d - 1 cycles before the one it checks, and
  sched_admit_order2 at depth 2 is a one-step induction. A small
  counter design under the same flow showed this.
* Yices returned induction counterexamples for the bound job at depths 1
  and 2 within seconds, but the traces do not hold together. At depth 1 the
  first state already breaks ``f_tier_bounded`` by the trace's own register
  values (a pair potential of 125 against the limit of 117), although the
  step assumes every assertion there, and at depth 2 the checked state does
  not break it. We could not explain these traces and did not use them.
  Whether the earlier Yices traces are affected was not
  checked.
* A Verilator probe of the harness with random stimulus that keeps every
  rule (outside the project, so these figures have no make target) ran 40
  runs of 3,000 cycles with two carriers and 20 with three, with random
  held shares of 0 to 3 and about 18,000 admissions in all. No cycle broke
  ``f_order_sound``, ``f_tier_bounded``, ``f_pair_bounded`` or
  ``f_level_bounded``, also with three carriers, where the tier checks are
  part of no job. ``f_rest_bounded`` was not sampled. The largest levels
  were 41 for two carriers and 240 for three (bounds 240 and 540).
* ABC's PDR (``abc pdr``, mode prove) on sched_admit_bound2, on the harness
  before the assertions added below, with a limit of 1,500 s. It proved
  ``f_entries_sound``, ``f_stages_sound``, ``f_level_rest``,
  ``f_level_floor`` and ``f_step_pairs`` within two minutes and had proved
  neither ``f_pair_bounded`` nor ``f_level_bounded`` when the limit ended
  it. PDR on sched_admit_bound3 with the present harness and a limit of
  600 s proved ``f_entries_sound``, ``f_returns_tied``,
  ``f_stages_sound``, ``f_terms_held``, ``f_level_rest`` and
  ``f_level_floor``, and had proved neither the pair potential nor the
  level bound when the limit ended it.
* The induction step of sched_admit_bound2 with Yices at depth 4 broke
  ``f_pair_bounded`` on a state whose stage-1 terms held a refund and a skip
  of a carrier whose only entry had returned nothing, and a stage-1 gain
  and charge that did not match the held shares. We added
  ``f_returns_tied``, ``f_terms_held`` and ``f_steps_tied`` for these
  relations, and ``f_window_counted`` for the window (below). The pick jobs
  prove all four, so they hold in every reachable state.
* With them the same step at depth 4 ran out of 600 s, and Bitwuzla at
  depth 3 had not finished after four and a half minutes when it was
  stopped. At
  depth 2 Yices broke ``f_level_bounded`` on a carrier that was kept but
  had ended its backlog in stage 1, which the pair potential does not
  cover, at a level of 247 against B = 240.
* Earlier, two changes were tried on a copy of the harness:
  the pair potential checked also for a carrier that has ended its backlog
  in stage 1, and a lemma that bounds the potential against the carrier of
  an offered pick by N x COST x S_max + 4 x M. Both are now part of
  ``f_tier_bounded``. On their own they left the step of
  sched_admit_bound2 out of 300 s to 400 s at depths 3 and 4 (Yices), and
  sched_admit_pick3 ran out of its 300 s with the lemma. Every job but
  sched_admit_order2 and sched_admit_bound2 deletes the new assertions, so
  the others prove or check what they did before.
* The induction step of sched_admit_wait2 with Yices at depth 4 then broke
  ``f_pair_bounded`` with the potential at 126 to 130 against its limit of
  117, for a carrier with shares 1 against 3 whose two live entries were
  both no longer current.
  The pair potential is not inductive at these depths, and we found no
  further relation in the time.
* The induction step of sched_admit_window2 with Yices at depth 4 began
  with a window that had never opened holding 31 admissions, which
  ``f_window_counted`` now rules out. With it, the step of window2 starts
  from an open window in which carrier 1 (share 3 of 5) has 58 of 146
  issued cycles while its level is zero and carrier 0 holds 64, and the
  step of sched_admit_exact_window2 in the run above from carrier 0 (share
  2 of 3) with 12 of 22 cycles at a level difference of 7. The first state is far from any reachable
  one. The second is not plainly unreachable, and the window needs an invariant that ties its
  own and total counts to the level difference since the window opened,
  and for the exact path with both carriers kept that difference moves by
  exactly the issued cycles times (s_a - s_b) less COST x S_all per own
  admission and plus the same per admission of the other. The other
  carrier's backlog is free, so the kept share sum changes within a
  window, and we have not written that invariant. The counterexamples
  below show that none exists.
* The wait jobs failed the same way while nothing asserted tied
  ``wait_q`` to the level difference of the waiting and the admitted
  carrier. ``f_wait_tied`` now does, for two carriers (Wait potential).

A bounded run from reset covers only the windows that open near reset. The
one we tried, sched_admit_window2 in mode bmc before the present jobs, had
checked 13 steps after 4 minutes and had not finished step 14 after 9
minutes, when it was stopped.

Before the present jobs we ran the harness under Verilator with
random stimulus that keeps every rule (a probe outside the project, so these
figures have no make target): 150 runs of 2,500 cycles for each of two and
three carriers, with the array and the exact-path budget. With the shares
held the largest level seen was 55 for two carriers and 72 for three (bounds
240 and 540) and the largest pair potential 61 and 78 (limits 117 and 162).
With one carrier always backlogged 1,400 windows held, and the smallest
margin, in cycles times S_all, was 1 on the exact path and 6 on the array.

A late leaver's clear is the deliberate test bug for these jobs (never a
switch of the product). ``formal/late_clear.sh JOB...`` writes a copy of
``bzf_sched_admit`` under ``build/formal/late_clear/`` in which a leaver
keeps its level for one more update (``level_d[c] = cleared_q[c] ?
level_q[c] : '0``, because ``clear`` itself is zero in the apply cycle),
and runs each job on that copy with the harness unchanged. The jobs that
pass ran on the present unit and the final harness. The others ran on the
first version of the two-cycle update with the harness of that version.
The outcomes:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Jobs
     - Outcome on the copy
   * - sched_admit_pick2, sched_admit_order2 (present unit, gate-level
       model)
     - the induction step breaks ``u_admit.f_level_rest`` in 19 s and 12 s,
       where the product is proved. The solver front end then fails to
       write its witness file of the counterexample, so the jobs end with
       ``ERROR`` instead of ``UNKNOWN``
   * - sched_admit_exact_bound2 (present unit)
     - undecided, the induction step breaks ``u_admit.f_level_rest`` in
       7 s, where the product is proved
   * - sched_admit_exact_wait2 (present unit)
     - undecided, the induction step breaks ``f_wait_tied`` in 14 s, where
       the product is proved
   * - sched_admit_bound2 (present unit)
     - undecided, the induction step breaks ``f_tier_bounded`` (17 s), as
       on the product
   * - sched_admit_window2_cover (present unit)
     - reached at step 21, as on the product (a cover finds no fault)
   * - sched_admit_pick3 (first version)
     - undecided, the induction step breaks ``u_admit.f_level_rest``
       within 3 s
   * - sched_admit_bound3, sched_admit_exact_window2,
       sched_admit_exact_window3 (first version)
     - undecided, the induction step breaks ``u_admit.f_level_rest`` in
       7 s to 30 s
   * - sched_admit_wait3, sched_admit_window3 (first version)
     - undecided, the induction step breaks ``f_level_bounded`` and
       ``f_share_window`` (29 s and 40 s)
   * - sched_admit_wait2, sched_admit_window2 (first version)
     - undecided, the induction step breaks the same assertion as on the
       product
   * - sched_admit_exact_window2_free (first version)
     - undecided, time-out at 300 s, as on the product

No base case finds the bug as a counterexample. A bounded run of the
sched_admit_pick2 setting to 14 steps on the copy of the present unit
(mode bmc, a scratch run with no make target) breaks ``f_level_rest`` first
at step 12, and the deepest base case (depth 8) checks steps 0 to 7. The
bug is caught as the failure of the four jobs that pass on the product.

Share window counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The share window is false at the harness's sizes, on the array budget and on
the exact path. Two directed cases of the unit testbench show it:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Case
     - Test (``make unit-admit-<build>``)
     - Budget and shares
   * - ``dv/tests/cases/admit_window_joiner_array.csv``
     - ``test_window_joiner_array``
     - array, carrier 0 at 1 and carrier 1 at 2
   * - ``dv/tests/cases/admit_window_joiner_exact.csv``
     - ``test_window_joiner_exact``
     - exact path, carrier 0 at 1 and carrier 1 at 3

A case file holds one row per cycle from the first cycle after reset, with
the harness's inputs as columns: the backlog and share of each carrier, and
the gain, charge, refund, skip and drop with their entries, steps and
cycles. The charged carrier is not in the file, because the harness charges
the unit's registered pick.

The testbench holds a copy of the harness at the proof's sizes for each
budget (``g_replay`` in ``tb_admit``: two carriers, two entries, one cycle
each for Gram, the three series steps and the product, shares of at most 3
and 2-bit epochs). Their own window is held closed, so
``a_service_window`` checks nothing there, while every other assertion of
the harness and the unit runs as usual. The test replays the case, fails
if any row breaks a rule of the harness (``rules_kept``), and compares the
levels, kept bits, epochs and picks with the reference of the rule in every
cycle. It keeps its own copy of the entries, which gives every issue cycle
to its carrier and counts the product passes each carrier still owes. Every
carrier in every window of 32 admissions of the case is then held to the
rule of the specification (Scheduling). Issue cycles are counted from the
cycle of the first admission to that of the last, both included, as
``f_service_window`` counts them. The exact path is also held by its
admissions, as the specification counts it. Both tests fail in both builds,
and their lines in ``dv/known_failures.txt`` give these figures.

Cycles are counted from the first cycle after reset, and carrier 1 is the
carrier that falls short in both cases.

.. list-table::
   :header-rows: 1
   :widths: 14 40 23 23

   * - Budget
     - Stimulus
     - Expected for carrier 1
     - Seen
   * - array, shares 1 and 2
     - Carrier 0 is backlogged from cycle 0 and carrier 1 from cycle 1, and
       neither backlog drops. Carrier 0 is admitted in cycle 1, which opens
       the window, and again in cycle 5, and carrier 1 first in cycle 10.
       There are 22 refunds and 16 skips. The case ends at its 32nd
       admission, carrier 1's in cycle 167, and carrier 0 has 11 of the 32.
     - at least 2/3 x 84 - 5 - 1 = 50 of the 84 cycles issued, with one
       product pass owed at the end
     - 49 cycles
   * - exact path, shares 1 and 3
     - Carrier 0 is backlogged from cycle 0 and drops out for cycle 2 only,
       carrier 1 is backlogged from cycle 1 on. Carrier 0 is admitted in
       cycle 1, which opens the window, and again in cycle 5, and carrier 1
       first in cycle 9. The case ends at its 32nd admission, carrier 0's in
       cycle 136, and carrier 0 has 10 of the 32.
     - at least 3/4 x 31 - 1 = 22.25 of the 31 cycles issued, with nothing
       owed at the end, and 3/4 x 32 - 1 = 23 of the admissions
     - 22 cycles and 22 admissions

We found both cases in two steps, outside the project, so these searches
have no make target. A scratch copy of sched_admit_window2 and of
sched_admit_exact_window2 with windows of 4 admissions (``WINDOW=4``,
Bitwuzla, mode bmc, every assertion but ``f_service_window`` deleted) broke
the property at step 15 on both, in about six minutes each. That search ran
on the harness before its bound invariants were added, which changed none
of its rules or window counts. We kept the
first cycles of each trace (on the array up to the window's first
admission, on the exact path up to its second) and continued them with
random stimulus that keeps every rule of the harness, on a Python copy of
the harness around the testbench's reference, until the window of 32
admissions that opens at the first admission failed. The array case also
fails when the issue cycle in the cycle of its last admission is left out
(49 of 83 against 49.3). In a scratch testbench that opens the harness's own window at
the first admission, ``a_service_window`` fires on both cases in the
simulator, with two carriers and with three, the third at share 0 and never
backlogged, so sched_admit_window3 is false as well.

Both windows open with an admission of carrier 0 in the cycle in which the
backlog of carrier 1 rises, and only the one on the exact path needs carrier
0 to leave later (in the reference, the same inputs with carrier 0 held
backlogged in cycle 2 keep the window). Carrier 1 enters the kept set at
zero in the update where that charge lands, so the floor takes the charge
up and carrier 0 is not behind carrier 1 for it. Both levels are then zero,
and carrier 0 also takes the next pick (cycle 5) by its smaller share, so it
has two admissions before carrier 1 has its first. This is case 3 of the
design review (a joiner enters level and takes a subband before its gains
count) at the harness's sizes, with the checked carrier as the joiner.
The checked carrier has the larger share in both, so neither case is
checked by ``f_service_window`` now. Both keep ``f_share_window``.

Customer's window counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The customer's case fails at the harness's sizes in four more cases, which
a random probe of the harness found (Verilator, random stimulus that keeps
every rule of the harness, outside the project, so these figures have no
make target). Each file is written in the format above, with a backlog and
a share column for each carrier, and ends at the window's 32nd admission.
A replay of each file through the harness in the simulator, with the
window opened at the cycle given, fires ``a_service_window`` and keeps
``a_share_window``.

.. list-table::
   :header-rows: 1
   :widths: 30 14 12 12 32

   * - Case (``dv/tests/cases/``)
     - Budget and shares
     - Checked carrier
     - Window (cycles)
     - Seen against the customer's window
   * - ``admit_window_equal_array.csv``
     - array, 3 and 3
     - 1
     - 7 to 267
     - 53 of 121 issue cycles with two product passes owed, against
       121 / 2 - 5 - 2 = 53.5
   * - ``admit_window_equal_array3.csv``
     - array, 3, 3 and 3
     - 0
     - 6 to 265
     - 30 of 110 with one pass owed, against 110 / 3 - 5 - 1 = 30.7
   * - ``admit_window_smallest_exact3.csv``
     - exact path, 3, 2 and 1
     - 2
     - 18 to 169
     - 4 of 31 completions with none owed, against 31 / 6 - 1 = 4.2
   * - ``admit_window_zero_share_array.csv``
     - array, 0 and 1
     - 1
     - 9 to 254
     - 99 of 107 with two passes owed, against 107 - 5 - 2 = 100

In the first case carrier 0 is backlogged from cycle 2 and admitted in
cycle 3, and carrier 1 joins in cycle 7, the cycle of the admission that
opens the window. Carrier 0 leaves in cycle 259. In the second carriers 1
and 2 are backlogged from cycle 1 and carrier 0 joins in cycle 2, the cycle
of the first admission, none leaves, and the window opens at the second
admission. In the third carrier 2 joins a cycle after the others, carrier 1
leaves in cycle 96, and the window opens at the fourth admission. In the
fourth carrier 0, at share 0, is backlogged from cycle 2 and admitted in
cycles 4 and 9. Its pick of cycle 9 was made before carrier 1 joined in
that cycle, so that admission opens the window, and its two subbands take
8 cycles of it. In the first three the window opens within four
admissions of a carrier's join, as in the counterexamples above, but the
checked share is not above the others.

``unit-admit-<build>`` replays the two two-carrier cases through the unit's
own replay instance. ``test_window_equal_array`` and
``test_window_zero_share_array`` hold every window of each to the general
window and pass. ``test_isolation_window_equal_array`` and
``test_isolation_window_zero_share_array`` hold them to the window of one
subband and the carrier's own product passes still owed, and fail as
listed (carrier 1 short by 0.5 and 1.0 issue cycles). The three-carrier
cases need a replay instance of three carriers, which the unit testbench
does not have, so they are replayed in the harness only.

The probe made 150,000 runs of up to 3,000 cycles for each of two and
three carriers and each budget, each run with one window, and checked each
carrier of the window's set. On the exact path with two carriers it found
no window of the customer's case below the rule in about 19,800 checks,
with a smallest margin of one cycle times S_all, or none where the other
carrier has share 0. In a further 60,000 runs for each setting no window
of any share fell below ``f_share_window`` (7,300 to 15,300 checks per
setting, smallest margin 0 on the exact path with two carriers). The unit
testbench replays only two carriers, so the two three-carrier cases have
no test yet, and the two-carrier cases are not yet among its tests either.

Counterexamples of the two-cycle update
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The six cases above are traces of the earlier one-cycle update. Replayed
through the harness on the first version of the two-cycle update, every one
of them breaks the charge rule at its second admission or earlier (cycle
5, 6, 7 or 9), where the unit offers no pick, so none of them is a trace of
the two-cycle update and none of their figures carries over.

The first version of the two-cycle update took the kept set of the later of
the two input cycles that it folds, while the pick read the backlog of every
cycle, and it offered a carrier to the pick as soon as it was backlogged.
Two cases followed from that, both found with the same kind of random probe
as above (Verilator, stimulus that keeps every rule of the harness, outside
the project, so these figures have no make target), and both hold on that
version and on the one after it, which only shortened the step and select
paths. Each file is in the format above, replays through the harness from
reset with every rule kept, and runs on the exact-path budget at the
harness's sizes.

.. list-table::
   :header-rows: 1
   :widths: 24 34 21 21

   * - Case (``dv/tests/cases/``)
     - Stimulus
     - Expected
     - Seen
   * - ``admit_bound_dip_exact.csv``
     - Shares 2 and 1, both carriers backlogged from cycle 0. The backlog
       of carrier 0 drops for one cycle at a time (cycles 7, 13, 19 and so
       on), each an apply cycle in which a pick is registered, so the pick
       goes to carrier 1 and its charge lands while carrier 0 stays in the
       kept set with its level. Carrier 1 takes 15 of the 19 admissions.
     - every level at most B = 48 while the shares are held
       (``a_level_bounded``)
     - carrier 0 at 51 in cycle 116. In ten probe runs of 3,000 cycles with
       this stimulus the bound was broken in 6,734 cycles.
   * - ``admit_window_fold_joiner_exact.csv``
     - Shares 1 and 3. Carrier 1 is backlogged from cycle 1 on, carrier 0
       for cycles 7 to 10, 19 to 22 and so on. Each time carrier 0 is
       picked in the first cycle of its backlog, which is the first input
       cycle of a fold, and its charge lands in the same update as its
       join, which drops it. It then leaves without debt, so the hold
       never acts. The window runs from the admission in cycle 8 to the
       32nd, in cycle 194, and the admissions alternate between the two
       carriers.
     - carrier 1's completions plus the one it still owes at least
       3/4 x 31 - (2 - 3/4) x 1 = 22 (``a_share_window``)
     - 15 completions and one owed

The present unit takes a carrier as backlogged in an update only when it
was backlogged in both input cycles, loads the kept set with the levels, and
offers a carrier with a share to the pick only after six kept input
cycles, so that its join or leave is in the levels before its charge lands
(architecture notes, One update). Replayed on it, both files break the
charge rule at cycle 2, where no pick is offered yet, so they are no longer
traces of the unit. The probe's generators that found them, which move one
carrier's backlog in step with the phase and the picks, found no level
above the bound in ten runs of 3,000 cycles for each budget, and no window
below either window in 3,000 runs for each budget (Results).

Not proved
----------

- On the present two-cycle update the pick rule and the stage invariants
  are proved for two carriers only, because sched_admit_pick3 does not
  finish within 600 s. The order invariants (sched_admit_order2) are
  proved, but the array bound (sched_admit_bound2) and the array wait
  (sched_admit_wait2) break their own induction steps. The level bound and
  the wait are proved on the exact path with two carriers.
- For three carriers the pair potential does not bound the admissions of a
  third carrier, and we have no wait potential with a fixed decrement.
- The window for any share (``f_share_window``) and the customer's window
  have no known counterexample on the present unit, and no invariant that
  makes either inductive was found. The first version of the two-cycle
  update broke the window for any share on the exact path with two carriers
  (``admit_window_fold_joiner_exact.csv``). The bounded check from a free
  start covers at most the windows that open in its first three cycles.
- The share window with one subband is not a property of the rule for every
  share setting (design review, Review of the admission rebuild, case 3),
  and on the one-cycle update it was false at the harness's sizes for two
  and three carriers, on the array budget and on the exact path, also in
  the customer's case (Share window counterexamples and Customer's window
  counterexamples).
- ``make unit-admit-small`` compiles the harness with every concurrent
  twin. It was run on the first version of the two-cycle update with the
  harness of that version, where its stimulus and reference still followed
  the one-cycle update, so 28 of its 29 tests fail, 22 on mismatches against the
  reference and the six case replays because rows of their files break a
  rule of the harness. The twin ``a_rule_charge`` fires 99 times with its
  message where a test charges in a cycle that offers no pick. That message shows that the simulator checks
  the twins of the harness. No other twin of the harness fired. It was not
  run on the present unit, and the large build was not run.
- The harness models the current bit exactly. That the epoch compare of
  stage 1 with the registered clear bits covers the cycles between the read
  of the bit and the update is checked in simulation only.
- The issue cycles of gram, neu and prod and the path decision order are
  assumed from the unit contract, not proved.
- Nothing is proved for the large build or for four carriers.
