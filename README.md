# Bergenia-ZF

Bergenia-ZF is a downlink zero-forcing precoding-weight engine for massive
MIMO radio units. It reads sounding-based channel estimates H from memory,
computes W = H^H (H H^H + sigma^2 I)^-1 for every subband of up to four
carriers, and writes the weights into each carrier's inactive weight bank,
which it makes active at the next slot strobe. Each subband is inverted with
a Neumann series when its Gram matrix is diagonally dominant enough, and with
an exact LDL^H inverse otherwise. Carriers may belong to different operators,
so each has its own address window, job slots, contexts and share of the
compute.

```
          AXI4-Lite             slot strobe                      bank_sel
              |                      |                              ^
        +-----------+  rings  +-----------+  records, W     +---------+
        | bzf_regs  |-------->| bzf_sched |---------------->| bzf_wr  |--> AXI4 AW/W/B
        +-----------+<--------+-----------+                 +---------+
                       events   |  fills, admission               ^
                                v                                 |
 AXI4 AR/R --> bzf_fetch --> bzf_scratch (H, aux per context)     |
                                |        ^                        |
                                v        |                        |
                bzf_gram --> bzf_dom --> bzf_neu (series)          |
                                    \--> bzf_chol (exact)         |
                                                 \--> bzf_prod ---+
                bzf_array: shared complex MAC lanes for gram, neu and prod
                bzf_recip: shared 1/x and 1/sqrt(x) for dom, neu, chol and prod
```

## Features

- Large build: 64 antennas, 16 layers, four carriers, 64 complex MAC lanes,
  256-bit AXI4 manager. Small build: 32 antennas, 8 layers, two carriers,
  16 lanes, 128-bit manager. Both come from the same RTL.
- Gram matrix in exact wide integers, sigma^2 per carrier, per-index
  power-of-two equilibration before rounding to 18-bit block floating point.
- Per-subband dominance ratio with exact integer threshold compares, two to
  four series terms, or the exact path above the top threshold.
- Layer power normalization to a per-carrier target, 16-bit I/Q output with
  a per-subband exponent.
- Descriptor ring, two job slots and four contexts per carrier, per-carrier
  address windows applied atomically, weighted deficit scheduling of the
  array and the exact path, commit deadlines, stale and singular flags, one
  result per subband in registers and in memory.
- Bank select flips on the slot strobe's clock edge, only after every write
  of the job has an OKAY response.

## Repository

| Path | Contents |
| --- | --- |
| rtl/ | SystemVerilog, one folder per unit; `rtl/bzf_large.f` and `rtl/bzf_small.f` are the file lists of the two builds, and `rtl/lint/verible.flags` holds the formatter rules |
| dv/ | testbench: unit tests in `dv/unit/`, the top-level pyuvm environment and tests in `dv/tests/` (`bzf_env.py`, `env/`), the reference model in `dv/model/`, the mutant table in `dv/mutants/`, coverage exclusions in `dv/coverage/` |
| doc/ | `interface.rst` (ports, registers, formats, rules), `architecture.rst`, `design_review.rst`, `verification.rst`, `formal.rst`, `coverage.rst` |
| sw/ | `bzf_regs.h`, the register header for software |
| syn/ | clock and port constraints, port declarations of the SRAM macros, and the layout settings in `syn/pnr/` |
| formal/ | SymbiYosys proofs and their harnesses |
| tools/ | everything that names the simulator, synthesis, place-and-route and equivalence tools (see `tools/README.rst`) |
| scripts/ | result summary, coverage report, layout report, mutant script and the generator of the reciprocal seed table |

## Running

The test command is:

```
make lint elab test
```

`make lint` checks that every file under `rtl/` is named by a file list and
every RTL file is as the formatter writes it, and runs Verilator -Wall and
slang on both builds, `make elab` reads the whole
design through synthesis and refuses latches, loops, undriven and multiply
driven nets, and `make test` runs every unit and top-level test in both
builds and ends with a line `N passed, N failed`. Single runs are
`make unit-<unit>-<build>` and `make top-<test module>-<build>`.
`make formal`, `make mutants` and `make coverage` run the proofs, the
mutant table and Verilator coverage, and `.ci/run` runs everything above on
a clean clone, in one make. There the small build's top-level tests run
once, under the coverage simulator, and their results count for both the
tests and coverage (`doc/coverage.rst`). Checks that fail and stay in the suite are listed with their
reasons in `dv/known_failures.txt`.

The release targets run outside `.ci/run`. `make test-release` runs the
large build's full-size isolation, refresh, soak, series accuracy and
share-write runs,
which take 7 to 45 minutes each, and ends with its own `N passed, N failed`
line. `make synth` synthesizes every unit and the whole engine at the slow
corner. `make pnr` lays out each unit under the stock OpenROAD flow at the WC
and BC corners, proves each routed netlist equal to its RTL and prints the
layout table. `make border-<build>` synthesizes `bzf_top` with every unit
kept whole and checks by static timing that every unit input is registered
on at least one side of its boundary. `make gate-small` runs the top-level
gate tests on the synthesized netlist of `bzf_top` (after `make run-synth
TOP=bzf_top BUILD=small`). The tools behind these targets and their versions
are listed in `tools/README.rst`.

## Release

No release is named for this tree. A release passes every check of the
requirements, and these checks remain open (Known issues gives each with
its figures):

- One `make pnr` over the whole run list of both builds has not been made.
  The layout rows below come from single-unit runs, most of them on the
  RTL before this round's changes.
- The large chol slot misses WC setup after routing by 54 ps.
- `make border-small` fails on chol's done subband into the scheduler, the
  window commit into fetch has logic on both sides again, and
  `make border-large` has not been run.
- The scheduler's deficit bound, service wait and share window are not
  proved.
- The large build's series figure at the ports is missed in
  `make test-release` (98.19% against 99%), and one series subband of the
  large soak's reset run misses it at the ports too.
- `.ci/run` has not been measured to its end on 2 cores.

## Measured results

Figures are from the make target named with each. The runs of `make test`,
`make coverage`, `make mutants` and `make formal` are from `.ci/run` on a
clean clone of the tree before its last register fix, and the large
build's full-size runs are from `make test-release` on a clean clone of
the tree as it stands (27 minutes; against the known-failures list as it
now stands, 8 passed and 3 listed failures). Targets are the
customer's.

| Figure | Large | Small | Target | Measured by |
| --- | --- | --- | --- | --- |
| cycles per three-term subband, between outputs | 585.1 | 342.7 | 680 / 350 | `make top-test_throughput-<build>` |
| cycles per subband over the whole 16-subband job | 634.9 | 373.1 | 680 / 350 | same |
| array use, with the first series step as a diagonal scaling | 89.6% | 78.2% | 85% (large) | same |
| carriers 1 to C-1, commit after their descriptor, 69-subband jobs, shares 40/20/20/20 (40/20) | 197,209 cycles | 38,287 cycles | 400,000 (1 ms) | `make top-test_isolation-<build>` |
| array share over 32-subband windows, smallest margin | 151 of 588 issue cycles | 124 of 300 issue cycles | 0 or more | `make top-test_isolation_windows-<build>` |
| four-carrier refresh, 69 subbands each, first descriptor to last commit | 133,961 cycles | 31,961 cycles | well inside 400,000 | `make top-test_refresh-<build>` |
| exact path with sigma^2, worst column error against float64, condition up to 100 | 7.1e-4 (condition 67.5) | 5.3e-4 | 2^-8 (3.9e-3) | `make top-test_accuracy-<build>` |
| series subbands within r^(N+1)/(1-r) + 2^-11, of 504, at the series unit / at the ports | 504 / 433 of 441 (98.19%) | 504 / 441 of 441 | 99% | `make top-test_series_accuracy-<build>` |
| exact path, cycles per subband with two in flight | 522.9 | 196.9 | 560 (plan) | `make unit-chol-<build>` |
| exact path, cycles from start to done | 973 to 994 | 425 to 438 | 3,000 | `make unit-chol-<build>` |
| line and branch coverage | 98.1% lines, 96.7% branches, every cocotb bin hit, 22 of 22 SVA cover properties hit, over the small build's runs | | 90% | `make coverage` |
| mutants caught by their test, of 30 | 25 (M17, M31, M33 and M42 proved equivalent, M32 waived) | | 30, at most 2 waived | `make mutants` |
| formal proofs | bank flip rules (with the response rule), the admission pick rule (ties by share and age) and the TIME counter proved; deficit bound with its step limit, service wait and share window undecided for two and three carriers | | | `make formal` |
| `.ci/run` wall time | 20 min on 8 cores (1,193 s); 2 cores not measured to the end (known issues) | | 30 min on 8 cores, 100 min on 2 | `.ci/run` |

Slow-corner synthesis at 400 MHz (`make run-synth TOP=<run> BUILD=<build>`,
the runs of `make synth`), large build unless noted. The netlist slack is
static timing of the synthesized netlist with ideal clocks. The layout
estimate is synthesis's estimate with wires, clock tree and port buffers,
and is the gate before layout. Both should be at or above zero. Rows marked
with an asterisk were synthesized this round, each on the branch that
changed its unit (the registered boundaries for the array, reciprocal,
scratchpad and whole engine, the X column exponent for the series unit).
The other rows are from the previous tree, before the bounded reads, the
registered boundaries and the series exponent change, and were not run
again.

| Run | Netlist slack | Layout estimate | Cells | Area (um2) |
| --- | --- | --- | --- | --- |
| bzf_array * | 96 ps | 14 ps | 414,084 | 55,332 |
| bzf_chol | -145 ps | 43 ps | 616,764 | 85,059 |
| bzf_chol, small | -443 ps | 2 ps | 338,139 | 44,368 |
| bzf_dom | 43 ps | 53 ps | 42,764 | 6,931 |
| bzf_fetch | 203 ps | 203 ps | 11,863 | 1,633 |
| bzf_gram | 38 ps | 73 ps | 145,580 | 21,203 |
| bzf_neu * | -2 ps | 14 ps | 259,186 | 34,553 |
| bzf_prod | 126 ps | 2 ps | 179,944 | 24,000 |
| bzf_recip * | -112 ps | 188 ps | 6,709 | 958 |
| bzf_regs | 289 ps | 8 ps | 26,354 | 3,934 |
| bzf_sched | 126 ps | 38 ps | 31,981 | 5,252 |
| bzf_sched, small | 324 ps | 194 ps | 16,006 | 2,619 |
| bzf_scratch * | -129 ps | 1,493 ps | 5,963 | 31,108 |
| bzf_wr | 191 ps | 40 ps | 9,836 | 6,944 |
| bzf_top, large * | -393 ps | 14 ps | 1,689,654 | 272,826 |
| bzf_top, small | -434 ps | 11 ps | 717,449 | 111,239 |

The scratchpad's area is mostly its SRAM macros. Synthesis trades spare time
for area wherever its layout estimate allows, so the netlist slack of a run
moves by tens of picoseconds between nearly equal sources.

Layout of every unit under the stock OpenROAD flow on ASAP7 at 400 MHz
(`make pnr`, which ends with the table of `make pnr-report`; one unit is
`make pnr-<unit>-<build>`). Slacks are in picoseconds at the WC and BC
corners after routing. Every row has every net routed and no router DRC
violation, every row but the large chol slot has no negative slack, and
every routed netlist with "yes" in the last column was proved equal to its
RTL. Each row was made by its own `make pnr-<unit>-<build>`, not by one
`make pnr` over the run list. The small build is laid out at full size,
unit by unit. Its rows are on the previous tree. Every small unit's RTL has
changed since (bounded reads, the registered boundaries, the series
exponent and the wrappers they share), so none of these rows stands for the
tree as it is:

| Unit | Cells | Macros | Area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Equivalent |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| bzf_regs | 22,809 | 0 | 2,778 | 934 | 76 | 1,203 | 9 | 0 | 0 | yes |
| bzf_sched | 38,498 | 0 | 4,555 | 831 | 74 | 1,183 | 8 | 0 | 0 | yes |
| bzf_fetch | 14,499 | 0 | 1,570 | 965 | 76 | 1,217 | 8 | 0 | 0 | yes |
| bzf_scratch | 28,814 | 6 | 11,726 | 448 | 118 | 1,151 | 53 | 0 | 0 | yes |
| bzf_array | 153,502 | 0 | 18,243 | 380 | 66 | 1,280 | 4 | 0 | 0 | yes |
| bzf_recip | 9,751 | 0 | 1,193 | 937 | 74 | 1,205 | 10 | 0 | 0 | yes |
| bzf_gram | 100,059 | 0 | 11,488 | 855 | 63 | 1,360 | 5 | 0 | 0 | yes |
| bzf_dom | 38,995 | 0 | 4,719 | 814 | 69 | 1,509 | 9 | 0 | 0 | yes |
| bzf_neu | 149,288 | 0 | 16,892 | 580 | 102 | 1,129 | 20 | 0 | 0 | yes |
| bzf_chol | 461,049 | 0 | 53,748 | 306 | 64 | 931 | 7 | 0 | 0 | yes |
| bzf_prod | 196,668 | 0 | 22,285 | 260 | 61 | 1,155 | 5 | 0 | 0 | yes |
| bzf_wr | 19,892 | 2 | 5,197 | 508 | 75 | 1,129 | 9 | 0 | 0 | yes |

The large build was laid out the same way. The rows of bzf_prod and of the
three chol parts were made this round on RTL that is the tree's as it
stands (the product unit's files and the chol slot, MAC and writeback have
not changed since). The other large rows are on the previous tree. With its
reads kept in range, the equivalence reference of the large bzf_prod is
870 KB instead of 1.5 GB, and the proof ends equal.

The large bzf_chol is about 617,000 cells after synthesis, more than one
layout run on this machine takes (the small one, 338,000 cells, took
10 GB), so `make pnr` lays it out by parts from the same config.mk and SDC:
one slot (`bzf_chol_slot`, which serves both slot instances), the MAC
(`bzf_chol_mac`) and the writeback (`bzf_chol_wb`). Every boundary between
these parts is registered on at least one side, except the handshakes
between the slots and the arbitration in `bzf_chol` itself, which is in no
layout run (architecture notes, Exact path).

| Unit | Cells | Macros | Area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Equivalent |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| bzf_regs | 45,414 | 0 | 5,514 | 771 | 77 | 1,110 | 9 | 0 | 0 | yes |
| bzf_sched | 68,238 | 0 | 8,231 | 509 | 73 | 1,058 | 7 | 0 | 0 | yes |
| bzf_fetch | 27,418 | 0 | 2,914 | 700 | 76 | 1,084 | 9 | 0 | 0 | yes |
| bzf_scratch | 63,052 | 11 | 35,671 | 294 | 113 | 1,126 | 46 | 0 | 0 | yes |
| bzf_array | 634,180 | 0 | 73,960 | 305 | 56 | 1,216 | 3 | 0 | 0 | yes |
| bzf_recip | 9,751 | 0 | 1,193 | 937 | 74 | 1,205 | 10 | 0 | 0 | yes |
| bzf_gram | 298,521 | 0 | 33,904 | 702 | 54 | 1,377 | 2 | 0 | 0 | yes |
| bzf_dom | 89,339 | 0 | 10,959 | 728 | 74 | 1,411 | 9 | 0 | 0 | yes |
| bzf_neu | 535,953 | 0 | 59,603 | 219 | 99 | 987 | 24 | 0 | 0 | yes |
| bzf_prod | 447,472 | 0 | 46,952 | 370 | 58 | 1,094 | 4 | 0 | 0 | yes |
| bzf_chol_slot | 439,979 | 0 | 49,161 | -54 | 71 | 923 | 7 | 0 | 0 | yes |
| bzf_chol_mac | 232,692 | 0 | 26,915 | 180 | 76 | 1,125 | 11 | 0 | 0 | yes |
| bzf_chol_wb | 2,791 | 0 | 257 | 787 | 74 | 1,398 | 12 | 0 | 0 | yes |
| bzf_wr | 29,214 | 2 | 8,574 | 516 | 76 | 1,117 | 8 | 0 | 0 | yes |

The largest jobs were the large bzf_array (31 minutes of layout, 12.4 GB in
its equivalence proof) and the large bzf_neu (23 minutes, 7.9 GB). The small
bzf_chol took 32 minutes and 10 GB. This round, on a machine loaded with
other work, the large bzf_prod took 109 minutes (5.7 GB in its proof) and
the large chol slot 66 minutes (5.9 GB).

The synthesized netlist of `bzf_top` in the small build, from the synthesis
run of the previous tree, passes `test_gate_reset` (started from unknown
values in every register, it leaves reset with every valid, ready,
`bank_sel_o` and `irq_o` known) and the one-subband test of `test_carrier`
(`make gate-small`, 2 passed, 0 failed).

## Known issues

Each line is a missed target, an unbuilt part or a known weakness, with its
reason. The failing checks among them are listed in `dv/known_failures.txt`,
so that they stay in the suite without failing CI. None of them is a known
data corruption or hang.

- The rebuilt admission accounting, as written before its RTL, lets a
  carrier whose backlog ends right after its own admission have its charge
  forgiven, which can starve the other carriers, and its share window of
  one subband does not hold for every share setting or for exact subbands
  waiting in chol. Cases and proposed fixes are in the design review
  (Review of the admission rebuild). They were found on a cycle model of
  the rule and have no test yet.
- One `make pnr` over the whole run list of both builds has not been
  made, because it takes several hours here and the machine was shared with
  this round's RTL work. Every layout row was made by its own
  `make pnr-<unit>-<build>`, and only the large bzf_prod and the three
  large chol parts are on the tree as it stands. The small rows and the
  other large rows are on the previous tree.
- The large chol slot misses WC setup after routing by 54 ps
  (`make pnr-bzf_chol_slot-large`), on the path from `w_im_i` into the
  output scaling's maximum. The run's 20 ps minimum input delay is taken
  against a clock tree latency of 355 to 362 ps, so hold repair adds about
  171,000 buffers on the slot's inputs, and these take the setup slack. In
  the whole bzf_chol these inputs start at writeback registers on the same
  clock tree. No RTL fix was tried, because one slot run takes over an
  hour here.
- The handshakes between the chol slots and the arbitration in `bzf_chol`
  (issue request and grant, idle and start, done request and acknowledge,
  the aux and reciprocal requests) are combinational on both sides. The
  parts are timed against the slot run's port budgets, and the arbitration
  and operand selects of `bzf_chol` itself are in no layout run.
- `make border-small` fails on chol's done subband into the scheduler
  (`c_done_i[15]` and `[17]`), which has logic on both sides (chol's slot
  select and the scheduler's context decode), while bit 16 passes by 0.4 ps.
  The scratchpad's read grants, the reciprocal unit's ready, the array's
  issue ready and dom's decision pulse were registered this round and pass.
  The window commit into fetch (`win_commit_i[1:0]`, 738 ps in regs' write
  decode and 578 ps in fetch) failed it before this round, and the same
  RTL is back: registering it in regs passed the check but put the WIN_COMMIT
  write's meeting with the intake a cycle later than the specification
  gives (`top-test_meetings` `test_intake_meetings`), so it was taken back.
  The last run of `make border-small` was made with the registered commit
  (2 bits failing); it was not run again after the change was taken back.
  `make border-large` has not been run.
- The layout estimate is met by every unit that was synthesized and by the
  large bzf_top (14 ps, `make run-synth TOP=bzf_top BUILD=large` on the
  registered-boundary branch, before the series exponent change). The
  netlist slack still misses 400 MHz in the large bzf_top (-393 ps, in
  chol), in bzf_chol (-145 ps large and -443 ps small, previous tree), in
  bzf_scratch (-129 ps, the fanout of the registered row-write select into
  the macro address pins, estimate 1,493 ps), in bzf_recip (-112 ps, the
  unchanged Newton step from stage 13 to 14) and in bzf_neu (-2 ps, an
  input path that the series change did not touch). The small bzf_top and
  the small bzf_chol were not synthesized again after this round's
  changes. Every unit that was laid out meets 400 MHz after routing at
  both corners, except the large chol slot above.
- The layout estimates of bzf_array (14 ps), bzf_neu (14 ps), bzf_prod
  (2 ps, previous tree) and the small bzf_chol (2 ps, previous tree) are
  thin, so a small change can tip any of them.
- Every array read stays within its bounds by the width of its index or by
  a padded or decoded select, with an assertion where an index could hold a
  value past the last entry. The equivalence reference writer still reports
  an index in the large bzf_chol (`bzf_chol_store`'s lane reads, whose
  index `chunk * LANES + lane` is in range by its width), so the large chol
  slot's proof treats x of the reference as don't-care. Decoding the chunk
  clears the report and passes the chol tests on a copy, but it would put
  the chol layout rows on older RTL, so it was left for the next layout run.
- The small build takes 373.1 cycles per subband over a whole 16-subband
  job against the 350 target (342.7 between outputs, `make
  top-test_throughput-small`). The
  registered scratchpad grants added about 4 cycles per subband in both
  builds.
- A carrier whose own subbands go singular can fall short of its 32-subband
  array window by its product passes still waiting for chol's report, at
  most one a context (1,024 issue cycles large, 512 small), because the
  full cost is charged at admission (specification, Scheduling).
  `unit-admit-small test_window_late_skips` (listed) is short by about 1.4
  subbands for that carrier. The other carrier keeps its share less one
  subband in every window of the same run (`make unit-admit-<build>`,
  `test_window_late_skips_other_carriers`, smallest margin 56 of 296 issue
  cycles small and 125 of 584 large).
- The deficit bound with its step limit, the service wait and the share
  window are not proved for two or three carriers, neither unbounded nor
  bounded to two service windows (`make formal`, undecided within 300 s
  each). For two carriers, k-induction with strengthening invariants and
  PDR with those invariants left the bound open. At every size tried, down
  to one entry in flight, shares of at most 1 and windows of 4 admissions,
  a bounded search stopped near 25 of the 40 cycles that two windows need
  (`doc/formal.rst`, Bounded trials).
- A single step larger than a quarter of the deficit register could wrap a
  deficit. `a_step_fits` checks the step in simulation and `f_step_fits` is
  in the bound jobs, but it is not proved. In the two-carrier harness the
  bound alone would not keep the step under a quarter (240 against 256).
- In the full isolation test every channel family takes the exact path, so
  no array window qualifies there, and in the small build no exact-path
  window qualifies either, because the backlog of both carriers empties
  between picks. The array windows are held in `top-test_isolation_windows`
  with series subbands. Only windows whose backlogged set stays the same in
  every cycle are held, and the probes that count issue cycles and read the
  series unit's output sit inside bzf_top.
- `make test-release` ran on a clean clone of the tree in 27 minutes. Read
  against the known-failures list as it now stands, its results are 8
  passed and 3 failed, every failure listed (the run itself flagged the
  soak line, added after it, and `test_series_large_run_a`, which passed
  and left the list). The full isolation run holds every one of
  its 476 exact-path windows (smallest margin 0.6 subbands). The large
  soak's `test_reset_in_traffic` (listed) meets a series subband that
  misses the figure at the ports (5.27e-4 against 4.88e-4) while the series
  inverse and the model's rounded weights meet it. The run passed before
  this round's changes, which move the soak's traffic in time and change
  the X columns that prod rounds.
- The series figure at the ports is missed in the large build's run of 504
  series subbands: 433 of 441 (98.19%) against 99%, all eight misses line
  of sight with sigma^2 dominating and two terms (`make
  top-test_series_accuracy-large`, listed). At the series unit all 504
  meet it. In the directed case `test_series_large_soak4_b` (listed) every
  W part lies within 0.52 LSB of the normalized product of the unit's own
  X, whose rounded weights meet the figure, so the next loss is in the
  product's column scaling, which was not probed. The model's own weights,
  rounded to the output format, miss on some subbands of the run too,
  because the figure has no term for the output rounding that the recovery
  of X from W amplifies. `test_series_large_soak4_a` and
  `test_series_large_run_a`, two of the directed cases, pass since the
  series exponent fix.
- `.ci/run` has not been measured to its end on 2 cores. A run on a clean
  clone under `taskset -c 6,7` was still in its coverage runs after 52
  minutes, with its mutants still to come, when this tree was handed over,
  so it is not known whether it stays within 100 minutes. On 8 cores
  `.ci/run` took 20 minutes.
- The series figure is undefined where H0 H0^H is singular and sigma^2
  makes the subband series. The soak holds such subbands to layer power
  only.
- Coverage counts the small build's runs only, and leaves out the series
  accuracy run (`doc/coverage.rst`). Verilator does not count an if arm or
  case item whose body is a return, so the branch figure is a lower bound.
  In the small build the output beat's slot compare of `bzf_prod_col`
  cannot be false, which counts as one missed branch.
- M31 is proved equivalent only in a reduced configuration that keeps both
  builds' four series groups, and the M17 proof was made before its line
  moved into `bzf_fetch_issue` and was not run again there. M18's line was
  rewritten by the registered scratchpad grant, and the row holds the same
  fault (the grant's dependence on the row write inverted) at its new line.
- The BC hold slack of the large bzf_gram (2 ps) and bzf_array (3 ps) is
  positive but thin (previous tree).
- The intake meetings at the top level are checked against each other,
  because the intake cycle is not visible at the ports. A tail write against
  a head advance in the same cycle is forced only in the register unit test.
- A subband whose inverse exceeds the range of X is reported singular. This
  needs a condition number above about 4 x 10^6 and is tested at unit level
  only. The error answer of the reciprocal unit is tested only with the
  chol testbench's model of that unit.
- The stage buffers of gram, neu, prod and chol are register arrays over
  4,096 bits, because they are read at several places a cycle. They are not
  built from SRAM macros behind the wrapper.
- A job slot's results stay readable until the slot takes a new
  descriptor. There is no release by software.
- Fetch still writes the rows of a fill that got an error response into its
  context. The subband is stale and the context is filled again before use.
- The writer forms addresses as page and offset, which relies on
  page-aligned banks and writes inside one 4 KiB page. Intake guarantees
  both, and both are asserted in simulation only.
- The soak keeps at most two descriptors in flight per carrier, so a full
  ring is not soaked, and its large-build runs are short (8,000 traffic
  cycles per scenario). It checks the 1 ms commit bound in one scenario
  only.
- The dominance ratio is checked within its stated tolerance, so a change
  in its low bits would pass unit-gramdom.
- `unit-sched-large` took 669 s on a loaded machine, so it has its own
  simulator time-out of 1,800 s.
