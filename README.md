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
large build's full-size isolation, isolation-window, refresh, reject, soak,
series accuracy and share-write runs, which take up to 45 minutes each, and
ends with its own `N passed, N failed` line. `make synth` synthesizes every unit and the whole engine at the slow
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

- One `make pnr` and one `make synth` over both builds on one commit have
  not been made. The layout rows below are single-unit runs, and most of
  the synthesis rows are on older trees.
- The scheduler's level bound with the shares held, its service wait and
  its per-carrier share window are not proved for two or three carriers,
  and the share window with one subband's allowance does not hold for
  every share setting.
- The small build's whole-job throughput misses 350 cycles per subband.
- `.ci/run` has been measured on two cores only on the tree before this
  round's last merges, and not on the tree as it stands.
- `make test-release` has not been run whole on the tree as it stands.

Both border checks pass (`make border-small`: 16,724 unit input bits,
0 fail; `make border-large`: 46,136 bits, 0 fail), and every layout run
of this round meets 400 MHz at both corners with every net routed, no DRC
violation and the routed netlist proved equal.

## Measured results

Figures are from the make target named with each. The runs of `make test`,
`make coverage`, `make mutants` and `make formal` are from `.ci/run` on a
clean clone of the tree as it stands, apart from its layout settings. The
large build's full-size runs named below were made this round on the tree
after the scheduler and chol changes and before the boundary registers of
the reciprocal unit, scratchpad and regs; the large refresh, reject and
soak runs were not made again. Targets are the customer's.

| Figure | Large | Small | Target | Measured by |
| --- | --- | --- | --- | --- |
| cycles per three-term subband, between outputs | 585.1 | 342.7 | 680 / 350 | `make top-test_throughput-<build>` |
| cycles per subband over the whole 16-subband job | 634.9 | 373.1 | 680 / 350 | same |
| array use, with the first series step as a diagonal scaling | 89.6% | 78.2% | 85% (large) | same |
| carriers 1 to C-1, commit after their descriptor, 69-subband jobs, shares 40/20/20/20 (40/20) | 208,139 cycles | 39,999 cycles | 400,000 (1 ms) | `make top-test_isolation-<build>` |
| array share over 32-admission windows, per carrier, smallest margin | 246 of 584 issue cycles | 120 of 296 issue cycles | 0 or more | `make top-test_isolation_windows-<build>`, `test_array_windows` |
| exact-path share windows of carriers 1 to 3, smallest margin | 0.8 subband | no window qualifies | 0 or more | `make top-test_isolation-large` |
| carrier 0 rewriting its SHARES every 10 or 100 cycles, or changing it, windows of the other carriers, smallest margin | 284 of 584 issue cycles | 165 of 296 issue cycles | 0 or more | `make top-test_shares-<build>` |
| four-carrier refresh, 69 subbands each, first descriptor to last commit | 133,961 cycles (earlier tree) | 31,961 cycles | well inside 400,000 | `make top-test_refresh-<build>` |
| exact path with sigma^2, worst column error against float64, condition up to 100 | 7.1e-4 (condition 67.5) | 5.3e-4 | 2^-8 (3.9e-3) | `make top-test_accuracy-<build>` |
| series subbands within r^(N+1)/(1-r) + 2^-11 at the series unit, of 504 | 504 | 504 | 99% | `make top-test_series_accuracy-<build>` |
| series subbands at the ports within that figure plus the output rounding term, of 441 with a Gram inverse | 441 (term 1.8e-3 to 7.2e-3) | 441 (term 5.8e-4 to 3.0e-3) | 99% | same |
| exact path, cycles per subband with two in flight | 553.0 | 218.6 | 560 (plan) | `make unit-chol-<build>` |
| exact path, cycles from start to done | 1,060 to 1,076 | 480 to 494 | 3,000 | `make unit-chol-<build>` |
| line and branch coverage | 98.3% lines, 96.6% branches, every cocotb bin hit, 22 of 22 SVA cover properties hit, over the small build's runs | | 90% | `make coverage` |
| mutants caught by their test, of 30 | 25 (M33 and M42 proved equivalent, M31 proved in a reduced configuration, M17 proved before its line moved, M32 waived) | | 30, at most 2 waived | `make mutants` |
| formal proofs | bank flip rules, TIME counter, the admission pick rule and the level range of every deficit with shares and backlog free (two and three carriers), and the exact-path level bound (two carriers) proved; the array level bound with held shares, the service wait and the share windows undecided | | | `make formal` |
| `.ci/run` wall time | 27 min 54 s on 8 cores on the tree as it stands, with other layout work on the machine (load 6 to 12); 66 and 68 min on 2 cores (`taskset -c 6,7`) on the tree before the last merges, whose runs took 7,484 processor seconds against 8,785 now | | 30 min on 8 cores, 100 min on 2 | `.ci/run` |

The series accuracy figures were measured before the scheduler and chol
changes, which change neither the series unit nor the product.

Slow-corner synthesis at 400 MHz (`make run-synth TOP=<run> BUILD=<build>`,
the runs of `make synth`), large build unless noted. The netlist slack is
static timing of the synthesized netlist with ideal clocks. The layout
estimate is synthesis's estimate with wires, clock tree and port buffers,
and is the gate before layout. Both should be at or above zero. The rows
marked with an asterisk were synthesized this round on the RTL as it
stands. The others are from earlier trees and were not run again, and the
RTL of bzf_chol, bzf_recip, bzf_scratch, bzf_regs and bzf_top has changed
since they were made.

| Run | Netlist slack | Layout estimate | Cells | Area (um2) |
| --- | --- | --- | --- | --- |
| bzf_array | 96 ps | 14 ps | 414,084 | 55,332 |
| bzf_chol | -145 ps | 43 ps | 616,764 | 85,059 |
| bzf_chol, small | -443 ps | 2 ps | 338,139 | 44,368 |
| bzf_dom | 43 ps | 53 ps | 42,764 | 6,931 |
| bzf_fetch | 203 ps | 203 ps | 11,863 | 1,633 |
| bzf_gram | 38 ps | 73 ps | 145,580 | 21,203 |
| bzf_neu | -2 ps | 14 ps | 259,186 | 34,553 |
| bzf_prod | 126 ps | 2 ps | 179,944 | 24,000 |
| bzf_recip | -112 ps | 188 ps | 6,709 | 958 |
| bzf_regs | 289 ps | 8 ps | 26,354 | 3,934 |
| bzf_sched * | -189 ps | 14 ps | 33,936 | 5,368 |
| bzf_sched, small * | -261 ps | 18 ps | 15,429 | 2,507 |
| bzf_scratch | -129 ps | 1,493 ps | 5,963 | 31,108 |
| bzf_wr | 191 ps | 40 ps | 9,836 | 6,944 |
| bzf_top, large | -393 ps | 14 ps | 1,689,654 | 272,826 |
| bzf_top, small | -434 ps | 11 ps | 717,449 | 111,239 |

The scratchpad's area is mostly its SRAM macros. Synthesis trades spare time
for area wherever its layout estimate allows, so the netlist slack of a run
moves by tens of picoseconds between nearly equal sources.

Layout of every unit under the stock OpenROAD flow on ASAP7 at 400 MHz
(`make pnr`, which ends with the table of `make pnr-report`; one unit is
`make pnr-<unit>-<build>`). Slacks are in picoseconds at the WC and BC
corners after routing. Every row has every net routed and no router DRC
violation, no row has a negative slack, and every routed netlist was proved
equal to its RTL. Each row was made by its own `make pnr-<unit>-<build>`,
not by one `make pnr` over the run list. Rows marked "now" were made this
round on RTL that is the tree's as it stands. The others are on earlier
trees, and the RTL of those units has changed since (bounded reads,
registered boundaries and the wrappers they share), so they do not stand
for the tree as it is.

The small build is laid out at full size, unit by unit:

| Unit | Cells | Macros | Area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Equivalent | RTL |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| bzf_regs | 23,255 | 0 | 2,820 | 726 | 77 | 1,105 | 9 | 0 | 0 | yes | now |
| bzf_sched | 38,476 | 0 | 4,507 | 679 | 75 | 1,117 | 8 | 0 | 0 | yes | now |
| bzf_fetch | 14,499 | 0 | 1,570 | 965 | 76 | 1,217 | 8 | 0 | 0 | yes | earlier |
| bzf_scratch | 33,215 | 6 | 12,155 | 1,173 | 82 | 1,567 | 3 | 0 | 0 | yes | now |
| bzf_array | 153,502 | 0 | 18,243 | 380 | 66 | 1,280 | 4 | 0 | 0 | yes | earlier |
| bzf_recip | 9,755 | 0 | 1,196 | 951 | 73 | 1,580 | 9 | 0 | 0 | yes | now |
| bzf_gram | 100,059 | 0 | 11,488 | 855 | 63 | 1,360 | 5 | 0 | 0 | yes | earlier |
| bzf_dom | 38,995 | 0 | 4,719 | 814 | 69 | 1,509 | 9 | 0 | 0 | yes | earlier |
| bzf_neu | 149,288 | 0 | 16,892 | 580 | 102 | 1,129 | 20 | 0 | 0 | yes | earlier |
| bzf_chol | 484,859 | 0 | 58,024 | 368 | 58 | 976 | 4 | 0 | 0 | yes | now |
| bzf_prod | 196,668 | 0 | 22,285 | 260 | 61 | 1,155 | 5 | 0 | 0 | yes | earlier |
| bzf_wr | 19,892 | 2 | 5,197 | 508 | 75 | 1,129 | 9 | 0 | 0 | yes | earlier |

The large build is laid out the same way, except bzf_chol. The large chol
is about 617,000 cells after synthesis, more than one layout run on this
machine takes (the small one, 485,000 cells, took 10.3 GB), so `make pnr`
lays it out by parts from the same config.mk and SDC: one slot
(`bzf_chol_slot`, which serves both slot instances), the arbitration
(`bzf_chol_arb`, which holds the operand selects, the slot handshakes and
the unit ports), the MAC (`bzf_chol_mac`) and the writeback
(`bzf_chol_wb`). Every boundary between these parts is registered on at
least one side, and `bzf_chol` itself is only their wiring (architecture
notes, Exact path). The large bzf_prod row was made in the round before on
RTL that has not changed since.

| Unit | Cells | Macros | Area (um2) | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Equivalent | RTL |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| bzf_regs | 44,490 | 0 | 5,453 | 797 | 76 | 1,154 | 9 | 0 | 0 | yes | now |
| bzf_sched | 75,671 | 0 | 8,877 | 269 | 72 | 1,040 | 8 | 0 | 0 | yes | now |
| bzf_fetch | 27,418 | 0 | 2,914 | 700 | 76 | 1,084 | 9 | 0 | 0 | yes | earlier |
| bzf_scratch | 91,770 | 11 | 38,072 | 990 | 169 | 1,487 | 21 | 0 | 0 | yes | now |
| bzf_array | 634,180 | 0 | 73,960 | 305 | 56 | 1,216 | 3 | 0 | 0 | yes | earlier |
| bzf_recip | 9,755 | 0 | 1,196 | 951 | 73 | 1,580 | 9 | 0 | 0 | yes | now |
| bzf_gram | 298,521 | 0 | 33,904 | 702 | 54 | 1,377 | 2 | 0 | 0 | yes | earlier |
| bzf_dom | 89,339 | 0 | 10,959 | 728 | 74 | 1,411 | 9 | 0 | 0 | yes | earlier |
| bzf_neu | 535,953 | 0 | 59,603 | 219 | 99 | 987 | 24 | 0 | 0 | yes | earlier |
| bzf_prod | 447,472 | 0 | 46,952 | 370 | 58 | 1,094 | 4 | 0 | 0 | yes | now |
| bzf_chol_slot | 398,768 | 0 | 45,656 | 202 | 70 | 894 | 7 | 0 | 0 | yes | now |
| bzf_chol_arb | 112,315 | 0 | 12,482 | 802 | 72 | 1,150 | 9 | 0 | 0 | yes | now |
| bzf_chol_mac | 232,692 | 0 | 26,915 | 180 | 76 | 1,125 | 11 | 0 | 0 | yes | now |
| bzf_chol_wb | 3,052 | 0 | 274 | 685 | 74 | 1,350 | 13 | 0 | 0 | yes | now |
| bzf_wr | 29,214 | 2 | 8,574 | 516 | 76 | 1,117 | 8 | 0 | 0 | yes | earlier |

The largest jobs were the large bzf_array (31 minutes of layout, 12.4 GB in
its equivalence proof) and the large bzf_prod (109 minutes on a loaded
machine, 5.7 GB in its proof). This round the large chol slot took
44 minutes (5.8 GB) and the small bzf_chol 34 minutes (10.3 GB). The large
chol's proofs treat x of the reference as don't-care (known issues).

The synthesized netlist of `bzf_top` in the small build, from the synthesis
run of an earlier tree, passes `test_gate_reset` (started from unknown
values in every register, it leaves reset with every valid, ready,
`bank_sel_o` and `irq_o` known) and the one-subband test of `test_carrier`
(`make gate-small`, 2 passed, 0 failed). It was not made again this round.

## Known issues

Each line is a missed target, an unbuilt part or a known weakness, with its
reason. The failing checks among them are listed in `dv/known_failures.txt`,
so that they stay in the suite without failing CI. None of them is a known
data corruption or hang.

- One `make pnr` and one `make synth` over both builds on one commit have
  not been made, because together they take several hours here and the
  machine was shared with this round's RTL and proof work. The layout rows
  are single-unit runs. Those made this round on the RTL as it stands are
  the large chol parts (slot, arbitration, MAC, writeback), bzf_sched in
  both builds and the rows marked in the tables; the others are on older
  trees. The synthesized netlist of `bzf_top` was not made again, so
  `make gate-small` has not run on the final RTL.
- The scheduler's level bound B with the shares held, its service wait and
  its per-carrier share window are not proved for two or three carriers
  (`make formal`: sched_admit_bound2 and bound3 time out at 300 s,
  sched_admit_wait2, wait3, window2, window3 and exact_window2 end
  undecided with a failing induction step). Two attempts on the rebuilt
  admission added the invariants that the pick jobs now prove with the
  shares and the backlog free (level range, entries, stages, returns in
  flight, the window's counts), and tried PDR for up to 1,500 s. A bounded
  proof to two service windows (over 256 cycles) is out of reach: a
  bounded search of window2 checked 13 steps in 4 minutes
  (`doc/formal.rst`, Results). What is proved is the level range of every
  deficit with the shares free, so no deficit leaves its register, the
  pick rule and the exact-path level bound.
- The share window with one subband's allowance is not a property of the
  admission rule for every share setting. A cycle model of the rule found
  80/20/20/20 short by 88 issue cycles and 255/1/1/1 short by up to 793
  (design review, Review of the admission rebuild, case 3). The
  customer's 40/20/20/20 holds in every isolation, window and share-write
  run in both builds. No general allowance has been derived.
- A carrier's software that sets a low share at each of its own
  admissions and a high one in between can push its level to the hold at
  CAP and take more than its share while it does so. The window rule holds
  only over spans with unchanged shares. `top-test_shares` holds carriers
  whose share changes at every write to the smallest s/S in force, a rule
  of the testbench rather than of the specification.
- bzf_sched's netlist slack at 400 MHz with ideal clocks is -189 ps in the
  large build and -261 ps in the small (`make run-synth TOP=bzf_sched
  BUILD=<build>`), while its layout estimate is +14 and +18 ps and the
  routed unit meets WC setup by 269 and 679 ps (`make pnr-bzf_sched-<build>`).
  The failing path was not traced. The estimate is thin.
- The large chol's equivalence proofs treat x of the reference as
  don't-care, because the reference writer reports an x constant in
  `bzf_chol_pivot` whose cause was not found. The lane reads of
  `bzf_chol_store` that it reported before are decoded now.
- `bzf_chol_arb` issues ahead of the slots on a model of their behaviour
  (reads in order, the next write column two cycles after a grant, a
  request held until granted), which simulation assertions check and no
  proof covers. Its registered boundaries cost cycles: the large exact path
  takes 553.0 cycles per subband with two in flight against the 560 plan,
  and 1,060 to 1,076 from start to done (`make unit-chol-large`). Laid out
  alone, most of its cells are hold buffers (72,268) that the SDC's
  minimum input delay asks for.
- Several chol outputs leave chol after more than the 500 ps port budget
  and pass the border check only because the receiving side is short: the
  aux request into the scratchpad (`aux_i` up to 967 ps small and 1,041 ps
  large, `aux_req_i` 602 ps) and the reciprocal request (`req_i` up to
  695 ps). The closest passing bits are the array's tree valid into gram
  (493 and 530 ps small, 478 and 504 ps large) and fetch's side of the
  window commit in the large build (560 ps, against 317 ps in regs).
- The small build takes 373.1 cycles per subband over a whole 16-subband
  job against the 350 target (342.7 between outputs, `make
  top-test_throughput-small`).
- A carrier whose own subbands go singular, or wait in chol on the exact
  path, can fall short of its 32-subband array window by its own product
  passes still owed, at most one a context (1,024 issue cycles large, 512
  small), because the full cost is charged at admission. The specification
  allows this (Scheduling), and `unit-admit-<build>`
  `test_window_late_skips` holds it.
- In the full isolation test every channel family takes the exact path, so
  no array window qualifies there. The array windows are held in
  `top-test_isolation_windows` with series subbands, and the probes that
  count issue cycles and read the series unit's output sit inside
  bzf_top.
- The weights at the ports are held to the series figure plus a
  per-subband output rounding term, a worst case over every rounding
  pattern: 1.8e-3 to 7.2e-3 in the large build's series run, about 4 to
  15 times 2^-11, while the weights there are at most 7.0e-4 from X_ref on
  two-term subbands. The port check therefore passes a product fault of a
  few LSB that does not line up with the recovery. The W mantissas are held
  bit for bit only in unit-prod. Against the plain figure, which is logged
  and not held, the large run meets 433 of 441 (98.19%).
- In `.ci/run` the small build's top-level tests run once, under the
  two-state coverage simulator, so unknown values at the top-level ports
  are checked there in the large build only. `make test` checks both
  builds in the simulator. The six undecided admission proofs take about a
  quarter of `.ci/run`'s processor time.
- `.ci/run` took 27 min 54 s on 8 cores on a clean clone of the tree as it
  stands (391 passed, 12 failed, every failure listed), with layout runs
  sharing the machine. On two cores it took 66 and 68 minutes
  (`taskset -c 6,7`, 352 passed, 13 failed, all listed) on the tree before
  this round's last merges, which add about 17% to its processor time
  (8,785 s against 7,484 s); the tree as it stands was not measured on two
  cores.
- `make test-release` was not run whole on the tree as it stands. Its
  large share-write, isolation and isolation-window runs passed on the tree
  after the scheduler and chol changes, before the boundary registers of
  regs, the reciprocal unit and the scratchpad. Its large series accuracy
  and soak runs (`test_reset_in_traffic` included) passed with the output
  rounding term on the tree before the scheduler and chol changes. The
  large refresh and reject runs were not made again.
- In the unit tests an assertion that fires fails the run's simulator exit
  code (`<run>::simulator`) but not the cocotb test that was running, so
  the summary does not say which test broke it. At the top level the test
  that tripped it fails as well.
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
- `unit-sched-large` took 669 s and `unit-admit-large` up to about 15
  minutes on a loaded machine, so both have their own simulator time-out
  of 1,800 s.
