Verification
============

The engine is verified at two levels. The units with the hardest logic have
their own testbenches, and the whole engine is tested through its ports
against one transaction-level reference model. The model and the top-level
tests were written from ``doc/interface.rst`` without reading the RTL.
Expected values come from the model, from NumPy and SciPy in float64, or from
an independent Python model of a unit's specified algorithm, never from the
design.

Every test is a cocotb 2.1 module, and the top-level tests are pyuvm 5.0.0
tests. The simulator of ``tools/`` runs all of them in both builds, on fixed
seeds and with assertions on, under ``make test`` and, for the large build's
full-size runs, under ``make test-release``. A run fails when a cocotb
test fails, when no test ran, or when the simulator exits with an error. A
failed concurrent assertion shows both ways at the top level: the simulator
exits with an error, and the test that tripped it fails, because the
environment reads the simulator's error lines from the run log at the end of
every test. We checked this on a copy of the repository whose testbench
wrapper held an extra assertion that fails while ``irq_o`` is high. In its
``top-test_carrier-small`` run, ``test_one_subband`` (which enables the
commit interrupt) failed on the assertion's message and
``test_reset_in_traffic`` passed. ``make coverage`` runs the same tests under
Verilator to measure line and branch coverage and to count the cover points.

Reference model
---------------

``dv/model`` mirrors the fixed-point rules that decide a status: the exact
Gram matrix, the sigma^2 alignment, the equilibration shifts, the rounding
and saturation of A', the row sums, the path and term count, and the ratio
r. It also holds descriptor validation, the ring rules, records, job
summaries and commit order per carrier, and it forms the weights of a
series subband bit for bit from the series inverse that the series unit
wrote (Series subbands bit for bit, below). Otherwise weights are held to
figures rather than bits:

* series subbands to r^(N+1)/(1-r) + 2^-11 in relative infinity norm at the
  series unit, and to that figure plus the subband's output rounding term
  (Output rounding at the ports, below) at the ports, with at most 1% of a
  test's series subbands allowed to miss (in the series accuracy run and
  the soak, of those whose H0 H0^H has a condition number up to 10^6);
* every column of every series subband to its hard limit at the series
  unit (Hard limit at the series unit, below), with no miss allowed;
* exact subbands to -40 dB inter-layer leakage of H W where sigma^2 is zero
  and the Gram condition number is at most 100;
* exact subbands with sigma^2 set to 2^-8 in relative infinity norm of the
  float64 weights H0^H (H0 H0^H + sigma^2 I)^-1, where the condition number
  of A is at most 100. The check does not bound the condition number of
  H0 H0^H as the specification's figure does, so ``test_accuracy`` also
  holds its rank-deficient channels (rank K/2) and those of its weak-user
  channels that lie above 1,000;
* every layer column to 2^-10 relative of the target power.

``make model-check`` runs the model's own checks against NumPy and SciPy,
and ``make test`` includes it.

Top-level testbench
-------------------

``dv/tb/bzf_tb.sv`` only renames the bus ports for cocotbext-axi.
``dv/tests/bzf_env.py`` and ``dv/tests/env/`` build a pyuvm environment: a
register agent around cocotbext-axi's AXI4-Lite master, a memory agent around
its AXI4 memory model (random latency, backpressure, long AWREADY and WREADY
stalls, pages that answer SLVERR) with a bus monitor (burst shape, 4 KiB
boundaries, windows, write data order, outstanding reads), a slot-strobe
agent, the apply-datapath monitor that samples ``bank_sel_o`` in the cycle
after each strobe and fails on any write to the bank it holds, a scoreboard
that compares records, weight blocks and bank flips with the model, and a
cycle watchdog. Each test is a coroutine run as a pyuvm sequence, and one
line makes it a test (``dv/tests/README.rst``). The monitors wake on valid
edges, and cycles are counted from the simulation time. The channel generators cover i.i.d. Rayleigh, exponential
correlation at both ends, line of sight, rank deficiency, users on separated
beams with r placed in a band, a user 26 dB weaker than the rest, and
saturated estimates at both exponent extremes.

========================= ==========================================================
Module                    What it covers
========================= ==========================================================
test_regs                 reset values, access types, TIME, ring ownership and
                          overflow, owned ranges that wrap, window commit, an
                          access in the first cycle after reset, a read and a
                          write in the same cycle
test_random_init          reset and a full job from random register contents
test_carrier              one subband, a 69-subband job, reset in mid-traffic,
                          every carrier
test_thresholds           r exactly at T1, T2 and T3
test_jobs                 back-to-back jobs of one carrier with different
                          parameters and bases
test_errors               deadline cases, a deadline abort of a running job,
                          stale records of every term count, every descriptor
                          rejection rule, window shrink, read and write errors,
                          disable mid-job, every carrier's deadline in the
                          same cycle, deadline aborts of exact subbands with the
                          next jobs waiting, enable written again while an
                          aborted job drains, exponent and record write errors,
                          records cut off by a window shrink
test_exact                exact path with sigma^2 zero and set over every
                          channel family, rank-deficient H with sigma^2
                          zero, saturated estimates at exponents 127 and -128
test_throughput           16 back-to-back three-term subbands of one carrier
test_traffic              backpressure with every carrier running, isolation
                          with shares 40/20/20/20
test_stalls               series jobs of one, then two carriers under write stalls
test_meetings             NUM_SUB, ring entry and WIN_COMMIT writes and
                          RING_HEAD reads against a descriptor intake, enable
                          cleared at a flip strobe, STATUS.window quiescent
                          under traffic
test_intake               status ranges that overlap either weight bank by one
                          record are rejected, ranges that only touch a bank
                          are taken, and the same against the held bank and
                          the other job's banks, and write banks that would
                          overlap the held bank or the other job's write bank,
                          also after NUM_SUB is lowered and around the other
                          job's flip
test_read_abort           read errors and a read window failure that abort
                          their job at once, a read error of a job taken
                          behind a running one, and an aborted job's subband
                          waiting for chol
test_abort_probe          read error variants (DECERR, middle and last beat,
                          last carrier, second job slot, beside another
                          carrier, at the deadline), the held bank as bank 0,
                          wrapped ring byte writes
test_abort_latency        the last cycle in which an aborted job may place a
                          weight, exponent or record that is not stale, for
                          every cause at several moments of a running job
test_abort_waits          disable, deadline and read error aborts that meet a
                          subband waiting for gram, chol or prod, which must
                          not be taken after the cycle that follows the abort
                          and must get one stale record with the job's cause,
                          then the carrier's next job and its array windows
test_abort_mix            a seeded random mix of every abort cause over job
                          streams of every carrier, aimed at the gram, chol
                          and prod waits, with each job committed or stale
                          as the abort model gives it
test_accuracy             exact path with sigma^2 against float64, threshold
                          codes met exactly with sigma^2 set
test_series_accuracy      504 series subbands held to the series figure at the
                          series unit, and with the output rounding term at
                          the ports where H0 H0^H has a condition number up
                          to 10^6, every column to its hard limit at the
                          series unit, the weights bit for bit, and the
                          directed series cases of ``dv/tests/cases``
test_refresh              every carrier refreshing 69 subbands at once in
                          0.5 ms slots, each finished within a slot and
                          committed within 1 ms
test_isolation            carrier 0 streaming exact-path jobs that overrun
                          their deadlines, behind out-of-window descriptors,
                          while the other carriers finish 69-subband jobs
                          within a slot and commit them within 1 ms, at
                          three slot phases
test_isolation_windows    share windows of the array with every carrier
                          backlogged on series subbands, and after carrier 0
                          returns from waiting at its flip
test_isolation_reject     flips and array admissions of carriers 1 to C-1 are
                          the same with and without rejected descriptors on
                          carrier 0
test_shares               share windows and 1 ms commits of every carrier while
                          carrier 0 rewrites its own SHARES every 10 or 100
                          cycles, with the same value, in steps and at every
                          write with a new value
========================= ==========================================================

The intake is not visible at the ports, so the intake meetings are forced by
a sweep. A strobe frees a job slot while a descriptor waits in the ring, and
each write or RING_HEAD read is placed cycle by cycle around that strobe.
The check is relational. The last refused ring entry write must come two
cycles after the last NUM_SUB write that still reaches the job, because the
entry stays owned in the intake cycle and the next. The first RING_HEAD read
that shows the advanced head must come three cycles after that NUM_SUB
write, because the head advances in the cycle after the intake and a read
that samples in that cycle returns the head before the advance. The last
WIN_COMMIT that still reaches the job must come one cycle before that
NUM_SUB write, because a WIN_COMMIT applies one cycle after a register
write of the same cycle (interface specification, Descriptor ring, Windows
and Requests that meet).
Enable cleared at a flip strobe is placed to the cycle from the register
timing of the specification.

``test_intake_after_flip_edge`` places intakes around the other job's flip
in the same way and checks the cycle in which each lands. Its descriptors
put their records, or their bank 1-S, on the bank held before the flip,
and are taken one cycle before, in or one cycle after the first cycle in
which ``bank_sel_o`` shows the flip. The one taken before must be
rejected, and the other two must be taken and committed. The test passes
in both builds (``make top-test_intake-<build>``).

Slot timing
~~~~~~~~~~~

Most top-level tests strobe every 600 to 4,000 cycles, which keeps the runs
short but hides the wait for the slot. ``test_isolation`` and
``test_refresh`` strobe every 200,000 cycles, the 0.5 ms slot that the
commit target assumes (interface specification, Commit). Each job of
carriers 1 to C-1 must finish within 200,000 cycles of its descriptor, and
its flip must come at the first strobe after the finish and within
400,000 cycles. The finish is the last write response, seen at the manager
port, into the job's status records or either weight bank of its carrier,
and every such response must be OKAY.

``test_isolation`` runs three phases, each a test of its own from reset.
Carriers 1 to C-1 hand over their first descriptors 14,000 cycles after the
carriers are enabled, and each phase counts its cycles from there:

* slot start: the first strobe one slot after the descriptors, two jobs per
  carrier;
* middle: the strobes half a slot away from the job 0 finishes of the
  slot-start phase;
* worst: a strobe 6,000 cycles before the earliest job 0 finish of the
  middle phase, so that the commit waits nearly a whole slot.

Carrier 0 carries the faulting traffic. It hands over a stream of 69-subband
jobs of the all-fallback families, each behind an out-of-window descriptor,
and keeps one job queued behind the one running, so that it stays
backlogged on the exact path while carriers 1 to C-1 compute. Every stream
job overruns. A job that is aborted at its deadline computes nothing more,
and the job behind it starts only once the aborted one has drained (every
subband gone, every write answered), so carrier 0 has no exact subband to
offer from each deadline until the next job's first subband reaches chol.
A job that finished before its deadline would leave carrier 0 idle until
then. The stream therefore plans each deadline so that the job is aborted
with 3 of its exact subbands still short of chol:

* The next job is handed over 4,000 cycles before the deadline of the job
  running, and must be taken before that deadline.
* Its deadline is where carrier 0 will have made its exact subbands less 3
  chol admissions. The plan runs the chol admission rate seen so far over
  the exact subbands that carriers 1 to C-1 still have to admit, by their
  shares, with carrier 0 at the weight that chol last served it with while
  every other carrier took admissions. It adds the lead measured from a
  deadline to the first admission of the job behind it.
* A job cannot finish in less than half the time that its exact subbands
  take at the full chol rate, and its deadline is kept at or before the
  first strobe after that point, one lead ahead of the strobe where that
  leaves room. A job that runs ahead of its plan, as it does once the other
  carriers stop computing, then cannot commit.

The stream starts with a warm-up job on carrier 0 alone, which sets the
first rate and lead. Its deadline is 2,000 cycles before the hand-over of
carriers 1 to C-1. The stream pauses while every one of them has finished
and waits for its strobe, starts again 5,000 cycles before that strobe, and
ends once each has finished its last job. Each job of the stream is checked
as an overrun: stale with cause deadline, one record per subband (the
model's result or stale), ERROR.deadline, STATUS.stale, IRQ_STATUS stale and
``bank_sel_o`` unchanged. A job that had finished when its deadline came
(its flip cancelled) is checked the same way, with the model's result in
every record. The test fails when a span from a descriptor of carriers 1 to
C-1 to its finish lies outside a burst of the stream, when a job of the
stream was not taken before the deadline of the job ahead of it, or when the
flags of one job were cleared after the deadline of the next. After the
stream carrier 0 runs a job that commits at the next strobe, and then one
more overrun, which is also checked against the held weights of that job.

Each phase counts the chol admissions of every carrier over the cycles in
which carriers 1 to C-1 computed, from each descriptor to its finish, and
fails unless carrier 0 took at least its exact share of them less one
subband (40/100 in the large build, 40/60 in the small). Below that,
carriers 1 to C-1 did not compute at the load of the isolation
configuration, and their finish would not be the figure the requirement
asks for. The count from each job's first chol admission to its last is
logged as well, with each stream job's plan and outcome.

The middle and worst phases run one job per carrier. Carrier 0 commits only
after the other carriers have finished, so the worst phase repeats the
middle phase's stimulus and seed up to their finishes, except where a
strobe cuts a stream job short. Its strobes are placed from a finish that
the middle phase observed at the ports, and the worst phase fails unless
some job 0 finish came at most 20,000 cycles after a strobe. Each phase
logs its finishes, its commits and the largest of each per carrier so far.

A carrier's second job is handed over once its first has ended, because a
job queued behind one that waits for its strobe starts only at that flip.
Queued descriptors are still exercised by carrier 0's stream and by
``test_jobs``. ``test_refresh`` starts its slots with the first descriptor
and logs the cycles from there to the last write response and to the last
commit.

The table gives, for each phase, the largest finish and commit over
carriers 1 to C-1, in cycles after the job's descriptor, and carrier 0's
chol admissions while they computed, against the floor of the check (its
exact share of all admissions there, less one subband). The small run is
on this tree, and the large runs are on the tree recorded in e74c234 and
0487f6f, before this tree's abort rules. The large run had not finished
its worst phase when these notes were written (Run times).

================================= =========== ========= ======= ===================
Run                               Phase       Finish    Commit  Carrier 0 (floor)
================================= =========== ========= ======= ===================
``make top-test_isolation-small`` slot start  36,867    200,001 173 of 311 (206.3)
``make top-test_isolation-small`` middle      36,867    130,868 88 of 157 (103.7)
``make top-test_isolation-small`` worst       36,867    230,868 88 of 157 (103.7)
``make top-test_isolation-large`` slot start  179,586   200,001 269 of 683 (272.2)
``make top-test_isolation-large`` middle      179,695   271,887 135 of 342 (135.8)
================================= =========== ========= ======= ===================

Every job of carriers 1 to C-1 finished within the slot and committed
within 1 ms in these phases. The largest finish in the large build was
carrier 2's, 20,305 cycles inside the slot. The large middle phase fell
short of carrier 0's share by 0.8 admissions. The small refresh run gave
30,032 and 200,001 cycles (``make top-test_refresh-small`` in the
``.ci/run`` of 6d23a6f).

Every phase of the small run fails the share check, and the module is
listed in ``dv/known_failures.txt``. Carrier 0 took 55.6%, 56.1% and
56.1% of the admissions against 40 of 60. In the small build each carrier's four
contexts, not chol, set its pace. The share monitor saw carrier 0
backlogged on the exact path in 321 separate spells in the slot-start
phase and through none of its windows of 32 admissions, although a stream
job was running throughout. No stimulus of carrier 0 reaches its share of
chol there while carrier 1 computes.

The large slot-start phase fails the share check too, by 3.2 admissions
(39.4%). There carrier 0 was backlogged through 520 windows of 32
admissions and kept at least its share less one subband in each of them
(smallest margin 0.6 subbands), so the admissions were lost at the stream's
aborts. From each deadline carrier 0 waits until the aborted job has
drained. The next job's first
subband then passes the Gram stage and dom. These leads were 1,060 to
3,193 cycles in the large build and 583 to 1,224 in the small, and
carrier 0's longest gap between two admissions while the other carriers
computed was 4,786 and 1,199 cycles. A 69-subband job lasts about 90,000
cycles at carrier 0's share in the large build, so each span of about
180,000 cycles holds at least one abort, and the phase had four. The stream
jobs after the warm-up were aborted with 3 to 5 of their 69 subbands
stale, apart from the two that a strobe cut short. In the small run they
made 54 to 63 of the 66 admissions planned, because carrier 0 fell short
of the weight it had been served with. No stream job in either build
finished before its deadline.

A run on the tree before the two-cycle admission update, with the stream
before its last change, fell short by two admissions in the same phase
(271 of 685 against 273.0). There the lead after an abort was taken from
the late chol admission of the aborted job, and the job after the strobe
was planned as if carriers 1 to 3 would stay finished. The stream now
ignores admissions within 100 cycles of a deadline when it measures the
lead, and a carrier that has another job to hand over enters the plan at
its next strobe.

The share monitor holds carriers 1 to C-1 to the isolation window. In the
small run of the ``.ci/run`` of 6d23a6f carrier 1 was held in 144
exact-path windows in the slot-start phase and 78 in the middle phase,
against the least of 8 that the test asks for, with a smallest margin of
2.7 subbands in the slot-start phase and 3.7 in the others. In the large
phase carriers 1 to 3 were held in 594 to 604 windows each, with a
smallest margin of 0.8 subbands.

Share windows
~~~~~~~~~~~~~

The deficit rule of the interface specification (Scheduling) is checked at
the top level through a probe, ``dv/tests/bzf_share_monitor.py``. It and the
series probe below are the only parts of the testbench that read signals
inside ``bzf_top``. This one reads the array's issue and grant signals and
the hand-offs between the fetch, Gram, path decision, series, exact path and
product stages. Every issue cycle is given to the carrier of the subband
that holds the pass, and every admission to the Gram stage and to the exact
path is logged with the carriers that were backlogged since the previous
one and the shares in force.

The rule is held per carrier. ``dv/model/sharing.py`` takes every window of
32 consecutive admissions, and a carrier with a nonzero share s is held in
it when it was backlogged in every cycle from the first admission to the
last and no share changed in between. Carriers 1 to C-1 must receive at
least s/S of the issue cycles between the two admissions (of the subbands,
for the exact path), where S is the sum of the nonzero shares of all
carriers, less one subband: 584 issue cycles in the large build, 296 in the
small and one subband on the exact path. Carrier 0, which carries the
faulting traffic of the isolation run, is measured and logged, not held.
The other carriers are free in that window. The test writes that change a
share are bracketed for the monitor, so no window is held across one. The
margins with the backlog taken only at the admissions are logged and not
held.

On the array a held carrier's floor is lowered by the product passes of its
own singular subbands that were charged by the window's last admission and
handed to the product stage as zero after its first, one pass (256 issue
cycles large, 128 small) for each, and at most one for each of its four
contexts. The hand-off is at or after the return, so this allowance can be
a little larger than the rule's for singular subbands but never more than
four passes. It does not cover the product passes of the carrier's own
subbands that wait in chol on the exact path, which the rule also allows.
The series jobs of ``test_isolation_windows`` and ``test_shares`` have no
singular or exact subbands.

This check is stricter than the isolation window of the specification,
which allows the product passes of all four contexts (1,024 issue cycles
large, 512 small) whether they are owed or not. The monitor also logs every
carrier's smallest margin over the specification's window. Where no pass is
owed, as in the series jobs of ``test_isolation_windows``, the stricter
check is the requirements' window of the share less one subband, and the
README gives its margin with the specification's beside it.

``test_isolation_windows`` fails unless every carrier is held in some array
window, ``test_shares`` unless carriers 1 to C-1 are held in at least 8
array windows each, and ``test_isolation`` unless they are held in at least
8 exact-path windows each. In ``test_isolation`` nearly every subband takes
the exact path, so no array window qualifies there, and the array figure
comes from the series jobs of ``test_isolation_windows``.

``test_toggled_shares`` writes a new share for carrier 0 every 100 cycles,
so no window has its shares unchanged. There the testbench holds each
carrier to the smallest s/S of the settings in force over the window, less
one subband, a rule of its own that the specification does not state.

The table below gives the windows held and the smallest margin of each
carrier over its floor on the RTL before the admission rebuild. There a
write of the same value, even every 10 cycles, left the accounting alone,
and the admissions kept the order of the shares (two of carrier 0's to one
of each other carrier's), while a write that changed a share restarted the
accounting. The table was not made again on the rebuilt admission, whose
smallest margins are given with the README's measured results.

====================================== ========== ==================== ===========================
Run and test                           Resource   Windows held         Smallest margin (cycles)
                                                  per carrier          per carrier
====================================== ========== ==================== ===========================
top-test_isolation_windows-large       array      135, 136, 135, 132   299, 147, 336, 429 of 584
top-test_isolation_windows-small       array      69, 67               120, 144 of 296
top-test_isolation-large               array      none
top-test_isolation-large               exact path 494, 586, 595, 598   0.6, 0.8, 0.8, 0.8 of 1
top-test_isolation-small               both       none
top-test_shares-large same every 10    array      50, 45, 43, 45       285, 493, 454, 416 of 584
top-test_shares-large same every 100   array      50, 44, 42, 44       299, 284, 415, 429 of 584
top-test_shares-large stepped          array      15, 14, 14, 13       36, 480, 167, 493 of 584
top-test_shares-large toggled          array      -, 59, 60, 57        -, -1,606, -1,619, -1,606
top-test_shares-small same every 10    array      40, 36               152, 165 of 296
top-test_shares-small same every 100   array      41, 37               109, 176 of 296
top-test_shares-small stepped          array      6, 15                35, 333 of 296
top-test_shares-small toggled          array      -, 45                -, -865
====================================== ========== ==================== ===========================

A margin is what a carrier received above its floor, given against the size
of one subband. In the toggled runs carrier 0 never stays backlogged
through 32 admissions, so it is not held. Before the rebuild those runs
failed, because each write restarted the accounting, so carrier 0 took four
admissions of every five and the other carriers fell short in most of their
windows. On the rebuilt admission a share write restarts nothing, the
toggled runs pass, and ``dv/known_failures.txt`` no longer lists them. The
same-value and stepped runs pass on both.

The isolation window was measured in the runs below, on the tree recorded
in 4082ed6, with one to three other runs of ours beside each at a load
average of 15 to 23. A
margin is the smallest over the carrier's windows, over the isolation
window and, in parentheses, over the stricter check above.

================================================ ========== ========== ================ ================
Run and test                                     Resource   Carrier    Windows held     Smallest margin
================================================ ========== ========== ================ ================
top-test_isolation_windows-large array_windows   array      1          136              1,270 (246) cycles
top-test_isolation_windows-large array_windows   array      2          135              1,360 (336) cycles
top-test_isolation_windows-large array_windows   array      3          132              1,440 (416) cycles
top-test_isolation_windows-small array_windows   array      1          67               656 (144) cycles
top-test_isolation_windows-small held_at_flip    array      1          43               677 (165) cycles
top-test_isolation-small                         exact path 1          155              2.7 subbands
top-test_shares-small same every 10              array      1          36               677 (165) cycles
top-test_shares-small same every 100             array      1          37               688 (176) cycles
top-test_shares-small stepped                    array      1          15               845 (333) cycles
================================================ ========== ========== ================ ================

Carrier 0 is logged only. Over the isolation window its smallest margins
were 1,323 issue cycles in 135 windows in the large array run, and 632,
542, 664, 621 and 547 in 69, 41, 40, 41 and 6 windows in the small array
rows, in order. On the exact path of
``top-test_isolation-small`` it was never backlogged through a whole window,
and with the backlog taken at admissions it fell short by up to 3.7
subbands in 71 windows. The large run is ``make
top-test_isolation_windows-large COCOTB_TEST_FILTER=test_array_windows``
(908 s). The large ``test_held_at_flip``, ``top-test_isolation-large`` and
``top-test_shares-large`` were not run on this tree, so the large build's
exact-path isolation window is not measured here.

The general window of the specification, for any shares, is checked in
``unit-admit`` rather than at the top level. ``test_general_window_model``
runs the Python reference of the rule with a model of the work in flight
over 160 random settings (two to four carriers, shares from 1 to 255, Gram,
step and product passes of 1 to 128 cycles, 2 to 16 contexts, singular
subbands, chol times of 1 to 600 cycles) with fixed seeds. The checked
carrier is backlogged throughout or joins right after another carrier's
admission, and the others leave at random or after their own admissions and
come back at an admission or a few cycles later. The four
``test_general_window_four_*`` tests do the same on the four-carrier harness
with random shares, with every cycle compared with the reference, and the
replayed joiner cases are held to the same floors. The exact-path case
``test_window_joiner_exact`` meets its floor with no margin.

The reference models the unit cycle by cycle with the two-cycle update of
the architecture notes (One update). The first cycle after reset is a
select cycle, a term reaches the levels four or five cycles after its input
cycle by the phase, and the kept bits load with the levels. A carrier
counts as backlogged in an update only when it was backlogged in both
folded input cycles, and a carrier with a share is offered to the pick only
after six kept input cycles, never in the cycle of a charge or the four
after it. ``test_gaps_around_folds_array`` and
``test_gaps_around_folds_exact`` take the carrier with the most credit out
of the backlog for one to three cycles and bring it back in either input
cycle of a fold. Besides the comparison with the reference, they check
every offered pick against the backlog of the six cycles before it, and
that no charge of a carrier with a share lands on a carrier that was not
kept.

The replayed cases were written again for the two-cycle update as
``dv/tests/cases/admit_window_*_folded.csv``, because the old traces charge
in cycles in which no pick is offered now. They were found by a probe of
the reference at the proof sizes that is not part of the project, so their
figures have no make target. The old files stay for the formal notes and
are no longer replayed. Under the two-cycle update the three-carrier cases
charge where no pick is offered as well, so they no longer show their
counterexamples.

On the exact path a subband counts in Q from its admission to chol until
its gain has reached the picks, which takes five or six cycles after chol
finishes it by the phase of the update, and the checks count six. Without
those cycles, 4 of 1,650 exact-path runs of a scratch sweep fell short by
up to 0.3 subband. No proof covers the general window. Its lower end is
argued from the pick rule, and its upper end rests on these runs.

We also ran the cycle model in scratch runs that are not make targets: the
generator of ``test_general_window_model`` over 4,500 more settings, 400
settings in which the other carriers leave for single cycles, and 300 runs
at the isolation configuration's shares with the build's costs (40/20/20/20
with 16 contexts, 40/20 with 8, carrier 0 leaving at random or after its
own admissions). No window fell short, and the smallest margins were:

========================================== ============== ==============
Window                                     Array          Exact path
========================================== ============== ==============
general, random settings                   0.46 subband   0.71 subband
general, single-cycle gaps of the others   0.82 subband   1.1 subbands
general, isolation shares                  1.33 subbands  1.6 subbands
isolation, w x T - C - 4 x P and 32w - 1   1.89 subbands  0.33 subband
isolation, own product passes owed         0.16 subband   0.33 subband
========================================== ============== ==============

Return from an own abort
~~~~~~~~~~~~~~~~~~~~~~~~

The share monitor takes an aborted job out of the backlog when the test
reports the abort (``drop``). Subbands that were in fetch, Gram or dom at
the abort still report their fill and their path decision afterwards, and
the monitor used to count them, so one late path decision kept the carrier
backlogged on the exact path until its next job's admissions used the count
up. A dropped job now stays out of the backlog until its job slot takes a
new job.

That fault made the shortfall of carrier 0 that ``top-test_isolation-small``
logged in ``test_isolation_slot_start``: 15 of 31 exact-path admissions in
cycles 205,433 to 212,499 (16 of the window's 32, since the monitor counts
from the first admission to the one before the last), against a general
window of 30 x 40/60 - 2 = 18 with Q = 3. Carrier 0's job was aborted at
its deadline, the admission unit saw it leave the backlog in cycle 205,126,
and a subband of that job reached its path decision in cycle 205,147, after
the drop. Carrier 0 was then out of the backlog until its next job's first
decision in cycle 205,801, and five more times within the window for 66 to
312 cycles each, when its last decided subband had gone to chol, so no
window of the rule holds it there. We found this with a scratch test
module, not part of the testbench, that ran the same phase for its first
213,000 cycles and logged the exact-path admission unit's backlog, gain and
charge inputs and pick beside the monitor's counts, chol's hand-offs and
every path decision. Fed with those inputs, the reference of
``dv/unit/admit/admit_ref.py`` (one-cycle update) made the unit's pick in
every cycle. With the unit's own backlog, carrier 0 is held
in no window of those cycles and carrier 1 in 11, each at least 5 subbands
above its general window. With the corrected monitor, a second such run
showed the monitor's exact-path backlog equal to the unit's in every cycle
but for register lags of one and three cycles and the test's drop, which
polls every 16 cycles and came 11 cycles late once.
``make top-test_isolation-small`` passes with either monitor (3 passed,
1,451 s before the fix and 1,272 s after it). Before the fix carrier 0 was
held in 25 exact-path windows of the slot-start phase, 12 of them short,
and in 10 of each later phase. After it carrier 0 is held in none, and
carrier 1 in 11 of each phase, as before.

The rule keeps the general window for a carrier that comes back from its
own abort, as the specification now states (Scheduling). In a scratch
model of the exact path around the reference, with two chol slots, the
picked subband waiting for a free slot, random chol times, arrivals and
aborts, and two or four carriers at several share settings, no window of
the aborting carrier that began within 3,000 cycles of its abort fell short,
with admissions counted at the pick or at chol's hand-off (23,482 windows
in all, smallest margin 1.1 subbands). With the reference of the two-cycle
update in place of this tree's, the same runs held 23,484 such windows,
none short, with the same smallest margin. This model is not part of the
testbench.

``unit-admit`` replays the situation at the proof sizes
(``test_window_own_abort_exact``, case
``dv/tests/cases/admit_window_own_abort_exact.csv``, exact-path budget,
shares 2 and 1). Carrier 0 leaves the backlog four times with a subband of
its own in chol, as its abort leaves it, and comes back: held in debt and
back before that subband finishes, held and cleared after it, held and
cleared by the other carrier's admissions, and cleared at once with
credit. The unit matches the reference in every cycle, every window of
both carriers is held to the general window (210 windows, smallest margin
1 subband), and a window of carrier 0 opens at each return. Every charge of
the case lies at least 8 cycles after any other event and every two events
at least 3 cycles apart, so that the timing of the update does not change
its picks. Run through the reference of the two-cycle update in Python, the
case gives the same 200 picks. It has not been replayed on the RTL of that
update.

``test_abort_window`` holds carrier 1 to the general exact-path window at
the isolation shares while the other carriers each run one long job of
full-rank subbands. ``test_own_deadline_abort`` lets carrier 1's job
overrun its deadline with its next job queued, and
``test_disable_and_enable`` disables carrier 1 in the middle of a job and
enables it again with a new one. Each checks the aborted and the later
jobs, holds carrier 1 in every window in which it stays backlogged, with
Q counted from chol's hand-offs at the window's last admission, and fails
unless a window opens at its first admission after the return.

In the large build both tests pass (``make top-test_abort_window-large``,
358 s). After the deadline abort carrier 1 was back at the admission of
cycle 8,727, and the window that opens there gave it 6 of 32 admissions
against 30 x 20/100 - 2 = 4 with Q = 3. After the disable it was back at
cycle 11,476 with 6 of 32 against 4 again. It was held in 7 and 6 windows,
none with less than 2 subbands of margin. In the small build both tests
fail (``make top-test_abort_window-small``, 81 s, listed in
``dv/known_failures.txt``). Carrier 1 comes back for one admission and
leaves the backlog again, and it stays backlogged through no window of 32
exact-path admissions in either test. With two carriers, each carrier's
four contexts rather than chol set the pace there, so the situation is held
only at the proof sizes and in the large build. Both builds ran on the RTL
of the one-cycle update.

Series accuracy
~~~~~~~~~~~~~~~

The series figure of the interface specification (Series path and
Verification figures) is measured in ``test_series_accuracy`` in two places:
on the series inverse where ``bzf_neu`` writes it into the context, and on
the weights at the ports. The first is read by a second probe,
``dv/tests/bzf_series_probe.py``, on the ports of the ``u_neu`` instance
inside ``bzf_top``. It takes every granted X column write and closes the
subband at the unit's done pulse. Each column is written as 18-bit
mantissas, and its block exponent stays inside the unit, because the layer
normalization absorbs it. The probe undoes the row shifts of the
equilibration and scales each column by the power of two nearest its
least-squares fit to the float64 inverse of A. Only a power of two is
fitted, so an error in the scale of a column counts in full up to a factor
of about 1.4, beyond which it would be taken for another exponent.

The environment starts this probe in every top-level test, so the
scoreboard holds the series subbands of every test that checks weights to
the hard limit and checks their weights bit for bit (both below). A netlist
without the unit's ports, as in the gate-level runs, has no probe, and the
scoreboard logs its series subbands there as not checked at the series unit.
The probe wakes at every clock edge. Run side by side on the loaded machine,
``make top-test_carrier-small`` took 36 s of processor time with the probe
and the checks below, against 31 s on the tree before them.

The figure of a subband at the series unit is
||X_hw - A^-1||_inf / ||A^-1||_inf, with A^-1 the float64 inverse of the
integer A = G + sig I that the model forms, against r^(N+1)/(1-r) + 2^-11
with the model's exact r. This is the requirement, and the series unit is
where we hold it. The figure at the ports is the specification's, with X
recovered from W through (H0 H0^H)^-1, and it is held to the same figure
plus the subband's output rounding term (Output rounding at the ports,
below). Note that where r is small the 18-bit rounding of A' alone puts the
float64 series on A' up to 2.4e-4 from A^-1 in the large build's run
(1.2e-4 in the small build's), about half of the 2^-11 budget.

The run is eight jobs of 63 subbands on two carriers, 504 series subbands,
with T1, T2 and T3 at 0.25, 0.5 and 0.75:

* sigma^2 zero (126 subbands): users on separated beams, placed in each r
  band by their scattered part, one job of them with a user 26 dB weaker.
  The four channel families of the requirements give r above 1 with sigma^2
  zero and take the exact path, so they reach the series path only with
  sigma^2 set.
* sigma^2 set, six values (378 subbands): Rayleigh, correlated, line of
  sight, rank deficient, separated beams and Rayleigh with a weak user, each
  scaled so that sigma^2 places r in its band.
* r bands in turn: 0.0005 to 0.01 (sigma^2 dominates), 0.02 to 0.22 (two
  terms), 0.27 to 0.48 (three terms) and 0.52 to 0.72 (four terms).

Series subbands whose H0 H0^H has a condition number above 10^6, which are
the rank-deficient ones here, are left out of the figure at the ports, a
wider set than the singular subbands that the specification leaves out,
because the recovery through (H0 H0^H)^-1 bounds nothing on them. They are
held at the series unit, to the hard limit, bit for bit to the product of
the probed inverse and to the layer power. The test fails when either
share is under 99%, and when the run misses a family with sigma^2 set,
sigma^2 zero, or a term count with sigma^2 zero or set. It logs every miss with its r, N, error
and bound, and the subband with the largest error against its bound.

The figures of the run, from ``make top-test_series_accuracy-<build>``.
At the ports each subband is held to its own bound with the output rounding
term, and the largest ratio is the worst single subband's error over its
bound, at the series unit and at the ports:

================================ ========== ================== ================== ============== ==================
Run                              Subbands   Series unit        Ports              Largest ratio  Rounding term
================================ ========== ================== ================== ============== ==================
top-test_series_accuracy-small   504        504 of 504, 100%   441 of 441, 100%   0.25, 0.24     5.8e-4 to 3.0e-3
top-test_series_accuracy-large   504        504 of 504, 100%   441 of 441, 100%   0.51, 0.11     1.8e-3 to 7.2e-3
================================ ========== ================== ================== ============== ==================

The worst subband at the series unit was 1.24e-4 against 4.88e-4 in the
small build (r 0.00064, two terms) and 2.56e-4 against 5.02e-4 in the large
build (r 0.024, two terms). The model's own weights, rounded to the output
format, meet the rule at the ports on all 441 subbands of both runs.

The test also logs, and does not hold, the weights at the ports against the
series figure alone. The small build meets it on all 441 subbands. The large
build meets it on 433 of 441 (98.19%), and the eight misses are all line of
sight with sigma^2 dominating and two terms, at 4.93e-4 to 6.95e-4 against 4.88e-4 to
5.02e-4, where the rounding term is 5.8e-3 to 7.2e-3. These are the eight
misses for which the large run was listed as failing before the term was
added. The model's own rounded weights miss the plain figure on every one
of them too (5.02e-4 to 6.66e-4 in the earlier run of the same target, on
the same stimulus), because that figure has no term for the output
rounding.

The small build's run takes 7 to 8.5 minutes of wall time on the loaded
machine (4 minutes of processor time), and the large build's run 26 to 39
minutes (24 minutes of processor time), so the large one belongs with the
long release runs.

Hard limit at the series unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 99% figure lets 1% of the series subbands miss by any amount, so a
fault that strikes well under 1% of them passes it. Every series subband is
therefore also held, column by column, to a hard limit that follows from
the format of the series path. A column over its limit fails the test that
saw it, and the error names the subband, the column, its error and limit, r
and N. The limit is computed by ``series_limits`` in ``dv/model/numerics.py``
from the subband's own A, A' and shifts, never from a result. It applies
wherever a series subband is checked at the series unit: the series
accuracy run and its directed cases, the soak, and the scoreboard of every
other top-level test.

The figure of column k is ||x_k - A^-1 e_k|| / ||A^-1 e_k||, where x_k is
the column as the probe reads it and the norm of a vector is its largest
modulus. It is taken per column because each column has its own block
exponent.

We work on the scale of A. Let Ã = S^-1 A' S^-1 be the 18-bit A' taken back
to that scale, with diagonal D and off-diagonal part E, and B = D^-1 E. The
specification's r is the largest row sum of ``|Re| + |Im|`` of B, so
||B||_inf <= r. The exact step x_j = D^-1 e_k - B x_(j-1) has the fixed
point x~ = Ã^-1 e_k. The unit's steps carry a step error d_j each (d_0 on
X_0 = D^-1), and unrolling them gives::

    x_N - x~ = (-B)^(N+1) x~ + sum over j = 0..N of (-B)^(N-j) d_j

    ||x_N - A^-1 e_k|| <= r^(N+1)/(1-r) ||x~|| + ||x~ - A^-1 e_k||
                          + sum over j = 0..N of r^(N-j) ||d_j||

The step error has two parts:

* D^-1 is an 18-bit mantissa. We allow it one LSB of the smallest mantissa,
  2^-17 relative, which adds at most 2^-17 of each entry of the step. The
  interface specification gives no accuracy for D^-1, and the architecture
  notes give 2^-17.99 for the reciprocal unit.
* Each part of step j >= 1 is the nearest mantissa in its column block, so a
  complex entry is within LSB / sqrt(2). The largest part of a column is at
  least 2^16 - 2^5, so the LSB is at most that part over 2^16 - 2^5. On the
  scale of A entry i of column k carries 2^-(t_i + t_k) of this error, at
  most ``max_l 2^(t_l - t_min) |x_lk|`` over sqrt(2) (2^16 - 2^5).

The limit evaluates the step terms on the float64 steps of the series on A',
to first order, and doubles them for the higher-order terms, as the
specification does for the exact path. The term ||x~ - A^-1 e_k|| is the
effect of rounding A to A', computed in float64. The truncation term is the
specification's bound, so the limit lies above r^(N+1)/(1-r) on every
column by the rounding of A' and of the steps. Where sigma^2 dominates the
limit is 4.2e-5 to 5.8e-5 on the channels of ``make model-check``, below
2^-11, because a column norm takes the largest entry where the matrix figure
sums a row of K entries.

``make model-check`` holds the series in the stated format (D^-1 rounded to
18 bits, every step rounded to 18-bit column blocks) to the limit on 48
series subbands of each build (four channel families, three sigma^2 values,
every r band), at no more than 0.37 of it. It also shows that a column
whose last step takes an exponent one too high, so that its largest part
saturates, exceeds its limit in the sigma^2, two-term and three-term bands.
With a temporary edit of the scoreboard (not committed) that doubled column
0 of every probed X' and saturated its largest part, every test of
``make top-test_carrier-small`` failed, and the errors named the subband,
the column, the carrier and the job. A second edit that added one LSB to
a single part failed every test through the product check alone.

The runs below hold every column of every series subband to its limit. A
ratio is a column's error over its limit, and the worst of the run is
given:

================================ ========== ===================== ==========================================
Run                              Subbands   Within the hard limit Worst column over its limit
================================ ========== ===================== ==========================================
top-test_series_accuracy-small   504        504 of 504            0.533 (subband 56 column 0, r 0.0087, N 2)
top-test_series_accuracy-large   504        504 of 504            0.653 (subband 8 column 4, r 0.0061, N 2)
same, the three directed cases   3          3 of 3                0.338, 0.255, 0.270
top-test_soak-small              70         70 of 70              0.388
top-test_soak-large              43         43 of 43              0.401
================================ ========== ===================== ==========================================

Every other small-build top-level run with series subbands (carrier,
errors, exact, intake, isolation_windows, jobs, random_init, refresh,
shares, stalls, thresholds, throughput, traffic) stays under 0.37 of the
limit, and so do the large build's carrier, throughput and accuracy runs.

The limit is weak where r is large. For four terms with r from 0.52 to 0.72
the truncation bound alone is 0.1 to 0.6, while a single saturated part
moves its column by 0.1 to 0.3 of its norm, so the model-check's emulated
fault stays under the limit on those subbands. A part that saturates just
above 2^17 - 1 moves its column by little in any band. Such a fault is
caught only where it strikes a subband of lower r and moves its column by
more than the limit.

Output rounding at the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The weights carry one rounding that the series inverse does not, to 16-bit
mantissas under the output exponent, and the recovery of X from W passes it
on. Every check of series weights at the ports (the series accuracy run and
its directed cases, the soak and the scoreboard) therefore adds a term rho
per subband to r^(N+1)/(1-r) + 2^-11. It is computed from the output format
and the subband's own H0, A and target power, never from a result, by
``output_rounding_bound`` in ``dv/model/numerics.py``.

With q = 2^(e_out - 15) the LSB of W, each part is rnd() of its value and so
within q/2 of it. A part at the saturation limit (±32767) is allowed q,
because a normalized entry can reach sqrt(P) <= 2^e_out = 2^15 q. The
recovery X_hw = R W with R = (H0 H0^H)^-1 H0 is linear, so a rounding error
Delta of W reaches X_hw as R Delta, and each entry is bounded by
``sum_m |R_im| d_mk``, with d_mk the bound on ``|Delta_mk|``
(q / sqrt(2) for two parts within q/2). A row of X sums K such entries, which gives::

    rho = || |R| d ||_inf / ||X_ref||_inf
        = K q ||R||_inf / (sqrt(2) ||X_ref||_inf)   (no saturated part)

with X_ref the float64 inverse of A scaled to the layer normalization, as in
the figure. By the triangle inequality, weights whose unrounded values meet
the series figure meet r^(N+1)/(1-r) + 2^-11 + rho at the ports.

The term is a worst case. It assumes that every part rounds the way that
adds up in one row of X, and such a pattern of half-LSB errors reaches at
least 2 sqrt(2) / pi (90%) of rho. ``make model-check`` checks that, holds
the model's own rounded weights to the rule over four channel families,
three sigma^2 values, every r band and three targets, and shows that an
error of 2 LSB per part in that pattern fails it. Real rounding errors are
not aligned, and come out far below rho, so the check at the ports is
loose. In the large build's series accuracy run rho is 1.8e-3 to 7.2e-3,
about four to fifteen times 2^-11, while the weights at the ports of its
two-term subbands are at most 7.0e-4 from X_ref. A fault in the product of
a few LSB that does not line up with the recovery would therefore pass
there. rho grows with the condition of H0 and with K, and it is largest
where P lies just above a power of four, because the weights then use only
half of the mantissa range. The W mantissas of series subbands are held bit
for bit at the top level (below) and in unit-prod.

Series subbands bit for bit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every series subband with result weights, the scoreboard forms the
weights from the X' that the probe read, with H from the test's own
stimulus, the shifts t_i of the model's equilibration, the build's lane
count and the job's TARGET. It compares every W mantissa with the bank in
memory, and the exponent block and the record with e_out. A mismatch names
the subband and the first four weights that differ, seen against expected.

``product_weights`` in ``dv/model/numerics.py`` follows the steps of the
product in the architecture notes (Product): the lane sums of conj(H) X'
with row i scaled by 2^(t_max - t_i), their rounding to 18 bits per
segment, the column power cut to an 18-bit mantissa, sqrt(P) as P times its
reciprocal square root, the column scale rounded to 18 bits, and the output
rounded and saturated to ±32767. ``reciprocal_sqrt`` follows the reciprocal
unit of the architecture notes.

The check covers the product only. Its expected values come from the probed
X', so a fault before the probe (Gram, equilibration, path choice or the
series unit) moves both sides alike. Such a fault is caught by the series
checks at the series unit (the 99% figure and the hard limit), not by this
one. The check does cover the context that holds X' between the two units,
the product, the writer and the bank.

The interface specification gives the normalization as an exact scaling to
P followed by one rounding to the output format. It does not state the
intermediate roundings of the product (lane sums, column power, sqrt(P),
the reciprocal square root and the column scale), so it cannot reproduce a
bit, and the rule here is taken from the architecture notes. The model had
no implementation of these rules before. The notes leave two points open,
which we read as the unit tests' models do:

* Each Newton step of the reciprocal unit truncates the correction c y d to
  the stated width and subtracts it, rather than truncating the difference.
* The segment exponent takes the bit length of -v - 1 for a negative lane
  sum v, as for a two's-complement value, which differs from the bit length
  of ``|v|`` only when ``|v|`` is a power of two.

``reciprocal_sqrt`` and ``product_weights`` were written anew from the notes.
``make model-check`` compares them with the unit tests' models
(``dv/unit/recip/recip_model.py`` and ``dv/unit/prod/prod_model.py``) on
every seventh mantissa and on random products of both builds, and they
agree bit for bit.

In each run below every weight of every series subband matched. The runs and
their series subbands checked bit for bit, with the wall time of each run
on the shared machine (load average 15 to 23 on its 8 cores):

=================================== ================= ==========
Run                                 Series subbands   Wall time
=================================== ================= ==========
top-test_series_accuracy-large      504 and 3 cases   1,897 s
top-test_series_accuracy-small      504               314 s
top-test_isolation_windows-small    209               199 s
top-test_shares-small               336               356 s
top-test_carrier-small              74                67 s
top-test_soak-small                 70                212 s
top-test_errors-small               31                152 s
top-test_stalls-small               24                50 s
top-test_throughput-small           16                22 s
top-test_traffic-small              10                29 s
top-test_jobs-small                 9                 16 s
top-test_intake-small               8                 26 s
top-test_thresholds-small           7                 20 s
top-test_accuracy-small             3                 19 s
top-test_random_init-small          2                 11 s
top-test_exact-small                1                 23 s
top-test_refresh-small              1                 131 s
top-test_carrier-large              76                200 s
top-test_soak-large                 43                287 s
top-test_throughput-large           16                100 s
top-test_accuracy-large             2                 114 s
=================================== ================= ==========

The large build's other top-level modules and the gate-level runs were not
run with these checks.

Directed series cases
~~~~~~~~~~~~~~~~~~~~~

The soak holds its series subbands at the series unit as well, and writes a
subband that misses either figure to a case file when ``SERIES_CASE_DIR``
names a folder. With ``SOAK_SEED=3`` and ``SOAK_SEED=4`` of
``make top-test_soak-large``, four subbands missed the plain series figure
at the ports, before the output rounding term was added, all of them with
sigma^2 dominating and two terms. Every one meets the figure at the series
unit:

=============================================== ======= ======= ======= ========= =========
Soak subband                                    r       Ports   Model   Unit      Bound
=============================================== ======= ======= ======= ========= =========
seed 3, mixed_traffic, carrier 0 job 5 sub 0    0.00064 6.72e-4 6.51e-4 1.12e-4   4.88e-4
seed 3, mixed_traffic, carrier 0 job 5 sub 1    0.00064 8.44e-4 8.81e-4 1.05e-4   4.88e-4
seed 4, clean_deadlines, carrier 0 job 4 sub 3  0.0097  5.08e-4 4.76e-4 1.55e-4   4.89e-4
seed 4, clean_deadlines, carrier 3 job 6 sub 3  0.0088  5.41e-4 4.58e-4 1.45e-4   4.89e-4
=============================================== ======= ======= ======= ========= =========

Model is the figure of the model's own weights rounded to the output format,
and Unit the figure at the series unit. On the first two the model misses the
plain figure as well, because it has no term for the output rounding that
the recovery amplifies. The last two are the design's own misses, and each runs
as a directed case, ``dv/tests/cases/series_large_soak4_a.json`` and
``series_large_soak4_b.json`` (``test_series_large_soak4_a`` and ``_b`` of
``make top-test_series_accuracy-large``). Subband 32 of job 0xa04 of the
large run is the third case, ``series_large_run_a.json``. A case file holds the subband's H
mantissas and exponent, sigma^2, the thresholds, the target and the figures
of the run it came from. The test runs the subband alone, so the probe also
reads the X' operands of every array pass (X'_j for step j + 1, broadcast
over the K lanes of each column), and logs the float64 inverse, the series
in 18-bit column blocks, the unit's steps and both figures. A case fails
when the series unit misses the series figure or the ports miss it with the
subband's output rounding term, and a case of the other build is not run.
The first table below is from the RTL before the series exponent change,
with the ports against the plain figure.

========================================== ==================== ====================== ==================
Quantity                                   soak4_a              soak4_b                run_a
========================================== ==================== ====================== ==================
sigma^2, target                            (36662, -1), (1, 0)  (4298, 2), (60206, -6) (4661, 9), (1, 0)
r, N                                       0.00973, 2           0.00883, 2             0.00193, 2
bound                                      4.89e-4              4.89e-4                4.88e-4
float64 series on A', from A^-1            9.3e-5               1.02e-4                1.77e-4
series in 18-bit column blocks             1.08e-4              1.20e-4                1.75e-4
series unit                                1.55e-4              1.45e-4                2.33e-4
largest mantissa part of each X' column    58,352 to 58,394     62,205 to 62,242       57,539 to 57,547
X'_1 alone against its float64 step        1.15e-4 (5.9e-5)     1.06e-4 (5.5e-5)       1.25e-4 (2.7e-5)
X'_2 alone against its float64 step        1.17e-4 (6.2e-5)     1.03e-4 (5.7e-5)       1.25e-4 (2.6e-5)
ports, design                              5.08e-4              5.41e-4                5.75e-4
ports, the unit's X' normalized, rounded   5.02e-4              5.28e-4                5.35e-4
ports, 18-bit series normalized, rounded   4.46e-4              4.65e-4                4.56e-4
ports, the model's rounded weights         4.76e-4              4.58e-4                4.15e-4
========================================== ==================== ====================== ==================

The figure in parentheses is what rounding that step to the 18-bit format
costs. The design and the model first part at the first series step. Each
of the unit's steps is the nearest rounding of the step from its own
previous X' (from D^-1 for X'_1) in at least 508 of the 512 parts, and no
part is more than one LSB off, but the largest part of every column lies
between 2^15 and 2^16, one bit short of the 18-bit mantissa, so every step
rounds at twice the step of the stated format. The product is not where
they part. Every W part lies within 0.53 LSB of the normalized H0^H X of the unit's own
X', and those weights rounded by the model miss as well, while the weights
of the series in the full 18-bit format meet the figure in all three cases.

The series unit now chooses each X' column's exponent from the leading bits
of V against a limit per row (architecture notes, Series unit), so every
column peaks between 2^16 and 2^17 and the unit's steps give the figure of
the series in 18-bit column blocks. The three cases, from the last run of
``make top-test_series_accuracy-large``:

========================================== ============== ============== ==============
Quantity                                   soak4_a        soak4_b        run_a
========================================== ============== ============== ==============
series unit                                1.08e-4        1.20e-4        1.75e-4
series figure                              4.89e-4        4.89e-4        4.88e-4
ports, design                              4.34e-4        5.18e-4        4.10e-4
ports, the model's rounded weights         4.76e-4        4.58e-4        4.15e-4
bound at the ports, with output rounding   6.35e-3        7.50e-3        6.62e-3
========================================== ============== ============== ==============

All three pass. ``soak4_b`` still misses the plain figure at the ports. Every
W part of it lies within 0.52 LSB of the normalized H0^H X of the unit's own
X', whose rounded weights meet the plain figure (4.65e-4), and the 24 parts
that round one LSB the other way take it over through the recovery by
(H0 H0^H)^-1. That is the output rounding the term covers, and the case
lies at 0.07 of its bound.

With the output rounding term every soak run passes, the default seed's
``test_reset_in_traffic`` included. The soak's series subbands at the
ports, and those of them that would miss the plain figure (not held):

==================================== ========= ================ ============ ===========
Run                                  Subbands  Rounding term    Worst ratio  Plain miss
==================================== ========= ================ ============ ===========
make top-test_soak-large             43        1.8e-3 to 6.9e-3 0.082        1
same, SOAK_SEED=3                    34        1.8e-3 to 1.2e-2 0.082        2
same, SOAK_SEED=4                    36        1.8e-3 to 7.0e-3 0.116        1
make top-test_soak-small             78        6.4e-4 to 2.3e-3 0.183        0
==================================== ========= ================ ============ ===========

Subbands counts every series subband of the run whose H0 H0^H has a
condition number up to 10^6. The plain miss of the default seed is the
subband that had failed ``test_reset_in_traffic``, carrier 1 job 0x5100000c subband 0 (r 0.0032),
now at 5.27e-4 against a bound of 6.92e-3, of which 6.43e-3 is the term.

Simulation speed
~~~~~~~~~~~~~~~~

The environment counts cycles from the simulation time, its bus monitors and
apply monitor wake on the edges of their own signals, the clock is driven by
the simulator interface rather than by a Python task, and waits of more than
two cycles sleep on a timer. The figures below are cycles of simulated time
per second of wall-clock time, measured on a shared machine, so they carry
its load.

========================================= =========== ==========
Run (test)                                 before      after
========================================= =========== ==========
top-test_errors-small (deadline_cases)     724         1,849
top-test_carrier-small (full_job)          244         413
top-test_carrier-large (full_job)          252         261
========================================= =========== ==========

The whole ``top-test_errors-small`` run took 92 s of processor time before
and 45 s after, with one test more. A profile of the busy large run
(``top-test_carrier-large``, full_job, sampled with perf) puts 85% of the
processor time in the simulator and 12% in Python, so the large build's
busy stretches are bound by the simulator, not by the testbench. A design
left idle simulates at about 4,600 cycles a second in the small build.

Run times
~~~~~~~~~

The large build's full-size runs of ``test_isolation``,
``test_isolation_windows``, ``test_refresh``, ``test_isolation_reject``,
``test_soak``, ``test_series_accuracy`` and ``test_shares`` take up to
45 minutes each on a shared machine, so they run in ``make test-release``
and not in ``make test``. Every release runs that target. It starts the
seven runs at once and ends with its own ``N passed, N failed`` line from
``scripts/collect_results.py``, which checks their lines in
``dv/known_failures.txt`` as ``make test`` checks its own. The small build's runs of the same modules stay in ``make test``.

Each module that can outrun the 900 s simulator time-out has its own
(``TOP_TIMEOUT_<module>`` in the Makefile), and the longest runs lead the
run lists. The wall times below are whole ``make top-<module>-<build>``
runs. Every one of these runs passed, except the isolation runs (Slot
timing, above), the large refresh run, which did not finish, and the large
``test_series_accuracy``, which then missed
its figure at the ports. With the output rounding term it passes, and that
run took 1,557 s with two runs at a time.

========================= ========= ========= ========== ===================
Module                    small     large     time-out   large build runs in
========================= ========= ========= ========== ===================
test_isolation            1,722 s   see below 5,400 s    make test-release
test_isolation_windows    65 s      2,539 s   3,600 s    make test-release
test_series_accuracy      432 s     2,324 s   5,400 s    make test-release
test_soak                           605 s     1,800 s    make test-release
test_refresh              170 s     > 1,800 s 3,600 s    make test-release
test_isolation_reject     119 s     218 s     2,400 s    make test-release
test_shares               482 s     2,528 s   5,400 s    make test-release
test_carrier              109 s     590 s     900 s      make test
test_errors               65 s      415 s     900 s      make test
test_accuracy             53 s      156 s     900 s      make test
test_intake               198 s     580 s     900 s      make test
test_read_abort           130 s     553 s     900 s      make test
test_abort_latency        92 s      290 s     900 s      make test
test_abort_probe          120 s     236 s     900 s      make test
========================= ========= ========= ========== ===================

The large build's times of the last four rows are from this tree's
``.ci/run``, and their small build's times from single runs beside other
work.

The large build's soak, carrier, errors and window runs were measured with
up to three runs at a time (load average about 18 on 8 cores), the window
run in ``make test-release``. On that load ``top-test_refresh-large``
reached the 1,800 s time-out it then had, unfinished, so its time-out is now
an hour. The series accuracy runs were measured with up to two runs at a
time under the same load. The other figures are from an earlier tree,
measured with up to four runs at a time (load average between 7 and 32). A
loaded machine takes ``top-test_carrier-large`` to two thirds of its 900 s
time-out.

The ``test_shares`` runs were measured with one other run of ours at a time
on the shared machine (load average about 15). Its large run took longer
than every module of ``make test``, and it now runs in
``make test-release``.

The error and window modules have grown since the table was made. With the
four error tests and ``test_held_at_flip`` added, the runs below were made
on this tree with one other run of ours beside each, at a load average of 5
to 10.

============================================================ ===== ==============
Run                                                          wall  processor time
============================================================ ===== ==============
top-test_errors-small                                        151 s 75 s
top-test_errors-large                                        465 s 302 s
top-test_isolation_windows-small                             119 s 121 s
top-test_isolation_windows-large, ``test_held_at_flip`` only 872 s 672 s
============================================================ ===== ==============

The error runs were given ``SIM_TIMEOUT=5400`` (small) and ``7200`` (large)
on the command line, so that the load could not end them. On the tree
before the last product-capture change, at a load average of 14 to 25,
``top-test_errors-large`` took 1,782 s, about twice the module's 900 s
time-out. On that tree and load ``test_held_at_flip`` alone in the large
build reached a 2,700 s time-out unfinished. The large window run above
is ``make top-test_isolation_windows-large`` with ``COCOTB_TEST_FILTER``
naming that test and ``SIM_TIMEOUT=2100``. The large window module was not
run whole on this tree.

The time-outs leave room for a busier machine, on which an earlier run of
``test_isolation_full`` took 2,621 s in the large build.

The isolation module runs its three slot phases (Slot timing, above) in
about 800,000 cycles in the small build, counted from the carriers' start
in each phase. Since the stream keeps carrier 0 computing, the large build
simulates far more slowly than in the earlier form of the test. Its
slot-start phase alone runs to about 612,000 cycles. On the tree recorded
in e74c234 and 0487f6f ``make top-test_isolation-small`` took 1,722 s with 1,370 s of processor
time, at a load average of 10 to 15 on 8 cores, beside
``make top-test_isolation-large``, which reached the end of its slot-start
phase within 49 minutes (over 200 cycles a second) and its middle phase
within 70, and was still in its worst phase when these notes were written. At that rate its three
phases, about 1,300,000 cycles, take about 100 minutes, near or past the
module's 5,400 s time-out, which is unchanged.

Continuous integration
~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` installs the Python packages, checks that every tool is on the
path and then starts every run of lint, elaboration, ``make test``, the
coverage runs, the proofs and the mutants in one make (``make ci-runs``),
with one job per core. Each proof is a run of its own there, so that one job
server shares the cores among all of them. ``CI_FIRST`` in the Makefile
leads, with the coverage models first and then the longest runs in the
order of the processor seconds measured below. When every run has ended, the summaries are read from the
run folders (``make formal-report``, ``make ci-test-report``, ``make
mutants-report`` and ``make coverage-report``), and
``scripts/collect_results.py`` prints the last line, ``N passed, N failed``.
A check that left no result line fails.

The small build's top-level modules run once in ``.ci/run``, in the coverage
runs, and their test results count for ``make test`` as well. These are the
same tests on the same seed. ``make ci-test-report`` reads them under the
same run and test names and against the same lines of
``dv/known_failures.txt``, and a run without results fails.
``test_random_init`` keeps its simulator run, because the coverage model
starts from zero. ``make test`` on its own still runs every module of both
builds in the simulator. The coverage model has two states, so ``.ci/run``
checks unknown values at the top-level ports in the large build only
(``doc/coverage.rst``).

Every run writes its wall and processor seconds beside its results, and
``scripts/run_times.py`` lists them longest first in
``build/ci/times.txt``. ``.ci/run`` prints their total.

Run time of .ci/run
~~~~~~~~~~~~~~~~~~~

We measured ``.ci/run`` on two cores on a clean clone of d8de483, with::

    env -i PATH="$PATH" HOME=<empty folder> CI=true TERM=dumb taskset -c 0,1 bash .ci/run

while layout and release runs held the other six cores for most of it. It
ended ``406 passed, 16 failed``, and every failure is listed in
``dv/known_failures.txt``. Two earlier runs on two cores, on an older tree
with fewer tests, were made the same way under ``/usr/bin/time -v`` with
``taskset -c 6,7`` and ended ``352 passed, 13 failed``. The load average
was read every five minutes in those.

====== =========================================== ============ ================
Run    Order of ``CI_FIRST``                       Load average Wall time
====== =========================================== ============ ================
first  the earlier list, long simulator runs first 8.7 to 17.9  66 min (3,957 s)
second by the processor seconds of the first run   5.8 to 15.8  68 min (4,056 s)
====== =========================================== ============ ================

In both runs make held some coverage runs back until it had started every
other run, because their model was still being built when make reached
them. The first run ended with the unit coverage runs, and the second with
those and the soak's coverage run. The coverage models now lead the list
for that reason, and this last order has not been measured.

=========================== ========= ==========================================
Case                        Limit     Measured
=========================== ========= ==========================================
2 cores (``taskset``)       100 min   64 min 44 s (3,884 s) on a clean clone
                                      of d8de483, with layout and release
                                      runs on the other six cores for most
                                      of it
8 cores                     30 min    20 min 38 s (1,238 s) on a clean clone
                                      of d8de483, the machine to itself
=========================== ========= ==========================================

On d8de483 the runs recorded 7,685 s of processor time over 136 runs.
In the first of two earlier runs the runs recorded 7,463 s, and the whole
script 7,484 s, so the two cores were busy for 95% of the wall time. The
second recorded 7,806 s. The tables below are from the first run. Spread over eight cores
the same work would take at least 15.5 minutes. An earlier 8-core run, on the
tree before the coverage runs stood in for the simulator runs, took
20 minutes (1,193 s).

================================== ====== ===============
Runs                               Count  Processor time
================================== ====== ===============
simulator, large build             24     1,931 s
proofs                             11     1,799 s
coverage runs                      29     1,479 s
coverage models                    13     1,158 s
simulator, small build, model      15     817 s
mutants                            30     208 s
lint and elaboration               5      71 s
================================== ====== ===============

The six admission proofs that then ended undecided at their 300 s limit
took 1,767 s of it, almost a quarter. Ten end at their limits now. The longest single runs were:

==================================== ===============
Run                                  Processor time
==================================== ===============
``unit-admit-large``                 443 s
each undecided admission proof       290 to 299 s
top-level coverage model (compile)   296 s
``cov-top-test_soak-small``          285 s
``top-test_series_accuracy-small``   237 s
``cov-top-test_errors-small``        228 s
``unit-admit-small``                 213 s
``top-test_carrier-large``           194 s
``cov-top-test_isolation-small``     180 s
==================================== ===============

The 16 simulator runs that the coverage runs stand in for took 616 s
together, measured on the same two cores with ``make -j2`` of those runs.
The longest were ``top-test_isolation-small`` (145 s) and
``top-test_soak-small`` (129 s).

The mutants take 208 s in all, so each still builds its own simulation of
its faulty copy.

Unit testbenches
----------------

=============== =================================================================
Unit test        What it covers
=============== =================================================================
unit-array       both modes, extreme operands, shifts, lane backpressure, three
                 clients with random ages, back-to-back passes, reset, lane-mode
                 lasts held in the issue skid register
unit-recip       every normalized mantissa bit-exact against the algorithm's
                 model, accuracy against float64, edge inputs, contention,
                 the registered ready picked from the cycle before
unit-chol        condition numbers 1 to 10^6, singular matrices, the singular
                 threshold band, pivots just above and below the singular
                 limit, an inverse past the range of X, error answers of the
                 reciprocal unit, pivots, L, L D L^H and X against float64,
                 two subbands in flight, cycles per subband
unit-sched       intake, every validation rule with the status range against
                 both banks, two job slots, the commit gate, the share window,
                 share 0, deadline aborts in every stage, disable, all
                 deadlines together, window and bus aborts, the return of
                 product passes after aborts, disables and singular
                 subbands, the prefetch behind an aborted job, a product pass
                 returned after 0, 15, 16 and 17 clears of its carrier, status
                 ranges and write banks against the held bank around a flip,
                 an aborted job's subband waiting for chol, gram or prod,
                 the passes that a subband withdrawn from the gram or prod
                 wait returns to the array admission
unit-admit       the admission unit in the formal harness at build sizes, the
                 level and kept registers, epochs and pick in every cycle
                 against a Python reference of the admission rule and its
                 two-cycle update, the share window of every carrier over
                 every 32 admissions in issued cycles, share writes and
                 backlog changes between admissions and issues, shares
                 written to 0 and back, ties, returns of cleared charges,
                 held leavers, the hold at CAP, gaps of one to three cycles
                 around a fold, four carriers at 40/20/20/20 joining
                 together, with carrier 0 leaving after each charge and with
                 SHARES written again every 10 and 100 cycles, the general
                 share window over random shares, costs and backlog patterns
                 on the reference and on the harness, and the two joiner
                 cases of the proof's sizes held to it, a carrier that
                 leaves with its own subband in chol and comes back, held to
                 it at the proof's sizes, and two cases of the proof's sizes
                 that break the isolation configuration's window of one
                 subband (failing, listed)
unit-regs        every register, strobes, ring rules, job records, sticky errors
                 and interrupts, first-cycle access, reset mid-traffic, TIME
                 in every cycle across the carry between its halves
unit-fetch       fills of every carrier, 16 outstanding bursts, windows, error
                 responses and the per-job read failure bits, aborts, reset,
                 an ARREADY that follows ARVALID
unit-scratch     every word, contention, priority, grants picked from the
                 cycle before, the registered row write
unit-wr          weights, exponents and records of several carriers, aborts,
                 flips against strobes and deadlines, window drops, errors,
                 weight and record pages that carry into the upper page half
unit-gramdom     Gram and equilibration bit-exact, sigma^2 extremes, saturation,
                 clamping, every threshold boundary, issue rate, array
                 requests only for an accepted pass
unit-neu         series accuracy per term count, a 26 dB weaker diagonal
unit-prod        every W mantissa bit for bit against a model of the specified
                 roundings, lane sums and outputs on ties and one step off,
                 zero columns, singular subbands, writer and reciprocal
                 stalls that fill every column bank and stall the power
                 step, the largest column scale, every W field held while the
                 writer stalls
=============== =================================================================

The wait tests of unit-sched hold one stage busy so that a subband of
carrier 0 waits in the scheduler's register for it, and then abort the job.
``test_chol_wait_dropped_at_disable`` and
``test_chol_wait_dropped_with_chol_done`` also hold the exact-path gains to
the chol completions and the drop. ``test_gram_wait_at_abort`` (gram busy)
and ``test_prod_wait_at_abort`` (prod busy behind exact subbands) fail when
the stage takes the waiting subband after the first cycle in which its job
slot shows the abort, and they pass in both builds
(``make unit-sched-<build>``). The tests of the passes that a withdrawn
subband returns check that its carrier gets back the Gram pass, the three
series steps and the product pass from the gram wait, and the product pass
from the prod wait.

Border check
------------

``make border-<build>`` synthesizes ``bzf_top`` with every unit kept whole,
with the ports of the text so that no logic moves across a unit port, and
times that netlist under OpenSTA at the slow corner with ideal clocks. The
large build lays bzf_chol out by its parts (slot, arbitration, MAC and
writeback), so its kept netlist keeps those parts whole as well. For every
bit of every input of every kept instance, the parts inside ``u_chol``
included, the check takes the arrival at the cell that drives the bit
(clock to output included) and the time from the port to the register or
macro that captures it (setup included). The net is followed through every
level of the hierarchy, so the driver of a part's input can lie in a
sibling part, in bzf_chol's own level or, through a port of bzf_chol, in
another unit or at a port of ``bzf_top``. A bit fails where both exceed the
500 ps port delay of ``syn/bzf_top.sdc``, because then neither side's own
constraints time the whole path. Bits that the netlist ties to a constant
carry no path and are counted apart. A bit whose driver or capture time is
not found counts as untimed, and the run fails on it, as it does when a
kept module has no instance in the netlist. ``make pnr`` runs both checks
after its layout table. The netlist has no buffers on nets of
high fanout, which the layout adds, so one gate that drives many pins can
count for more than the budget.

Both builds were run on a clean clone of d5dcc15, with these result
lines:

================= ======================================================================
Target            Result line
================= ======================================================================
make border-small border check: 16724 unit input bits, 0 fail, 0 untimed, 395 constant
make border-large border check: 46136 unit input bits, 0 fail, 0 untimed, 699 constant
================= ======================================================================

No bit fails in either build.

With the chol parts kept in the large build, both checks were run again
on 732be78 (``make pnr-border``, which ``make pnr`` calls after its table):

================= ======================================================================
Target            Result line
================= ======================================================================
make border-small border check: 16734 unit input bits, 0 fail, 0 untimed, 391 constant
make border-large border check: 54175 unit input bits, 0 fail, 0 untimed, 734 constant
================= ======================================================================

Of the large build's bits, 8,012 are inputs of the chol parts (808 for
each slot, 4,508 for the arbitration, 1,470 for the MAC and 418 for the
writeback), 39 of them constant, and none fails. Their drivers lie in a
sibling part, in eight buffers that synthesis put into bzf_chol's own level
(two inverters each, on the slots' start and aux grant and the
writeback's look column), or, through bzf_chol's ports, in the scheduler,
the scratchpad and the reciprocal unit. The closest bit is the MAC's look
valid into the writeback (357 ps driving, 764 ps receiving).

The bits that failed in earlier runs pass for these reasons:

* The window commit leaves regs from a flop. That flop also loads the
  current window, so the pulse reaches fetch and wr 364 ps and 394 ps after
  the clock in the small build.
* Chol's done pulse, subband and singular flag leave ``bzf_chol_arb`` from
  registers, 98 to 121 ps after the clock in the small build, where bit 15
  of the subband had met the scheduler's context decode (591 ps) after
  517 ps of chol's slot select.
* The reciprocal unit takes its stage 0 request without an enable, and its
  round-robin grant searches from a registered mask. A request valid now
  reaches the unit's registers within 416 ps, against 836 ps before, so
  chol's request valid passes whatever its own share (552 to 673 ps in the
  runs before chol's registers).
* Each aux read valid of the scratchpad takes its own client's write
  enable. Chol's aux write enable, which left chol after 1,006 ps in the
  large build, met 530 ps in the scratchpad through the granted enable that
  fans out to every macro of the store, and now meets 415 ps.

Chol's aux request and write data still leave chol after more than the
budget (up to 967 ps in the small build and 1,041 ps in the large) and
pass on the scratchpad's side alone. The closest passing bit is the array's
tree result valid into gram (493 ps and 530 ps small, 478 ps and 504 ps
large). With two synthesis threads the small
run takes 6 to 13 minutes in 3 GB and the large run 16 to 31 minutes in
7 GB. The run is release work outside ``make test`` and fails while any bit
fails.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``formal/``. Each proved
property is written as a single clocked expression for the prover and again
as a concurrent assertion that runs in simulation. ``doc/formal.rst`` lists
them.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 34 one-line RTL faults. They are deliberate
test bugs. M01 to M43 were drawn with ``shuf`` across the units by
``scripts/mutants.py``, half in control logic, each with the fault taken
from a fixed list of operators and the test that must catch it. M44 to M46
were chosen rather than drawn, as slips in the one-cycle lane capture of
``bzf_prod_col``, and M47 was written to show a rare gross fault of the
series unit to the hard limit (both below). The test is one test function of a unit run
(``unit-wr-small::test_weights_several_carriers``), and only that function
runs. ``make mutants`` applies each fault to a copy of the repository under
``build/mutants`` and runs its test there, one make target per fault
(``make mutant-M19``), and ``make mutants-report`` prints the outcomes. A
surviving fault gets a new test or an equivalence proof with eqy
(``scripts/mutants.py equiv``). A row leaves the table only when its line is
gone or it does not build, and later draws only add rows.

A fault counts as caught only when its test fails: a check of the test
fails, the test's cycle watchdog expires, or a concurrent assertion or
``$error`` fires. The mutant runs set the simulator's error limit to one
(``SIM_ERROR_LIMIT=1``), so the first failed assertion ends the run. A build
error or a wall-clock time-out is not a catch. The watchdogs of the
catching tests are sized to the tests, so that a run that hangs ends within
a minute or two on any machine. The writer's waits and the fetch tests stop
at 40,000 cycles, about four times the longest test of either build
(10,040 cycles for ``test_weights_several_carriers`` and 8,535 for
``fills_of_all_carriers``, both in the large build).

A row finds its line by its text when the line has moved, in its own file
or in another file of the same unit folder after a split. Where the text
stands more than once in the file, the place nearest the recorded line is
taken.
``scripts/mutants.py relocate`` writes the new file and line into the table,
and a run whose line was found in another file says so in its outcome.

Each fault was run with ``scripts/mutants.py run`` on its own, with up to
three runs at a time on the shared machine (load average about 18 on its
8 cores). A wall time is the whole run, with the simulator's build of the
unit. An unknown value on an output makes the test fail where it reads that
output as a number.

=====  ===================================================================  =================  =========================================  =========
Fault  Test                                                                 Outcome            How the run ended                          Wall time
=====  ===================================================================  =================  =========================================  =========
M01    unit-array-small::test_lane_mode                                     caught             test's cycle watchdog (20,000 cycles)      21 s
M02    unit-array-small::test_accumulator_wrap                              caught             test check                                 9 s
M06    unit-gramdom-small::test_random_subbands                             caught             assertion a_diag_positive                  9 s
M07    unit-gramdom-small::test_random_subbands                             caught             unknown value on an output the test reads  10 s
M08    unit-gramdom-small::test_random_subbands                             caught             test check                                 13 s
M09    unit-neu-small::test_back_to_back_and_protocol                       caught             unknown value on an output the test reads  12 s
M12    unit-prod-small::test_weights_against_float64                        caught             test's cycle watchdog (6,000 cycles)       12 s
M15    unit-fetch-small::ready_only_while_offered                           caught             test's cycle watchdog (40,000 cycles)      31 s
M17    unit-fetch-small::fills_of_all_carriers                              proved equivalent  survives its test                          12 s
M18    unit-scratch-small::write_and_read_back                              caught             test check                                 21 s
M19    unit-wr-small::test_weights_several_carriers                         caught             test's cycle watchdog (40,000 cycles)      37 s
M20    unit-wr-small::test_weights_several_carriers                         caught             unknown value in the reset check           9 s
M21    unit-wr-small::test_weights_several_carriers                         caught             assertion a_rec_bounded                    9 s
M22    unit-sched-small::test_returns_after_abort_in_every_stage            caught             test check                                 40 s
M23    unit-sched-small::test_next_job_prefetched_while_aborted_job_drains  caught             test check                                 19 s
M25    unit-regs-small::test_job_records                                    caught             test check                                 9 s
M26    unit-regs-small::test_access_types                                   caught             test check                                 10 s
M29    unit-chol-small::test_conditioned                                    caught             test check                                 16 s
M31    unit-neu-small::test_series_accuracy                                 proved equivalent  survives its test                          30 s
M32    unit-prod-small::test_weights_against_float64                        waived             survives its test                          18 s
M33    unit-prod-small::test_weights_against_float64                        proved equivalent  survives its test                          15 s
M34    unit-fetch-small::carriers_share_the_bus                             caught             test's cycle watchdog (40,000 cycles)      37 s
M36    unit-recip-small::test_edge_inputs                                   caught             assertion a_round_carry                    9 s
M37    unit-recip-small::test_edge_inputs                                   caught             assertion a_d2_in_range                    12 s
M38    unit-chol-small::test_singular                                       caught             assertion pivot_in_factorization           18 s
M39    unit-array-small::test_arbitration_ages                              caught             test check                                 9 s
M40    unit-gramdom-small::test_request_needs_pass                          caught             test check                                 9 s
M41    unit-gramdom-small::test_random_subbands                             caught             assertion a_pop_valid                      10 s
M42    unit-neu-small::test_series_accuracy                                 proved equivalent  survives its test                          50 s
M43    unit-sched-large::test_share_window                                  caught             test check                                 67 s
M44    unit-prod-small::test_writer_stall_fills_banks                       caught             test check                                 155 s
M45    unit-prod-small::test_weights_against_float64                        caught             assertion a_col_take_alone                 127 s
M46    unit-prod-small::test_recip_stall_holds_power                        caught             assertion a_col_take_room                  35 s
M47    top-test_series_accuracy-small::test_series_accuracy_run             caught             hard limit at the series unit              see below
=====  ===================================================================  =================  =========================================  =========

29 of the 34 faults are caught by their tests (``.ci/run`` on 1f0b737). M17, M31, M33 and M42 are
proved equivalent with eqy, and M32 is waived, because it changes the reset
value of a flag that the first subband clears before any read. The M17
proof was made before its line moved into ``bzf_fetch_issue`` and was not
run again there, and M31 is proved only in a reduced configuration (below).
The five survivors are listed in ``dv/known_failures.txt``, whose lines
excuse only a run that survives.

M43 was caught by the small build's ``test_share_window`` until that test
came to fail on the product itself with the two-cycle admission update
(known issues), so its row now names the large build's run of the same
test, which passes on the product and fails with the fault (carrier 1 gets
2,408 of 15,168 array cycles against 3,034, ``scripts/mutants.py run M43``).

M33 adds a loop pass to the reset branch of ``bzf_prod_pow`` that clears a
segment accumulator past the end of its array, which the language drops. Its
proof runs on ``bzf_prod_pow`` alone in the small build. Each partition is
tried first with the pdr engine and then with SAT::

    scripts/mutants.py equiv M33 bzf_prod_pow

On a loaded machine the run proved about 1330 of the 1491 partitions within
its 1500 s limit, and a second run with ``--resume`` proved the rest in
3 min 22 s and reported the designs equivalent.

M40 makes gram request the array while it holds nothing to issue. The array
grants at a pass boundary and keeps the grant until the owner's last issue,
so a request claims a whole pass, and a request without one holds the array
idle. ``test_request_needs_pass`` in unit-gramdom checks this at gram's ports
over idle gaps, single subbands and back-to-back subbands. A request is
allowed only for an accepted subband whose pass has not been granted yet, and
never while gram holds a pass. The test passes on the design in both builds
and fails on M40 (``scripts/mutants.py run M40``), where gram requests from
the first cycle after reset.

M42 narrows the cast in ``mant_digits`` of ``bzf_neu_pkg`` to
2 * MANT_DIGITS - 1 bits. With RECIP_W = 18 in both builds that is 19 bits,
the width of ``{mant, 1'b0}``, so no bit is lost. Proofs with ``bzf_neu`` and
with ``bzf_neu_sweep`` as top had no answer within 1500 s, and the second did
not even finish its partitioning. The function only feeds the Booth digit
registers of ``bzf_neu_sweep`` and ``bzf_neu_vform``, so each of them is
proved on its own, with its multipliers (``bzf_neu_mul``, untouched by the
fault) kept as black boxes on both sides, so the proof also shows that every
multiplier input is equal::

    scripts/mutants.py equiv M42 bzf_neu_sweep --blackbox bzf_neu_mul
    scripts/mutants.py equiv M42 bzf_neu_vform --blackbox bzf_neu_mul

The first run on ``bzf_neu_sweep`` proved the designs equivalent in
3 min 52 s. The run on ``bzf_neu_vform`` proved 1301 of its 1718 partitions
within 1500 s, and a second run with ``--resume`` proved the rest in 11 min
and reported the designs equivalent.

M31 narrows the cast of the constant 1 in the group counter of ``bzf_neu`` to
GRP_W - 1 bits. GRP_W is 2 in both builds, so the constant keeps its value.
Proofs at the small build's sizes had no answer within 1500 s plus a resumed
3000 s (124 of 1065 partitions). The proof is therefore made in a reduced
configuration, ``dv/mutants/bzf_cfg_equiv_groups_pkg.sv`` (4 layers and
4 lanes), which keeps the four series groups of both builds and so the
same GRP_W. The three submodules of ``bzf_neu``, which the fault does not
touch, stay black boxes on both sides, and every partition is tried with SAT
first::

    scripts/mutants.py equiv M31 bzf_neu --config dv/mutants/bzf_cfg_equiv_groups_pkg.sv \
        --blackbox bzf_neu_vform bzf_neu_exp bzf_neu_sweep --strategies sat abc

The run proved all 267 partitions and reported the designs equivalent in
17 min 42 s on the loaded machine. The proof covers the reduced sizes only.
The fault's only change is the width of a constant whose value depends on
GRP_W alone, which is why it stands for both builds, but no proof was made
at the build sizes.

M44 to M46 are slips in the one-cycle lane capture of ``bzf_prod_col``:

* M44 loads the held sums and their OR on the lane valid instead of the
  ready, so a result offered in the cycle after a take overwrites the one
  still being captured.
* M45 drops the take from the ready term, so the ready rises in the cycle
  after a take.
* M46 compares the current column count with the drain instead of the count
  after this cycle's bank write, so the capture that fills the last free
  bank leaves the ready high for one more cycle.

Each was run with ``make mutant-<id>``, two at a time on the shared machine
(load average 18 to 30). M46 first named ``test_writer_stall_fills_banks``
and survived it in the small build. That stall leaves the drain past column
0, so the capture that fills the last bank finds no lane result waiting
behind it. ``test_recip_stall_holds_power`` holds the drain at column 0
until the reciprocal unit answers. Once column 0 is drained, the capture of
column 6 fills the last bank while the results of column 7 wait, and
``a_col_take_room`` fires. The real array offers a lane result at the
earliest eight cycles after the take of the one before, because the next
lane-mode last waits for the holding register. M44 is therefore seen only
with the unit test's array model, which offers queued results back to back.

M47 is a deliberate test bug in ``bzf_neu_sweep``. Where the top 11 bits of
a row's D^-1 mantissa are 0x6d4, it replaces the real part of that row of V
with the largest positive value, so the row's entries of the next X
saturate in every column of the group. In the small build's series
accuracy run it strikes 2 of the 504 series subbands (subband 11 of job
0xa03 and subband 34 of job 0xa02). That is under 1%, so the 99% figure
still passes (502 of 504 at the series unit, 439 of 441 at the ports). The
bit-for-bit product check passes too, because its expected values come from
the probed X. The hard limit fails both subbands, the worst column at 69.5
times its limit, and the test fails. The pattern 0x6d4 was chosen among
four neighbouring patterns (0x6d4 to 0x6d7 struck 2 to 5 subbands) as the
one that stays under 1% of the run, and a 9-bit pattern (0x1b5) struck 13
subbands, which the 99% figure catches alone.

Results
-------

``make coverage`` merges the small build's 24 top-level runs and 12 unit
runs, and the coverage notes give its figures. Its verdict requires every
cocotb bin and every cover property to be hit, or listed in ``dv/known_failures.txt`` with its
reason. The failing proofs and the surviving faults are listed there too.
